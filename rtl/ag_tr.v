// Timing recovery: 9T sync frequency detector, zero-crossing phase detector, PI loop, DCO or NCO.
module ag_tr (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_word_s3,
    cond_defect_s3,
    cond_marker_s3,
    regs_loop_gain,
    regs_commit_mask,
    regs_dco_init,
    regs_dco_min,
    regs_dco_max,
    regs_nco_init,
    regs_nco_max,
    regs_lock_cfg,
    regs_lock_time,
    regs_prefilter,
    tr_dco_word,
    tr_nco_step,
    tr_nco_corr,
    tr_freq_lock,
    tr_phase_lock,
    tr_clamp_min,
    tr_clamp_max,
    tr_integ,
    tr_sync_miss
);

  `include "ag_defs.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  localparam integer D_W = 9;
  localparam integer DWORD_W = AG_NLANE * D_W;
  localparam integer FRAC_BUS_W = AG_NLANE * 4;
  localparam integer PERR_W = 6;
  localparam integer SCORE_W = 4;
  localparam integer RUN_W = 8;
  localparam integer TOL_W = 4;
  localparam integer TOTAL_W = AG_TR_TOTAL_W;
  localparam integer RANK_W = AG_TR_RANK_W;
  localparam integer PDIST_W = AG_TR_PAIR_DIST_W;
  localparam integer SPAN_W = 12;
  localparam integer TIME_W = 16;
  localparam integer DIST_W = 15;
  localparam integer RATE_W = TIME_W + 10;
  localparam [RUN_W-1:0] RUN_LIMIT = 8'd88;  // 11T, longer runs never qualify

  // LOCK_CFG AND LOCK_TIME FIELDS
  localparam integer CFG_RUN_LO = 0;
  localparam integer CFG_RUN_HI = 8;
  localparam integer CFG_RUN_TOL = 16;
  localparam integer CFG_TOTAL_TOL = 20;
  localparam integer CFG_PHASE_TOL = 24;
  localparam integer CFG_FINE_DEAD = 28;
  localparam integer TIME_LOCK_COUNT = 0;
  localparam integer TIME_UNLOCK_COUNT = 4;
  localparam integer TIME_MISS_COUNT = 8;
  localparam integer TIME_SCORE_LOG2 = 12;
  localparam integer TIME_SCORE_MIN = 16;
  localparam integer TIME_UNLOCK_BLOCKS = 24;
  localparam integer TIME_SYNC_MARGIN = 28;
  localparam integer SCORE_MIN_W = 8;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire cond_defect_s3;
  input wire cond_marker_s3;
  // Bits [23:16] of the loop gains belong to ag_cond.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AG_LOOP_GAIN_W-1:0] regs_loop_gain;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [31:0] regs_lock_time;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [AG_DCO_W-1:0] regs_dco_init;
  input wire [AG_DCO_W-1:0] regs_dco_min;
  input wire [AG_DCO_W-1:0] regs_dco_max;
  input wire [AG_NCO_W-1:0] regs_nco_init;
  input wire [AG_NCO_W-1:0] regs_nco_max;
  input wire [31:0] regs_lock_cfg;
  input wire regs_prefilter;
  output wire [AG_DCO_W-1:0] tr_dco_word;
  output wire [AG_NCO_W-1:0] tr_nco_step;
  output wire [AG_NCO_W-1:0] tr_nco_corr;
  output wire tr_freq_lock;
  output wire tr_phase_lock;
  output wire tr_clamp_min;
  output wire tr_clamp_max;
  output wire [AG_INTEG_W-1:0] tr_integ;
  output wire tr_sync_miss;

  // SETTINGS
  // The lock fields are static while the block is enabled, so a local copy
  // takes the register file wiring off the sync decision paths.
  reg  [     31:0] tr_lock_cfg_q;
  reg  [     31:0] tr_lock_time_q;
  wire [RUN_W-1:0] tr_cfg_run_hi;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_lock_cfg_q  <= 32'd0;
      tr_lock_time_q <= 32'd0;
    end else begin
      tr_lock_cfg_q  <= regs_lock_cfg;
      tr_lock_time_q <= regs_lock_time;
    end
  end

  assign tr_cfg_run_hi = (tr_lock_cfg_q[CFG_RUN_HI+:RUN_W] > RUN_LIMIT) ? RUN_LIMIT
      : tr_lock_cfg_q[CFG_RUN_HI+:RUN_W];

  // PREFILTER
  wire               tr_valid_s1;
  wire [DWORD_W-1:0] tr_det_s1;
  wire [    D_W-1:0] tr_det_prev_s1;
  wire               tr_defect_s1;
  wire               tr_marker_s1;

  ag_tr_prefilter u_prefilter (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .regs_prefilter(regs_prefilter),
      .cond_valid_s3 (cond_valid_s3),
      .cond_word_s3  (cond_word_s3),
      .cond_defect_s3(cond_defect_s3),
      .cond_marker_s3(cond_marker_s3),
      .tr_valid_s1   (tr_valid_s1),
      .tr_det_s1     (tr_det_s1),
      .tr_det_prev_s1(tr_det_prev_s1),
      .tr_defect_s1  (tr_defect_s1),
      .tr_marker_s1  (tr_marker_s1)
  );

  // CROSSINGS AND PHASE ERROR
  wire                         tr_valid_s2;
  wire        [  AG_NLANE-1:0] tr_cross_s2;
  wire        [FRAC_BUS_W-1:0] tr_frac_s2;
  wire                         tr_defect_s2;
  wire                         tr_valid_s3;
  wire signed [    PERR_W-1:0] tr_perr_s3;
  wire signed [   SCORE_W-1:0] tr_score_s3;
  wire                         tr_defect_s3;
  wire                         tr_marker_s3;

  ag_tr_phase u_phase (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_enable   (regs_enable),
      .tr_valid_s1   (tr_valid_s1),
      .tr_det_s1     (tr_det_s1),
      .tr_det_prev_s1(tr_det_prev_s1),
      .tr_defect_s1  (tr_defect_s1),
      .tr_marker_s1  (tr_marker_s1),
      .tr_valid_s2   (tr_valid_s2),
      .tr_cross_s2   (tr_cross_s2),
      .tr_frac_s2    (tr_frac_s2),
      .tr_defect_s2  (tr_defect_s2),
      .tr_valid_s3   (tr_valid_s3),
      .tr_perr_s3    (tr_perr_s3),
      .tr_score_s3   (tr_score_s3),
      .tr_defect_s3  (tr_defect_s3),
      .tr_marker_s3  (tr_marker_s3)
  );

  // PAIRS OF RUNS
  wire               tr_pair_s3;
  wire [TOTAL_W-1:0] tr_pair_total_s3;
  wire [ RANK_W-1:0] tr_pair_rank_s3;
  wire [PDIST_W-1:0] tr_pair_dist_s3;
  wire               tr_pair_eligible_s3;
  wire               tr_pair_wide_s3;
  wire               tr_pair_narrow_s3;
  wire               tr_pair_neighbour_s3;

  ag_tr_runs u_runs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable),
      .tr_run_lo           (tr_lock_cfg_q[CFG_RUN_LO+:RUN_W]),
      .tr_run_hi           (tr_cfg_run_hi),
      .tr_run_tol          (tr_lock_cfg_q[CFG_RUN_TOL+:TOL_W]),
      .tr_valid_s2         (tr_valid_s2),
      .tr_cross_s2         (tr_cross_s2),
      .tr_frac_s2          (tr_frac_s2),
      .tr_defect_s2        (tr_defect_s2),
      .tr_pair_s3          (tr_pair_s3),
      .tr_pair_total_s3    (tr_pair_total_s3),
      .tr_pair_rank_s3     (tr_pair_rank_s3),
      .tr_pair_dist_s3     (tr_pair_dist_s3),
      .tr_pair_eligible_s3 (tr_pair_eligible_s3),
      .tr_pair_wide_s3     (tr_pair_wide_s3),
      .tr_pair_narrow_s3   (tr_pair_narrow_s3),
      .tr_pair_neighbour_s3(tr_pair_neighbour_s3)
  );

  // PHASE SCORE BLOCKS
  wire tr_score_restart;
  wire tr_miss_clear;
  wire tr_block_pass;
  wire tr_block_fail;

  ag_tr_score u_score (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable),
      .tr_cfg_score_log2   (tr_lock_time_q[TIME_SCORE_LOG2+:TOL_W]),
      .tr_cfg_score_min    (tr_lock_time_q[TIME_SCORE_MIN+:SCORE_MIN_W]),
      .tr_cfg_lock_count   (tr_lock_time_q[TIME_LOCK_COUNT+:TOL_W]),
      .tr_cfg_unlock_blocks(tr_lock_time_q[TIME_UNLOCK_BLOCKS+:TOL_W]),
      .tr_valid_s3         (tr_valid_s3),
      .tr_score_s3         (tr_score_s3),
      .tr_perr_s3          (tr_perr_s3),
      .tr_defect_s3        (tr_defect_s3),
      .tr_miss_clear       (tr_miss_clear),
      .tr_score_restart    (tr_score_restart),
      .tr_block_pass       (tr_block_pass),
      .tr_block_fail       (tr_block_fail)
  );

  // SYNC WINDOWS
  wire                      tr_refok;
  wire signed [ TIME_W-1:0] tr_time;
  wire                      tr_second;
  wire                      tr_track_close;
  wire                      tr_search_close;
  wire                      tr_search_take;
  wire                      tr_winner;
  wire                      tr_track_winner;
  wire                      tr_cross;
  wire                      tr_cross_best;
  wire signed [ TIME_W-1:0] tr_cross_err;
  wire        [ DIST_W-1:0] tr_cross_dist;
  wire        [ DIST_W-1:0] tr_later_dist;
  wire        [TOTAL_W-1:0] tr_later_total;
  wire        [TOTAL_W-1:0] tr_best;
  wire        [ DIST_W-1:0] tr_dist_aged;
  wire        [ DIST_W-1:0] tr_rdist_aged;
  wire        [ DIST_W-1:0] tr_dist_kept;
  wire                      tr_take_pair;
  wire signed [ TIME_W-1:0] tr_pair_span;
  wire        [ RATE_W-1:0] tr_rpos;
  wire                      tr_near_fits;
  wire        [ DIST_W-1:0] tr_near_dist;

  ag_tr_window u_window (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable),
      .tr_cfg_total_tol    (tr_lock_cfg_q[CFG_TOTAL_TOL+:TOL_W]),
      .tr_cfg_sync_margin  (tr_lock_time_q[TIME_SYNC_MARGIN+:TOL_W]),
      .tr_cfg_fine_dead    (tr_lock_cfg_q[CFG_FINE_DEAD+:TOL_W]),
      .tr_valid_s3         (tr_valid_s3),
      .tr_defect_s3        (tr_defect_s3),
      .tr_pair_s3          (tr_pair_s3),
      .tr_pair_total_s3    (tr_pair_total_s3),
      .tr_pair_rank_s3     (tr_pair_rank_s3),
      .tr_pair_dist_s3     (tr_pair_dist_s3),
      .tr_pair_eligible_s3 (tr_pair_eligible_s3),
      .tr_pair_wide_s3     (tr_pair_wide_s3),
      .tr_pair_narrow_s3   (tr_pair_narrow_s3),
      .tr_pair_neighbour_s3(tr_pair_neighbour_s3),
      .tr_refok            (tr_refok),
      .tr_time             (tr_time),
      .tr_second           (tr_second),
      .tr_freq_lock        (tr_freq_lock),
      .tr_track_close      (tr_track_close),
      .tr_search_close     (tr_search_close),
      .tr_search_take      (tr_search_take),
      .tr_winner           (tr_winner),
      .tr_track_winner     (tr_track_winner),
      .tr_cross            (tr_cross),
      .tr_cross_best       (tr_cross_best),
      .tr_cross_err        (tr_cross_err),
      .tr_cross_dist       (tr_cross_dist),
      .tr_later_dist       (tr_later_dist),
      .tr_later_total      (tr_later_total),
      .tr_best             (tr_best),
      .tr_dist_aged        (tr_dist_aged),
      .tr_rdist_aged       (tr_rdist_aged),
      .tr_dist_kept        (tr_dist_kept),
      .tr_take_pair        (tr_take_pair),
      .tr_pair_span        (tr_pair_span),
      .tr_rpos             (tr_rpos),
      .tr_near_fits        (tr_near_fits),
      .tr_near_dist        (tr_near_dist)
  );

  // SYNC SPACING AND LOCK
  wire              tr_score_lock;
  wire              tr_phase_acquired;
  wire              tr_phase_settled;
  wire              tr_event_s4;
  wire [SPAN_W-1:0] tr_event_err_s4;
  wire              tr_freq_lost_s4;

  ag_tr_sync #(
      .VARIANT(VARIANT)
  ) u_sync (
      .clk                (clk),
      .rst_n              (rst_n),
      .regs_enable        (regs_enable),
      .tr_cfg_total_tol   (tr_lock_cfg_q[CFG_TOTAL_TOL+:TOL_W]),
      .tr_cfg_phase_tol   (tr_lock_cfg_q[CFG_PHASE_TOL+:TOL_W]),
      .tr_cfg_fine_dead   (tr_lock_cfg_q[CFG_FINE_DEAD+:TOL_W]),
      .tr_cfg_unlock_count(tr_lock_time_q[TIME_UNLOCK_COUNT+:TOL_W]),
      .tr_cfg_miss_count  (tr_lock_time_q[TIME_MISS_COUNT+:TOL_W]),
      .tr_valid_s3        (tr_valid_s3),
      .tr_search_close    (tr_search_close),
      .tr_search_take     (tr_search_take),
      .tr_winner          (tr_winner),
      .tr_track_winner    (tr_track_winner),
      .tr_cross           (tr_cross),
      .tr_cross_best      (tr_cross_best),
      .tr_cross_err       (tr_cross_err),
      .tr_cross_dist      (tr_cross_dist),
      .tr_later_dist      (tr_later_dist),
      .tr_later_total     (tr_later_total),
      .tr_best            (tr_best),
      .tr_dist_aged       (tr_dist_aged),
      .tr_rdist_aged      (tr_rdist_aged),
      .tr_dist_kept       (tr_dist_kept),
      .tr_take_pair       (tr_take_pair),
      .tr_pair_span       (tr_pair_span),
      .tr_rpos            (tr_rpos),
      .tr_near_fits       (tr_near_fits),
      .tr_near_dist       (tr_near_dist),
      .tr_block_pass      (tr_block_pass),
      .tr_block_fail      (tr_block_fail),
      .tr_refok           (tr_refok),
      .tr_time            (tr_time),
      .tr_second          (tr_second),
      .tr_track_close     (tr_track_close),
      .tr_score_restart   (tr_score_restart),
      .tr_miss_clear      (tr_miss_clear),
      .tr_event_s4        (tr_event_s4),
      .tr_event_err_s4    (tr_event_err_s4),
      .tr_freq_lost_s4    (tr_freq_lost_s4),
      .tr_freq_lock       (tr_freq_lock),
      .tr_score_lock      (tr_score_lock),
      .tr_phase_acquired  (tr_phase_acquired),
      .tr_phase_settled   (tr_phase_settled),
      .tr_sync_miss       (tr_sync_miss)
  );

  // Reported phase lock
  assign tr_phase_lock = tr_score_lock;

  // LOOP FILTER, DCO WORD OR NCO STEP
  ag_tr_loop #(
      .VARIANT(VARIANT)
  ) u_loop (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_enable      (regs_enable),
      .regs_loop_gain   (regs_loop_gain[4*AG_GAIN_W-1:0]),
      .regs_commit_mask (regs_commit_mask),
      .regs_dco_init    (regs_dco_init),
      .regs_dco_min     (regs_dco_min),
      .regs_dco_max     (regs_dco_max),
      .regs_nco_init    (regs_nco_init),
      .regs_nco_max     (regs_nco_max),
      .tr_valid_s3      (tr_valid_s3),
      .tr_perr_s3       (tr_perr_s3),
      .tr_defect_s3     (tr_defect_s3),
      .tr_marker_s3     (tr_marker_s3),
      .tr_score_lock    (tr_score_lock),
      .tr_phase_acquired(tr_phase_acquired),
      .tr_phase_settled (tr_phase_settled),
      .tr_event_s4      (tr_event_s4),
      .tr_event_err_s4  (tr_event_err_s4),
      .tr_freq_lost_s4  (tr_freq_lost_s4),
      .tr_dco_word      (tr_dco_word),
      .tr_nco_step      (tr_nco_step),
      .tr_nco_corr      (tr_nco_corr),
      .tr_clamp_min     (tr_clamp_min),
      .tr_clamp_max     (tr_clamp_max),
      .tr_integ         (tr_integ)
  );

endmodule
