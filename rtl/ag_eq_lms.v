// Gain, delayed accumulators and live coefficient set of the block LMS.
module ag_eq_lms (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_marker_s3,
    regs_coef,
    regs_adapt,
    regs_commit_mask,
    eq_grad,
    eq_grad_lock,
    eq_grad_fall,
    eq_coef_live
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer GRAD_BUS_W = AG_NTAP * AG_GRAD_W;
  localparam integer MU_UNITY = 7;  // MU at which the gradient is not shifted
  localparam integer UPDATE_W = AG_GRAD_W + MU_UNITY;
  localparam integer UPDATE_BUS_W = AG_NTAP * UPDATE_W;
  localparam integer DIFF_W = AG_COEF_ACC_W + 1;
  localparam integer ROUND_W = AG_COEF_W + 1;
  localparam integer COUNT_W = 5;
  localparam [COUNT_W-1:0] READY_WORDS = AG_D_LMS[COUNT_W-1:0];
  localparam [AG_COEF_ACC_W-1:0] ACC_MAX = {1'b0, {(AG_COEF_ACC_W - 1) {1'b1}}};
  localparam [AG_COEF_ACC_W-1:0] ACC_MIN = {1'b1, {(AG_COEF_ACC_W - 1) {1'b0}}};
  localparam [AG_COEF_BUS_W-1:0] COEF_RESET = {
    {(AG_COEF_BUS_W - AG_COEF_W) {1'b0}}, AG_COEF_CENTER_RESET
  } << (AG_COEF_CENTER * AG_COEF_W);

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire cond_marker_s3;
  input wire [AG_COEF_BUS_W-1:0] regs_coef;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [GRAD_BUS_W-1:0] eq_grad;  // g(n - AG_D_LMS) while word n-1 is at the input
  input wire eq_grad_lock;
  input wire eq_grad_fall;
  output wire [AG_COEF_BUS_W-1:0] eq_coef_live;

  // MARKED WORDS
  wire                                eq_advance;
  wire                                eq_mark_coef;
  wire                                eq_mark_adapt;
  wire                                eq_load;
  wire                                eq_apply;
  wire                                eq_reload;

  // LIVE ADAPT FIELDS
  reg     [              AG_MU_W-1:0] eq_mu_q;
  reg                                 eq_lms_en_q;
  wire    [              AG_MU_W-1:0] eq_mu_next;
  wire                                eq_lms_en_next;

  // SCALED UPDATES
  reg     [           GRAD_BUS_W-1:0] eq_grad_hold_q;
  wire    [           GRAD_BUS_W-1:0] eq_grad_next;
  reg                                 eq_lock_hold_q;
  reg                                 eq_fall_hold_q;
  wire                                eq_lock_next;
  wire                                eq_fall_next;
  reg                                 eq_reload_live_q;
  reg                                 eq_reload_commit_q;
  reg     [         UPDATE_BUS_W-1:0] eq_update_live_next;
  reg     [         UPDATE_BUS_W-1:0] eq_update_commit_next;
  reg     [         UPDATE_BUS_W-1:0] eq_update_live_q;
  reg     [         UPDATE_BUS_W-1:0] eq_update_commit_q;

  // ACCUMULATORS
  reg     [              COUNT_W-1:0] eq_load_words_q;  // words since the last load
  reg     [        AG_COEF_BUS_W-1:0] eq_start_q;  // set of the last load
  reg     [AG_NTAP*AG_COEF_ACC_W-1:0] eq_acc_q;
  reg     [AG_NTAP*AG_COEF_ACC_W-1:0] eq_acc_next;
  reg     [        AG_COEF_BUS_W-1:0] eq_coef_next;

  integer                             tap;
  integer                             scale_tap;
  integer                             reset_tap;
  reg     [        AG_COEF_ACC_W-1:0] live_acc;
  reg     [        AG_COEF_ACC_W-1:0] commit_acc;
  reg     [        AG_COEF_ACC_W-1:0] acc;
  reg     [              ROUND_W-1:0] rounded;

  // Scale one tap gradient by the MU shift. With the gradient moved up by
  // MU_UNITY, every MU is one arithmetic right shift that rounds half up, and
  // the rounding bit is zero for MU up to MU_UNITY.
  function [UPDATE_W-1:0] lms_gain;
    input [AG_GRAD_W-1:0] grad;
    input [AG_MU_W-1:0] mu;
    reg [UPDATE_W-1:0] wide;
    reg [UPDATE_W-1:0] shifted;
    reg                round;
    begin
      wide = {grad, {MU_UNITY{1'b0}}};
      round = (mu != {AG_MU_W{1'b0}}) && wide[{1'b0, mu}-5'd1];
      shifted = $signed(wide) >>> mu;
      lms_gain = shifted + {{(UPDATE_W - 1) {1'b0}}, round};
    end
  endfunction

  // Subtract one scaled update from an accumulator and saturate.
  function [AG_COEF_ACC_W-1:0] lms_step;
    input [AG_COEF_ACC_W-1:0] current;
    input [UPDATE_W-1:0] step;
    reg [DIFF_W-1:0] difference;
    begin
      difference = {current[AG_COEF_ACC_W-1], current} -
          {{(DIFF_W - UPDATE_W) {step[UPDATE_W-1]}}, step};
      if (difference[DIFF_W-1] != difference[DIFF_W-2]) begin
        lms_step = difference[DIFF_W-1] ? ACC_MIN : ACC_MAX;
      end else begin
        lms_step = difference[AG_COEF_ACC_W-1:0];
      end
    end
  endfunction

  assign eq_advance    = regs_enable & cond_valid_s3;
  assign eq_mark_coef  = eq_advance & cond_marker_s3 & regs_commit_mask[AG_GRP_COEF];
  assign eq_mark_adapt = eq_advance & cond_marker_s3 & regs_commit_mask[AG_GRP_ADAPT];

  // LIVE ADAPT FIELDS
  assign eq_mu_next = (!regs_enable || eq_mark_adapt) ? regs_adapt[AG_AD_MU+:AG_MU_W] : eq_mu_q;
  assign eq_lms_en_next = (!regs_enable || eq_mark_adapt) ? regs_adapt[AG_AD_LMS_EN] : eq_lms_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_mu_q     <= AG_ADAPT_RESET[AG_AD_MU+:AG_MU_W];
      eq_lms_en_q <= AG_ADAPT_RESET[AG_AD_LMS_EN];
    end else begin
      eq_mu_q     <= eq_mu_next;
      eq_lms_en_q <= eq_lms_en_next;
    end
  end

  // SCALED UPDATES
  // Both candidates for the next word are scaled a cycle ahead: one with the
  // live fields after this word, one with the committed fields in case the
  // next word carries an adaptation commit. The loop only selects.
  always @(posedge clk) begin
    if (eq_advance) begin
      eq_grad_hold_q <= eq_grad;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_lock_hold_q <= 1'b0;
      eq_fall_hold_q <= 1'b0;
    end else if (eq_advance) begin
      eq_lock_hold_q <= eq_grad_lock;
      eq_fall_hold_q <= eq_grad_fall;
    end
  end

  assign eq_grad_next = eq_advance ? eq_grad : eq_grad_hold_q;
  assign eq_lock_next = eq_advance ? eq_grad_lock : eq_lock_hold_q;
  assign eq_fall_next = eq_advance ? eq_grad_fall : eq_fall_hold_q;

  // A word without phase lock updates nothing, because its decisions need
  // not belong to the channel bits of its samples.
  always @* begin
    for (scale_tap = 0; scale_tap < AG_NTAP; scale_tap = scale_tap + 1) begin
      eq_update_live_next[scale_tap*UPDATE_W+:UPDATE_W] = (eq_lms_en_next && eq_lock_next) ?
          lms_gain(eq_grad_next[scale_tap*AG_GRAD_W+:AG_GRAD_W], eq_mu_next) : {UPDATE_W{1'b0}};
      eq_update_commit_next[scale_tap*UPDATE_W+:UPDATE_W] = (regs_adapt[AG_AD_LMS_EN] && eq_lock_next) ?
          lms_gain(eq_grad_next[scale_tap*AG_GRAD_W+:AG_GRAD_W], regs_adapt[AG_AD_MU+:AG_MU_W]) :
          {UPDATE_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    eq_update_live_q   <= eq_update_live_next;
    eq_update_commit_q <= eq_update_commit_next;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_reload_live_q   <= 1'b0;
      eq_reload_commit_q <= 1'b0;
    end else begin
      eq_reload_live_q   <= eq_lms_en_next & eq_fall_next;
      eq_reload_commit_q <= regs_adapt[AG_AD_LMS_EN] & eq_fall_next;
    end
  end

  // LOAD AND UPDATE WINDOW
  // Updates of words before the last load are dropped, so a word updates the
  // accumulators only once AG_D_LMS words have passed since the load.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_load_words_q <= {COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      eq_load_words_q <= {COUNT_W{1'b0}};
    end else if (eq_mark_coef || eq_reload) begin
      eq_load_words_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (eq_advance && eq_load_words_q != READY_WORDS) begin
      eq_load_words_q <= eq_load_words_q + 1'b1;
    end
  end

  assign eq_load   = !regs_enable || eq_mark_coef;
  assign eq_apply  = eq_advance && (eq_load_words_q == READY_WORDS);

  // The update of the word at which phase lock fell returns the accumulators
  // to the set of the last load and counts as a load itself, so what was
  // learnt while the loop slipped is dropped.
  assign eq_reload = eq_apply && (eq_mark_adapt ? eq_reload_commit_q : eq_reload_live_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_start_q <= COEF_RESET;
    end else if (eq_load) begin
      eq_start_q <= regs_coef;
    end
  end

  // ACCUMULATORS AND LIVE COEFFICIENTS
  // Both candidates are subtracted and saturated before the marker of the
  // input word picks one, which keeps the marker out of the adder.
  always @* begin
    for (tap = 0; tap < AG_NTAP; tap = tap + 1) begin
      acc = eq_acc_q[tap*AG_COEF_ACC_W+:AG_COEF_ACC_W];
      live_acc = lms_step(acc, eq_update_live_q[tap*UPDATE_W+:UPDATE_W]);
      commit_acc = lms_step(acc, eq_update_commit_q[tap*UPDATE_W+:UPDATE_W]);

      if (eq_load) begin
        acc = {regs_coef[tap*AG_COEF_W+:AG_COEF_W], {AG_COEF_ACC_SHIFT{1'b0}}};
      end else if (eq_reload) begin
        acc = {eq_start_q[tap*AG_COEF_W+:AG_COEF_W], {AG_COEF_ACC_SHIFT{1'b0}}};
      end else if (eq_apply) begin
        acc = eq_mark_adapt ? commit_acc : live_acc;
      end
      eq_acc_next[tap*AG_COEF_ACC_W+:AG_COEF_ACC_W] = acc;

      rounded = {acc[AG_COEF_ACC_W-1], acc[AG_COEF_ACC_W-1:AG_COEF_ACC_SHIFT]} +
          {{(ROUND_W - 1) {1'b0}}, acc[AG_COEF_ACC_SHIFT-1]};
      if (rounded[ROUND_W-1] != rounded[ROUND_W-2]) begin
        eq_coef_next[tap*AG_COEF_W+:AG_COEF_W] = {1'b0, {(AG_COEF_W - 1) {1'b1}}};
      end else begin
        eq_coef_next[tap*AG_COEF_W+:AG_COEF_W] = rounded[AG_COEF_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (reset_tap = 0; reset_tap < AG_NTAP; reset_tap = reset_tap + 1) begin
        eq_acc_q[reset_tap*AG_COEF_ACC_W+:AG_COEF_ACC_W] <= {
          COEF_RESET[reset_tap*AG_COEF_W+:AG_COEF_W], {AG_COEF_ACC_SHIFT{1'b0}}
        };
      end
    end else begin
      eq_acc_q <= eq_acc_next;
    end
  end

  assign eq_coef_live = eq_coef_next;

endmodule
