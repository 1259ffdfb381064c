// Assertions on the latency, sideband, coefficient loading and LMS update of ag_eq.
module ag_eq_chk #(
    parameter int LAT = 4,
    parameter int NTAP = 11,
    parameter int COEF_W = 10,
    parameter int GRP_COEF = 0,
    parameter int ACC_W = 26,
    parameter int UPDATE_W = 22,
    parameter int GRAD_W = 15,
    parameter int NLVL = 16,
    parameter logic [NLVL*5-1:0] PATTERNS = '0,
    parameter int FIFO_DEPTH = 16,
    parameter int FIFO_COUNT_W = 5
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     regs_enable,
    input logic                     cond_valid_s3,
    input logic                     cond_defect_s3,
    input logic                     cond_marker_s3,
    input logic                     tr_phase_lock,
    input logic [  NTAP*COEF_W-1:0] regs_coef,
    input logic [              3:0] regs_commit_mask,
    input logic [  NTAP*COEF_W-1:0] eq_coef_live,
    input logic                     eq_valid_s4,
    input logic                     eq_defect_s4,
    input logic                     eq_marker_s4,
    input logic                     eq_err_valid,
    input logic                     eq_err_defect,
    input logic [  NTAP*GRAD_W-1:0] eq_grad,
    input logic                     eq_pair,
    input logic [              7:0] eq_decisions,
    input logic                     eq_fifo_push,
    input logic [ FIFO_COUNT_W-1:0] eq_fifo_count,
    input logic                     lvl_pair_s1,
    input logic [ FIFO_COUNT_W-1:0] eq_fifo_lead_count,
    input logic                     eq_load,
    input logic                     eq_apply,
    input logic                     eq_reload,
    input logic                     eq_update_lock,
    input logic [  NTAP*COEF_W-1:0] eq_start,
    input logic                     eq_mark_adapt,
    input logic [NTAP*UPDATE_W-1:0] eq_update_live,
    input logic [NTAP*UPDATE_W-1:0] eq_update_commit,
    input logic [   NTAP*ACC_W-1:0] eq_acc_q,
    input logic [   NTAP*ACC_W-1:0] eq_acc_next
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

  // TEST PLAN COVER POINTS
  live_coefficients_adapted :
  cover property (@(posedge clk) disable iff (!active) eq_apply && eq_acc_next != eq_acc_q);

  live_coefficients_frozen_by_defect :
  cover property (@(posedge clk) disable iff (!active) eq_err_valid && eq_err_defect);

  live_coefficients_reloaded_at_lock_fall :
  cover property (@(posedge clk) disable iff (!active) eq_reload && eq_acc_next != eq_acc_q);

  logic [LAT-1:0] enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      enable_q <= {enable_q[LAT-2:0], regs_enable};
    end
  end

  // FIXED LATENCY
  ap_valid_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_valid_s4 == $past(
      cond_valid_s3, LAT
  ));

  ap_defect_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_defect_s4 == $past(
      cond_valid_s3 && cond_defect_s3, LAT
  ));

  ap_marker_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_marker_s4 == $past(
      cond_valid_s3 && cond_marker_s3, LAT
  ));

  ap_flushed_after_disable :
  assert property (@(posedge clk) disable iff (!active)
      !enable_q[0] |-> !eq_valid_s4 && !eq_marker_s4 && !eq_defect_s4);

  // COEFFICIENT LOADING
  ap_coef_follow_disabled :
  assert property (@(posedge clk) disable iff (!active) !regs_enable |-> eq_coef_live == regs_coef);

  ap_coef_load_marked :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && cond_valid_s3 && cond_marker_s3 && regs_commit_mask[GRP_COEF]
      |-> eq_coef_live == regs_coef);

  ap_acc_hold :
  assert property (@(posedge clk) disable iff (!active) !eq_load && !eq_apply |-> eq_acc_next == eq_acc_q);

  // PHASE LOCK HOLD
  // A word takes its phase lock flag as it reaches eq_word_s4. Until one word
  // of the run has arrived there with the flag set, every update comes from
  // a word without phase lock.
  logic lock_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_seen <= 1'b0;
    end else if (!regs_enable) begin
      lock_seen <= 1'b0;
    end else if (eq_valid_s4 && tr_phase_lock) begin
      lock_seen <= 1'b1;
    end
  end

  ap_acc_hold_before_lock :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && !lock_seen && !eq_load |-> eq_acc_next == eq_acc_q);

  ap_acc_hold_unlocked_word :
  assert property (@(posedge clk) disable iff (!active)
      !eq_load && !eq_reload && !eq_update_lock |-> eq_acc_next == eq_acc_q);

  function automatic bit acc_is_start(logic [NTAP*ACC_W-1:0] acc, logic [NTAP*COEF_W-1:0] start);
    for (int tap = 0; tap < NTAP; tap++) begin
      if (acc[tap*ACC_W+:ACC_W] != {start[tap*COEF_W+:COEF_W], {(ACC_W - COEF_W) {1'b0}}})
        return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_reload_to_start_set :
  assert property (@(posedge clk) disable iff (!active) eq_reload && !eq_load |-> acc_is_start(
      eq_acc_next, eq_start
  ));

  // SATURATING ACCUMULATORS
  function automatic bit update_exact(logic [NTAP*ACC_W-1:0] acc, logic [NTAP*ACC_W-1:0] next,
                                      logic [NTAP*UPDATE_W-1:0] update);
    longint wide;
    longint limit;
    limit = longint'(1) <<< (ACC_W - 1);
    for (int tap = 0; tap < NTAP; tap++) begin
      wide = longint'($signed(acc[tap*ACC_W+:ACC_W])) -
          longint'($signed(update[tap*UPDATE_W+:UPDATE_W]));
      if (wide > limit - 1) wide = limit - 1;
      if (wide < -limit) wide = -limit;
      if (longint'($signed(next[tap*ACC_W+:ACC_W])) != wide) return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_acc_saturates :
  assert property (@(posedge clk) disable iff (!active) eq_apply && !eq_load && !eq_reload |-> update_exact(
      eq_acc_q, eq_acc_next, eq_mark_adapt ? eq_update_commit : eq_update_live
  ));

  // DEFECT WORDS
  ap_defect_no_gradient :
  assert property (@(posedge clk) disable iff (!active)
      eq_err_valid && eq_err_defect |-> eq_grad == '0);

  // DECISION PATTERNS
  function automatic bit patterns_legal(logic [7:0] decisions);
    logic [4:0] pattern;
    bit found;
    for (int lane = 0; lane < 4; lane++) begin
      pattern = {
        decisions[lane], decisions[lane+1], decisions[lane+2], decisions[lane+3], decisions[lane+4]
      };
      found = 1'b0;
      for (int level = 0; level < NLVL; level++) begin
        if (pattern == PATTERNS[level*5+:5]) found = 1'b1;
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_pattern_legal :
  assert property (@(posedge clk) disable iff (!active) eq_pair |-> patterns_legal(eq_decisions));

  // BUNDLE FIFO
  ap_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!active)
      eq_fifo_push && !eq_pair |-> eq_fifo_count < FIFO_DEPTH);

  ap_fifo_no_underflow :
  assert property (@(posedge clk) disable iff (!active) eq_pair |-> eq_fifo_count != 0);

  // The level loop reads every bundle through the leading port before the
  // coefficient loop pops it.
  ap_fifo_lead_no_underflow :
  assert property (@(posedge clk) disable iff (!active) lvl_pair_s1 |-> eq_fifo_lead_count != 0);

  ap_fifo_lead_ahead :
  assert property (@(posedge clk) disable iff (!active)
      eq_pair |-> eq_fifo_lead_count < eq_fifo_count);

endmodule
