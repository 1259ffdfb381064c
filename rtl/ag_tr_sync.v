// Sync spacing, fine frequency events and the lock detector.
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
    tr_wide_cand_s3,
    tr_wide_total_s3,
    tr_wide_pos_s3,
    tr_narrow_cand_s3,
    tr_narrow_total_s3,
    tr_narrow_pos_s3,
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

  localparam integer TOTAL_W = 10;
  localparam integer DIST_W = 10;
  localparam integer TIME_W = 16;  // signed sync timer, eighths
  localparam integer SPAN_W = 12;  // fine event error, -1024 to 1024
  localparam integer DEV_W = 12;
  localparam integer ADJ_W = 8;
  localparam integer COUNT_W = 4;
  localparam integer ALT_W = 15;  // distance of the alternate reference, saturates
  localparam integer FRAC_W = 3;  // eighths of an eighth
  localparam integer MOVE_W = 6;  // signed, frac plus the clipped span, -15 to 22
  localparam [ALT_W-1:0] ALT_MAX = 15'd32767;
  localparam [ALT_W-1:0] ALT_STEP = 15'd32;
  localparam signed [TIME_W-1:0] WORD_EIGHTHS = 16'sd32;
  localparam signed [TIME_W-1:0] FRAME_LESS_WORD = 16'sd15424;  // 15456 - 32
  localparam signed [TIME_W-1:0] WINDOW = 16'sd1024;
  localparam signed [TIME_W-1:0] WINDOW_TWO = 16'sd2048;  // confirmation at two frames
  localparam signed [DEV_W-1:0] SYNC_TOTAL = 12'sd144;  // 18T in eighths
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
  input wire tr_wide_cand_s3;
  input wire [TOTAL_W-1:0] tr_wide_total_s3;
  input wire [DIST_W-1:0] tr_wide_pos_s3;
  input wire tr_narrow_cand_s3;
  input wire [TOTAL_W-1:0] tr_narrow_total_s3;
  input wire [DIST_W-1:0] tr_narrow_pos_s3;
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
  wire [COUNT_W-1:0] tr_total_tol;
  wire [COUNT_W-1:0] tr_phase_tol;
  wire [        5:0] tr_fine_dead;
  wire [COUNT_W-1:0] tr_unlock_count;
  wire [COUNT_W-1:0] tr_miss_count;

  assign tr_total_tol = tr_cfg_total_tol;
  assign tr_phase_tol = tr_cfg_phase_tol;
  assign tr_fine_dead = {tr_cfg_fine_dead, 2'b00};
  assign tr_unlock_count = (tr_cfg_unlock_count == 4'd0) ? 4'd1 : tr_cfg_unlock_count;
  assign tr_miss_count = (tr_cfg_miss_count == 4'd0) ? 4'd1 : tr_cfg_miss_count;

  // STATE
  reg                      tr_refok_q;
  reg signed [ TIME_W-1:0] tr_time_q;  // tsync + 32 - adj of the next word
  reg        [COUNT_W-1:0] tr_miss_q;
  reg        [COUNT_W-1:0] tr_good_q;
  reg        [COUNT_W-1:0] tr_bad_q;
  reg                      tr_alt_ok_q;
  reg        [  ALT_W-1:0] tr_alt_pos_q;
  reg                      tr_second_q;
  reg                      tr_held_q;
  reg                      tr_strike_q;  // one wide span seen before the reference is held
  reg        [ FRAC_W-1:0] tr_frac_q;

  // Gears from the good syncs before the word, which are zero without phase lock
  assign tr_phase_acquired = tr_good_q >= ACQUIRED_COUNT;
  assign tr_phase_settled  = tr_good_q >= SETTLED_COUNT;

  // PHASE LOCK AFTER THE SCORE BLOCK OF THE WORD
  wire tr_plock_block;

  assign tr_plock_block = !tr_block_fail && ((tr_block_pass && tr_freq_lock) || tr_phase_lock);

  // CANDIDATE OF THE TRACKER IN USE
  wire                      tr_cand;
  wire        [TOTAL_W-1:0] tr_total;
  wire signed [ TIME_W-1:0] tr_pos;

  assign tr_cand = tr_freq_lock ? tr_narrow_cand_s3 : tr_wide_cand_s3;
  assign tr_total = tr_freq_lock ? tr_narrow_total_s3 : tr_wide_total_s3;
  assign tr_pos = $signed(
      {{(TIME_W - DIST_W) {1'b0}}, tr_freq_lock ? tr_narrow_pos_s3 : tr_wide_pos_s3}
  );

  // SPACING AND LENGTH CHECK, over one frame or two
  wire signed [TIME_W-1:0] tr_window;
  wire signed [TIME_W-1:0] tr_span;
  wire signed [ DEV_W-1:0] tr_span_rate;
  wire signed [ DEV_W-1:0] tr_dev;
  wire        [TIME_W-1:0] tr_span_mag;
  wire        [ DEV_W-1:0] tr_dev_mag;
  wire                     tr_confirm;
  wire                     tr_expire;

  assign tr_window = tr_second_q ? WINDOW_TWO : WINDOW;
  assign tr_span = tr_time_q - tr_pos;
  assign tr_span_rate = tr_second_q ? {{4{tr_span[TIME_W-1]}}, tr_span[TIME_W-1:8]}
      : {{3{tr_span[TIME_W-1]}}, tr_span[TIME_W-1:7]};
  assign tr_dev = $signed({2'b00, tr_total}) - SYNC_TOTAL - tr_span_rate;
  assign tr_span_mag = tr_span[TIME_W-1] ? -tr_span : tr_span;
  assign tr_dev_mag = tr_dev[DEV_W-1] ? -tr_dev : tr_dev;
  assign tr_confirm = tr_refok_q && tr_cand && (tr_span_mag <= tr_window) &&
      (tr_dev_mag <= {{(DEV_W - COUNT_W) {1'b0}}, tr_total_tol});
  assign tr_expire = tr_refok_q && !tr_confirm && (tr_time_q > tr_window);

  // FINE EVENT
  wire signed [TIME_W-1:0] tr_err;
  wire signed [TIME_W-1:0] tr_dead_wide;
  wire                     tr_halve;
  wire                     tr_event_span;
  wire                     tr_span_wide;
  wire                     tr_strike_event;
  wire                     tr_event;
  wire signed [ ADJ_W-1:0] tr_adj;

  assign tr_halve = tr_second_q || (tr_plock_block && tr_strike_q);
  assign tr_err = tr_halve ? (tr_span >>> 1) : tr_span;
  assign tr_dead_wide = $signed({{(TIME_W - 6) {1'b0}}, tr_fine_dead});
  assign tr_event_span = (tr_err > tr_dead_wide) || (tr_err < -tr_dead_wide);
  assign tr_span_wide = (tr_span > tr_dead_wide) || (tr_span < -tr_dead_wide);
  assign tr_strike_event = tr_confirm && tr_plock_block && !tr_held_q && tr_strike_q &&
      tr_span_wide;
  assign tr_event = (tr_confirm && !tr_plock_block && tr_event_span) || tr_strike_event;
  assign tr_adj = tr_event ? tr_err[ADJ_W+4:5] + {{2{tr_err[TIME_W-1]}}, tr_err[ADJ_W+4:7]}
      : {ADJ_W{1'b0}};

  // REFERENCE MOVE IN PHASE LOCK, an eighth of the clipped span
  wire signed [TIME_W-1:0] tr_tol_wide;
  wire signed [MOVE_W-1:0] tr_span_clip;
  wire signed [MOVE_W-1:0] tr_move;
  wire signed [TIME_W-1:0] tr_move_step;
  wire signed [TIME_W-1:0] tr_time_held;
  wire                     tr_in_tol;

  assign tr_tol_wide = $signed({{(TIME_W - COUNT_W) {1'b0}}, tr_phase_tol});
  assign tr_span_clip = (tr_span > tr_tol_wide) ? tr_tol_wide[MOVE_W-1:0]
      : (tr_span < -tr_tol_wide) ? -tr_tol_wide[MOVE_W-1:0] : tr_span[MOVE_W-1:0];
  assign tr_move = $signed({3'b000, tr_frac_q}) + tr_span_clip;
  assign tr_move_step = {{(TIME_W - MOVE_W + 3) {tr_move[MOVE_W-1]}}, tr_move[MOVE_W-1:3]};
  assign tr_time_held = tr_time_q - FRAME_LESS_WORD - tr_move_step;
  assign tr_in_tol = tr_span_mag <= {{(TIME_W - COUNT_W) {1'b0}}, tr_phase_tol};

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

  // ALTERNATE REFERENCE, the latest candidate that was not confirmed
  wire [ALT_W-1:0] tr_alt_pos_inc;
  wire tr_alt_take;
  wire signed [TIME_W-1:0] tr_time_alt;

  assign tr_alt_pos_inc = (tr_alt_pos_q > ALT_MAX - ALT_STEP) ? ALT_MAX : tr_alt_pos_q + ALT_STEP;
  assign tr_alt_take = tr_refok_q && tr_cand && !tr_confirm && !(tr_expire && !tr_freq_lock);
  assign tr_time_alt = $signed({1'b0, tr_alt_pos_inc}) - FRAME_LESS_WORD;

  // NEXT STATE
  wire signed [ TIME_W-1:0] tr_time_ref;
  reg signed  [ TIME_W-1:0] tr_time_next;
  reg                       tr_refok_next;
  reg         [COUNT_W-1:0] tr_miss_next;
  reg         [COUNT_W-1:0] tr_good_next;
  reg         [COUNT_W-1:0] tr_bad_next;
  reg                       tr_flock_next;
  reg                       tr_plock_next;
  reg                       tr_alt_ok_next;
  reg                       tr_second_next;
  reg                       tr_held_next;
  reg                       tr_strike_next;
  reg         [ FRAC_W-1:0] tr_frac_next;

  assign tr_time_ref = tr_pos - FRAME_LESS_WORD;

  always @(*) begin
    tr_time_next = tr_time_q;
    tr_refok_next = tr_refok_q;
    tr_miss_next = tr_miss_q;
    tr_good_next = tr_good_q;
    tr_bad_next = tr_bad_q;
    tr_flock_next = tr_freq_lock;
    tr_plock_next = tr_plock_block;
    tr_alt_ok_next = tr_alt_ok_q;
    tr_second_next = tr_second_q;
    tr_held_next = tr_held_q;
    tr_strike_next = tr_strike_q;
    tr_frac_next = tr_frac_q;

    if (!tr_refok_q) begin
      if (tr_cand) begin
        tr_refok_next  = 1'b1;
        tr_second_next = 1'b0;
        tr_time_next   = tr_time_ref;
      end
    end else if (tr_confirm) begin
      tr_miss_next = {COUNT_W{1'b0}};
      if (!tr_plock_block) begin
        tr_time_next   = tr_time_ref - {{(TIME_W - ADJ_W) {tr_adj[ADJ_W-1]}}, tr_adj};
        tr_flock_next  = 1'b1;
        tr_second_next = 1'b0;
      end else if (!tr_held_q) begin
        // First sync in phase lock, the reference is placed on it
        tr_frac_next = {FRAC_W{1'b0}};
        if (!tr_span_wide) begin
          tr_time_next   = tr_time_ref;
          tr_held_next   = 1'b1;
          tr_good_next   = 4'd1;
          tr_strike_next = 1'b0;
        end else if (!tr_strike_q) begin
          // One wide span can be a sync shifted by a 9T run, so the
          // reference runs on.
          tr_time_next   = tr_time_q - FRAME_LESS_WORD;
          tr_strike_next = 1'b1;
        end else begin
          // A second one means that the score passed on a slipping loop,
          // and the two-frame span is a frequency error.
          tr_time_next  = tr_time_ref - {{(TIME_W - ADJ_W) {tr_adj[ADJ_W-1]}}, tr_adj};
          tr_plock_next = 1'b0;
        end
      end else begin
        tr_time_next = tr_time_held;
        tr_frac_next = tr_move[FRAC_W-1:0];
        // Bad syncs count up and down, and good ones only up
        if (tr_in_tol) begin
          tr_good_next = tr_good_inc;
          tr_bad_next  = tr_bad_dec;
        end else begin
          tr_bad_next = tr_bad_inc;
        end

        // Slip, the reference moves to this sync and the frequency is kept
        if (tr_slip) begin
          tr_plock_next = 1'b0;
          tr_time_next  = tr_time_ref;
        end
      end
    end else if (tr_expire) begin
      tr_alt_ok_next = 1'b0;
      if (tr_freq_lock) begin
        tr_time_next = tr_time_q - FRAME_LESS_WORD;
        tr_miss_next = (tr_miss_q == COUNT_MAX) ? COUNT_MAX : tr_miss_q + 4'd1;
      end else if (tr_alt_ok_q) begin
        tr_time_next   = tr_time_alt;
        tr_second_next = 1'b0;
      end else if (!tr_second_q) begin
        tr_time_next   = tr_time_q - FRAME_LESS_WORD;
        tr_second_next = 1'b1;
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
    if (tr_alt_take) tr_alt_ok_next = 1'b1;
    if (!tr_refok_next) begin
      tr_alt_ok_next = 1'b0;
      tr_second_next = 1'b0;
    end
  end

  // A fine event, or a clear of phase lock by a sync, restarts the score block.
  assign tr_score_restart = tr_event || (tr_plock_block && !tr_plock_next);

  // STAGE 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_refok_q      <= 1'b0;
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_alt_ok_q     <= 1'b0;
      tr_alt_pos_q    <= {ALT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
    end else if (!regs_enable) begin
      tr_refok_q      <= 1'b0;
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_alt_ok_q     <= 1'b0;
      tr_alt_pos_q    <= {ALT_W{1'b0}};
      tr_second_q     <= 1'b0;
      tr_held_q       <= 1'b0;
      tr_strike_q     <= 1'b0;
      tr_frac_q       <= {FRAC_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
      tr_freq_lost_s4 <= 1'b0;
    end else if (tr_valid_s3) begin
      tr_refok_q <= tr_refok_next;
      tr_time_q <= tr_time_next;
      tr_miss_q <= tr_miss_next;
      tr_good_q <= tr_good_next;
      tr_bad_q <= tr_bad_next;
      tr_alt_ok_q <= tr_alt_ok_next;
      tr_second_q <= tr_second_next;
      tr_held_q <= tr_held_next;
      tr_strike_q <= tr_strike_next;
      tr_frac_q <= tr_frac_next;
      tr_alt_pos_q <= tr_alt_take ? {{(ALT_W - DIST_W) {1'b0}}, tr_pos[DIST_W-1:0]} : tr_alt_pos_inc;
      tr_freq_lock <= tr_flock_next;
      tr_phase_lock <= tr_plock_next;
      tr_event_s4 <= tr_event;
      tr_event_err_s4 <= tr_err[SPAN_W-1:0];
      tr_freq_lost_s4 <= tr_freq_lock && !tr_flock_next;
    end
  end

  // FLYWHEEL MISS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_sync_miss <= 1'b0;
    end else begin
      tr_sync_miss <= regs_enable && tr_valid_s3 && tr_expire && tr_freq_lock;
    end
  end

endmodule
