// Assertions on the core side of the handshake, the commit rules and the event registers.
module ag_regs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] apb_addr,
    input logic         apb_write,
    input logic [ 31:0] apb_wdata,
    input logic [  3:0] apb_strb,
    input logic         regs_req_s,
    input logic         regs_settled,
    input logic         regs_respond,
    input logic         regs_busy,
    input logic         regs_go,
    input logic         regs_stale,
    input logic         regs_access,
    input logic         regs_ack,
    input logic [ 31:0] regs_rdata,
    input logic         regs_err,
    input logic         regs_core_ready,
    input logic         regs_error,
    input logic         regs_commit_wr,
    input logic         regs_static_wr,
    input logic         bank_wr,
    input logic         regs_pending,
    input logic [ 31:0] regs_word_count,
    input logic [ 31:0] regs_commit_word,
    input logic         cond_take,
    input logic         cond_marker_take,
    input logic         cond_defect,
    input logic         tr_phase_lock,
    input logic         tr_clamp_min,
    input logic         tr_clamp_max,
    input logic         out_drop,
    input logic         out_marker_done,
    input logic         vit_repair,
    input logic         regs_enable,
    input logic         regs_marker_req,
    input logic [109:0] regs_coef,
    input logic [127:0] regs_level,
    input logic [ 23:0] regs_loop_gain,
    input logic [  9:0] regs_adapt,
    input logic [  3:0] regs_commit_mask,
    input logic [  1:0] status_sticky,
    input logic [  4:0] status_int,
    input logic [  4:0] status_int_enable,
    input logic [ 31:0] status_cnt_drop,
    input logic [ 31:0] status_cnt_repair,
    input logic         irq
);

  localparam int IRQ_LOCK = 0;
  localparam int IRQ_DEFECT_START = 1;
  localparam int IRQ_DEFECT_END = 2;
  localparam int IRQ_DROP = 3;
  localparam int IRQ_COMMIT = 4;

  logic [271:0] committed;

  assign committed = {regs_coef, regs_level, regs_loop_gain, regs_adapt};

  // FOUR-PHASE ACKNOWLEDGE
  ap_ack_rises_after_answer :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(regs_ack) |-> $past(regs_go));

  ap_ack_only_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack && $past(
      regs_ack
  ) |-> $past(
      regs_req_s
  ));

  ap_ack_held_while_requested :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack && regs_req_s |=> regs_ack);

  ap_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) regs_respond |-> !regs_ack && !regs_busy);

  ap_answer_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) regs_respond |-> regs_req_s);

  ap_response_stable :
  assert property (@(posedge clk) disable iff (!rst_n) regs_ack && $past(
      regs_ack
  ) |-> $stable(
      {regs_rdata, regs_err}
  ));

  // The synchronizer resets to one, so its output is a request only once settled.
  ap_request_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) regs_settled && $past(
      regs_settled
  ) && regs_req_s && $past(
      regs_req_s
  ) |-> $stable(
      {apb_addr, apb_write, apb_wdata, apb_strb}
  ));

  ap_perform_needs_ready :
  assert property (@(posedge clk) disable iff (!rst_n) regs_access |-> regs_core_ready);

  ap_stale_request_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_go && regs_stale |=> regs_err && regs_rdata == 32'd0);

  ap_stale_before_ready :
  assert property (@(posedge clk) disable iff (!rst_n) regs_respond |=> regs_stale == $past(
      !regs_core_ready
  ));

  ap_ready_stays :
  assert property (@(posedge clk) disable iff (!rst_n) regs_core_ready |=> regs_core_ready);

  ap_error_reads_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_ack && regs_err |-> regs_rdata == 32'd0);

  // REGISTER CLASSES
  ap_no_static_write_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) regs_static_wr |-> !regs_enable);

  ap_no_shadow_write_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr |-> !regs_pending);

  ap_no_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_commit_wr |-> !regs_pending);

  ap_write_needs_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_static_wr || bank_wr || regs_commit_wr |-> regs_access && !regs_error);

  // COMMIT
  ap_pending_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n) regs_pending |-> regs_enable);

  ap_marker_needs_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_marker_req |-> regs_pending);

  ap_pending_from_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      regs_pending
  ) |-> $past(
      regs_commit_wr && regs_enable
  ));

  ap_pending_ends_with_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      regs_pending
  ) |-> status_int[IRQ_COMMIT]);

  ap_pending_ends_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      regs_pending
  ) |-> $past(
      out_marker_done
  ) || !regs_enable);

  ap_committed_stable_pending :
  assert property (@(posedge clk) disable iff (!rst_n) regs_pending && $past(
      regs_pending
  ) |-> $stable(
      committed
  ) && $stable(
      regs_commit_mask
  ));

  ap_committed_changes_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      committed
  ) |-> $past(
      regs_commit_wr
  ));

  ap_disabled_commit_never_pends :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_commit_wr && !regs_enable |=> !regs_pending && status_int[IRQ_COMMIT]);

  ap_marker_take_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cond_marker_take |-> regs_marker_req);

  ap_marker_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_marker_done |-> regs_pending && !regs_marker_req);

  ap_commit_word_latched :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_marker_take |=> regs_commit_word == $past(
      regs_word_count
  ));

  ap_word_count_cleared_at_enable :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(regs_enable) |-> regs_word_count == 0);

  ap_word_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      regs_enable
  ) && regs_enable |-> regs_word_count == $past(
      regs_word_count + 32'(cond_take)
  ));

  // EVENTS AND INTERRUPTS
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) irq == |(status_int & status_int_enable));

  ap_drop_sets_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) out_drop |=> status_int[IRQ_DROP]);

  ap_defect_start_sets_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cond_defect
  ) |=> status_int[IRQ_DEFECT_START]);

  ap_defect_end_sets_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      cond_defect
  ) |=> status_int[IRQ_DEFECT_END]);

  ap_lock_change_sets_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n) tr_phase_lock != $past(
      tr_phase_lock
  ) |=> status_int[IRQ_LOCK]);

  ap_interrupt_rises_on_event :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      status_int[IRQ_DROP]
  ) |-> $past(
      out_drop
  ));

  ap_clamp_min_sets_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) tr_clamp_min |=> status_sticky[0]);

  ap_clamp_max_sets_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) tr_clamp_max |=> status_sticky[1]);

  ap_drop_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
      &status_cnt_drop |=> &status_cnt_drop || status_cnt_drop <= 32'd1);

  ap_drop_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) status_cnt_drop != $past(
      status_cnt_drop
  ) |-> status_cnt_drop == $past(
      status_cnt_drop + 32'd1
  ) || status_cnt_drop <= 32'd1);

  ap_repair_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n) status_cnt_repair != $past(
      status_cnt_repair
  ) |-> status_cnt_repair == $past(
      status_cnt_repair + 32'd1
  ) || status_cnt_repair <= 32'd1);

  ap_repair_count_needs_event :
  assert property (@(posedge clk) disable iff (!rst_n) status_cnt_repair > $past(
      status_cnt_repair
  ) |-> $past(
      vit_repair
  ));

  // COVER
  cp_commit_enabled :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(regs_pending) && regs_enable);

  cp_commit_disable_pending :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(regs_pending) && !regs_enable);

  cp_stale_request :
  cover property (@(posedge clk) disable iff (!rst_n) regs_go && regs_stale);

endmodule
