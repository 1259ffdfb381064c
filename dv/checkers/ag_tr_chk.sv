// Assertions on the DCO word, clamps, sync windows, lock flags and word-driven state of ag_tr.
module ag_tr_chk #(
    parameter int VARIANT = 0,
    parameter int DCO_W = 14,
    parameter int NCO_W = 16,
    parameter int INT_W = 32,
    parameter int FRAC_BITS = 16,
    parameter int TIME_W = 16,
    parameter int TOTAL_W = 10,
    parameter int RANK_W = 10,
    parameter int DIST_W = 15,
    parameter int WORDS_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic [DCO_W-1:0] regs_dco_init,
    input logic [DCO_W-1:0] regs_dco_min,
    input logic [DCO_W-1:0] regs_dco_max,
    input logic [NCO_W-1:0] regs_nco_init,
    input logic [NCO_W-1:0] regs_nco_max,
    input logic [DCO_W-1:0] tr_dco_word,
    input logic tr_freq_lock,
    input logic tr_score_lock,
    input logic tr_phase_lock,
    input logic tr_clamp_min,
    input logic tr_clamp_max,
    input logic tr_valid_s3,
    input logic tr_valid_s4,
    input logic tr_defect_s4,
    input logic tr_freq_lost_s4,
    input logic [INT_W-1:0] tr_intg_q,
    input logic tr_sync_miss,
    input logic [31:0] regs_lock_time,
    input logic [31:0] regs_lock_cfg,
    input logic [3:0] tr_score_s3,
    input logic [7:0] tr_block_word,
    input logic signed [11:0] tr_block_sum,
    input logic signed [13:0] tr_block_error,
    input logic signed [8:0] tr_block_tail,
    input logic tr_block_judged,
    input logic [3:0] tr_block_passes,
    input logic [3:0] tr_block_fails,
    input logic tr_block_pass,
    input logic tr_block_fail,
    input logic tr_score_restart,
    input logic tr_event_s4,
    input logic tr_slip,
    input logic tr_second,
    input logic tr_held,
    input logic tr_strike,
    input logic tr_settle,
    input logic tr_unchecked,
    input logic [TOTAL_W-1:0] tr_ref_total,
    input logic [2:0] tr_frac,
    input logic signed [TIME_W-1:0] tr_last_span,
    input logic [1:0] tr_frames,
    input logic [3:0] tr_good,
    input logic [3:0] tr_miss,
    input logic [3:0] tr_bad,
    input logic tr_phase_acquired,
    input logic tr_phase_settled,
    input logic [15:0] tr_gain_s3,
    input logic [3:0] tr_kp_s3,
    input logic [3:0] tr_ki_s3,
    input logic [5:0] tr_perr_s3,
    input logic [5:0] tr_perr_loop_s3,
    input logic signed [TIME_W-1:0] tr_time,
    input logic tr_defect_s3,
    input logic tr_pair_s3,
    input logic tr_pair_eligible_s3,
    input logic tr_refok,
    input logic [WORDS_W-1:0] tr_swords,
    input logic [TOTAL_W-1:0] tr_best,
    input logic [RANK_W-1:0] tr_brank,
    input logic [RANK_W-1:0] tr_runner,
    input logic [TOTAL_W-1:0] tr_rtotal,
    input logic [DIST_W-1:0] tr_bdist,
    input logic [DIST_W-1:0] tr_baged,
    input logic [DIST_W-1:0] tr_bkept,
    input logic tr_bwide,
    input logic [DIST_W-1:0] tr_rdist,
    input logic [DIST_W-1:0] tr_raged,
    input logic tr_rwide,
    input logic tr_prev,
    input logic [DIST_W-1:0] tr_prev_bdist,
    input logic tr_prev_bwide,
    input logic [DIST_W-1:0] tr_prev_rdist,
    input logic tr_prev_rwide,
    input logic tr_bnarrow,
    input logic tr_btie,
    input logic tr_bnext,
    input logic tr_rnext,
    input logic tr_wdef,
    input logic tr_search_close,
    input logic tr_track_close,
    input logic tr_winner,
    input logic tr_confirm,
    input logic tr_winner_fits,
    input logic signed [TIME_W-1:0] tr_span_ahead,
    input logic signed [11:0] tr_growth_ahead,
    input logic tr_enter,
    input logic [1:0] tr_adj_wait,
    input logic tr_pair_wide_s3,
    input logic signed [TIME_W-1:0] tr_pair_span,
    input logic [RANK_W-1:0] tr_near,
    input logic [TOTAL_W-1:0] tr_ntotal,
    input logic [DIST_W-1:0] tr_naged,
    input logic tr_nfits,
    input logic tr_near_enter,
    input logic tr_near_take,
    input logic tr_plock_block
);

  `include "ag_defs.vh"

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
  logic step_lost_q;
  logic word_q;

  assign loop_step = regs_enable && tr_valid_s4;
  assign clamps_ordered = regs_dco_min <= regs_dco_max;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q    <= 1'b0;
      active_q      <= 1'b0;
      step_q        <= 1'b0;
      step_defect_q <= 1'b0;
      step_lost_q   <= 1'b0;
      word_q        <= 1'b0;
    end else begin
      disabled_q    <= active && !regs_enable;
      active_q      <= active;
      step_q        <= active && loop_step;
      step_defect_q <= active && loop_step && tr_defect_s4 && !tr_freq_lost_s4;
      step_lost_q   <= active && loop_step && tr_freq_lost_s4;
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
      if (loop_step && tr_freq_lost_s4) intg_stepped <= 1'b0;
      else if (loop_step && !tr_defect_s4) intg_stepped <= 1'b1;
    end
  end

  // INTEGRATOR AND DCO WORD
  // In variant A the integrator holds the NCO step, and the DCO word is not driven by the loop.
  logic [INT_W-1:0] intg_low;
  logic [INT_W-1:0] intg_high;
  logic [INT_W-1:0] intg_start;
  logic             limits_ordered;

  if (VARIANT == 0) begin : g_dco
    assign intg_low = INT_W'({regs_dco_min, {FRAC_BITS{1'b0}}});
    assign intg_high = INT_W'({regs_dco_max, {FRAC_BITS{1'b0}}});
    assign intg_start = INT_W'({regs_dco_init, {FRAC_BITS{1'b0}}});
    assign limits_ordered = clamps_ordered;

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

    ap_clamp_min_word :
    assert property (@(posedge clk) disable iff (!active)
        tr_clamp_min |-> tr_dco_word == regs_dco_min);

    ap_clamp_max_word :
    assert property (@(posedge clk) disable iff (!active)
        tr_clamp_max |-> tr_dco_word == regs_dco_max);
  end else begin : g_nco
    localparam logic [NCO_W-1:0] StepOne = NCO_W'(16'h4000);  // 1.0 ADC sample

    assign intg_low = INT_W'({StepOne, {FRAC_BITS{1'b0}}});
    assign intg_high = INT_W'({regs_nco_max, {FRAC_BITS{1'b0}}});
    assign intg_start = INT_W'({regs_nco_init, {FRAC_BITS{1'b0}}});
    assign limits_ordered = regs_nco_max >= StepOne;
  end

  ap_integrator_within_clamps :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && intg_stepped && limits_ordered
      |-> (tr_intg_q >= intg_low) && (tr_intg_q <= intg_high));

  ap_integrator_held_on_defect :
  assert property (@(posedge clk) disable iff (!active) step_defect_q && regs_enable |-> $stable(
      tr_intg_q
  ));

  ap_integrator_restarts_on_lost_lock :
  assert property (@(posedge clk) disable iff (!active)
      step_lost_q && regs_enable |-> tr_intg_q == $past(
      intg_start
  ));

  ap_integrator_changes_on_step :
  assert property (@(posedge clk) disable iff (!active) active_q && $changed(
      tr_intg_q
  ) |-> step_q || disabled_q);

  // CLAMP PULSES
  ap_clamp_exclusive :
  assert property (@(posedge clk) disable iff (!active) !(tr_clamp_min && tr_clamp_max));

  ap_clamp_only_after_step :
  assert property (@(posedge clk) disable iff (!active) (tr_clamp_min || tr_clamp_max) |-> step_q);

  // LOCK FLAGS
  ap_phase_lock_needs_freq_lock :
  assert property (@(posedge clk) disable iff (!active) tr_score_lock |-> tr_freq_lock);

  ap_lock_changes_on_word :
  assert property (@(posedge clk) disable iff (!active) active_q && ($changed(
      tr_freq_lock
  ) || $changed(
      tr_score_lock
  ) || $changed(
      tr_phase_lock
  )) |-> word_q || disabled_q);

  ap_cleared_after_disable :
  assert property (@(posedge clk) disable iff (!active)
      disabled_q |-> !tr_freq_lock && !tr_score_lock && !tr_phase_lock && !tr_clamp_min &&
      !tr_clamp_max);

  // REPORTED PHASE LOCK
  // The flag is plock itself. The held reference drives only the gears, the
  // clip and the reference moves.
  ap_reported_lock_is_score_lock :
  assert property (@(posedge clk) disable iff (!active) tr_phase_lock == tr_score_lock);

  // PHASE SCORE
  // t of the next word: a reference at least 15456 back, less a correction of at most 512
  localparam int TimeLow = -15968;
  localparam int TimeHigh = 2208;  // the widest window closes 160 past its width

  logic [8:0] block_words;
  logic lock_word_q;
  logic block_pass_q;
  logic block_fail_q;
  logic slip_q;
  logic flock_before_q;

  assign block_words = (regs_lock_time[15:12] >= 4'd8) ? 9'd256 : 9'd128;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_word_q    <= 1'b0;
      block_pass_q   <= 1'b0;
      block_fail_q   <= 1'b0;
      slip_q         <= 1'b0;
      flock_before_q <= 1'b0;
    end else begin
      lock_word_q    <= active && regs_enable && tr_valid_s3;
      block_pass_q   <= tr_block_pass;
      block_fail_q   <= tr_block_fail;
      slip_q         <= tr_slip;
      flock_before_q <= tr_freq_lock;
    end
  end

  ap_word_score_range :
  assert property (@(posedge clk) disable iff (!active) regs_enable && tr_valid_s3 |-> ($signed(
      tr_score_s3
  ) >= -4) && ($signed(
      tr_score_s3
  ) <= 4));

  ap_block_word_range :
  assert property (@(posedge clk) disable iff (!active) {1'b0, tr_block_word} < block_words);

  ap_block_sum_range :
  assert property (@(posedge clk) disable iff (!active) (tr_block_sum <= 4 * $signed(
      {4'd0, tr_block_word}
  )) && (tr_block_sum >= -4 * $signed(
      {4'd0, tr_block_word}
  )));

  ap_block_decision_exclusive :
  assert property (@(posedge clk) disable iff (!active) !(tr_block_pass && tr_block_fail));

  ap_block_restart :
  assert property (@(posedge clk) disable iff (!active) lock_word_q && $past(
      tr_score_restart
  ) |-> tr_block_word == 0 && tr_block_sum == 0 && tr_block_passes == 0 && tr_block_fails == 0);

  ap_event_restarts_block :
  assert property (@(posedge clk) disable iff (!active) tr_event_s4 |-> tr_block_word == 0);

  // BLOCK ERROR, TAIL SCORE AND SETTLING
  // The sum of E over the block and the score of its last 32 words are kept
  // here as well, restarted wherever the block word reads 0.
  localparam int SettleErr = 48;
  localparam int TailWords = 32;

  int   block_error_q;
  int   block_error_before;
  int   block_error_end;
  int   block_tail_q;
  int   block_tail_before;
  int   block_tail_end;
  int   score_min;
  logic block_word;
  logic block_in_tail;
  logic block_score_ok;
  logic block_error_small;
  logic block_tail_ok;
  logic block_settled;

  assign block_word = regs_enable && tr_valid_s3;
  assign block_in_tail = {1'b0, tr_block_word} >= block_words - 9'(TailWords);
  assign block_error_before = (tr_block_word == 8'd0) ? 0 : block_error_q;
  assign block_error_end = block_error_before + int'($signed(tr_perr_s3));
  assign block_tail_before = (tr_block_word == 8'd0) ? 0 : block_tail_q;
  assign block_tail_end = block_tail_before + (block_in_tail ? int'($signed(tr_score_s3)) : 0);
  assign score_min = (regs_lock_time[23:16] == 8'd0) ? 1 : int'(regs_lock_time[23:16]);
  assign block_score_ok = int'(tr_block_sum) + int'($signed(tr_score_s3)) >= score_min;
  assign block_error_small = block_error_end >= -SettleErr && block_error_end <= SettleErr;
  assign block_tail_ok = block_tail_end >= 0;
  assign block_settled = block_error_small && block_tail_ok && tr_miss == 4'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_error_q <= 0;
      block_tail_q  <= 0;
    end else if (block_word) begin
      block_error_q <= block_error_end;
      block_tail_q  <= block_tail_end;
    end
  end

  ap_block_error_register :
  assert property (@(posedge clk) disable iff (!active)
      block_word |-> int'(tr_block_error) == block_error_before);

  ap_block_tail_register :
  assert property (@(posedge clk) disable iff (!active)
      block_word |-> int'(tr_block_tail) == block_tail_before);

  ap_block_pass_settled :
  assert property (@(posedge clk) disable iff (!active)
      tr_block_pass |-> block_score_ok && block_settled);

  ap_lock_block_settled :
  assert property (@(posedge clk) disable iff (!active) $rose(
      tr_score_lock
  ) |-> $past(
      block_settled
  ));

  ap_refused_block_clears_passes :
  assert property (@(posedge clk) disable iff (!active)
      block_word && tr_block_judged && !(block_score_ok && block_settled) |=> tr_block_passes == 0);

  cp_block_refused_by_error :
  cover property (@(posedge clk) disable iff (!active)
      block_word && tr_block_judged && block_score_ok && block_tail_ok && tr_miss == 4'd0 &&
      !block_error_small);

  cp_block_refused_by_miss :
  cover property (@(posedge clk) disable iff (!active)
      block_word && tr_block_judged && block_score_ok && block_error_small && block_tail_ok &&
      tr_miss != 4'd0);

  cp_block_refused_by_tail :
  cover property (@(posedge clk) disable iff (!active)
      block_word && tr_block_judged && block_score_ok && block_error_small && tr_miss == 4'd0 &&
      !block_tail_ok);

  // PHASE LOCK
  ap_phase_lock_rises_on_block :
  assert property (@(posedge clk) disable iff (!active) $rose(
      tr_score_lock
  ) |-> lock_word_q && block_pass_q && flock_before_q);

  ap_phase_lock_falls_with_cause :
  assert property (@(posedge clk) disable iff (!active) active_q && $fell(
      tr_score_lock
  ) |-> disabled_q || (lock_word_q && (block_fail_q || slip_q || tr_event_s4 || !tr_freq_lock)));

  // Disable clears the sync state
  ap_disable_clears_sync :
  assert property (@(posedge clk) disable iff (!active)
      disabled_q |-> !tr_event_s4 && tr_miss == 0 && tr_good == 0 && tr_bad == 0 && !tr_refok);

  ap_held_needs_phase_lock :
  assert property (@(posedge clk) disable iff (!active) tr_held |-> tr_score_lock);

  ap_good_needs_held :
  assert property (@(posedge clk) disable iff (!active) tr_good != 0 |-> tr_held);

  ap_cleared_without_phase_lock :
  assert property (@(posedge clk) disable iff (!active)
      !tr_score_lock |-> !tr_held && tr_frac == 0 && tr_good == 0 && tr_bad == 0);

  ap_gear_settled_needs_acquired :
  assert property (@(posedge clk) disable iff (!active) tr_phase_settled |-> tr_phase_acquired);

  ap_gear_acquired_needs_phase_lock :
  assert property (@(posedge clk) disable iff (!active) tr_phase_acquired |-> tr_score_lock);

  // LOOP GEARS
  // The shift amounts of a word follow the good count before it.
  int kp_acq;
  int ki_acq;
  int kp_trk;
  int ki_trk;
  bit gear_word;

  assign kp_acq = int'(tr_gain_s3[AG_LG_KP_ACQ+:AG_GAIN_W]);
  assign ki_acq = int'(tr_gain_s3[AG_LG_KI_ACQ+:AG_GAIN_W]);
  assign kp_trk = int'(tr_gain_s3[AG_LG_KP_TRK+:AG_GAIN_W]);
  assign ki_trk = int'(tr_gain_s3[AG_LG_KI_TRK+:AG_GAIN_W]);
  assign gear_word = regs_enable && tr_valid_s3;

  ap_gear_acquisition :
  assert property (@(posedge clk) disable iff (!active)
      gear_word && !tr_phase_acquired |-> int'(tr_kp_s3) == kp_acq && int'(tr_ki_s3) == ki_acq);

  // WORD ERROR CLIP
  // Variant S clips the word error to +-2 from phase lock to the second good sync.
  int perr;
  int perr_loop;
  bit perr_clip;

  assign perr = int'($signed(tr_perr_s3));
  assign perr_loop = int'($signed(tr_perr_loop_s3));
  assign perr_clip = (VARIANT == AG_VARIANT_S) && tr_score_lock && !tr_phase_acquired;

  ap_word_error_clipped :
  assert property (@(posedge clk) disable iff (!active)
      gear_word && perr_clip |-> perr_loop == ((perr > 2) ? 2 : (perr < -2) ? -2 : perr));

  ap_word_error_whole :
  assert property (@(posedge clk) disable iff (!active)
      gear_word && !perr_clip |-> perr_loop == perr);

  ap_gear_middle :
  assert property (@(posedge clk) disable iff (!active)
      gear_word && tr_phase_acquired && !tr_phase_settled
      |-> int'(tr_kp_s3) == ((kp_trk > 0) ? kp_trk - 1 : 0)
      && int'(tr_ki_s3) == ((ki_trk > 0) ? ki_trk - 1 : 0));

  ap_gear_tracking :
  assert property (@(posedge clk) disable iff (!active)
      gear_word && tr_phase_settled |-> int'(tr_kp_s3) == kp_trk && int'(tr_ki_s3) == ki_trk);

  // In phase lock only the first sync, before the reference is held, can
  // make a fine event, and it clears phase lock.
  ap_no_fine_event_in_phase_lock :
  assert property (@(posedge clk) disable iff (!active) lock_word_q && tr_event_s4 && $past(
      tr_score_lock
  ) && !block_fail_q |-> !$past(
      tr_held
  ) && !tr_score_lock);

  ap_two_frames_before_freq_lock :
  assert property (@(posedge clk) disable iff (!active) tr_second |-> !tr_freq_lock);

  ap_sync_time_range :
  assert property (@(posedge clk) disable iff (!active)
      (tr_time >= TimeLow) && (tr_time <= TimeHigh));

  // FLYWHEEL MISS
  ap_sync_miss_on_word :
  assert property (@(posedge clk) disable iff (!active) tr_sync_miss |-> word_q && $past(
      tr_freq_lock
  ));

  ap_sync_miss_single :
  assert property (@(posedge clk) disable iff (!active) tr_sync_miss |=> !tr_sync_miss);

  // SYNC WINDOWS
  logic sync_word;
  logic [3:0] margin;
  logic [3:0] unlock_count;
  logic signed [TIME_W:0] span;
  logic signed [TIME_W:0] width;
  logic [DIST_W-1:0] dist_aged;

  assign sync_word = regs_enable && tr_valid_s3;
  assign margin = regs_lock_time[31:28];
  assign unlock_count = (regs_lock_time[7:4] == 4'd0) ? 4'd1 : regs_lock_time[7:4];
  assign dist_aged = (tr_bdist > DIST_W'(32767 - 32)) ? DIST_W'(32767) : tr_bdist + DIST_W'(32);
  assign span = (TIME_W + 1)'(tr_time) - (TIME_W + 1)'($signed({1'b0, dist_aged}));
  assign width = tr_second ? 2048 : 1024;

  ap_search_window_length :
  assert property (@(posedge clk) disable iff (!active) tr_swords <= WORDS_W'(512));

  ap_search_only_without_reference :
  assert property (@(posedge clk) disable iff (!active) tr_refok |-> tr_swords == 0);

  ap_runner_below_best :
  assert property (@(posedge clk) disable iff (!active) tr_runner <= tr_brank);

  // A pair enters a tracking window only within its width, and the span of
  // the maximum does not change while the window is open.
  ap_winner_inside_tracking_window :
  assert property (@(posedge clk) disable iff (!active)
      tr_refok && (tr_bwide || tr_bnarrow) |-> (span >= -width) && (span <= width));

  ap_tracking_window_closes_in_time :
  assert property (@(posedge clk) disable iff (!active) tr_refok |-> tr_time <= width + 160);

  ap_window_closes_on_time :
  assert property (@(posedge clk) disable iff (!active)
      tr_track_close |-> tr_refok && tr_time > width + 128);

  // The aged distances are registers of their own, and the span of a close
  // is registered on the word before it, which must have moved t on by one
  // word without a correction.
  logic                     plain_word_q;
  logic signed [TIME_W-1:0] time_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plain_word_q  <= 1'b0;
      time_before_q <= '0;
    end else if (!regs_enable) begin
      plain_word_q  <= 1'b0;
      time_before_q <= '0;
    end else if (tr_valid_s3) begin
      plain_word_q  <= tr_refok && !tr_track_close && tr_adj_wait != 2'd2;
      time_before_q <= tr_time;
    end
  end

  ap_best_aged_register :
  assert property (@(posedge clk) disable iff (!active) tr_baged == dist_aged);

  ap_best_kept_register :
  assert property (@(posedge clk) disable iff (!active)
      tr_bkept == ((dist_aged > DIST_W'(32735)) ? DIST_W'(32735) : dist_aged));

  ap_runner_aged_register :
  assert property (@(posedge clk) disable iff (!active)
      tr_raged == ((tr_rdist > DIST_W'(32767 - 32)) ? DIST_W'(32767) : tr_rdist + DIST_W'(32)));

  ap_close_after_plain_word :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close |-> plain_word_q && tr_time == time_before_q + TIME_W'(32));

  ap_close_span_registered :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close |-> tr_span_ahead == TIME_W'(span));

  // Growth of the span per frame since the last sync the reference ran on
  // past, a third taken as 85/256, clipped to 1024
  int growth;
  int growth_frame;
  int growth_clip;

  assign growth = int'(span) - int'(tr_last_span);
  assign growth_frame = (tr_frames == 2'd3) ? ((growth * 85) >>> 8)
      : (tr_frames == 2'd2) ? (growth >>> 1) : growth;
  assign growth_clip = (growth_frame > 1024) ? 1024 : (growth_frame < -1024) ? -1024 : growth_frame;

  ap_close_growth_registered :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close |-> int'(tr_growth_ahead) == growth_clip);

  ap_search_closes_at_full_length :
  assert property (@(posedge clk) disable iff (!active)
      tr_search_close |-> !tr_refok && tr_swords == WORDS_W'(512));

  ap_accept_only_with_margin :
  assert property (@(posedge clk) disable iff (!active)
      tr_winner |-> (tr_brank - tr_runner) >= RANK_W'(2 * margin) && (tr_bwide || tr_bnarrow));

  ap_no_accept_in_defect :
  assert property (@(posedge clk) disable iff (!active) tr_winner |-> !tr_wdef);

  ap_no_accept_on_a_tie :
  assert property (@(posedge clk) disable iff (!active) tr_winner || tr_confirm |-> !tr_btie);

  // A best pair one run off the sync is never taken by its window.
  ap_no_accept_before_ineligible :
  assert property (@(posedge clk) disable iff (!active) tr_winner || tr_confirm |-> !tr_bnext);

  // dev of a tracking window, 611 being 2^16 * 144 / 15456 rounded
  int track_dev;

  assign track_dev = int'(tr_best) - 144 - ((int'(span) * 611) >>> (tr_second ? 17 : 16));

  ap_confirm_within_dev :
  assert property (@(posedge clk) disable iff (!active)
      tr_confirm |-> track_dev >= -int'(regs_lock_cfg[23:20]) &&
      track_dev <= int'(regs_lock_cfg[23:20]));

  // A reference that no spacing has confirmed fits the span of its sync.
  int ref_dev;

  assign ref_dev = int'(tr_ref_total) - 144 - ((int'(span) * 611) >>> (tr_second ? 17 : 16));

  ap_confirm_needs_fitting_reference :
  assert property (@(posedge clk) disable iff (!active)
      tr_confirm && tr_unchecked |-> ref_dev >= -int'(regs_lock_cfg[23:20]) &&
      ref_dev <= int'(regs_lock_cfg[23:20]));

  ap_misfit_reference_gives_no_lock :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && tr_unchecked && (ref_dev < -int'(regs_lock_cfg[23:20]) ||
      ref_dev > int'(regs_lock_cfg[23:20])) |=> !tr_freq_lock && !tr_event_s4);

  ap_unchecked_before_freq_lock :
  assert property (@(posedge clk) disable iff (!active)
      tr_unchecked |-> tr_refok && !tr_freq_lock && !tr_settle);

  // Every tracking window that keeps held phase lock moves the gear on.
  ap_gear_follows_frames :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && tr_held && tr_good != 4'd15 |=>
      !tr_score_lock || tr_good == $past(
      tr_good
  ) + 4'd1);

  // A clear winner that fails dev in the second window becomes the reference.
  ap_second_window_winner_kept :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && tr_second && !tr_confirm && !tr_wdef && !tr_btie && !tr_bnext &&
      tr_bwide
      |=> tr_refok && !tr_second);

  // A one-frame window before frequency lock without a sync runs on to the
  // two-frame window.
  logic one_frame_miss;

  assign one_frame_miss = sync_word && tr_track_close && !tr_winner_fits && !tr_freq_lock &&
      !tr_second;

  ap_one_frame_miss_runs_on :
  assert property (@(posedge clk) disable iff (!active)
      one_frame_miss |=> tr_refok && tr_second && tr_unchecked == $past(
      tr_unchecked
  ));

  // Only the two-frame window before frequency lock confirms without the margin.
  ap_confirm_needs_winner :
  assert property (@(posedge clk) disable iff (!active)
      tr_confirm |-> tr_track_close && !tr_wdef && (tr_freq_lock ? (tr_brank - tr_runner) >= RANK_W'(
      2 * margin
  ) && tr_bnarrow : (tr_second || (tr_brank - tr_runner) >= RANK_W'(2 * margin)) && tr_bwide));

  ap_defect_restarts_search :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_defect_s3 && !tr_refok && !tr_search_close |=> tr_swords == 0 && tr_best == 0);

  ap_no_ineligible_pair_enters :
  assert property (@(posedge clk) disable iff (!active) tr_enter |-> tr_pair_s3 && tr_pair_eligible_s3);

  ap_reference_after_search_accept :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && tr_winner |=> tr_refok && tr_best == 0 && !tr_second);

  // TWO SYNCS IN ONE SEARCH WINDOW, AND ACROSS TWO
  // Both rules are taken again here from the window registers in eighths,
  // with the ageing of the closing word, and checked on the next state.
  localparam int FRAME = 15456;
  localparam int PAIR_TOL = 1024;
  localparam int SEARCH_SPAN = 512 * 32;

  int   best_at;
  int   runner_at;
  int   sync_gap;
  int   later_at;
  int   total_tol;
  int   fine_dead;
  logic two_rule;
  logic cross_bb;
  logic cross_br;
  logic cross_rb;
  logic cross_rr;
  logic cross_rule;
  logic kept_bwide_q;
  logic kept_rwide_q;
  logic kept_bnext_q;
  logic kept_rnext_q;
  logic prev_bfree;
  logic prev_rfree;
  logic prev_bflagged;
  logic prev_rflagged;
  logic flagged_bb;
  logic flagged_br;
  logic flagged_rb;
  logic flagged_rr;
  logic flagged_take;
  int   cross_at;
  int   cross_span;
  logic search_none;

  function automatic int span_of(int earlier, int at);
    return earlier + SEARCH_SPAN - at - FRAME;
  endfunction

  function automatic logic follows(int earlier, logic earlier_wide, int at, logic wide, int total,
                                   int tol);
    int gap;
    int dev;
    gap = span_of(earlier, at);
    dev = total - 144 - (gap >>> 7);
    return wide && earlier_wide && at <= FRAME && gap >= -PAIR_TOL && gap <= PAIR_TOL &&
        dev >= -tol && dev <= tol;
  endfunction

  assign best_at = (int'(tr_bdist) + 32 > 32767) ? 32767 : int'(tr_bdist) + 32;
  assign runner_at = (int'(tr_rdist) + 32 > 32767) ? 32767 : int'(tr_rdist) + 32;
  assign sync_gap = (runner_at > best_at) ? runner_at - best_at : best_at - runner_at;
  assign later_at = (runner_at < best_at) ? runner_at : best_at;
  assign total_tol = int'(regs_lock_cfg[23:20]);
  assign fine_dead = 4 * int'(regs_lock_cfg[31:28]);
  assign two_rule = !tr_wdef && tr_bwide && tr_rwide && sync_gap >= FRAME - PAIR_TOL &&
      sync_gap <= FRAME + PAIR_TOL;

  // The wide bits and flags of the candidates that the last search window
  // kept, taken here from the window registers at its close.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_bwide_q <= 1'b0;
      kept_rwide_q <= 1'b0;
      kept_bnext_q <= 1'b0;
      kept_rnext_q <= 1'b0;
    end else if (sync_word && tr_search_close) begin
      kept_bwide_q <= tr_bwide;
      kept_rwide_q <= tr_rwide;
      kept_bnext_q <= tr_bnext;
      kept_rnext_q <= tr_rnext;
    end
  end

  assign prev_bfree = kept_bwide_q && !kept_bnext_q;
  assign prev_rfree = kept_rwide_q && !kept_rnext_q;
  assign prev_bflagged = kept_bwide_q && kept_bnext_q;
  assign prev_rflagged = kept_rwide_q && kept_rnext_q;

  assign cross_bb = follows(
      int'(tr_prev_bdist), prev_bfree, best_at, tr_bwide, int'(tr_best), total_tol
  );
  assign cross_br = follows(
      int'(tr_prev_rdist), prev_rfree, best_at, tr_bwide, int'(tr_best), total_tol
  );
  assign cross_rb = follows(
      int'(tr_prev_bdist), prev_bfree, runner_at, tr_rwide, int'(tr_rtotal), total_tol
  );
  assign cross_rr = follows(
      int'(tr_prev_rdist), prev_rfree, runner_at, tr_rwide, int'(tr_rtotal), total_tol
  );
  assign cross_rule = tr_prev && (cross_bb || cross_br || (!tr_winner && (cross_rb || cross_rr)));

  // The same rule with the flagged candidates only
  assign flagged_bb = follows(
      int'(tr_prev_bdist), prev_bflagged, best_at, tr_bwide, int'(tr_best), total_tol
  );
  assign flagged_br = follows(
      int'(tr_prev_rdist), prev_rflagged, best_at, tr_bwide, int'(tr_best), total_tol
  );
  assign flagged_rb = follows(
      int'(tr_prev_bdist), prev_bflagged, runner_at, tr_rwide, int'(tr_rtotal), total_tol
  );
  assign flagged_rr = follows(
      int'(tr_prev_rdist), prev_rflagged, runner_at, tr_rwide, int'(tr_rtotal), total_tol
  );
  assign flagged_take = tr_prev && (flagged_bb || flagged_br ||
      (!tr_winner && (flagged_rb || flagged_rr)));

  assign cross_at = (cross_bb || cross_br) ? best_at : runner_at;
  assign cross_span = cross_bb ? span_of(
      int'(tr_prev_bdist), best_at
  ) : cross_br ? span_of(
      int'(tr_prev_rdist), best_at
  ) : cross_rb ? span_of(
      int'(tr_prev_bdist), runner_at
  ) : span_of(
      int'(tr_prev_rdist), runner_at
  );
  assign search_none = !tr_winner && !two_rule && !cross_rule;

  // A sync one frame after a candidate of the last search window confirms
  // at once, with a fine event from the spacing outside the dead zone.
  ap_cross_window_confirms :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && cross_rule |=>
      tr_refok && tr_freq_lock && tr_time == TIME_W'($past(
      cross_at
  ) - FRAME + 32) && tr_brank == 0 && !tr_prev && tr_miss == 0 && tr_event_s4 == ($past(
      cross_span
  ) > $past(
      fine_dead
  ) || $past(
      cross_span
  ) < -$past(
      fine_dead
  )));

  ap_two_syncs_take_the_later :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && !tr_winner && !cross_rule && two_rule |=>
      tr_refok && !tr_freq_lock && tr_time == TIME_W'($past(
      later_at
  ) - FRAME + 32) && tr_brank == 0 && !tr_prev);

  ap_winner_without_cross_window :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && tr_winner && !cross_rule |=> tr_refok && !tr_freq_lock);

  // A candidate whose next pair was ineligible is never the earlier sync of
  // the cross-window rule, so without another candidate that follows the
  // close sets no frequency lock.
  ap_flagged_candidate_never_taken :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && flagged_take && !cross_rule |=> !tr_freq_lock);

  ap_search_without_sync_keeps_its_candidates :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && search_none && !tr_defect_s3 |=>
      !tr_refok && tr_prev && tr_prev_bdist == DIST_W'($past(
      best_at
  )) && tr_prev_rdist == DIST_W'($past(
      runner_at
  )) && tr_prev_bwide == $past(
      tr_bwide && !tr_bnext
  ) && tr_prev_rwide == $past(
      tr_rwide && !tr_rnext
  ));

  ap_search_without_sync_after_a_defect :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && search_none && tr_defect_s3 |=> !tr_refok && !tr_prev);

  ap_defect_clears_the_candidates :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && !tr_refok && tr_defect_s3 |=> !tr_prev);

  ap_candidates_only_while_searching :
  assert property (@(posedge clk) disable iff (!active) tr_prev |-> !tr_refok);

  ap_disable_clears_the_candidates :
  assert property (@(posedge clk) disable iff (!active) disabled_q |-> !tr_prev);

  // The correction of a fine event falls three words later, inside an open window.
  ap_correction_in_open_window :
  assert property (@(posedge clk) disable iff (!active)
      tr_adj_wait != 0 |-> tr_refok && !tr_track_close && !tr_search_close);

  // SETTLING AFTER A CROSS-WINDOW EVENT
  ap_settle_from_cross_window_event :
  assert property (@(posedge clk) disable iff (!active) $rose(
      tr_settle
  ) |-> $past(
      sync_word && tr_search_close && cross_rule && (VARIANT == AG_VARIANT_A || cross_at > FRAME / 2)
  ) && tr_event_s4);

  ap_cross_window_event_settles_far_back :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && cross_rule && (VARIANT == AG_VARIANT_A || cross_at > FRAME / 2)
      |=> tr_settle == tr_event_s4);

  // plock keeps the value that the phase score of the same word left, which a
  // block ending in the word of the close may have set.
  ap_settle_window_places_only :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_confirm && tr_settle |=>
      !tr_event_s4 && !tr_settle && tr_freq_lock && !tr_held && tr_score_lock == $past(
      tr_plock_block
  ) && tr_time == TIME_W'($past(
      int'(tr_baged)
  ) - FRAME + 32));

  cp_settle_close_sets_lock :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_confirm && tr_settle && tr_plock_block && !tr_score_lock);

  ap_settle_ends_at_close :
  assert property (@(posedge clk) disable iff (!active) sync_word && tr_track_close |=> !tr_settle);

  ap_settle_needs_reference :
  assert property (@(posedge clk) disable iff (!active) tr_settle |-> tr_refok && tr_freq_lock);

  // NEAR CHECK
  // The rule is taken again here with the whole span term of dev, from the
  // window registers at the close.
  logic window_restart;
  int   near_span;
  int   near_dev;
  logic near_rule;
  logic near_fits_now;

  assign window_restart = sync_word && (tr_track_close || tr_search_close ||
      (!tr_refok && tr_defect_s3));
  assign near_span = int'(tr_time) - int'(tr_naged);
  assign near_dev = int'(tr_ntotal) - 144 - ((near_span * 611) >>> (tr_second ? 17 : 16));
  assign near_fits_now = near_dev >= -total_tol && near_dev <= 2 * total_tol;
  assign near_rule = tr_track_close && tr_plock_block && !tr_held && !tr_strike && !tr_settle &&
      !tr_wdef &&
      tr_near != 0 && tr_near >= tr_brank && near_fits_now;

  ap_near_only_in_tracking :
  assert property (@(posedge clk) disable iff (!active) tr_near != 0 |-> tr_refok);

  ap_near_resets_with_window :
  assert property (@(posedge clk) disable iff (!active)
      window_restart |=> tr_near == 0 && tr_ntotal == 0 && tr_naged == DIST_W'(32) && !tr_nfits);

  ap_near_entry_in_dead_zone :
  assert property (@(posedge clk) disable iff (!active)
      tr_near_enter |-> tr_enter && tr_refok && tr_pair_wide_s3 && int'(tr_pair_span) >= -fine_dead
      && int'(tr_pair_span) <= fine_dead);

  ap_near_rank_kept :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && !window_restart && !tr_near_enter |=> $stable(
      tr_near
  ) && $stable(
      tr_ntotal
  ) && tr_naged == (($past(
      tr_naged
  ) > DIST_W'(32767 - 32)) ? DIST_W'(32767) : $past(
      tr_naged
  ) + DIST_W'(32)));

  ap_near_rank_grows :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_near_enter |=> tr_near > $past(
      tr_near
  ));

  // The RTL takes the span term as -1 or 0, which holds while the near pair
  // stays within the dead zone of t, and registers the fit a word ahead.
  ap_near_span_in_dead_zone :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && tr_near != 0 && !tr_settle
      |-> near_span >= -fine_dead && near_span <= fine_dead);

  ap_near_fit_registered :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && tr_near != 0 && !tr_settle |-> tr_nfits == near_fits_now);

  ap_near_check_rule :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close |-> tr_near_take == near_rule);

  // A near-check close only places and holds the reference.
  ap_near_check_no_event :
  assert property (@(posedge clk) disable iff (!active)
      tr_near_take |-> !tr_score_restart && !tr_slip);

  ap_near_check_holds_reference :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_near_take |=>
      !tr_event_s4 && !tr_sync_miss && tr_refok && tr_freq_lock && tr_score_lock && tr_phase_lock &&
      tr_held && tr_good == 4'd1 && tr_miss == 0 && tr_frac == 0 && !tr_settle && !tr_unchecked &&
      tr_last_span == 0 && tr_frames == 2'd1 && tr_near == 0 && tr_time == TIME_W'($past(
      int'(tr_naged)
  ) - FRAME + 32));

  // SLIP STATE
  ap_bad_below_unlock_count :
  assert property (@(posedge clk) disable iff (!active) tr_bad < unlock_count);

  ap_slip_only_when_held :
  assert property (@(posedge clk) disable iff (!active) tr_slip |-> tr_held && tr_confirm);

  ap_slip_clears_phase_lock_only :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_slip |=> !tr_score_lock && !tr_phase_lock && tr_freq_lock && tr_refok && !tr_held);

  // SPAN GROWTH
  ap_frames_range :
  assert property (@(posedge clk) disable iff (!active) tr_frames != 2'd0);

  ap_growth_cleared_without_reference :
  assert property (@(posedge clk) disable iff (!active)
      !tr_refok |-> tr_last_span == 0 && tr_frames == 2'd1);

  // A flywheel frame adds a frame to the growth, up to three.
  ap_flywheel_counts_frames :
  assert property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && !tr_confirm && !tr_near_take && tr_freq_lock |=>
      !tr_refok || tr_frames == (($past(
      tr_frames
  ) == 2'd3) ? 2'd3 : $past(
      tr_frames
  ) + 2'd1));

  // COVER
  cp_sync_miss :
  cover property (@(posedge clk) disable iff (!active) tr_sync_miss);

  cp_freq_lock :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_freq_lock));

  cp_phase_lock :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_phase_lock));

  cp_lock_lost :
  cover property (@(posedge clk) disable iff (!active) regs_enable && $fell(tr_freq_lock));

  cp_block_pass :
  cover property (@(posedge clk) disable iff (!active) regs_enable && tr_block_pass);

  cp_block_fail :
  cover property (@(posedge clk) disable iff (!active) regs_enable && tr_block_fail);

  cp_slip :
  cover property (@(posedge clk) disable iff (!active) regs_enable && tr_valid_s3 && tr_slip);

  cp_held :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_held));

  cp_score_lock :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_score_lock));

  cp_near_check :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_near_take);

  // The near pair takes a close that its winner would have lost.
  cp_near_check_without_confirm :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_near_take && !tr_confirm);

  cp_locked_acquisition_gains :
  cover property (@(posedge clk) disable iff (!active)
      gear_word && tr_score_lock && !tr_phase_acquired);

  cp_word_error_clipped :
  cover property (@(posedge clk) disable iff (!active)
      gear_word && perr_clip && (perr > 2 || perr < -2));

  cp_tracking_gains :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_phase_settled));

  cp_search_without_winner :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_search_close && !tr_winner);

  cp_search_accepted :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_search_close && tr_winner);

  // Two syncs in the search window, the later one taken without a winner
  cp_search_two_syncs :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && !tr_winner && !cross_rule && two_rule ##1 tr_refok);

  cp_cross_window_winner :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && tr_winner && cross_rule);

  cp_cross_window_best :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && !tr_winner && cross_rule && (cross_bb || cross_br));

  cp_cross_window_runner :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && cross_rule && !cross_bb && !cross_br);

  cp_cross_window_runner_runner :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_search_close && cross_rule && !cross_bb && !cross_br && !cross_rb &&
      cross_rr);

  // The pair after the best was ineligible when the search window closes
  cp_search_flagged_best :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_search_close && tr_bnext);

  cp_search_candidates_kept :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_prev));

  cp_margin_refused :
  cover property (@(posedge clk) disable iff (!active)
      sync_word && tr_track_close && !tr_wdef && tr_best != 0 && !tr_winner);

  cp_defect_window :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_track_close && tr_wdef);

  cp_second_window :
  cover property (@(posedge clk) disable iff (!active) $rose(tr_second));

  cp_confirmed :
  cover property (@(posedge clk) disable iff (!active) sync_word && tr_confirm);

  cp_fine_event :
  cover property (@(posedge clk) disable iff (!active) regs_enable && tr_event_s4);

  cp_clamp_min :
  cover property (@(posedge clk) disable iff (!active) tr_clamp_min);

  cp_clamp_max :
  cover property (@(posedge clk) disable iff (!active) tr_clamp_max);

endmodule
