// Assertions on the AXI4-Stream master, drop policy and run length of ag_out.
module ag_out_chk #(
    parameter int DEPTH   = 0,
    parameter int COUNT_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic vit_valid,
    input logic [3:0] vit_bits,
    input logic vit_defect,
    input logic vit_marker,
    input logic tr_phase_lock,
    input logic m_axis_tvalid,
    input logic m_axis_tready,
    input logic [7:0] m_axis_tdata,
    input logic [11:0] m_axis_tuser,
    input logic out_drop,
    input logic out_marker_done,
    input logic [COUNT_W-1:0] out_fifo_count,
    input logic [11:0] out_user
);

  // The state before the first reset is random, so checking starts after it.
  bit   reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n && reset_seen;

  localparam int TU_DEFECT = 0;
  localparam int TU_NOLOCK = 1;
  localparam int TU_GAP = 2;
  localparam int TU_COMMIT = 3;
  localparam int TU_COUNT = 4;

  logic       arrive;
  logic       handshake;
  logic       new_beat;
  logic       beat_old;
  logic [3:0] nrzi;
  logic       gap;
  logic [7:0] count;

  // CHECKER STATE
  logic       last_valid_q;
  logic       last_handshake_q;
  logic       beat_old_q;
  logic       prev_bit_q;
  logic       prev_fresh_q;
  logic       nrz_q;
  logic [7:0] drops_q;
  logic       drop_commit_q;

  assign arrive = regs_enable && vit_valid;
  assign handshake = m_axis_tvalid && m_axis_tready;
  assign new_beat = m_axis_tvalid && (!last_valid_q || last_handshake_q);
  assign beat_old = new_beat ? 1'b0 : beat_old_q;
  assign nrzi = vit_bits ^ {vit_bits[2:0], nrz_q};
  assign gap = m_axis_tuser[TU_GAP];
  assign count = m_axis_tuser[TU_COUNT+:8];

  // A beat is old once a disable edge has passed while it was presented.
  // The first beat after an old one starts a new run and is not compared
  // with it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q     <= 1'b0;
      last_handshake_q <= 1'b0;
      beat_old_q       <= 1'b0;
      prev_bit_q       <= 1'b0;
      prev_fresh_q     <= 1'b0;
      nrz_q            <= 1'b0;
      drops_q          <= 8'd0;
      drop_commit_q    <= 1'b0;
    end else begin
      last_valid_q     <= m_axis_tvalid;
      last_handshake_q <= handshake;
      beat_old_q       <= beat_old || !regs_enable;

      if (handshake) begin
        prev_bit_q   <= m_axis_tdata[3];
        prev_fresh_q <= !beat_old && regs_enable;
      end else if (!regs_enable) begin
        prev_fresh_q <= 1'b0;
      end

      if (!regs_enable) begin
        nrz_q <= 1'b0;
      end else if (vit_valid) begin
        nrz_q <= vit_bits[3];
      end

      if (!regs_enable || (arrive && !out_drop)) begin
        drops_q       <= 8'd0;
        drop_commit_q <= 1'b0;
      end else if (out_drop) begin
        drops_q       <= (drops_q == 8'hFF) ? drops_q : drops_q + 8'd1;
        drop_commit_q <= drop_commit_q || vit_marker;
      end
    end
  end

  // AXI4-STREAM HANDSHAKE
  ap_tvalid_held :
  assert property (@(posedge clk) disable iff (!active)
      m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);

  ap_tdata_held :
  assert property (@(posedge clk) disable iff (!active) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ));

  ap_tuser_held :
  assert property (@(posedge clk) disable iff (!active) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tuser
  ));

  ap_tdata_upper_zero :
  assert property (@(posedge clk) disable iff (!active) m_axis_tvalid |-> ~|m_axis_tdata[7:4]);

  ap_count_needs_gap :
  assert property (@(posedge clk) disable iff (!active) m_axis_tvalid |-> gap == (count != 8'd0));

  ap_disable_discards_queue :
  assert property (@(posedge clk) disable iff (!active)
      !regs_enable && handshake |=> !m_axis_tvalid);

  // RUN LENGTH BETWEEN GAPS
  ap_no_1t_in_beat :
  assert property (@(posedge clk) disable iff (!active)
      m_axis_tvalid |-> (m_axis_tdata[2:0] & m_axis_tdata[3:1]) == 3'd0);

  ap_no_1t_across_beats :
  assert property (@(posedge clk) disable iff (!active)
      new_beat && prev_fresh_q && !gap |-> !(prev_bit_q && m_axis_tdata[0]));

  // STATUS PULSES
  ap_drop_only_on_arrival :
  assert property (@(posedge clk) disable iff (!active) out_drop |-> arrive);

  ap_marker_done :
  assert property (@(posedge clk) disable iff (!active) out_marker_done == (arrive && vit_marker));

  ap_drop_only_when_held :
  assert property (@(posedge clk) disable iff (!active)
      out_drop |-> m_axis_tvalid && !m_axis_tready);

  // GAP STATE OF A KEPT BEAT
  ap_kept_sideband :
  assert property (@(posedge clk) disable iff (!active)
      arrive && !out_drop |-> out_user ==
      {drops_q, vit_marker || drop_commit_q, drops_q != 8'd0, !tr_phase_lock, vit_defect});

  generate
    if (DEPTH == 0) begin : g_fixed
      // Variant S: an arriving beat is presented at the next edge or dropped
      // at once, so the stream keeps its fixed schedule.
      ap_drop_when_held :
      assert property (@(posedge clk) disable iff (!active)
          arrive && m_axis_tvalid && !m_axis_tready |-> out_drop);

      ap_next_cycle_data :
      assert property (@(posedge clk) disable iff (!active)
          arrive && !out_drop |=> m_axis_tvalid && m_axis_tdata[3:0] == $past(
          nrzi
      ));

      ap_next_cycle_user :
      assert property (@(posedge clk) disable iff (!active)
          arrive && !out_drop |=> m_axis_tuser == $past(
          {drops_q, vit_marker || drop_commit_q, drops_q != 8'd0, !tr_phase_lock, vit_defect}
      ));

      ap_no_beat_without_arrival :
      assert property (@(posedge clk) disable iff (!active) new_beat |-> $past(arrive));
    end else begin : g_queue
      ap_queue_bound :
      assert property (@(posedge clk) disable iff (!active) out_fifo_count <= COUNT_W'(DEPTH));

      ap_queue_needs_beat :
      assert property (@(posedge clk) disable iff (!active) !m_axis_tvalid |-> ~|out_fifo_count);

      ap_drop_only_when_full :
      assert property (@(posedge clk) disable iff (!active)
          out_drop |-> out_fifo_count == COUNT_W'(DEPTH));

      ap_keep_when_room :
      assert property (@(posedge clk) disable iff (!active)
          arrive && out_fifo_count < COUNT_W'(DEPTH) |-> !out_drop);

      ap_queue_clears :
      assert property (@(posedge clk) disable iff (!active) !regs_enable |=> out_fifo_count == '0);
    end
  endgenerate

  // TEST PLAN COVER POINTS
  logic stall;

  assign stall = m_axis_tvalid && !m_axis_tready;

  gap_beat :
  cover property (@(posedge clk) disable iff (!active) new_beat && gap);

  gap_count_saturated :
  cover property (@(posedge clk) disable iff (!active) new_beat && count == 8'hFF);

  commit_moved_to_gap_beat :
  cover property (@(posedge clk) disable iff (!active) arrive && !out_drop && drop_commit_q);

  first_beat_of_run_behind_held_beat :
  cover property (@(posedge clk) disable iff (!active) arrive && stall && beat_old);

  disable_with_held_beat :
  cover property (@(posedge clk) disable iff (!active) $fell(regs_enable) && stall);

  commit_beat :
  cover property (@(posedge clk) disable iff (!active) new_beat && m_axis_tuser[TU_COMMIT]);

  defect_beat :
  cover property (@(posedge clk) disable iff (!active) new_beat && m_axis_tuser[TU_DEFECT]);

  locked_beat :
  cover property (@(posedge clk) disable iff (!active) new_beat && !m_axis_tuser[TU_NOLOCK]);

  stall_cycle :
  cover property (@(posedge clk) disable iff (!active) stall);

  // The reset is asynchronous, so the edge that sees it low looks back at the run.
  core_reset_in_run :
  cover property (@(posedge clk) reset_seen && !rst_n && $past(rst_n) && $past(regs_enable));

endmodule
