// Assertions on the DCO word, clamps, lock flags and word-driven state of ag_tr.
module ag_tr_chk #(
    parameter int DCO_W = 14,
    parameter int INT_W = 30,
    parameter int FRAC_BITS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic [DCO_W-1:0] regs_dco_init,
    input logic [DCO_W-1:0] regs_dco_min,
    input logic [DCO_W-1:0] regs_dco_max,
    input logic [DCO_W-1:0] tr_dco_word,
    input logic tr_freq_lock,
    input logic tr_phase_lock,
    input logic tr_clamp_min,
    input logic tr_clamp_max,
    input logic tr_valid_s3,
    input logic tr_valid_s4,
    input logic tr_defect_s4,
    input logic [INT_W-1:0] tr_intg_q,
    input logic tr_sync_miss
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

  // RUN PROGRESS
  logic loop_step;
  logic stepped;
  logic intg_stepped;
  logic clamps_ordered;
  logic disabled_q;
  logic active_q;
  logic step_q;
  logic step_defect_q;
  logic word_q;

  assign loop_step = regs_enable && tr_valid_s4;
  assign clamps_ordered = regs_dco_min <= regs_dco_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q    <= 1'b0;
      active_q      <= 1'b0;
      step_q        <= 1'b0;
      step_defect_q <= 1'b0;
      word_q        <= 1'b0;
    end else begin
      disabled_q    <= active && !regs_enable;
      active_q      <= active;
      step_q        <= active && loop_step;
      step_defect_q <= active && loop_step && tr_defect_s4;
      word_q        <= active && regs_enable && tr_valid_s3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stepped      <= 1'b0;
      intg_stepped <= 1'b0;
    end else if (!regs_enable) begin
      stepped      <= 1'b0;
      intg_stepped <= 1'b0;
    end else begin
      if (loop_step) stepped <= 1'b1;
      if (loop_step && !tr_defect_s4) intg_stepped <= 1'b1;
    end
  end

  // DCO WORD
  // The word loads DCO_INIT at each disabled edge, so it shows the value of the cycle before
  ap_dco_init_while_disabled :
  assert property (@(posedge clk) disable iff (!active) disabled_q |-> tr_dco_word == $past(
      regs_dco_init
  ));

  ap_dco_within_clamps :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && stepped && clamps_ordered
      |-> (tr_dco_word >= regs_dco_min) && (tr_dco_word <= regs_dco_max));

  ap_dco_changes_on_step :
  assert property (@(posedge clk) disable iff (!active) active_q && $changed(
      tr_dco_word
  ) |-> step_q || disabled_q);

  ap_integrator_within_clamps :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && intg_stepped && clamps_ordered
      |-> (tr_intg_q >= {regs_dco_min, {FRAC_BITS{1'b0}}})
          && (tr_intg_q <= {regs_dco_max, {FRAC_BITS{1'b0}}}));

  ap_integrator_held_on_defect :
  assert property (@(posedge clk) disable iff (!active) step_defect_q && regs_enable |-> $stable(
      tr_intg_q
  ));

  ap_integrator_changes_on_step :
  assert property (@(posedge clk) disable iff (!active) active_q && $changed(
      tr_intg_q
  ) |-> step_q || disabled_q);

  // CLAMP PULSES
  ap_clamp_exclusive :
  assert property (@(posedge clk) disable iff (!active) !(tr_clamp_min && tr_clamp_max));

  ap_clamp_min_word :
  assert property (@(posedge clk) disable iff (!active)
      tr_clamp_min |-> tr_dco_word == regs_dco_min);

  ap_clamp_max_word :
  assert property (@(posedge clk) disable iff (!active)
      tr_clamp_max |-> tr_dco_word == regs_dco_max);

  ap_clamp_only_after_step :
  assert property (@(posedge clk) disable iff (!active) (tr_clamp_min || tr_clamp_max) |-> step_q);

  // LOCK FLAGS
  ap_phase_lock_needs_freq_lock :
  assert property (@(posedge clk) disable iff (!active) tr_phase_lock |-> tr_freq_lock);

  ap_lock_changes_on_word :
  assert property (@(posedge clk) disable iff (!active) active_q && ($changed(
      tr_freq_lock
  ) || $changed(
      tr_phase_lock
  )) |-> word_q || disabled_q);

  ap_cleared_after_disable :
  assert property (@(posedge clk) disable iff (!active)
      disabled_q |-> !tr_freq_lock && !tr_phase_lock && !tr_clamp_min && !tr_clamp_max);

  // FLYWHEEL MISS
  ap_sync_miss_on_word :
  assert property (@(posedge clk) disable iff (!active) tr_sync_miss |-> word_q && $past(
      tr_freq_lock
  ));

  ap_sync_miss_single :
  assert property (@(posedge clk) disable iff (!active) tr_sync_miss |=> !tr_sync_miss);

  // COVER
  cp_sync_miss :
  cover property (@(posedge clk) disable iff (!active) tr_sync_miss);

  cp_freq_lock :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_freq_lock));

  cp_phase_lock :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_phase_lock));

  cp_lock_lost :
  cover property (@(posedge clk) disable iff (!active) regs_enable && $fell(tr_freq_lock));

  cp_clamp_min :
  cover property (@(posedge clk) disable iff (!active) tr_clamp_min);

  cp_clamp_max :
  cover property (@(posedge clk) disable iff (!active) tr_clamp_max);

endmodule
