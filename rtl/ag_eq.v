// Four-lane 11-tap FIR equalizer with one shared coefficient set.
module ag_eq (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_word_s3,
    cond_defect_s3,
    cond_marker_s3,
    regs_coef,
    regs_commit_mask,
    eq_valid_s4,
    eq_word_s4,
    eq_defect_s4,
    eq_marker_s4
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire cond_defect_s3;
  input wire cond_marker_s3;
  input wire [AG_COEF_BUS_W-1:0] regs_coef;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  output wire eq_valid_s4;
  output wire [AG_YWORD_W-1:0] eq_word_s4;
  output wire eq_defect_s4;
  output wire eq_marker_s4;

  localparam integer HIST_N = AG_NTAP - 1;  // samples kept from earlier words
  localparam integer HIST_W = HIST_N * AG_CW;
  localparam integer WINDOW_N = HIST_N + AG_NLANE;
  localparam integer WINDOW_W = WINDOW_N * AG_CW;
  localparam integer PROD_W = AG_CW + AG_COEF_W;
  localparam integer NPROD = AG_NLANE * AG_NTAP;
  localparam integer GROUP_N = 4;  // products per partial sum
  localparam integer NGROUP = (AG_NTAP + GROUP_N - 1) / GROUP_N;
  localparam integer PART_W = PROD_W + 2;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer SHIFT_W = ACC_W - AG_COEF_FRAC;
  localparam [ACC_W-1:0] ROUND = 1 << (AG_COEF_FRAC - 1);
  localparam signed [SHIFT_W-1:0] Y_MAX = (1 <<< (AG_YW - 1)) - 1;
  localparam signed [SHIFT_W-1:0] Y_MIN = -(1 <<< (AG_YW - 1));
  localparam [AG_COEF_BUS_W-1:0] COEF_RESET = {
    {(AG_COEF_BUS_W - AG_COEF_W) {1'b0}}, AG_COEF_CENTER_RESET
  } << (AG_COEF_CENTER * AG_COEF_W);

  // SIDEBAND PIPELINE
  reg     [                       4:1] eq_valid_q;
  reg     [                       4:1] eq_defect_q;
  reg     [                       4:1] eq_marker_q;

  // SAMPLE HISTORY AND COEFFICIENTS
  reg     [                HIST_W-1:0] eq_hist_q;  // x[4n-10] in the low byte
  reg     [         AG_COEF_BUS_W-1:0] eq_coef_q;
  wire    [              WINDOW_W-1:0] eq_window_s0;
  wire                                 eq_coef_load_s0;
  wire    [         AG_COEF_BUS_W-1:0] eq_coef_s0;

  // ARITHMETIC PIPELINE
  wire    [          NPROD*PROD_W-1:0] eq_prod_s1;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_next;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_s2;
  reg     [        AG_NLANE*ACC_W-1:0] eq_acc_next;
  reg     [        AG_NLANE*ACC_W-1:0] eq_acc_s3;
  reg     [            AG_YWORD_W-1:0] eq_word_next;
  reg     [            AG_YWORD_W-1:0] eq_word_q;

  integer                              lane;
  integer                              group;
  integer                              tap;
  reg     [                PART_W-1:0] part_sum;
  reg     [                 ACC_W-1:0] acc_sum;
  reg     [               SHIFT_W-1:0] shifted;

  // WINDOW AND COEFFICIENT SELECT
  assign eq_window_s0 = {cond_word_s3, eq_hist_q};

  // The committed set bypasses the live register in the cycle of the marked
  // word, because that word is already computed with the new coefficients.
  assign eq_coef_load_s0 = regs_enable & cond_valid_s3 & cond_marker_s3 &
      regs_commit_mask[AG_GRP_COEF];
  assign eq_coef_s0 = eq_coef_load_s0 ? regs_coef : eq_coef_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_coef_q <= COEF_RESET;
    end else if (!regs_enable || eq_coef_load_s0) begin
      eq_coef_q <= regs_coef;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_hist_q <= {HIST_W{1'b0}};
    end else if (!regs_enable) begin
      eq_hist_q <= {HIST_W{1'b0}};
    end else if (cond_valid_s3) begin
      eq_hist_q <= eq_window_s0[WINDOW_W-1-:HIST_W];
    end
  end

  // SIDEBAND
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_valid_q  <= 4'b0;
      eq_defect_q <= 4'b0;
      eq_marker_q <= 4'b0;
    end else if (!regs_enable) begin
      eq_valid_q  <= 4'b0;
      eq_defect_q <= 4'b0;
      eq_marker_q <= 4'b0;
    end else begin
      eq_valid_q  <= {eq_valid_q[3:1], cond_valid_s3};
      eq_defect_q <= {eq_defect_q[3:1], cond_valid_s3 & cond_defect_s3};
      eq_marker_q <= {eq_marker_q[3:1], cond_valid_s3 & cond_marker_s3};
    end
  end

  // STAGE 1 PRODUCTS
  genvar g_lane;
  genvar g_tap;
  generate
    for (g_lane = 0; g_lane < AG_NLANE; g_lane = g_lane + 1) begin : g_lanes
      for (g_tap = 0; g_tap < AG_NTAP; g_tap = g_tap + 1) begin : g_taps
        wire signed [AG_CW-1:0] eq_sample_s0;
        wire signed [AG_COEF_W-1:0] eq_tap_s0;
        reg signed [PROD_W-1:0] eq_product_s1;

        assign eq_sample_s0 = eq_window_s0[(HIST_N+g_lane-g_tap)*AG_CW+:AG_CW];
        assign eq_tap_s0 = eq_coef_s0[g_tap*AG_COEF_W+:AG_COEF_W];

        always @(posedge clk) begin
          eq_product_s1 <= eq_sample_s0 * eq_tap_s0;
        end

        assign eq_prod_s1[(g_lane*AG_NTAP+g_tap)*PROD_W+:PROD_W] = eq_product_s1;
      end
    end
  endgenerate

  // STAGE 2 PARTIAL SUMS
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      for (group = 0; group < NGROUP; group = group + 1) begin
        part_sum = {PART_W{1'b0}};
        for (tap = group * GROUP_N; tap < (group + 1) * GROUP_N; tap = tap + 1) begin
          if (tap < AG_NTAP) begin
            part_sum = part_sum + {{(PART_W - PROD_W) {eq_prod_s1[(lane*AG_NTAP+tap+1)*PROD_W-1]}},
                                   eq_prod_s1[(lane*AG_NTAP+tap)*PROD_W+:PROD_W]};
          end
        end
        eq_part_next[(lane*NGROUP+group)*PART_W+:PART_W] = part_sum;
      end
    end
  end

  always @(posedge clk) begin
    eq_part_s2 <= eq_part_next;
  end

  // STAGE 3 LANE SUMS
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      acc_sum = ROUND;
      for (group = 0; group < NGROUP; group = group + 1) begin
        acc_sum = acc_sum + {{(ACC_W - PART_W) {eq_part_s2[(lane*NGROUP+group+1)*PART_W-1]}},
                             eq_part_s2[(lane*NGROUP+group)*PART_W+:PART_W]};
      end
      eq_acc_next[lane*ACC_W+:ACC_W] = acc_sum;
    end
  end

  always @(posedge clk) begin
    eq_acc_s3 <= eq_acc_next;
  end

  // STAGE 4 SCALE AND SATURATE
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      shifted = eq_acc_s3[lane*ACC_W+AG_COEF_FRAC+:SHIFT_W];
      if ($signed(shifted) > Y_MAX) begin
        eq_word_next[lane*AG_YW+:AG_YW] = Y_MAX[AG_YW-1:0];
      end else if ($signed(shifted) < Y_MIN) begin
        eq_word_next[lane*AG_YW+:AG_YW] = Y_MIN[AG_YW-1:0];
      end else begin
        eq_word_next[lane*AG_YW+:AG_YW] = shifted[AG_YW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    eq_word_q <= eq_word_next;
  end

  assign eq_valid_s4  = eq_valid_q[4];
  assign eq_word_s4   = eq_word_q;
  assign eq_defect_s4 = eq_defect_q[4];
  assign eq_marker_s4 = eq_marker_q[4];

endmodule
