// Sync spacing, fine frequency events and the lock detector.
module ag_tr_sync (
    clk,
    rst_n,
    regs_enable,
    tr_cfg_total_tol,
    tr_cfg_phase_tol,
    tr_cfg_fine_dead,
    tr_cfg_lock_count,
    tr_cfg_unlock_count,
    tr_cfg_miss_count,
    tr_valid_s3,
    tr_wide_cand_s3,
    tr_wide_total_s3,
    tr_wide_pos_s3,
    tr_narrow_cand_s3,
    tr_narrow_total_s3,
    tr_narrow_pos_s3,
    tr_event_s4,
    tr_event_err_s4,
    tr_freq_lock,
    tr_phase_lock,
    tr_phase_settled,
    tr_sync_miss
);

  localparam integer TOTAL_W = 10;
  localparam integer DIST_W = 10;
  localparam integer TIME_W = 16;  // signed sync timer, eighths
  localparam integer SPAN_W = 12;  // confirmed spacing error, -1024 to 1024
  localparam integer DEV_W = 12;
  localparam integer ADJ_W = 8;
  localparam integer COUNT_W = 4;
  localparam integer ALT_W = 15;  // distance of the alternate reference, saturates
  localparam [ALT_W-1:0] ALT_MAX = 15'd32767;
  localparam [ALT_W-1:0] ALT_STEP = 15'd32;
  localparam signed [TIME_W-1:0] WORD_EIGHTHS = 16'sd32;
  localparam signed [TIME_W-1:0] FRAME_LESS_WORD = 16'sd15424;  // 15456 - 32
  localparam signed [TIME_W-1:0] WINDOW = 16'sd1024;
  localparam signed [DEV_W-1:0] SYNC_TOTAL = 12'sd144;  // 18T in eighths
  localparam [COUNT_W-1:0] COUNT_MAX = 4'd15;
  localparam [COUNT_W-1:0] GEAR_COUNT = 4'd6;  // good syncs before the final tracking gains

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [COUNT_W-1:0] tr_cfg_total_tol;
  input wire [COUNT_W-1:0] tr_cfg_phase_tol;
  input wire [COUNT_W-1:0] tr_cfg_fine_dead;
  input wire [COUNT_W-1:0] tr_cfg_lock_count;
  input wire [COUNT_W-1:0] tr_cfg_unlock_count;
  input wire [COUNT_W-1:0] tr_cfg_miss_count;
  input wire tr_valid_s3;
  input wire tr_wide_cand_s3;
  input wire [TOTAL_W-1:0] tr_wide_total_s3;
  input wire [DIST_W-1:0] tr_wide_pos_s3;
  input wire tr_narrow_cand_s3;
  input wire [TOTAL_W-1:0] tr_narrow_total_s3;
  input wire [DIST_W-1:0] tr_narrow_pos_s3;
  output reg tr_event_s4;
  output reg signed [SPAN_W-1:0] tr_event_err_s4;
  output reg tr_freq_lock;
  output reg tr_phase_lock;
  output wire tr_phase_settled;
  output reg tr_sync_miss;

  // SETTINGS
  wire [COUNT_W-1:0] tr_total_tol;
  wire [COUNT_W-1:0] tr_phase_tol;
  wire [        5:0] tr_fine_dead;
  wire [COUNT_W-1:0] tr_lock_count;
  wire [COUNT_W-1:0] tr_unlock_count;
  wire [COUNT_W-1:0] tr_miss_count;

  assign tr_total_tol = tr_cfg_total_tol;
  assign tr_phase_tol = tr_cfg_phase_tol;
  assign tr_fine_dead = {tr_cfg_fine_dead, 2'b00};
  assign tr_lock_count = (tr_cfg_lock_count == 4'd0) ? 4'd1 : tr_cfg_lock_count;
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

  assign tr_phase_settled = tr_phase_lock && (tr_good_q >= GEAR_COUNT);

  // CANDIDATE OF THE TRACKER IN USE
  wire                      tr_cand;
  wire        [TOTAL_W-1:0] tr_total;
  wire signed [ TIME_W-1:0] tr_pos;

  assign tr_cand = tr_freq_lock ? tr_narrow_cand_s3 : tr_wide_cand_s3;
  assign tr_total = tr_freq_lock ? tr_narrow_total_s3 : tr_wide_total_s3;
  assign tr_pos = $signed(
      {{(TIME_W - DIST_W) {1'b0}}, tr_freq_lock ? tr_narrow_pos_s3 : tr_wide_pos_s3}
  );

  // SPACING AND LENGTH CHECK
  wire signed [TIME_W-1:0] tr_span;
  wire signed [ DEV_W-1:0] tr_dev;
  wire        [TIME_W-1:0] tr_span_mag;
  wire        [ DEV_W-1:0] tr_dev_mag;
  wire                     tr_confirm;
  wire                     tr_event;
  wire signed [ ADJ_W-1:0] tr_adj;
  wire                     tr_expire;

  assign tr_span = tr_time_q - tr_pos;
  assign tr_dev = $signed(
      {2'b00, tr_total}
  ) - SYNC_TOTAL - {{3{tr_span[TIME_W-1]}}, tr_span[TIME_W-1:7]};
  assign tr_span_mag = tr_span[TIME_W-1] ? -tr_span : tr_span;
  assign tr_dev_mag = tr_dev[DEV_W-1] ? -tr_dev : tr_dev;
  assign tr_confirm = tr_refok_q && tr_cand && (tr_span_mag <= WINDOW) &&
      (tr_dev_mag <= {{(DEV_W - COUNT_W) {1'b0}}, tr_total_tol});
  assign tr_event = tr_confirm && !tr_phase_lock &&
      (tr_span_mag > {{(TIME_W - 6) {1'b0}}, tr_fine_dead});
  assign tr_adj = tr_event ? tr_span[ADJ_W+4:5] + {{2{tr_span[TIME_W-1]}}, tr_span[ADJ_W+4:7]}
      : {ADJ_W{1'b0}};
  assign tr_expire = tr_refok_q && !tr_confirm && (tr_time_q > WINDOW);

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

  assign tr_time_ref = tr_pos - FRAME_LESS_WORD;

  always @(*) begin
    tr_time_next = tr_time_q;
    tr_refok_next = tr_refok_q;
    tr_miss_next = tr_miss_q;
    tr_good_next = tr_good_q;
    tr_bad_next = tr_bad_q;
    tr_flock_next = tr_freq_lock;
    tr_plock_next = tr_phase_lock;
    tr_alt_ok_next = tr_alt_ok_q;

    if (!tr_refok_q) begin
      if (tr_cand) begin
        tr_refok_next = 1'b1;
        tr_time_next  = tr_time_ref;
      end
    end else if (tr_confirm) begin
      tr_time_next  = tr_time_ref - {{(TIME_W - ADJ_W) {tr_adj[ADJ_W-1]}}, tr_adj};
      tr_flock_next = 1'b1;
      tr_miss_next  = {COUNT_W{1'b0}};
      if (tr_span_mag <= {{(TIME_W - COUNT_W) {1'b0}}, tr_phase_tol}) begin
        tr_good_next = (tr_good_q == COUNT_MAX) ? COUNT_MAX : tr_good_q + 4'd1;
        tr_bad_next  = {COUNT_W{1'b0}};
      end else begin
        tr_bad_next  = (tr_bad_q == COUNT_MAX) ? COUNT_MAX : tr_bad_q + 4'd1;
        tr_good_next = {COUNT_W{1'b0}};
      end
      if (tr_good_next >= tr_lock_count) tr_plock_next = 1'b1;
      if (tr_bad_next >= tr_unlock_count) tr_plock_next = 1'b0;
    end else if (tr_expire) begin
      tr_alt_ok_next = 1'b0;
      if (tr_freq_lock) begin
        tr_time_next = tr_time_q - FRAME_LESS_WORD;
        tr_miss_next = (tr_miss_q == COUNT_MAX) ? COUNT_MAX : tr_miss_q + 4'd1;
      end else if (tr_alt_ok_q) begin
        tr_time_next = tr_time_alt;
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
    if (tr_alt_take) tr_alt_ok_next = 1'b1;
    if (!tr_refok_next) tr_alt_ok_next = 1'b0;
  end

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
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
    end else if (!regs_enable) begin
      tr_refok_q      <= 1'b0;
      tr_time_q       <= WORD_EIGHTHS;
      tr_miss_q       <= {COUNT_W{1'b0}};
      tr_good_q       <= {COUNT_W{1'b0}};
      tr_bad_q        <= {COUNT_W{1'b0}};
      tr_alt_ok_q     <= 1'b0;
      tr_alt_pos_q    <= {ALT_W{1'b0}};
      tr_freq_lock    <= 1'b0;
      tr_phase_lock   <= 1'b0;
      tr_event_s4     <= 1'b0;
      tr_event_err_s4 <= {SPAN_W{1'b0}};
    end else if (tr_valid_s3) begin
      tr_refok_q <= tr_refok_next;
      tr_time_q <= tr_time_next;
      tr_miss_q <= tr_miss_next;
      tr_good_q <= tr_good_next;
      tr_bad_q <= tr_bad_next;
      tr_alt_ok_q <= tr_alt_ok_next;
      tr_alt_pos_q <= tr_alt_take ? {{(ALT_W - DIST_W) {1'b0}}, tr_pos[DIST_W-1:0]} : tr_alt_pos_inc;
      tr_freq_lock <= tr_flock_next;
      tr_phase_lock <= tr_plock_next;
      tr_event_s4 <= tr_event;
      tr_event_err_s4 <= tr_span[SPAN_W-1:0];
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
