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
  localparam integer GRAD_BUS_W = AG_NTAP * AG_GRAD_W;

  // SIDEBAND PIPELINE
  reg  [           4:1] eq_valid_q;
  reg  [           4:1] eq_defect_q;
  reg  [           4:1] eq_marker_q;

  // SAMPLE HISTORY
  reg  [    HIST_W-1:0] eq_hist_q;  // x[4n-10] in the low byte
  wire [  WINDOW_W-1:0] eq_window_s0;
  reg  [  WINDOW_W-1:0] eq_window_s1;

  // ADAPTATION
  wire [GRAD_BUS_W-1:0] eq_grad;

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

  // STAGE 1 WINDOW
  // The live set of a word is computed in the cycle the word is presented, so
  // the filter registers it next to the window and multiplies one stage on.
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
  end

  // FILTER
  ag_eq_fir u_fir (
      .clk         (clk),
      .eq_window_s1(eq_window_s1),
      .eq_coef_live(eq_coef_live),
      .eq_word_s4  (eq_word_s4)
  );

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

  assign eq_valid_s4  = eq_valid_q[4];
  assign eq_defect_s4 = eq_defect_q[4];
  assign eq_marker_s4 = eq_marker_q[4];

endmodule
