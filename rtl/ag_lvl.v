// Live reference levels of the detector and ideal levels of the PR target.
module ag_lvl (
    clk,
    rst_n,
    regs_enable,
    eq_valid_s4,
    eq_marker_s4,
    regs_level,
    regs_target,
    regs_commit_mask,
    lvl_levels,
    lvl_ideal
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire eq_valid_s4;
  input wire eq_marker_s4;
  input wire [AG_LVL_BUS_W-1:0] regs_level;
  input wire [AG_TARGET_W-1:0] regs_target;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  output wire [AG_LVL_BUS_W-1:0] lvl_levels;
  output wire [AG_LVL_BUS_W-1:0] lvl_ideal;

  localparam integer NTAP = 5;  // PR target taps a to e
  localparam integer SUM_W = AG_TAP_W + 4;  // five taps, signed
  localparam integer IDEAL_W = SUM_W + AG_LVL_SHIFT;
  localparam signed [IDEAL_W-1:0] LVL_MAX = (1 <<< (AG_LW - 1)) - 1;
  localparam signed [IDEAL_W-1:0] LVL_MIN = -(1 <<< (AG_LW - 1));

  // Five-bit NRZ pattern of each level index, a(k) in bit 0
  localparam [AG_NLVL*5-1:0] PATTERNS = {
    5'b11111,
    5'b11110,
    5'b11100,
    5'b11001,
    5'b11000,
    5'b10011,
    5'b10001,
    5'b10000,
    5'b01111,
    5'b01110,
    5'b01100,
    5'b00111,
    5'b00110,
    5'b00011,
    5'b00001,
    5'b00000
  };

  reg     [AG_LVL_BUS_W-1:0] lvl_live_q;
  reg     [AG_LVL_BUS_W-1:0] lvl_ideal_q;
  reg     [AG_LVL_BUS_W-1:0] lvl_ideal_next;
  wire                       lvl_load;

  integer                    level;
  integer                    tap;
  reg     [       SUM_W-1:0] tap_sum;
  reg     [     IDEAL_W-1:0] scaled;

  // LIVE LEVELS
  // The marked word is detected with the committed levels, so they bypass
  // the live register in its cycle.
  assign lvl_load = regs_enable & eq_valid_s4 & eq_marker_s4 & regs_commit_mask[AG_GRP_LEVEL];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_live_q <= AG_LEVEL_RESET;
    end else if (!regs_enable || lvl_load) begin
      lvl_live_q <= regs_level;
    end
  end

  assign lvl_levels = lvl_load ? regs_level : lvl_live_q;

  // IDEAL LEVELS
  always @* begin
    for (level = 0; level < AG_NLVL; level = level + 1) begin
      tap_sum = {SUM_W{1'b0}};
      for (tap = 0; tap < NTAP; tap = tap + 1) begin
        if (PATTERNS[level*5+tap]) begin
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
