// Assertions on the APB4 port and the request side of the core handshake.
module ag_apb_chk (
    input logic        pclk,
    input logic        presetn,
    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        apb_req,
    input logic [11:0] apb_addr,
    input logic        apb_write,
    input logic [31:0] apb_wdata,
    input logic [ 3:0] apb_strb,
    input logic        apb_ack_s,
    input logic        apb_err_s,
    input logic        apb_ack_meta,
    input logic        apb_in_request,
    input logic [31:0] regs_rdata,
    input logic        apb_ready_s,
    input logic        apb_abort,
    input logic        apb_settled
);

  logic access_phase;

  assign access_phase = psel && penable;

  // APB4 MASTER SEQUENCING
  ap_enable_needs_select :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel);

  ap_setup_then_access :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !penable |=> psel && penable);

  ap_access_held :
  assert property (@(posedge pclk) disable iff (!presetn) access_phase && !pready |=> access_phase);

  ap_setup_stable :
  assert property (@(posedge pclk) disable iff (!presetn) psel && !pready |=> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ));

  // APB4 SLAVE RESPONSE
  ap_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> access_phase);

  ap_wait_state :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> $past(access_phase));

  ap_ready_one_cycle :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready);

  ap_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready);

  ap_rdata_zero_idle :
  assert property (@(posedge pclk) disable iff (!presetn) !pready |-> prdata == 32'd0);

  ap_rdata_zero_write_or_error :
  assert property (@(posedge pclk) disable iff (!presetn)
      pready && (pwrite || pslverr) |-> prdata == 32'd0);

  ap_no_answer_before_settled :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> $past(apb_settled));

  // FOUR-PHASE REQUEST
  ap_request_after_low_ack :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(
      apb_req
  ) |-> $past(
      !apb_ack_s && !apb_err_s
  ));

  ap_request_needs_ready :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(apb_req) |-> $past(apb_ready_s));

  ap_request_held_until_answer :
  assert property (@(posedge pclk) disable iff (!presetn) $fell(
      apb_req
  ) |-> $past(
      apb_ack_s || apb_err_s || apb_abort
  ));

  ap_request_payload_stable :
  assert property (@(posedge pclk) disable iff (!presetn) apb_req && $past(
      apb_req
  ) |-> $stable(
      {apb_addr, apb_write, apb_wdata, apb_strb}
  ));

  ap_request_matches_access :
  assert property (@(posedge pclk) disable iff (!presetn)
      apb_req |-> access_phase && apb_addr == paddr && apb_write == pwrite);

  ap_success_needs_ack :
  assert property (@(posedge pclk) disable iff (!presetn) pready && !pslverr |-> $past(
      apb_ack_s && apb_req
  ));

  // The bridge may take regs_rdata from the edge at which the first flop of
  // its acknowledge synchronizer holds the acknowledge in ST_REQ, up to one
  // edge after it has taken it. Nothing may move it in that window.
  logic response_window;

  assign response_window = apb_in_request && (apb_ack_meta || apb_ack_s);

  ap_rdata_stable_while_sampled :
  assert property (@(posedge pclk) disable iff (!presetn) response_window || $past(
      response_window
  ) |-> $stable(
      regs_rdata
  ));

  ap_answer_ends_request :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> !apb_req);

  // COVER
  cp_error_not_ready :
  cover property (@(posedge pclk) disable iff (!presetn) pready && pslverr && $past(!apb_req));

  cp_abort :
  cover property (@(posedge pclk) disable iff (!presetn) apb_req && apb_abort);

  cp_wait_for_low_ack :
  cover property (@(posedge pclk) disable iff (!presetn)
      psel && apb_ready_s && apb_ack_s && !apb_req && !pready);

  // TEST PLAN COVER POINTS
  logic first_after_core_reset;

  // Set when the core is ready again after a core reset, cleared by the next answer.
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      first_after_core_reset <= 1'b0;
    end else if ($rose(apb_ready_s)) begin
      first_after_core_reset <= 1'b1;
    end else if (pready) begin
      first_after_core_reset <= 1'b0;
    end
  end

  apb_read_error :
  cover property (@(posedge pclk) disable iff (!presetn) pready && pslverr && !pwrite);

  apb_write_error :
  cover property (@(posedge pclk) disable iff (!presetn) pready && pslverr && pwrite);

  apb_abandoned_by_presetn :
  cover property (@(posedge pclk) !presetn && $past(presetn) && $past(psel));

  core_reset_access_in_flight :
  cover property (@(posedge pclk) disable iff (!presetn) psel && $fell(apb_ready_s));

  // Either answer is legal, so one point takes both.
  first_access_after_core_reset :
  cover property (@(posedge pclk) disable iff (!presetn) first_after_core_reset && pready);

endmodule
