// Assertions on the level loading and the level update of ag_lvl.
module ag_lvl_chk #(
    parameter int NLANE = 4,
    parameter int NLVL = 16,
    parameter int LW = 8,
    parameter int ACC_W = 16,
    parameter int TARGET_W = 17,
    parameter int FRAC_W = 16,
    parameter int GAIN_W = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      regs_enable,
    input logic                      cond_valid_s3,
    input logic [       NLVL*LW-1:0] regs_level,
    input logic [       NLVL*LW-1:0] lvl_levels,
    input logic                      lvl_pair_s1,
    input logic [    NLANE*NLVL-1:0] lvl_hot_s1,
    input logic                      lvl_valid_s3,
    input logic                      lvl_load_s3,
    input logic                      lvl_step_s3,
    input logic                      lvl_reload_s3,
    input logic                      lvl_lock_s3,
    input logic [       NLVL*LW-1:0] lvl_start,
    input logic                      lvl_defect_s3,
    input logic [    NLANE*NLVL-1:0] lvl_hot_s3,
    input logic [NLANE*TARGET_W-1:0] lvl_high_s3,
    input logic [  NLANE*FRAC_W-1:0] lvl_low_s3,
    input logic [        GAIN_W-1:0] lvl_gain_s3,
    input logic [    NLVL*ACC_W-1:0] lvl_acc_q,
    input logic [    NLVL*ACC_W-1:0] lvl_acc_next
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
  logic level_at_limit;

  always_comb begin
    level_at_limit = 1'b0;
    for (int level = 0; level < NLVL; level++) begin
      if (lvl_acc_q[level*ACC_W+:ACC_W] == {1'b0, {(ACC_W - 1) {1'b1}}} ||
          lvl_acc_q[level*ACC_W+:ACC_W] == {1'b1, {(ACC_W - 1) {1'b0}}})
        level_at_limit = 1'b1;
    end
  end

  live_levels_adapted :
  cover property (@(posedge clk) disable iff (!active)
      lvl_step_s3 && !lvl_load_s3 && lvl_acc_next != lvl_acc_q);

  live_levels_frozen_by_defect :
  cover property (@(posedge clk) disable iff (!active) lvl_valid_s3 && lvl_defect_s3);

  commit_on_saturated_word :
  cover property (@(posedge clk) disable iff (!active) lvl_load_s3 && level_at_limit);

  live_levels_reloaded_at_lock_fall :
  cover property (@(posedge clk) disable iff (!active)
      lvl_reload_s3 && !lvl_load_s3 && lvl_acc_next != lvl_acc_q);

  // POSITION OF THE WORDS
  // Stage 3 holds the word that ag_eq puts on eq_word_s4 one cycle later, and
  // ag_eq_chk checks that latency of the equalizer against the same input.
  logic [2:0] enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      enable_q <= {enable_q[1:0], regs_enable};
    end
  end

  ap_stage_matches_equalizer :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> lvl_valid_s3 == $past(
      cond_valid_s3, 3
  ));

  // LOADING
  ap_levels_follow_disabled :
  assert property (@(posedge clk) disable iff (!active) !regs_enable |=> lvl_levels == $past(
      regs_level
  ));

  ap_acc_hold :
  assert property (@(posedge clk) disable iff (!active)
      !lvl_load_s3 && !lvl_step_s3 && !lvl_reload_s3 |-> lvl_acc_next == lvl_acc_q);

  // PHASE LOCK HOLD
  ap_unlocked_no_update :
  assert property (@(posedge clk) disable iff (!active)
      lvl_valid_s3 && !lvl_lock_s3 && !lvl_load_s3 && !lvl_reload_s3 |-> lvl_acc_next == lvl_acc_q);

  function automatic bit acc_is_start(logic [NLVL*ACC_W-1:0] acc, logic [NLVL*LW-1:0] start);
    for (int level = 0; level < NLVL; level++) begin
      if (acc[level*ACC_W+:ACC_W] != {start[level*LW+:LW], {(ACC_W - LW) {1'b0}}}) return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_reload_to_start_set :
  assert property (@(posedge clk) disable iff (!active)
      lvl_reload_s3 && !lvl_load_s3 |-> acc_is_start(
      lvl_acc_next, lvl_start
  ));

  // LEVEL INDICES
  function automatic bit indices_legal(logic [NLANE*NLVL-1:0] hot);
    int lanes;
    for (int lane = 0; lane < NLANE; lane++) begin
      if (!$onehot(hot[lane*NLVL+:NLVL])) return 1'b0;
    end
    // Only 00000 and 11111 can be selected by two lanes of one word.
    for (int level = 1; level < NLVL - 1; level++) begin
      lanes = 0;
      for (int lane = 0; lane < NLANE; lane++) lanes += int'(hot[lane*NLVL+level]);
      if (lanes > 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_index_legal :
  assert property (@(posedge clk) disable iff (!active) lvl_pair_s1 |-> indices_legal(lvl_hot_s1));

  // DEFECT WORDS
  ap_defect_no_update :
  assert property (@(posedge clk) disable iff (!active)
      lvl_valid_s3 && lvl_defect_s3 && !lvl_load_s3 && !lvl_reload_s3 |-> lvl_acc_next == lvl_acc_q);

  // EXACT SATURATING UPDATE
  // The update is recomputed here directly from the notes, as a sum over the
  // lanes of (y * 256 + half - Q) >> s, from the split targets of the design.
  function automatic bit update_exact(logic [NLVL*ACC_W-1:0] acc, logic [NLVL*ACC_W-1:0] next,
                                      logic [NLANE*NLVL-1:0] hot, logic [NLANE*TARGET_W-1:0] high,
                                      logic [NLANE*FRAC_W-1:0] low, logic [GAIN_W-1:0] gain);
    longint level_acc;
    longint target;
    longint sum;
    longint limit;
    limit = longint'(1) <<< (ACC_W - 1);
    for (int level = 0; level < NLVL; level++) begin
      level_acc = longint'($signed(acc[level*ACC_W+:ACC_W]));
      sum = level_acc;
      for (int lane = 0; lane < NLANE; lane++) begin
        if (hot[lane*NLVL+level]) begin
          target = (longint'($signed(high[lane*TARGET_W+:TARGET_W])) <<< gain) +
              longint'(low[lane*FRAC_W+:FRAC_W]);
          sum += (target - level_acc) >>> gain;
        end
      end
      if (sum > limit - 1) sum = limit - 1;
      if (sum < -limit) sum = -limit;
      if (longint'($signed(next[level*ACC_W+:ACC_W])) != sum) return 1'b0;
    end
    return 1'b1;
  endfunction

  ap_update_exact :
  assert property (@(posedge clk) disable iff (!active) lvl_step_s3 && !lvl_load_s3 |->
      update_exact(
      lvl_acc_q, lvl_acc_next, lvl_hot_s3, lvl_high_s3, lvl_low_s3, lvl_gain_s3
  ));

endmodule
