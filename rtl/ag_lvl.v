// Live reference levels of the detector and ideal levels of the PR target.
module ag_lvl (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_marker_s3,
    eq_lvl_word,
    eq_lvl_lock,
    eq_lvl_bundle,
    regs_level,
    regs_target,
    regs_adapt,
    regs_commit_mask,
    lvl_pair_s1,
    lvl_levels,
    lvl_ideal
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire cond_marker_s3;
  input wire [AG_YWORD_W-1:0] eq_lvl_word;
  input wire eq_lvl_lock;
  input wire [AG_BUNDLE_W-1:0] eq_lvl_bundle;
  input wire [AG_LVL_BUS_W-1:0] regs_level;
  input wire [AG_TARGET_W-1:0] regs_target;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  output wire lvl_pair_s1;
  output wire [AG_LVL_BUS_W-1:0] lvl_levels;
  output wire [AG_LVL_BUS_W-1:0] lvl_ideal;

  localparam integer NTAP = 5;  // PR target taps a to e
  localparam integer SUM_W = AG_TAP_W + 4;  // five taps, signed
  localparam integer IDEAL_W = SUM_W + AG_LVL_SHIFT;
  localparam signed [IDEAL_W-1:0] LVL_MAX = (1 <<< (AG_LW - 1)) - 1;
  localparam signed [IDEAL_W-1:0] LVL_MIN = -(1 <<< (AG_LW - 1));

  reg     [AG_LVL_BUS_W-1:0] lvl_ideal_q;
  reg     [AG_LVL_BUS_W-1:0] lvl_ideal_next;

  integer                    level;
  integer                    tap;
  reg     [       SUM_W-1:0] tap_sum;
  reg     [     IDEAL_W-1:0] scaled;

  // LIVE LEVELS
  ag_lvl_adapt u_adapt (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .cond_valid_s3   (cond_valid_s3),
      .cond_marker_s3  (cond_marker_s3),
      .eq_lvl_word     (eq_lvl_word),
      .eq_lvl_lock     (eq_lvl_lock),
      .eq_lvl_bundle   (eq_lvl_bundle),
      .regs_level      (regs_level),
      .regs_adapt      (regs_adapt),
      .regs_commit_mask(regs_commit_mask),
      .lvl_pair_s1     (lvl_pair_s1),
      .lvl_levels      (lvl_levels)
  );

  // IDEAL LEVELS
  always @* begin
    for (level = 0; level < AG_NLVL; level = level + 1) begin
      tap_sum = {SUM_W{1'b0}};
      for (tap = 0; tap < NTAP; tap = tap + 1) begin
        if (AG_LVL_PATTERNS[level*5+tap]) begin
          tap_sum = tap_sum + {{(SUM_W - AG_TAP_W) {1'b0}}, regs_target[tap*AG_TAP_W+:AG_TAP_W]};
        end else begin
          tap_sum = tap_sum - {{(SUM_W - AG_TAP_W) {1'b0}}, regs_target[tap*AG_TAP_W+:AG_TAP_W]};
        end
      end
      scaled = {tap_sum, {AG_LVL_SHIFT{1'b0}}};
      if ($signed(scaled) > LVL_MAX) begin
        lvl_ideal_next[level*AG_LW+:AG_LW] = LVL_MAX[AG_LW-1:0];
      end else if ($signed(scaled) < LVL_MIN) begin
        lvl_ideal_next[level*AG_LW+:AG_LW] = LVL_MIN[AG_LW-1:0];
      end else begin
        lvl_ideal_next[level*AG_LW+:AG_LW] = scaled[AG_LW-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_ideal_q <= AG_LEVEL_RESET;
    end else begin
      lvl_ideal_q <= lvl_ideal_next;
    end
  end

  assign lvl_ideal = lvl_ideal_q;

endmodule
