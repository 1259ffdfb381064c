// Sync spacing, fine events, reference correction and the lock detector.
module ag_tr_sync (
    clk,
    rst_n,
    regs_enable,
    tr_cfg_total_tol,
    tr_cfg_phase_tol,
    tr_cfg_fine_dead,
    tr_cfg_unlock_count,
    tr_cfg_miss_count,
    tr_valid_s3,
    tr_search_close,
    tr_search_take,
    tr_winner,
    tr_track_winner,
    tr_cross,
    tr_cross_best,
    tr_cross_err,
    tr_cross_dist,
    tr_later_dist,
    tr_later_total,
    tr_best,
    tr_dist_aged,
    tr_rdist_aged,
    tr_dist_kept,
    tr_take_pair,
    tr_pair_span,
    tr_rpos,
    tr_near_fits,
    tr_near_dist,
    tr_block_pass,
    tr_block_fail,
    tr_refok,
    tr_time,
    tr_second,
    tr_track_close,
    tr_score_restart,
    tr_miss_clear,
    tr_event_s4,
    tr_event_err_s4,
    tr_freq_lost_s4,
    tr_freq_lock,
    tr_score_lock,
    tr_phase_acquired,
    tr_phase_settled,
    tr_sync_miss
);

  `include "ag_defs.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  localparam integer TOTAL_W = AG_TR_TOTAL_W;
  localparam integer TIME_W = 16;  // signed sync timer, eighths
  localparam integer SPAN_W = 12;  // fine event error, -1024 to 1024
  localparam integer DEV_W = 12;
  localparam integer COUNT_W = 4;
  localparam integer DIST_W = 15;  // winner to the next word, saturates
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
  localparam signed [TIME_W-1:0] WORD_EIGHTHS = 16'sd32;
  localparam signed [TIME_W-1:0] FRAME_LESS_WORD = 16'sd15424;  // 15456 - 32
  localparam signed [TIME_W-1:0] WINDOW = 16'sd1024;
  localparam signed [TIME_W-1:0] WINDOW_TWO = 16'sd2048;  // sync sought at two frames
  localparam signed [TIME_W-1:0] WINDOW_LAG = 16'sd128;  // a pair ends this far after its point
  localparam signed [DEV_W-1:0] SYNC_TOTAL = 12'sd144;  // 18T in eighths
  localparam integer RATE_W = TIME_W + 10;  // eighths times 611, 2^16 * 144 / 15456 rounded
  localparam [RATE_W-1:0] RATE_WORD = 26'd19552;  // 32 * 611
  localparam [LAGGED_W-1:0] CORRECTION_LAG = 27'd604;  // fine event to the sampling, eighths
  localparam [LAGGED_W-1:0] EVENT_SCALE = 27'd1085;  // 2^24 / 15456, rounded
  localparam [DIST_W-1:0] SETTLE_DIST = 15'd7728;  // half a frame
  localparam [WAIT_W-1:0] ADJ_WAIT = 2'd3;
  localparam [WAIT_W-1:0] ADJ_DUE = 2'd2;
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
  input wire tr_valid_s3;
  input wire tr_search_close;
  input wire tr_search_take;
  input wire tr_winner;
  input wire tr_track_winner;
  input wire tr_cross;
  input wire tr_cross_best;
  input wire [TIME_W-1:0] tr_cross_err;  // signed
  input wire [DIST_W-1:0] tr_cross_dist;
  input wire [DIST_W-1:0] tr_later_dist;
  input wire [TOTAL_W-1:0] tr_later_total;
  input wire [TOTAL_W-1:0] tr_best;
  input wire [DIST_W-1:0] tr_dist_aged;
  input wire [DIST_W-1:0] tr_rdist_aged;
  input wire [DIST_W-1:0] tr_dist_kept;
  input wire tr_take_pair;
  input wire [TIME_W-1:0] tr_pair_span;  // signed
  input wire [RATE_W-1:0] tr_rpos;
  input wire tr_near_fits;
  input wire [DIST_W-1:0] tr_near_dist;
  input wire tr_block_pass;
  input wire tr_block_fail;
  output wire tr_refok;
  output wire [TIME_W-1:0] tr_time;  // signed
  output wire tr_second;
  output wire tr_track_close;
  output wire tr_score_restart;
  output wire tr_miss_clear;
  output reg tr_event_s4;
  output reg signed [SPAN_W-1:0] tr_event_err_s4;
  output reg tr_freq_lost_s4;
  output reg tr_freq_lock;
  output reg tr_score_lock;  // plock, from the score block until a slip or a loss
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
  reg signed [  TIME_W-1:0] tr_time_q;  // t of the next word
  reg        [ COUNT_W-1:0] tr_miss_q;
  reg        [ COUNT_W-1:0] tr_good_q;
  reg        [ COUNT_W-1:0] tr_bad_q;
  reg                       tr_second_q;
  reg                       tr_held_q;
  reg                       tr_strike_q;  // one wide span seen before the reference is held
  reg                       tr_settle_q;  // the next tracking window only places the reference
  reg                       tr_unchecked_q;  // no spacing has confirmed the reference pair
  reg        [ TOTAL_W-1:0] tr_ref_total_q;
  reg signed [  TIME_W-1:0] tr_last_span_q;  // span of the last sync the reference ran on past
  reg        [FRAMES_W-1:0] tr_frames_q;  // frames since that sync or the last placement
  reg        [  FRAC_W-1:0] tr_frac_q;

  // SPAN AND GROWTH, one word ahead
  reg signed [  TIME_W-1:0] tr_span_q;
  reg signed [  SPAN_W-1:0] tr_growth_q;  // clipped growth per frame
  reg                       tr_span_wide_q;
  reg                       tr_grow_wide_q;

  reg        [  RATE_W-1:0] tr_rtime_q;  // t of the next word plus one word, times 611

  // REFERENCE CORRECTION
  reg        [LAGGED_W-1:0] tr_adj_lag_q;
  reg signed [   ADJ_W-1:0] tr_adj_q;
  reg        [  WAIT_W-1:0] tr_adj_wait_q;

  assign tr_refok = tr_refok_q;
  assign tr_time = tr_time_q;
  assign tr_second = tr_second_q;
  assign tr_miss_clear = tr_miss_q == {COUNT_W{1'b0}};

  // Gears from the good syncs before the word, which are zero without phase lock
  assign tr_phase_acquired = tr_good_q >= ACQUIRED_COUNT;
  assign tr_phase_settled = tr_good_q >= SETTLED_COUNT;

  // PHASE LOCK AFTER THE SCORE BLOCK OF THE WORD
  wire tr_plock_block;

  assign tr_plock_block = !tr_block_fail && ((tr_block_pass && tr_freq_lock) || tr_score_lock);

  // TRACKING WINDOW CLOSE
  wire signed [TIME_W-1:0] tr_width;
  wire signed [TIME_W-1:0] tr_pos;

  assign tr_width = tr_second_q ? WINDOW_TWO : WINDOW;
  assign tr_pos = $signed({1'b0, tr_dist_aged});
  assign tr_track_close = tr_refok_q && (tr_time_q > tr_width + WINDOW_LAG);

  // SPAN AND GROWTH OF THE NEXT WORD
  // A tracking window closes only on a word after one that moved t on by a
  // word and corrected nothing, so the span of the close is the span of the
  // pair taken on the word before or of the maximum kept there. Both are
  // carried through growth, clip and dead zone, and the registers take one.
  function automatic signed [TIME_W-1:0] growth_clipped;
    input signed [TIME_W-1:0] growth;
    input [FRAMES_W-1:0] frames;
    reg signed [THIRD_W-1:0] growth_ext;
    reg signed [THIRD_W-1:0] growth_85;
    reg signed [ TIME_W-1:0] growth_third;
    reg signed [ TIME_W-1:0] growth_frame;
    begin
      growth_ext = {{(THIRD_W - TIME_W) {growth[TIME_W-1]}}, growth};
      growth_85 = (growth_ext <<< 6) + (growth_ext <<< 4) + (growth_ext <<< 2) + growth_ext;
      // A third is 85/256, the bits above the divide by 256.
      growth_third = {growth_85[THIRD_W-1], growth_85[THIRD_W-1:8]};
      growth_frame = (frames == FRAMES_MAX) ? growth_third
          : (frames == FRAMES_ONE) ? growth : (growth >>> 1);
      growth_clipped = (growth_frame > EVENT_LIMIT) ? EVENT_LIMIT
          : (growth_frame < -EVENT_LIMIT) ? -EVENT_LIMIT : growth_frame;
    end
  endfunction

  function automatic outside;
    input signed [TIME_W-1:0] value;
    input signed [TIME_W-1:0] limit;
    begin
      outside = (value > limit) || (value < -limit);
    end
  endfunction

  wire signed [TIME_W-1:0] tr_span_take;
  wire signed [TIME_W-1:0] tr_span_keep;
  wire signed [TIME_W-1:0] tr_growth_take;
  wire signed [TIME_W-1:0] tr_growth_keep;
  wire signed [TIME_W-1:0] tr_dead_wide;
  wire signed [TIME_W-1:0] tr_span_next;
  wire signed [SPAN_W-1:0] tr_growth_next;
  wire                     tr_span_wide_next;
  wire                     tr_grow_wide_next;

  assign tr_span_take = tr_pair_span;
  assign tr_span_keep = tr_time_q - $signed({1'b0, tr_dist_kept});
  assign tr_growth_take = growth_clipped(tr_span_take - tr_last_span_q, tr_frames_q);
  assign tr_growth_keep = growth_clipped(tr_span_keep - tr_last_span_q, tr_frames_q);
  assign tr_dead_wide = $signed({{(TIME_W - 6) {1'b0}}, tr_fine_dead});
  assign tr_span_next = tr_take_pair ? tr_span_take : tr_span_keep;
  assign tr_growth_next = tr_take_pair ? tr_growth_take[SPAN_W-1:0] : tr_growth_keep[SPAN_W-1:0];
  assign tr_span_wide_next = tr_take_pair ? outside(
      tr_span_take, tr_dead_wide
  ) : outside(
      tr_span_keep, tr_dead_wide
  );
  assign tr_grow_wide_next = tr_take_pair ? outside(
      tr_growth_take, tr_dead_wide
  ) : outside(
      tr_growth_keep, tr_dead_wide
  );

  // SPACING AND LENGTH CHECK, over one frame or two
  // A winner of a tracking window lies within 2048 of t, so the span fits.
  // dev takes the span times 611 from the scaled registers, which hold t and
  // the winner one word ahead. That holds at a close, because the word
  // before it neither closes a window nor corrects the reference.
  wire signed [TIME_W-1:0] tr_span;
  wire        [RATE_W-1:0] tr_span_scaled;
  wire signed [ DEV_W-1:0] tr_span_rate;
  wire signed [ DEV_W-1:0] tr_dev;
  wire signed [ DEV_W-1:0] tr_ref_dev;
  wire signed [ DEV_W-1:0] tr_total_tol;
  wire        [TIME_W-1:0] tr_span_mag;
  wire                     tr_winner_fits;
  wire                     tr_ref_fits;
  wire                     tr_replace;
  wire                     tr_confirm;
  wire                     tr_track_miss;
  wire                     tr_search_confirm;

  assign tr_span = tr_span_q;
  assign tr_span_scaled = tr_rtime_q - tr_rpos;
  assign tr_span_rate = tr_second_q ?
      {{3{tr_span_scaled[RATE_W-1]}}, tr_span_scaled[RATE_W-1:17]}
      : {{2{tr_span_scaled[RATE_W-1]}}, tr_span_scaled[RATE_W-1:16]};
  assign tr_dev = $signed({2'b00, tr_best}) - SYNC_TOTAL - tr_span_rate;
  assign tr_ref_dev = $signed({2'b00, tr_ref_total_q}) - SYNC_TOTAL - tr_span_rate;
  assign tr_total_tol = $signed({{(DEV_W - COUNT_W) {1'b0}}, tr_cfg_total_tol});
  assign tr_span_mag = tr_span[TIME_W-1] ? -tr_span : tr_span;
  assign tr_winner_fits = tr_track_close && tr_track_winner && (tr_dev <= tr_total_tol) &&
      (tr_dev >= -tr_total_tol);

  // A reference that no spacing has confirmed must fit the span too, or it
  // was a data pair and the winner takes its place.
  assign tr_ref_fits = !tr_unchecked_q || ((tr_ref_dev <= tr_total_tol) &&
      (tr_ref_dev >= -tr_total_tol));
  assign tr_confirm = tr_winner_fits && tr_ref_fits;
  assign tr_replace = tr_winner_fits && !tr_ref_fits;
  assign tr_search_confirm = tr_search_close && tr_cross;

  // NEAR CHECK
  // The first sync in phase lock is taken near the expected point ahead of
  // every other rule of the close, so a tie, the margin or a run outside the
  // narrow band does not cost it a frame.
  wire                     tr_near_take;
  wire signed [TIME_W-1:0] tr_time_near;

  assign tr_near_take = tr_track_close && tr_near_fits && tr_plock_block && !tr_held_q &&
      !tr_strike_q && !tr_settle_q;
  assign tr_time_near = $signed({1'b0, tr_near_dist}) - FRAME_LESS_WORD;
  assign tr_track_miss = tr_track_close && !tr_confirm && !tr_near_take;

  // FINE EVENT, from the growth of the span per frame
  wire signed [SPAN_W-1:0] tr_err;
  wire                     tr_cross_wide;
  wire                     tr_event_span;
  wire                     tr_span_wide;
  wire                     tr_strike_event;
  wire                     tr_strike_beside;
  wire                     tr_event;

  assign tr_err = !tr_refok_q ? tr_cross_err[SPAN_W-1:0] : tr_growth_q;
  assign tr_cross_wide = outside(tr_cross_err, tr_dead_wide);
  assign tr_event_span = !tr_refok_q ? tr_cross_wide : tr_grow_wide_q;
  assign tr_span_wide = tr_span_wide_q;
  assign tr_strike_event = tr_confirm && !tr_near_take && !tr_settle_q && tr_plock_block &&
      !tr_held_q && tr_strike_q && tr_span_wide && tr_event_span;
  assign tr_strike_beside = tr_confirm && tr_plock_block && !tr_held_q && tr_strike_q &&
      tr_span_wide && !tr_event_span;
  assign tr_event = (((tr_confirm && !tr_settle_q) || tr_search_confirm) && !tr_plock_block &&
      tr_event_span) || tr_strike_event;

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
  reg                        tr_settle_next;
  reg                        tr_unchecked_next;
  reg         [ TOTAL_W-1:0] tr_ref_total_next;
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
    tr_settle_next = tr_settle_q;
    tr_unchecked_next = tr_unchecked_q;
    tr_ref_total_next = tr_ref_total_q;
    tr_last_span_next = tr_last_span_q;
    tr_frames_next = tr_frames_q;
    tr_frac_next = tr_frac_q;

    if (!tr_refok_q) begin
      if (tr_search_take) begin
        tr_refok_next = 1'b1;
        tr_second_next = 1'b0;
        tr_time_next = tr_cross ? tr_time_cross : tr_winner ? tr_time_ref : tr_time_later;
        tr_unchecked_next = !tr_cross;
        tr_ref_total_next = tr_winner ? tr_best : tr_later_total;
        // A sync one frame after a candidate of the last window confirms at once.
        if (tr_cross) begin
          tr_flock_next = 1'b1;
          tr_miss_next = {COUNT_W{1'b0}};
          // Variant A settles from any distance, because its correction
          // reaches the sampling sooner than adj allows for.
          tr_settle_next = tr_event && ((VARIANT == AG_VARIANT_A) || (tr_cross_dist > SETTLE_DIST));
        end
      end
    end else if (tr_near_take) begin
      tr_time_next      = tr_time_near;
      tr_miss_next      = {COUNT_W{1'b0}};
      tr_held_next      = 1'b1;
      tr_good_next      = 4'd1;
      tr_strike_next    = 1'b0;
      tr_settle_next    = 1'b0;
      tr_unchecked_next = 1'b0;
      tr_last_span_next = {TIME_W{1'b0}};
      tr_frames_next    = FRAMES_ONE;
      tr_frac_next      = {FRAC_W{1'b0}};
    end else if (tr_replace) begin
      tr_time_next      = tr_time_ref;
      tr_second_next    = 1'b0;
      tr_settle_next    = 1'b0;
      tr_ref_total_next = tr_best;
      tr_last_span_next = {TIME_W{1'b0}};
      tr_frames_next    = FRAMES_ONE;
    end else if (tr_confirm) begin
      tr_miss_next = {COUNT_W{1'b0}};
      tr_settle_next = 1'b0;
      tr_unchecked_next = 1'b0;
      // The correction of a cross-window event can land after most of the
      // frame to this sync, so its span measures no rate and only places
      // the reference.
      if (!tr_plock_block || tr_settle_q) begin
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
      tr_settle_next = 1'b0;
      tr_unchecked_next = 1'b0;
      if (tr_freq_lock) begin
        tr_time_next   = tr_time_on;
        tr_miss_next   = (tr_miss_q == COUNT_MAX) ? COUNT_MAX : tr_miss_q + 4'd1;
        tr_frames_next = tr_frames_inc;
        // A frame without a sync in held phase lock still moves the gear on,
        // since the acquisition gains slip the loop at 0.8 Gbit/s.
        if (tr_plock_block && tr_held_q) tr_good_next = tr_good_inc;
      end else if (!tr_second_q) begin
        tr_time_next      = tr_time_on;
        tr_second_next    = 1'b1;
        tr_frames_next    = tr_frames_inc;
        tr_unchecked_next = tr_unchecked_q;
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
      tr_settle_next    = 1'b0;
      tr_unchecked_next = 1'b0;
      tr_last_span_next = {TIME_W{1'b0}};
      tr_frames_next    = FRAMES_ONE;
    end
  end

  // SCALED TIME
  // The constant multiply by 611 is shift-adds from registers, off the close path.
  function automatic [RATE_W-1:0] rate_scaled;
    input [RATE_W-1:0] value;
    begin
      rate_scaled = ((value << 9) + (value << 6)) + ((value << 5) + (value << 1)) + value;
    end
  endfunction

  wire [RATE_W-1:0] tr_rtime_next;

  assign tr_rtime_next = rate_scaled(
      {{(RATE_W - TIME_W) {tr_time_q[TIME_W-1]}}, tr_time_q}
  ) + RATE_WORD;

  // A fine event, or a clear of phase lock by a sync, restarts the score block.
  assign tr_score_restart = tr_event || (tr_plock_block && !tr_plock_next);

  // REFERENCE CORRECTION, due at the third word after the event
  // The correction falls in an open window, where t moves on by one word, so
  // the corrected time is formed beside the lock decision.
  wire [WAIT_W-1:0] tr_adj_wait_next;
  wire signed [TIME_W-1:0] tr_time_corrected;
  wire signed [TIME_W-1:0] tr_time_adj;

  assign tr_adj_wait_next = tr_event ? ADJ_WAIT
      : (tr_adj_wait_q == {WAIT_W{1'b0}}) ? {WAIT_W{1'b0}} : tr_adj_wait_q - 2'd1;
  assign tr_time_corrected = tr_time_q + WORD_EIGHTHS -
      {{(TIME_W - ADJ_W) {tr_adj_q[ADJ_W-1]}}, tr_adj_q};
  assign tr_time_adj = (tr_adj_wait_q == ADJ_DUE) ? tr_time_corrected : tr_time_next;

  // The lag of both candidates is formed on every word from registered
  // distances, and the event word picks one.
  wire [LAGGED_W-1:0] tr_lag_best;
  wire [LAGGED_W-1:0] tr_lag_runner;
  wire [LAGGED_W-1:0] tr_lag_next;

  function automatic [LAGGED_W-1:0] event_lag;
    input [DIST_W-1:0] distance;
    begin
      event_lag = ({{(LAGGED_W - DIST_W) {1'b0}}, distance} + CORRECTION_LAG) * EVENT_SCALE;
    end
  endfunction

  assign tr_lag_best   = event_lag(tr_dist_aged);
  assign tr_lag_runner = event_lag(tr_rdist_aged);
  assign tr_lag_next   = (tr_refok_q || tr_cross_best) ? tr_lag_best : tr_lag_runner;

  // STAGE 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_refok_q      <= 1'b0;
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_settle_q     <= 1'b0;
      tr_unchecked_q  <= 1'b0;
      tr_ref_total_q  <= {TOTAL_W{1'b0}};
      tr_last_span_q  <= {TIME_W{1'b0}};
      tr_frames_q     <= FRAMES_ONE;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_score_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
      tr_span_q       <= {TIME_W{1'b0}};
      tr_growth_q     <= {SPAN_W{1'b0}};
      tr_span_wide_q  <= 1'b0;
      tr_grow_wide_q  <= 1'b0;
      tr_adj_lag_q    <= {LAGGED_W{1'b0}};
      tr_adj_wait_q   <= {WAIT_W{1'b0}};
      tr_rtime_q      <= {RATE_W{1'b0}};
    end else if (!regs_enable) begin
      tr_refok_q      <= 1'b0;
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_settle_q     <= 1'b0;
      tr_unchecked_q  <= 1'b0;
      tr_ref_total_q  <= {TOTAL_W{1'b0}};
      tr_last_span_q  <= {TIME_W{1'b0}};
      tr_frames_q     <= FRAMES_ONE;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_score_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
      tr_span_q       <= {TIME_W{1'b0}};
      tr_growth_q     <= {SPAN_W{1'b0}};
      tr_span_wide_q  <= 1'b0;
      tr_grow_wide_q  <= 1'b0;
      tr_adj_lag_q    <= {LAGGED_W{1'b0}};
      tr_adj_wait_q   <= {WAIT_W{1'b0}};
      tr_rtime_q      <= {RATE_W{1'b0}};
    end else if (tr_valid_s3) begin
      tr_refok_q      <= tr_refok_next;
      tr_time_q       <= tr_time_adj;
      tr_miss_q       <= tr_miss_next;
      tr_good_q       <= tr_good_next;
      tr_bad_q        <= tr_bad_next;
      tr_second_q     <= tr_second_next;
      tr_held_q       <= tr_held_next;
      tr_strike_q     <= tr_strike_next;
      tr_settle_q     <= tr_settle_next;
      tr_unchecked_q  <= tr_unchecked_next;
      tr_ref_total_q  <= tr_ref_total_next;
      tr_last_span_q  <= tr_last_span_next;
      tr_frames_q     <= tr_frames_next;
      tr_frac_q       <= tr_frac_next;
      tr_freq_lock    <= tr_flock_next;
      tr_score_lock   <= tr_plock_next;
      tr_event_s4     <= tr_event;
      tr_event_err_s4 <= tr_err;
      tr_freq_lost_s4 <= tr_freq_lock && !tr_flock_next;
      tr_span_q       <= tr_span_next;
      tr_growth_q     <= tr_growth_next;
      tr_span_wide_q  <= tr_span_wide_next;
      tr_grow_wide_q  <= tr_grow_wide_next;
      tr_adj_lag_q    <= tr_lag_next;
      tr_adj_wait_q   <= tr_adj_wait_next;
      tr_rtime_q      <= tr_rtime_next;
    end
  end

  // The product settles while the correction waits, with the error and lag
  // of the event word held until the next valid word.
  // Its low 24 bits are the fraction that the shift drops.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] tr_adj_prod;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tr_adj_prod = tr_event_err_s4 * $signed({1'b0, tr_adj_lag_q});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_adj_q <= {ADJ_W{1'b0}};
    end else if (tr_adj_wait_q == ADJ_WAIT) begin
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
