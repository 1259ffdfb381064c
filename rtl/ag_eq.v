// Four-lane 11-tap FIR equalizer with one shared coefficient set.
module ag_eq (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_word_s3,
    cond_defect_s3,
    cond_marker_s3,
    tr_phase_lock,
    regs_coef,
    regs_adapt,
    regs_commit_mask,
    lvl_ideal,
    vit_valid,
    vit_bits,
    vit_defect,
    lvl_pair_s1,
    eq_valid_s4,
    eq_word_s4,
    eq_defect_s4,
    eq_marker_s4,
    eq_coef_live,
    eq_err_valid,
    eq_err_defect,
    eq_err_sumsq,
    eq_lvl_word,
    eq_lvl_lock,
    eq_lvl_bundle
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire cond_defect_s3;
  input wire cond_marker_s3;
  input wire tr_phase_lock;
  input wire [AG_COEF_BUS_W-1:0] regs_coef;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [AG_LVL_BUS_W-1:0] lvl_ideal;
  input wire vit_valid;
  input wire [AG_NLANE-1:0] vit_bits;
  input wire vit_defect;
  input wire lvl_pair_s1;
  output wire eq_valid_s4;
  output wire [AG_YWORD_W-1:0] eq_word_s4;
  output wire eq_defect_s4;
  output wire eq_marker_s4;
  output wire [AG_COEF_BUS_W-1:0] eq_coef_live;  // c(n) of the word on cond_word_s3
  output wire eq_err_valid;
  output wire eq_err_defect;
  output wire [AG_ERRSQ_W-1:0] eq_err_sumsq;
  output wire [AG_YWORD_W-1:0] eq_lvl_word;  // word m while word m + AG_D_LVL is in stage 1
  output wire eq_lvl_lock;  // phase lock after word m
  output wire [AG_BUNDLE_W-1:0] eq_lvl_bundle;

  localparam integer WINDOW_W = (AG_NTAP - 1 + AG_NLANE) * AG_CW;
  localparam integer GRAD_BUS_W = AG_NTAP * AG_GRAD_W;

  // SIDEBAND PIPELINE
  reg [4:1] eq_valid_q;
  reg [4:1] eq_defect_q;
  reg [4:1] eq_marker_q;

  // SHARED LINES
  wire [WINDOW_W-1:0] eq_window_s1;
  wire [4*AG_CWORD_W-1:0] eq_window_g0;
  wire [AG_YWORD_W-1:0] eq_y_e0;
  wire eq_lock_e0;
  wire [AG_BUNDLE_W-1:0] eq_fifo_head;
  wire eq_pair;

  // ADAPTATION
  wire [GRAD_BUS_W-1:0] eq_grad;
  wire eq_grad_lock;
  wire eq_grad_fall;

  // WORD LINES AND BUNDLE FIFO
  ag_eq_line u_line (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .cond_valid_s3 (cond_valid_s3),
      .cond_word_s3  (cond_word_s3),
      .eq_stage_valid(eq_valid_q),
      .eq_valid_s4   (eq_valid_s4),
      .eq_word_s4    (eq_word_s4),
      .tr_phase_lock (tr_phase_lock),
      .vit_valid     (vit_valid),
      .vit_bits      (vit_bits),
      .vit_defect    (vit_defect),
      .lvl_pair_s1   (lvl_pair_s1),
      .eq_pair       (eq_pair),
      .eq_window_s1  (eq_window_s1),
      .eq_window_g0  (eq_window_g0),
      .eq_y_e0       (eq_y_e0),
      .eq_lock_e0    (eq_lock_e0),
      .eq_fifo_head  (eq_fifo_head),
      .eq_lvl_word   (eq_lvl_word),
      .eq_lvl_lock   (eq_lvl_lock),
      .eq_lvl_bundle (eq_lvl_bundle)
  );

  // GRADIENT AND ERROR
  ag_eq_grad u_grad (
      .clk          (clk),
      .rst_n        (rst_n),
      .regs_enable  (regs_enable),
      .cond_valid_s3(cond_valid_s3),
      .eq_pair      (eq_pair),
      .eq_window_g0 (eq_window_g0),
      .eq_y_e0      (eq_y_e0),
      .eq_lock_e0   (eq_lock_e0),
      .eq_fifo_head (eq_fifo_head),
      .lvl_ideal    (lvl_ideal),
      .eq_grad      (eq_grad),
      .eq_grad_lock (eq_grad_lock),
      .eq_grad_fall (eq_grad_fall),
      .eq_err_valid (eq_err_valid),
      .eq_err_defect(eq_err_defect),
      .eq_err_sumsq (eq_err_sumsq)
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
      .eq_grad_lock    (eq_grad_lock),
      .eq_grad_fall    (eq_grad_fall),
      .eq_coef_live    (eq_coef_live)
  );

  // FILTER
  // The live set of a word is computed in the cycle the word is presented, so
  // the filter registers it and reads the window from the conditioned line,
  // both one cycle on.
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
