// Sync windows on the best ranked pair, sync spacing, fine events and the lock detector.
module ag_tr_sync (
    clk,
    rst_n,
    regs_enable,
    tr_cfg_total_tol,
    tr_cfg_phase_tol,
    tr_cfg_fine_dead,
    tr_cfg_unlock_count,
    tr_cfg_miss_count,
    tr_cfg_sync_margin,
    tr_valid_s3,
    tr_defect_s3,
    tr_pair_s3,
    tr_pair_total_s3,
    tr_pair_rank_s3,
    tr_pair_dist_s3,
    tr_pair_eligible_s3,
    tr_pair_wide_s3,
    tr_pair_narrow_s3,
    tr_pair_neighbour_s3,
    tr_block_pass,
    tr_block_fail,
    tr_score_restart,
    tr_event_s4,
    tr_event_err_s4,
    tr_freq_lost_s4,
    tr_freq_lock,
    tr_phase_lock,
    tr_phase_acquired,
    tr_phase_settled,
    tr_sync_miss
);

  `include "ag_defs.vh"

  localparam integer TOTAL_W = AG_TR_TOTAL_W;
  localparam integer RANK_W = AG_TR_RANK_W;
  localparam integer PDIST_W = AG_TR_PAIR_DIST_W;
  localparam integer TIME_W = 16;  // signed sync timer, eighths
  localparam integer SPAN_W = 12;  // fine event error, -1024 to 1024
  localparam integer DEV_W = 12;
  localparam integer COUNT_W = 4;
  localparam integer DIST_W = 15;  // winner to the next word, saturates
  localparam integer WORDS_W = 10;
  localparam integer FRAC_W = 3;  // eighths of an eighth
  localparam integer MOVE_W = 6;  // signed, frac plus the clipped span, -15 to 22
  localparam integer LAGGED_W = 27;  // (distance + 604) * 1085
  localparam integer PROD_W = SPAN_W + LAGGED_W;
  localparam integer ADJ_W = PROD_W - 24;
  localparam integer WAIT_W = 2;
  localparam integer FRAMES_W = 2;
  localparam integer THIRD_W = TIME_W + 7;  // growth times 85
  localparam [FRAMES_W-1:0] FRAMES_ONE = 2'd1;
  localparam [FRAMES_W-1:0] FRAMES_MAX = 2'd3;
  localparam signed [TIME_W-1:0] EVENT_LIMIT = 16'sd1024;
  localparam [DIST_W-1:0] DIST_MAX = 15'd32767;
  localparam [DIST_W-1:0] DIST_STEP = 15'd32;
  localparam [DIST_W-1:0] PAIR_GAP_LO = 15'd14432;  // two syncs one frame apart, 15456 - 1024
  localparam [DIST_W-1:0] PAIR_GAP_HI = 15'd16480;  // 15456 + 1024
  // A candidate of the last search window lies 16384 further back at the close of this one.
  localparam integer CROSS_W = DIST_W + 2;
  localparam signed [CROSS_W-1:0] CROSS_OFFSET = 17'sd896;  // 16384 - 15456 less the ageing
  localparam signed [CROSS_W-1:0] CROSS_TOL = 17'sd1024;
  localparam [DIST_W-1:0] CROSS_NEAR = 15'd15424;  // one frame less the ageing
  localparam [WORDS_W-1:0] SEARCH_WORDS = AG_TR_SEARCH_WORDS;
  localparam signed [TIME_W-1:0] WORD_EIGHTHS = 16'sd32;
  localparam signed [TIME_W-1:0] FRAME_LESS_WORD = 16'sd15424;  // 15456 - 32
  localparam signed [TIME_W-1:0] WINDOW = 16'sd1024;
  localparam signed [TIME_W-1:0] WINDOW_TWO = 16'sd2048;  // sync sought at two frames
  localparam signed [TIME_W-1:0] WINDOW_LAG = 16'sd128;  // a pair ends this far after its point
  localparam signed [DEV_W-1:0] SYNC_TOTAL = 12'sd144;  // 18T in eighths
  localparam integer RATE_W = TIME_W + 10;  // eighths times 611, 2^16 * 144 / 15456 rounded
  localparam [RATE_W-1:0] RATE_WORD = 26'd19552;  // 32 * 611
  localparam [RATE_W-1:0] RATE_MAX = 26'd20020637;  // 32767 * 611
  localparam [LAGGED_W-1:0] CORRECTION_LAG = 27'd604;  // fine event to the sampling, eighths
  localparam [LAGGED_W-1:0] EVENT_SCALE = 27'd1085;  // 2^24 / 15456, rounded
  localparam [WAIT_W-1:0] ADJ_WAIT = 2'd3;
  localparam [COUNT_W-1:0] COUNT_MAX = 4'd15;
  localparam [COUNT_W-1:0] ACQUIRED_COUNT = 4'd2;  // good syncs that end the acquisition gains
  localparam [COUNT_W-1:0] SETTLED_COUNT = 4'd6;  // good syncs before the final tracking gains

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [COUNT_W-1:0] tr_cfg_total_tol;
  input wire [COUNT_W-1:0] tr_cfg_phase_tol;
  input wire [COUNT_W-1:0] tr_cfg_fine_dead;
  input wire [COUNT_W-1:0] tr_cfg_unlock_count;
  input wire [COUNT_W-1:0] tr_cfg_miss_count;
  input wire [COUNT_W-1:0] tr_cfg_sync_margin;
  input wire tr_valid_s3;
  input wire tr_defect_s3;
  input wire tr_pair_s3;
  input wire [TOTAL_W-1:0] tr_pair_total_s3;
  input wire [RANK_W-1:0] tr_pair_rank_s3;
  input wire [PDIST_W-1:0] tr_pair_dist_s3;
  input wire tr_pair_eligible_s3;
  input wire tr_pair_wide_s3;
  input wire tr_pair_narrow_s3;
  input wire tr_pair_neighbour_s3;
  input wire tr_block_pass;
  input wire tr_block_fail;
  output wire tr_score_restart;
  output reg tr_event_s4;
  output reg signed [SPAN_W-1:0] tr_event_err_s4;
  output reg tr_freq_lost_s4;
  output reg tr_freq_lock;
  output reg tr_phase_lock;
  output wire tr_phase_acquired;
  output wire tr_phase_settled;
  output reg tr_sync_miss;

  // SETTINGS
  wire [        5:0] tr_fine_dead;
  wire [COUNT_W-1:0] tr_unlock_count;
  wire [COUNT_W-1:0] tr_miss_count;

  assign tr_fine_dead = {tr_cfg_fine_dead, 2'b00};
  assign tr_unlock_count = (tr_cfg_unlock_count == 4'd0) ? 4'd1 : tr_cfg_unlock_count;
  assign tr_miss_count = (tr_cfg_miss_count == 4'd0) ? 4'd1 : tr_cfg_miss_count;

  // LOCK STATE
  reg                       tr_refok_q;
  reg        [ WORDS_W-1:0] tr_swords_q;  // words of the search window
  reg signed [  TIME_W-1:0] tr_time_q;  // t of the next word
  reg        [ COUNT_W-1:0] tr_miss_q;
  reg        [ COUNT_W-1:0] tr_good_q;
  reg        [ COUNT_W-1:0] tr_bad_q;
  reg                       tr_second_q;
  reg                       tr_held_q;
  reg                       tr_strike_q;  // one wide span seen before the reference is held
  reg signed [  TIME_W-1:0] tr_last_span_q;  // span of the last sync the reference ran on past
  reg        [FRAMES_W-1:0] tr_frames_q;  // frames since that sync or the last placement
  reg        [  FRAC_W-1:0] tr_frac_q;

  // WINDOW STATE
  reg        [ TOTAL_W-1:0] tr_best_q;  // total of the best ranked pair
  reg        [  RANK_W-1:0] tr_brank_q;
  reg        [  DIST_W-1:0] tr_bdist_q;
  reg                       tr_bwide_q;
  reg                       tr_bnarrow_q;
  reg                       tr_blast_q;  // the best pair is the last pair formed
  reg                       tr_btie_q;  // the best pair ties with its neighbour
  reg                       tr_bnext_q;  // the pair after the best was ineligible
  reg        [  RANK_W-1:0] tr_runner_q;  // rank of the runner-up
  reg        [ TOTAL_W-1:0] tr_rtotal_q;
  reg        [  DIST_W-1:0] tr_rdist_q;
  reg                       tr_rwide_q;
  reg                       tr_rnext_q;
  reg                       tr_wdef_q;

  // CANDIDATES OF THE LAST SEARCH WINDOW
  reg                       tr_prev_q;
  reg        [  DIST_W-1:0] tr_prev_bdist_q;
  reg                       tr_prev_bwide_q;
  reg        [  DIST_W-1:0] tr_prev_rdist_q;
  reg                       tr_prev_rwide_q;

  // SCALED TIMES FOR DEV
  reg        [  RATE_W-1:0] tr_rtime_q;  // t of the next word plus one word, times 611
  reg        [  RATE_W-1:0] tr_rpos_q;  // aged distance of the best pair, times 611

  // REFERENCE CORRECTION
  reg signed [  SPAN_W-1:0] tr_adj_err_q;
  reg        [LAGGED_W-1:0] tr_adj_lag_q;
  reg signed [   ADJ_W-1:0] tr_adj_q;
  reg        [  WAIT_W-1:0] tr_adj_wait_q;

  // Gears from the good syncs before the word, which are zero without phase lock
  assign tr_phase_acquired = tr_good_q >= ACQUIRED_COUNT;
  assign tr_phase_settled  = tr_good_q >= SETTLED_COUNT;

  // PHASE LOCK AFTER THE SCORE BLOCK OF THE WORD
  wire tr_plock_block;

  assign tr_plock_block = !tr_block_fail && ((tr_block_pass && tr_freq_lock) || tr_phase_lock);

  // WINDOW DECISION
  wire        [DIST_W-1:0] tr_dist_aged;
  wire signed [TIME_W-1:0] tr_width;
  wire signed [TIME_W-1:0] tr_pos;
  wire                     tr_search_close;
  wire                     tr_track_close;
  wire                     tr_lead_ok;
  wire                     tr_winner;
  wire                     tr_track_winner;
  wire        [DIST_W-1:0] tr_rdist_aged;
  wire        [DIST_W-1:0] tr_pair_gap;
  wire                     tr_two_syncs;
  wire        [DIST_W-1:0] tr_later_dist;

  assign tr_dist_aged = (tr_bdist_q > DIST_MAX - DIST_STEP) ? DIST_MAX : tr_bdist_q + DIST_STEP;
  assign tr_width = tr_second_q ? WINDOW_TWO : WINDOW;
  assign tr_pos = $signed({1'b0, tr_dist_aged});
  assign tr_search_close = !tr_refok_q && (tr_swords_q == SEARCH_WORDS);
  assign tr_track_close = tr_refok_q && (tr_time_q > tr_width + WINDOW_LAG);
  assign tr_lead_ok = (tr_brank_q - tr_runner_q) >= {{(RANK_W - COUNT_W - 1) {1'b0}}, tr_cfg_sync_margin, 1'b0};
  assign tr_winner = !tr_wdef_q && !tr_btie_q && tr_lead_ok &&
      (tr_freq_lock ? tr_bnarrow_q : tr_bwide_q);

  // Before frequency lock the two-frame window takes its winner on dev alone.
  assign tr_track_winner = (tr_second_q && !tr_freq_lock) ? (!tr_wdef_q && !tr_btie_q && tr_bwide_q)
      : tr_winner;

  // TWO SYNCS IN A SEARCH WINDOW
  // The margin fails when the window holds two syncs, so a wide runner-up
  // one frame from a wide maximum gives the later of the two as the reference.
  assign tr_rdist_aged = (tr_rdist_q > DIST_MAX - DIST_STEP) ? DIST_MAX : tr_rdist_q + DIST_STEP;
  assign tr_pair_gap = (tr_rdist_aged > tr_dist_aged) ? tr_rdist_aged - tr_dist_aged
      : tr_dist_aged - tr_rdist_aged;
  assign tr_two_syncs = !tr_wdef_q && tr_bwide_q && tr_rwide_q && (tr_pair_gap >= PAIR_GAP_LO) &&
      (tr_pair_gap <= PAIR_GAP_HI);
  assign tr_later_dist = (tr_rdist_aged < tr_dist_aged) ? tr_rdist_aged : tr_dist_aged;

  // CROSS-WINDOW RULE
  // Search distances never saturate, so the unaged values are compared with
  // limits that allow for the ageing of this word.
  wire signed [CROSS_W-1:0] tr_span_bb;
  wire signed [CROSS_W-1:0] tr_span_br;
  wire signed [CROSS_W-1:0] tr_span_rb;
  wire signed [CROSS_W-1:0] tr_span_rr;
  wire signed [  DEV_W-1:0] tr_best_less;
  wire signed [  DEV_W-1:0] tr_runner_less;
  wire                      tr_best_near;
  wire                      tr_runner_near;
  wire                      tr_follow_bb;
  wire                      tr_follow_br;
  wire                      tr_follow_rb;
  wire                      tr_follow_rr;
  wire                      tr_cross_best;
  wire                      tr_cross;
  // A span that follows lies within 1024, so its top bit is a copy of the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CROSS_W-1:0] tr_cross_span;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ TIME_W-1:0] tr_cross_err;
  wire        [ DIST_W-1:0] tr_cross_dist;

  assign tr_span_bb = $signed(
      {2'b00, tr_prev_bdist_q}
  ) - $signed(
      {2'b00, tr_bdist_q}
  ) + CROSS_OFFSET;
  assign tr_span_br = $signed(
      {2'b00, tr_prev_rdist_q}
  ) - $signed(
      {2'b00, tr_bdist_q}
  ) + CROSS_OFFSET;
  assign tr_span_rb = $signed(
      {2'b00, tr_prev_bdist_q}
  ) - $signed(
      {2'b00, tr_rdist_q}
  ) + CROSS_OFFSET;
  assign tr_span_rr = $signed(
      {2'b00, tr_prev_rdist_q}
  ) - $signed(
      {2'b00, tr_rdist_q}
  ) + CROSS_OFFSET;
  assign tr_best_less = $signed({2'b00, tr_best_q}) - SYNC_TOTAL;
  assign tr_runner_less = $signed({2'b00, tr_rtotal_q}) - SYNC_TOTAL;
  assign tr_best_near = tr_bwide_q && (tr_bdist_q <= CROSS_NEAR);
  assign tr_runner_near = tr_rwide_q && (tr_rdist_q <= CROSS_NEAR);

  // A candidate follows when the spacing is within the tolerance and the
  // pair total fits the rate that the spacing implies.
  function automatic follows;
    input signed [CROSS_W-1:0] span;
    input signed [DEV_W-1:0] total_less;
    input [COUNT_W-1:0] tol;
    reg signed [DEV_W-1:0] rate;
    reg signed [DEV_W-1:0] dev;
    reg signed [DEV_W-1:0] tol_wide;
    begin
      rate = {{(DEV_W - CROSS_W + 7) {span[CROSS_W-1]}}, span[CROSS_W-1:7]};
      dev = total_less - rate;
      tol_wide = $signed({{(DEV_W - COUNT_W) {1'b0}}, tol});
      follows = (span <= CROSS_TOL) && (span >= -CROSS_TOL) && (dev <= tol_wide) &&
          (dev >= -tol_wide);
    end
  endfunction

  assign tr_follow_bb = tr_best_near && tr_prev_bwide_q && follows(
      tr_span_bb, tr_best_less, tr_cfg_total_tol
  );
  assign tr_follow_br = tr_best_near && tr_prev_rwide_q && follows(
      tr_span_br, tr_best_less, tr_cfg_total_tol
  );
  assign tr_follow_rb = tr_runner_near && tr_prev_bwide_q && follows(
      tr_span_rb, tr_runner_less, tr_cfg_total_tol
  );
  assign tr_follow_rr = tr_runner_near && tr_prev_rwide_q && follows(
      tr_span_rr, tr_runner_less, tr_cfg_total_tol
  );
  assign tr_cross_best = tr_follow_bb || tr_follow_br;

  // An accepted winner is the only candidate of its window.
  assign tr_cross = tr_prev_q && (tr_cross_best || (!tr_winner && (tr_follow_rb || tr_follow_rr)));
  assign tr_cross_span = tr_follow_bb ? tr_span_bb : tr_follow_br ? tr_span_br
      : tr_follow_rb ? tr_span_rb : tr_span_rr;
  assign tr_cross_dist = tr_cross_best ? tr_dist_aged : tr_rdist_aged;

  assign tr_cross_err = tr_cross_span[TIME_W-1:0];

  // SPACING AND LENGTH CHECK, over one frame or two
  // A winner of a tracking window lies within 2048 of t, so the span fits.
  // dev takes the span times 611 from the scaled registers, which hold t and
  // the winner one word ahead. That holds at a close, because the word
  // before it neither closes a window nor corrects the reference.
  wire signed [TIME_W-1:0] tr_span;
  wire        [RATE_W-1:0] tr_span_scaled;
  wire signed [ DEV_W-1:0] tr_span_rate;
  wire signed [ DEV_W-1:0] tr_dev;
  wire        [TIME_W-1:0] tr_span_mag;
  wire        [ DEV_W-1:0] tr_dev_mag;
  wire                     tr_confirm;
  wire                     tr_track_miss;
  wire                     tr_search_take;
  wire                     tr_search_confirm;

  assign tr_span = tr_time_q - tr_pos;
  assign tr_span_scaled = tr_rtime_q - tr_rpos_q;
  assign tr_span_rate = tr_second_q ?
      {{3{tr_span_scaled[RATE_W-1]}}, tr_span_scaled[RATE_W-1:17]}
      : {{2{tr_span_scaled[RATE_W-1]}}, tr_span_scaled[RATE_W-1:16]};
  assign tr_dev = $signed({2'b00, tr_best_q}) - SYNC_TOTAL - tr_span_rate;
  assign tr_span_mag = tr_span[TIME_W-1] ? -tr_span : tr_span;
  assign tr_dev_mag = tr_dev[DEV_W-1] ? -tr_dev : tr_dev;
  assign tr_confirm = tr_track_close && tr_track_winner &&
      (tr_dev_mag <= {{(DEV_W - COUNT_W) {1'b0}}, tr_cfg_total_tol});
  assign tr_track_miss = tr_track_close && !tr_confirm;
  assign tr_search_take = tr_search_close && (tr_winner || tr_two_syncs || tr_cross);
  assign tr_search_confirm = tr_search_close && tr_cross;

  // FINE EVENT, from the growth of the span per frame
  wire signed [ TIME_W-1:0] tr_growth;
  wire signed [THIRD_W-1:0] tr_growth_ext;
  // The third keeps only the bits above the divide by 256.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [THIRD_W-1:0] tr_growth_85;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ TIME_W-1:0] tr_growth_third;
  wire signed [ TIME_W-1:0] tr_growth_frame;
  wire signed [ TIME_W-1:0] tr_growth_clip;
  wire signed [ TIME_W-1:0] tr_err;
  wire signed [ TIME_W-1:0] tr_dead_wide;
  wire                      tr_event_span;
  wire                      tr_span_wide;
  wire                      tr_strike_event;
  wire                      tr_strike_beside;
  wire                      tr_event;

  assign tr_growth = tr_span - tr_last_span_q;
  assign tr_growth_ext = {{(THIRD_W - TIME_W) {tr_growth[TIME_W-1]}}, tr_growth};
  assign tr_growth_85 = (tr_growth_ext <<< 6) + (tr_growth_ext <<< 4) + (tr_growth_ext <<< 2) +
      tr_growth_ext;
  assign tr_growth_third = {tr_growth_85[THIRD_W-1], tr_growth_85[THIRD_W-1:8]};
  assign tr_growth_frame = (tr_frames_q == FRAMES_MAX) ? tr_growth_third
      : (tr_frames_q == FRAMES_ONE) ? tr_growth : (tr_growth >>> 1);
  assign tr_growth_clip = (tr_growth_frame > EVENT_LIMIT) ? EVENT_LIMIT
      : (tr_growth_frame < -EVENT_LIMIT) ? -EVENT_LIMIT : tr_growth_frame;
  assign tr_err = !tr_refok_q ? tr_cross_err : tr_growth_clip;
  assign tr_dead_wide = $signed({{(TIME_W - 6) {1'b0}}, tr_fine_dead});
  assign tr_event_span = (tr_err > tr_dead_wide) || (tr_err < -tr_dead_wide);
  assign tr_span_wide = (tr_span > tr_dead_wide) || (tr_span < -tr_dead_wide);
  assign tr_strike_event = tr_confirm && tr_plock_block && !tr_held_q && tr_strike_q &&
      tr_span_wide && tr_event_span;
  assign tr_strike_beside = tr_confirm && tr_plock_block && !tr_held_q && tr_strike_q &&
      tr_span_wide && !tr_event_span;
  assign tr_event = ((tr_confirm || tr_search_confirm) && !tr_plock_block && tr_event_span) ||
      tr_strike_event;

  // REFERENCE MOVE IN PHASE LOCK, an eighth of the clipped span
  wire signed [TIME_W-1:0] tr_tol_wide;
  wire signed [MOVE_W-1:0] tr_span_clip;
  wire signed [MOVE_W-1:0] tr_move;
  wire signed [TIME_W-1:0] tr_move_step;
  wire signed [TIME_W-1:0] tr_time_held;
  wire                     tr_in_tol;

  assign tr_tol_wide = $signed({{(TIME_W - COUNT_W) {1'b0}}, tr_cfg_phase_tol});
  assign tr_span_clip = (tr_span > tr_tol_wide) ? tr_tol_wide[MOVE_W-1:0]
      : (tr_span < -tr_tol_wide) ? -tr_tol_wide[MOVE_W-1:0] : tr_span[MOVE_W-1:0];
  assign tr_move = $signed({3'b000, tr_frac_q}) + tr_span_clip;
  assign tr_move_step = {{(TIME_W - MOVE_W + 3) {tr_move[MOVE_W-1]}}, tr_move[MOVE_W-1:3]};
  assign tr_time_held = tr_time_q - FRAME_LESS_WORD - tr_move_step;
  assign tr_in_tol = tr_span_mag <= {{(TIME_W - COUNT_W) {1'b0}}, tr_cfg_phase_tol};

  // GOOD AND BAD SYNCS IN PHASE LOCK
  wire               tr_phase_sync;
  wire [COUNT_W-1:0] tr_good_inc;
  wire [COUNT_W-1:0] tr_bad_inc;
  wire [COUNT_W-1:0] tr_bad_dec;
  wire               tr_slip;

  assign tr_phase_sync = tr_confirm && tr_plock_block && tr_held_q;
  assign tr_good_inc = (tr_good_q == COUNT_MAX) ? COUNT_MAX : tr_good_q + 4'd1;
  assign tr_bad_inc = (tr_bad_q == COUNT_MAX) ? COUNT_MAX : tr_bad_q + 4'd1;
  assign tr_bad_dec = (tr_bad_q == {COUNT_W{1'b0}}) ? {COUNT_W{1'b0}} : tr_bad_q - 4'd1;
  assign tr_slip = tr_phase_sync && !tr_in_tol && (tr_bad_inc >= tr_unlock_count);

  // NEXT LOCK STATE
  wire signed [  TIME_W-1:0] tr_time_ref;
  wire signed [  TIME_W-1:0] tr_time_later;
  wire signed [  TIME_W-1:0] tr_time_cross;
  wire signed [  TIME_W-1:0] tr_time_on;
  reg signed  [  TIME_W-1:0] tr_time_next;
  reg                        tr_refok_next;
  reg         [ COUNT_W-1:0] tr_miss_next;
  reg         [ COUNT_W-1:0] tr_good_next;
  reg         [ COUNT_W-1:0] tr_bad_next;
  reg                        tr_flock_next;
  reg                        tr_plock_next;
  reg                        tr_second_next;
  reg                        tr_held_next;
  reg                        tr_strike_next;
  reg signed  [  TIME_W-1:0] tr_last_span_next;
  reg         [FRAMES_W-1:0] tr_frames_next;
  reg         [  FRAC_W-1:0] tr_frac_next;
  wire        [FRAMES_W-1:0] tr_frames_inc;

  assign tr_frames_inc = (tr_frames_q == FRAMES_MAX) ? FRAMES_MAX : tr_frames_q + 2'd1;

  assign tr_time_ref = tr_pos - FRAME_LESS_WORD;
  assign tr_time_later = $signed({1'b0, tr_later_dist}) - FRAME_LESS_WORD;
  assign tr_time_cross = $signed({1'b0, tr_cross_dist}) - FRAME_LESS_WORD;
  assign tr_time_on = tr_time_q - FRAME_LESS_WORD;

  always @(*) begin
    tr_time_next = tr_time_q;
    tr_refok_next = tr_refok_q;
    tr_miss_next = tr_miss_q;
    tr_good_next = tr_good_q;
    tr_bad_next = tr_bad_q;
    tr_flock_next = tr_freq_lock;
    tr_plock_next = tr_plock_block;
    tr_second_next = tr_second_q;
    tr_held_next = tr_held_q;
    tr_strike_next = tr_strike_q;
    tr_last_span_next = tr_last_span_q;
    tr_frames_next = tr_frames_q;
    tr_frac_next = tr_frac_q;

    if (!tr_refok_q) begin
      if (tr_search_take) begin
        tr_refok_next  = 1'b1;
        tr_second_next = 1'b0;
        tr_time_next   = tr_cross ? tr_time_cross : tr_winner ? tr_time_ref : tr_time_later;
        // A sync one frame after a candidate of the last window confirms at once.
        if (tr_cross) begin
          tr_flock_next = 1'b1;
          tr_miss_next  = {COUNT_W{1'b0}};
        end
      end
    end else if (tr_confirm) begin
      tr_miss_next = {COUNT_W{1'b0}};
      if (!tr_plock_block) begin
        tr_time_next      = tr_time_ref;
        tr_flock_next     = 1'b1;
        tr_second_next    = 1'b0;
        tr_last_span_next = {TIME_W{1'b0}};
        tr_frames_next    = FRAMES_ONE;
      end else if (!tr_held_q) begin
        // First sync in phase lock, the reference is placed on it
        tr_frac_next = {FRAC_W{1'b0}};
        if (!tr_span_wide) begin
          tr_time_next      = tr_time_ref;
          tr_held_next      = 1'b1;
          tr_good_next      = 4'd1;
          tr_strike_next    = 1'b0;
          tr_last_span_next = {TIME_W{1'b0}};
          tr_frames_next    = FRAMES_ONE;
        end else if (!tr_strike_q) begin
          // One wide span can be a sync shifted by a run, so the reference
          // runs on.
          tr_time_next      = tr_time_on;
          tr_strike_next    = 1'b1;
          tr_last_span_next = tr_span;
          tr_frames_next    = FRAMES_ONE;
        end else if (tr_strike_beside) begin
          // The same span again, so the reference sits beside the syncs
          tr_time_next      = tr_time_ref;
          tr_strike_next    = 1'b0;
          tr_last_span_next = {TIME_W{1'b0}};
          tr_frames_next    = FRAMES_ONE;
        end else begin
          // A growing span means that the score passed on a slipping loop,
          // and its growth is a frequency error.
          tr_time_next      = tr_time_ref;
          tr_plock_next     = 1'b0;
          tr_last_span_next = {TIME_W{1'b0}};
          tr_frames_next    = FRAMES_ONE;
        end
      end else begin
        tr_time_next = tr_time_held;
        tr_frac_next = tr_move[FRAC_W-1:0];
        // Bad syncs count up and down, and the gear counts every frame
        tr_good_next = tr_good_inc;
        tr_bad_next = tr_in_tol ? tr_bad_dec : tr_bad_inc;
        tr_last_span_next = tr_in_tol ? {TIME_W{1'b0}} : tr_span;
        tr_frames_next = FRAMES_ONE;

        // Slip, the reference moves to this sync and the frequency is kept
        if (tr_slip) begin
          tr_plock_next     = 1'b0;
          tr_time_next      = tr_time_ref;
          tr_last_span_next = {TIME_W{1'b0}};
        end
      end
    end else if (tr_track_close) begin
      if (tr_freq_lock) begin
        tr_time_next   = tr_time_on;
        tr_miss_next   = (tr_miss_q == COUNT_MAX) ? COUNT_MAX : tr_miss_q + 4'd1;
        tr_frames_next = tr_frames_inc;
        // A frame without a sync in held phase lock still moves the gear on,
        // since the acquisition gains slip the loop at 0.8 Gbit/s.
        if (tr_plock_block && tr_held_q) tr_good_next = tr_good_inc;
      end else if (!tr_second_q) begin
        tr_time_next   = tr_time_on;
        tr_second_next = 1'b1;
        tr_frames_next = tr_frames_inc;
      end else if (tr_track_winner) begin
        // A clear winner that fails dev over two frames becomes the
        // reference, which saves the frames of a new search window.
        tr_time_next      = tr_time_ref;
        tr_second_next    = 1'b0;
        tr_last_span_next = {TIME_W{1'b0}};
        tr_frames_next    = FRAMES_ONE;
      end else begin
        tr_refok_next = 1'b0;
      end
    end else begin
      tr_time_next = tr_time_q + WORD_EIGHTHS;
    end

    // Loss of lock returns the detector to acquisition.
    if (tr_flock_next && (tr_miss_next >= tr_miss_count)) begin
      tr_flock_next = 1'b0;
      tr_miss_next  = {COUNT_W{1'b0}};
      tr_refok_next = 1'b0;
    end
    if (!tr_flock_next) tr_plock_next = 1'b0;
    if (!tr_plock_next) begin
      tr_held_next = 1'b0;
      tr_strike_next = 1'b0;
      tr_frac_next = {FRAC_W{1'b0}};
      tr_good_next = {COUNT_W{1'b0}};
      tr_bad_next = {COUNT_W{1'b0}};
    end
    if (!tr_refok_next) begin
      tr_second_next    = 1'b0;
      tr_last_span_next = {TIME_W{1'b0}};
      tr_frames_next    = FRAMES_ONE;
    end
  end

  // A fine event, or a clear of phase lock by a sync, restarts the score block.
  assign tr_score_restart = tr_event || (tr_plock_block && !tr_plock_next);

  // REFERENCE CORRECTION, due at the third word after the event
  wire [DIST_W-1:0] tr_event_dist;

  assign tr_event_dist = tr_refok_q ? tr_dist_aged : tr_cross_dist;

  wire [WAIT_W-1:0] tr_adj_wait_next;
  wire signed [TIME_W-1:0] tr_time_adj;

  assign tr_adj_wait_next = tr_event ? ADJ_WAIT
      : (tr_adj_wait_q == {WAIT_W{1'b0}}) ? {WAIT_W{1'b0}} : tr_adj_wait_q - 2'd1;
  assign tr_time_adj = (tr_adj_wait_next == 2'd1) ?
      tr_time_next - {{(TIME_W - ADJ_W) {tr_adj_q[ADJ_W-1]}}, tr_adj_q} : tr_time_next;

  // PAIR INTO THE WINDOW
  // A closed window, and a search window restarted by a defect, start empty.
  // The pair of a closing search word enters as if the search went on, and a
  // reference taken there clears the window at the register, which keeps the
  // search decision off the compare and select paths below.
  wire                      tr_closed;
  wire                      tr_in_window;
  wire                      tr_enter;
  wire                      tr_fresh;
  wire signed [ TIME_W-1:0] tr_pair_span;
  wire        [TOTAL_W-1:0] tr_base_best;
  wire        [ RANK_W-1:0] tr_base_rank;
  wire        [ RANK_W-1:0] tr_base_runner;
  wire        [TOTAL_W-1:0] tr_base_rtotal;
  wire        [ DIST_W-1:0] tr_base_rdist;
  wire                      tr_base_rwide;
  wire                      tr_base_rnext;
  wire        [ DIST_W-1:0] tr_base_dist;
  wire                      tr_base_wide;
  wire                      tr_base_narrow;
  wire                      tr_base_last;
  wire                      tr_base_tie;
  wire                      tr_base_bnext;
  wire                      tr_base_wdef;
  wire                      tr_beside;
  wire                      tr_tie;
  wire                      tr_greater;
  wire                      tr_refuse;

  assign tr_closed = tr_search_close || tr_track_close;
  assign tr_pair_span = tr_time_q - $signed({{(TIME_W - PDIST_W) {1'b0}}, tr_pair_dist_s3});
  assign tr_in_window = (tr_pair_span <= tr_width) && (tr_pair_span >= -tr_width);
  assign tr_enter = tr_pair_s3 && tr_pair_eligible_s3 &&
      (tr_refok_q ? (!tr_track_close && tr_in_window) : !tr_defect_s3);
  assign tr_fresh = tr_closed || (!tr_refok_q && tr_defect_s3);

  assign tr_base_best = tr_fresh ? {TOTAL_W{1'b0}} : tr_best_q;
  assign tr_base_rank = tr_fresh ? {RANK_W{1'b0}} : tr_brank_q;
  assign tr_base_runner = tr_fresh ? {RANK_W{1'b0}} : tr_runner_q;
  assign tr_base_rtotal = tr_fresh ? {TOTAL_W{1'b0}} : tr_rtotal_q;
  assign tr_base_rdist = tr_fresh ? {DIST_W{1'b0}} : tr_rdist_aged;
  assign tr_base_rwide = !tr_fresh && tr_rwide_q;
  assign tr_base_rnext = !tr_fresh && tr_rnext_q;
  assign tr_base_dist = tr_fresh ? {DIST_W{1'b0}} : tr_dist_aged;
  assign tr_base_wide = !tr_fresh && tr_bwide_q;
  assign tr_base_narrow = !tr_fresh && tr_bnarrow_q;
  assign tr_base_last = !tr_fresh && tr_blast_q;
  assign tr_base_tie = !tr_fresh && tr_btie_q;
  assign tr_base_bnext = !tr_fresh && tr_bnext_q;
  assign tr_base_wdef = !tr_fresh && tr_wdef_q;
  assign tr_beside = tr_pair_neighbour_s3 && tr_base_last;
  // A tie between neighbours keeps the later pair, since the run before a
  // sync is mostly 8T, and leaves the window without a clear winner.
  assign tr_tie = tr_beside && (tr_pair_rank_s3 == tr_base_rank);
  assign tr_greater = (tr_pair_rank_s3 > tr_base_rank) || tr_tie;
  // A neighbour over the run limit after the best is mostly the sync itself,
  // so the best is the 8T-9T pair one run early and is kept from the
  // cross-window rule.
  assign tr_refuse = tr_pair_s3 && !tr_pair_eligible_s3 && tr_beside &&
      (!tr_refok_q || tr_in_window);

  reg [TOTAL_W-1:0] tr_best_next;
  reg [ RANK_W-1:0] tr_brank_next;
  reg [ RANK_W-1:0] tr_runner_next;
  reg [TOTAL_W-1:0] tr_rtotal_next;
  reg [ DIST_W-1:0] tr_rdist_next;
  reg               tr_rwide_next;
  reg               tr_rnext_next;
  reg [ DIST_W-1:0] tr_bdist_next;
  reg               tr_bwide_next;
  reg               tr_bnarrow_next;
  reg               tr_blast_next;
  reg               tr_btie_next;
  reg               tr_bnext_next;
  reg               tr_wdef_next;

  always @(*) begin
    tr_best_next    = tr_base_best;
    tr_brank_next   = tr_base_rank;
    tr_runner_next  = tr_base_runner;
    tr_rtotal_next  = tr_base_rtotal;
    tr_rdist_next   = tr_base_rdist;
    tr_rwide_next   = tr_base_rwide;
    tr_rnext_next   = tr_base_rnext;
    tr_bdist_next   = tr_base_dist;
    tr_bwide_next   = tr_base_wide;
    tr_bnarrow_next = tr_base_narrow;
    tr_blast_next   = tr_base_last && !tr_pair_s3;
    tr_btie_next    = tr_base_tie;
    tr_bnext_next   = tr_base_bnext || tr_refuse;
    tr_wdef_next    = tr_base_wdef;

    if (tr_enter) begin
      if (tr_greater) begin
        tr_best_next    = tr_pair_total_s3;
        tr_brank_next   = tr_pair_rank_s3;
        tr_bdist_next   = {{(DIST_W - PDIST_W) {1'b0}}, tr_pair_dist_s3};
        tr_bwide_next   = tr_pair_wide_s3;
        tr_bnarrow_next = tr_pair_narrow_s3;
        tr_blast_next   = 1'b1;
        tr_btie_next    = tr_tie;
        tr_bnext_next   = 1'b0;
        if (!tr_beside) begin
          tr_runner_next = tr_base_rank;
          tr_rtotal_next = tr_base_best;
          tr_rdist_next  = tr_base_dist;
          tr_rwide_next  = tr_base_wide;
          tr_rnext_next  = tr_base_bnext;
        end
      end else if (!tr_beside && (tr_pair_rank_s3 > tr_base_runner)) begin
        tr_runner_next = tr_pair_rank_s3;
        tr_rtotal_next = tr_pair_total_s3;
        tr_rdist_next  = {{(DIST_W - PDIST_W) {1'b0}}, tr_pair_dist_s3};
        tr_rwide_next  = tr_pair_wide_s3;
        tr_rnext_next  = 1'b0;
      end
    end

    // A defect word costs the tracking window its sync.
    if (tr_refok_q && !tr_closed && (tr_time_q >= -tr_width) && tr_defect_s3) begin
      tr_wdef_next = 1'b1;
    end
  end

  // SCALED TIMES
  // The constant multiply by 611 is shift-adds from registers, off the close path.
  function automatic [RATE_W-1:0] rate_scaled;
    input [RATE_W-1:0] value;
    begin
      rate_scaled = ((value << 9) + (value << 6)) + ((value << 5) + (value << 1)) + value;
    end
  endfunction

  wire              tr_take_pair;
  wire [RATE_W-1:0] tr_rtime_next;
  wire [RATE_W-1:0] tr_rpair;
  wire [RATE_W-1:0] tr_rpos_next;

  assign tr_take_pair = tr_enter && tr_greater;
  assign tr_rtime_next = rate_scaled(
      {{(RATE_W - TIME_W) {tr_time_q[TIME_W-1]}}, tr_time_q}
  ) + RATE_WORD;
  assign tr_rpair = rate_scaled({{(RATE_W - PDIST_W) {1'b0}}, tr_pair_dist_s3}) + RATE_WORD;
  assign tr_rpos_next = tr_search_take ? RATE_WORD : tr_take_pair ? tr_rpair
      : tr_fresh ? RATE_WORD : (tr_dist_aged > DIST_MAX - DIST_STEP) ? RATE_MAX
      : tr_rpos_q + RATE_WORD;

  // SEARCH WINDOW LENGTH
  wire [WORDS_W-1:0] tr_swords_next;

  assign tr_swords_next = (tr_refok_q || tr_defect_s3 || tr_search_take) ? {WORDS_W{1'b0}}
      : tr_search_close ? {{(WORDS_W - 1) {1'b0}}, 1'b1} : tr_swords_q + 1'b1;

  // CANDIDATES KEPT FOR THE NEXT SEARCH WINDOW
  wire tr_prev_keep;
  wire tr_prev_next;

  assign tr_prev_keep = tr_search_close && !tr_search_take && !tr_defect_s3;
  assign tr_prev_next = tr_search_close ? tr_prev_keep : tr_prev_q && !tr_refok_q && !tr_defect_s3;

  // STAGE 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_refok_q      <= 1'b0;
      tr_swords_q     <= {WORDS_W{1'b0}};
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_last_span_q  <= {TIME_W{1'b0}};
      tr_frames_q     <= FRAMES_ONE;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
      tr_best_q       <= {TOTAL_W{1'b0}};
      tr_brank_q      <= {RANK_W{1'b0}};
      tr_bdist_q      <= {DIST_W{1'b0}};
      tr_bwide_q      <= 1'b0;
      tr_bnarrow_q    <= 1'b0;
      tr_blast_q      <= 1'b0;
      tr_btie_q       <= 1'b0;
      tr_bnext_q      <= 1'b0;
      tr_runner_q     <= {RANK_W{1'b0}};
      tr_rtotal_q     <= {TOTAL_W{1'b0}};
      tr_rdist_q      <= {DIST_W{1'b0}};
      tr_rwide_q      <= 1'b0;
      tr_rnext_q      <= 1'b0;
      tr_wdef_q       <= 1'b0;
      tr_adj_err_q    <= {SPAN_W{1'b0}};
      tr_adj_lag_q    <= {LAGGED_W{1'b0}};
      tr_adj_wait_q   <= {WAIT_W{1'b0}};
      tr_prev_q       <= 1'b0;
      tr_prev_bdist_q <= {DIST_W{1'b0}};
      tr_prev_bwide_q <= 1'b0;
      tr_prev_rdist_q <= {DIST_W{1'b0}};
      tr_prev_rwide_q <= 1'b0;
      tr_rtime_q      <= {RATE_W{1'b0}};
      tr_rpos_q       <= RATE_WORD;
    end else if (!regs_enable) begin
      tr_refok_q      <= 1'b0;
      tr_swords_q     <= {WORDS_W{1'b0}};
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_last_span_q  <= {TIME_W{1'b0}};
      tr_frames_q     <= FRAMES_ONE;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
      tr_best_q       <= {TOTAL_W{1'b0}};
      tr_brank_q      <= {RANK_W{1'b0}};
      tr_bdist_q      <= {DIST_W{1'b0}};
      tr_bwide_q      <= 1'b0;
      tr_bnarrow_q    <= 1'b0;
      tr_blast_q      <= 1'b0;
      tr_btie_q       <= 1'b0;
      tr_bnext_q      <= 1'b0;
      tr_runner_q     <= {RANK_W{1'b0}};
      tr_rtotal_q     <= {TOTAL_W{1'b0}};
      tr_rdist_q      <= {DIST_W{1'b0}};
      tr_rwide_q      <= 1'b0;
      tr_rnext_q      <= 1'b0;
      tr_wdef_q       <= 1'b0;
      tr_adj_err_q    <= {SPAN_W{1'b0}};
      tr_adj_lag_q    <= {LAGGED_W{1'b0}};
      tr_adj_wait_q   <= {WAIT_W{1'b0}};
      tr_prev_q       <= 1'b0;
      tr_prev_bdist_q <= {DIST_W{1'b0}};
      tr_prev_bwide_q <= 1'b0;
      tr_prev_rdist_q <= {DIST_W{1'b0}};
      tr_prev_rwide_q <= 1'b0;
      tr_rtime_q      <= {RATE_W{1'b0}};
      tr_rpos_q       <= RATE_WORD;
    end else if (tr_valid_s3) begin
      tr_refok_q      <= tr_refok_next;
      tr_swords_q     <= tr_swords_next;
      tr_time_q       <= tr_time_adj;
      tr_miss_q       <= tr_miss_next;
      tr_good_q       <= tr_good_next;
      tr_bad_q        <= tr_bad_next;
      tr_second_q     <= tr_second_next;
      tr_held_q       <= tr_held_next;
      tr_strike_q     <= tr_strike_next;
      tr_last_span_q  <= tr_last_span_next;
      tr_frames_q     <= tr_frames_next;
      tr_frac_q       <= tr_frac_next;
      tr_freq_lock    <= tr_flock_next;
      tr_phase_lock   <= tr_plock_next;
      tr_event_s4     <= tr_event;
      tr_event_err_s4 <= tr_err[SPAN_W-1:0];
      tr_freq_lost_s4 <= tr_freq_lock && !tr_flock_next;
      tr_adj_wait_q   <= tr_adj_wait_next;
      tr_rtime_q      <= tr_rtime_next;
      tr_rpos_q       <= tr_rpos_next;

      // A reference taken by a search window starts the tracking window empty.
      if (tr_search_take) begin
        tr_best_q    <= {TOTAL_W{1'b0}};
        tr_brank_q   <= {RANK_W{1'b0}};
        tr_bdist_q   <= {DIST_W{1'b0}};
        tr_bwide_q   <= 1'b0;
        tr_bnarrow_q <= 1'b0;
        tr_blast_q   <= 1'b0;
        tr_btie_q    <= 1'b0;
        tr_bnext_q   <= 1'b0;
        tr_runner_q  <= {RANK_W{1'b0}};
        tr_rtotal_q  <= {TOTAL_W{1'b0}};
        tr_rdist_q   <= {DIST_W{1'b0}};
        tr_rwide_q   <= 1'b0;
        tr_rnext_q   <= 1'b0;
        tr_wdef_q    <= 1'b0;
      end else begin
        tr_best_q    <= tr_best_next;
        tr_brank_q   <= tr_brank_next;
        tr_bdist_q   <= tr_bdist_next;
        tr_bwide_q   <= tr_bwide_next;
        tr_bnarrow_q <= tr_bnarrow_next;
        tr_blast_q   <= tr_blast_next;
        tr_btie_q    <= tr_btie_next;
        tr_bnext_q   <= tr_bnext_next;
        tr_runner_q  <= tr_runner_next;
        tr_rtotal_q  <= tr_rtotal_next;
        tr_rdist_q   <= tr_rdist_next;
        tr_rwide_q   <= tr_rwide_next;
        tr_rnext_q   <= tr_rnext_next;
        tr_wdef_q    <= tr_wdef_next;
      end

      tr_prev_q <= tr_prev_next;
      // A flagged candidate is kept as not wide.
      if (tr_prev_keep) begin
        tr_prev_bdist_q <= tr_dist_aged;
        tr_prev_bwide_q <= tr_bwide_q && !tr_bnext_q;
        tr_prev_rdist_q <= tr_rdist_aged;
        tr_prev_rwide_q <= tr_rwide_q && !tr_rnext_q;
      end
      if (tr_event) begin
        tr_adj_err_q <= tr_err[SPAN_W-1:0];
        tr_adj_lag_q <= ({{(LAGGED_W - DIST_W) {1'b0}}, tr_event_dist} + CORRECTION_LAG) *
            EVENT_SCALE;
      end
    end
  end

  // The product settles one cycle after the event, before the correction is due.
  // Its low 24 bits are the fraction that the shift drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] tr_adj_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tr_adj_prod = tr_adj_err_q * $signed({1'b0, tr_adj_lag_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_adj_q <= {ADJ_W{1'b0}};
    end else begin
      tr_adj_q <= tr_adj_prod[PROD_W-1:24];
    end
  end

  // FLYWHEEL MISS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_sync_miss <= 1'b0;
    end else begin
      tr_sync_miss <= regs_enable && tr_valid_s3 && tr_track_miss && tr_freq_lock;
    end
  end

endmodule
