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
    regs_adapt,
    regs_commit_mask,
    lvl_ideal,
    vit_valid,
    vit_bits,
    vit_defect,
    eq_valid_s4,
    eq_word_s4,
    eq_defect_s4,
    eq_marker_s4,
    eq_coef_live,
    eq_err_valid,
    eq_err_defect,
    eq_err_sumsq
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire cond_defect_s3;
  input wire cond_marker_s3;
  input wire [AG_COEF_BUS_W-1:0] regs_coef;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [AG_LVL_BUS_W-1:0] lvl_ideal;
  input wire vit_valid;
  input wire [AG_NLANE-1:0] vit_bits;
  input wire vit_defect;
  output wire eq_valid_s4;
  output wire [AG_YWORD_W-1:0] eq_word_s4;
  output wire eq_defect_s4;
  output wire eq_marker_s4;
  output wire [AG_COEF_BUS_W-1:0] eq_coef_live;  // c(n) of the word on cond_word_s3
  output wire eq_err_valid;
  output wire eq_err_defect;
  output wire [AG_ERRSQ_W-1:0] eq_err_sumsq;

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
  localparam integer GRAD_BUS_W = AG_NTAP * AG_GRAD_W;
  localparam [ACC_W-1:0] ROUND = 1 << (AG_COEF_FRAC - 1);
  localparam signed [SHIFT_W-1:0] Y_MAX = (1 <<< (AG_YW - 1)) - 1;
  localparam signed [SHIFT_W-1:0] Y_MIN = -(1 <<< (AG_YW - 1));

  // SIDEBAND PIPELINE
  reg     [                       4:1] eq_valid_q;
  reg     [                       4:1] eq_defect_q;
  reg     [                       4:1] eq_marker_q;

  // SAMPLE HISTORY AND COEFFICIENTS
  reg     [                HIST_W-1:0] eq_hist_q;  // x[4n-10] in the low byte
  wire    [              WINDOW_W-1:0] eq_window_s0;
  reg     [              WINDOW_W-1:0] eq_window_s1;
  reg     [         AG_COEF_BUS_W-1:0] eq_coef_s1;

  // ARITHMETIC PIPELINE
  wire    [          NPROD*PROD_W-1:0] eq_prod_s2;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_next;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_s3;
  reg     [            AG_YWORD_W-1:0] eq_word_next;
  reg     [            AG_YWORD_W-1:0] eq_word_q;

  // ADAPTATION
  wire    [            GRAD_BUS_W-1:0] eq_grad;

  integer                              lane;
  integer                              group;
  integer                              tap;
  reg     [                PART_W-1:0] part_sum;
  reg     [                 ACC_W-1:0] acc_sum;
  reg     [               SHIFT_W-1:0] shifted;

  // GRADIENT AND ERROR
  ag_eq_grad u_grad (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .cond_valid_s3 (cond_valid_s3),
      .cond_word_s3  (cond_word_s3),
      .eq_stage_valid(eq_valid_q),
      .eq_valid_s4   (eq_valid_s4),
      .eq_word_s4    (eq_word_s4),
      .lvl_ideal     (lvl_ideal),
      .vit_valid     (vit_valid),
      .vit_bits      (vit_bits),
      .vit_defect    (vit_defect),
      .eq_grad       (eq_grad),
      .eq_err_valid  (eq_err_valid),
      .eq_err_defect (eq_err_defect),
      .eq_err_sumsq  (eq_err_sumsq)
  );

  // LIVE COEFFICIENTS
  ag_eq_lms u_lms (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_enable     (regs_enable),
      .cond_valid_s3   (cond_valid_s3),
      .cond_marker_s3  (cond_marker_s3),
      .regs_coef       (regs_coef),
      .regs_adapt      (regs_adapt),
      .regs_commit_mask(regs_commit_mask),
      .eq_grad         (eq_grad),
      .eq_coef_live    (eq_coef_live)
  );

  // STAGE 1 WINDOW AND COEFFICIENTS
  // The live set of a word is computed in the cycle the word is presented, so
  // it is registered next to the window and the multipliers run one stage on.
  assign eq_window_s0 = {cond_word_s3, eq_hist_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_hist_q <= {HIST_W{1'b0}};
    end else if (!regs_enable) begin
      eq_hist_q <= {HIST_W{1'b0}};
    end else if (cond_valid_s3) begin
      eq_hist_q <= eq_window_s0[WINDOW_W-1-:HIST_W];
    end
  end

  always @(posedge clk) begin
    eq_window_s1 <= eq_window_s0;
    eq_coef_s1   <= eq_coef_live;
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

  // STAGE 2 PRODUCTS
  genvar g_lane;
  genvar g_tap;
  generate
    for (g_lane = 0; g_lane < AG_NLANE; g_lane = g_lane + 1) begin : g_lanes
      for (g_tap = 0; g_tap < AG_NTAP; g_tap = g_tap + 1) begin : g_taps
        wire signed [AG_CW-1:0] eq_sample_s1;
        wire signed [AG_COEF_W-1:0] eq_tap_s1;
        reg signed [PROD_W-1:0] eq_product_s2;

        assign eq_sample_s1 = eq_window_s1[(HIST_N+g_lane-g_tap)*AG_CW+:AG_CW];
        assign eq_tap_s1 = eq_coef_s1[g_tap*AG_COEF_W+:AG_COEF_W];

        always @(posedge clk) begin
          eq_product_s2 <= eq_sample_s1 * eq_tap_s1;
        end

        assign eq_prod_s2[(g_lane*AG_NTAP+g_tap)*PROD_W+:PROD_W] = eq_product_s2;
      end
    end
  endgenerate

  // STAGE 3 PARTIAL SUMS
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      for (group = 0; group < NGROUP; group = group + 1) begin
        part_sum = {PART_W{1'b0}};
        for (tap = group * GROUP_N; tap < (group + 1) * GROUP_N; tap = tap + 1) begin
          if (tap < AG_NTAP) begin
            part_sum = part_sum + {{(PART_W - PROD_W) {eq_prod_s2[(lane*AG_NTAP+tap+1)*PROD_W-1]}},
                                   eq_prod_s2[(lane*AG_NTAP+tap)*PROD_W+:PROD_W]};
          end
        end
        eq_part_next[(lane*NGROUP+group)*PART_W+:PART_W] = part_sum;
      end
    end
  end

  always @(posedge clk) begin
    eq_part_s3 <= eq_part_next;
  end

  // STAGE 4 LANE SUMS, SCALE AND SATURATE
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      acc_sum = ROUND;
      for (group = 0; group < NGROUP; group = group + 1) begin
        acc_sum = acc_sum + {{(ACC_W - PART_W) {eq_part_s3[(lane*NGROUP+group+1)*PART_W-1]}},
                             eq_part_s3[(lane*NGROUP+group)*PART_W+:PART_W]};
      end
      shifted = acc_sum[AG_COEF_FRAC+:SHIFT_W];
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
