// Sync windows of the frequency detector, best ranked pair, runner-up and last search candidates.
module ag_tr_window (
    clk,
    rst_n,
    regs_enable,
    tr_cfg_total_tol,
    tr_cfg_sync_margin,
    tr_cfg_fine_dead,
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
    tr_refok,
    tr_time,
    tr_second,
    tr_freq_lock,
    tr_track_close,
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
    tr_near_dist
);

  `include "ag_defs.vh"

  localparam integer TOTAL_W = AG_TR_TOTAL_W;
  localparam integer RANK_W = AG_TR_RANK_W;
  localparam integer PDIST_W = AG_TR_PAIR_DIST_W;
  localparam integer TIME_W = 16;  // signed sync timer, eighths
  localparam integer DEV_W = 12;
  localparam integer COUNT_W = 4;
  localparam integer DIST_W = 15;  // winner to the next word, saturates
  localparam integer WORDS_W = 10;
  localparam integer RATE_W = TIME_W + 10;  // eighths times 611, 2^16 * 144 / 15456 rounded
  localparam [DIST_W-1:0] DIST_MAX = 15'd32767;
  localparam [DIST_W-1:0] DIST_STEP = 15'd32;
  localparam [DIST_W-1:0] DIST_KEPT = 15'd32735;  // ages to the saturated distance
  localparam [DIST_W-1:0] PAIR_GAP_LO = 15'd14432;  // two syncs one frame apart, 15456 - 1024
  localparam [DIST_W-1:0] PAIR_GAP_HI = 15'd16480;  // 15456 + 1024
  // A candidate of the last search window lies 16384 further back at the close of this one.
  localparam integer CROSS_W = DIST_W + 2;
  localparam signed [CROSS_W-1:0] CROSS_OFFSET = 17'sd896;  // 16384 - 15456 less the ageing
  localparam signed [CROSS_W-1:0] CROSS_TOL = 17'sd1024;
  localparam [DIST_W-1:0] CROSS_NEAR = 15'd15424;  // one frame less the ageing
  localparam [WORDS_W-1:0] SEARCH_WORDS = AG_TR_SEARCH_WORDS;
  localparam signed [TIME_W-1:0] WINDOW = 16'sd1024;
  localparam signed [TIME_W-1:0] WINDOW_TWO = 16'sd2048;  // sync sought at two frames
  localparam signed [DEV_W-1:0] SYNC_TOTAL = 12'sd144;  // 18T in eighths
  localparam [RATE_W-1:0] RATE_WORD = 26'd19552;  // 32 * 611
  localparam [RATE_W-1:0] RATE_MAX = 26'd20020637;  // 32767 * 611

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [COUNT_W-1:0] tr_cfg_total_tol;
  input wire [COUNT_W-1:0] tr_cfg_sync_margin;
  input wire [COUNT_W-1:0] tr_cfg_fine_dead;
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
  input wire tr_refok;
  input wire [TIME_W-1:0] tr_time;  // signed, t of the next word
  input wire tr_second;
  input wire tr_freq_lock;
  input wire tr_track_close;
  output wire tr_search_close;
  output wire tr_search_take;
  output wire tr_winner;
  output wire tr_track_winner;
  output wire tr_cross;
  output wire tr_cross_best;
  output wire [TIME_W-1:0] tr_cross_err;  // signed
  output wire [DIST_W-1:0] tr_cross_dist;
  output wire [DIST_W-1:0] tr_later_dist;
  output wire [TOTAL_W-1:0] tr_later_total;
  output wire [TOTAL_W-1:0] tr_best;
  output wire [DIST_W-1:0] tr_dist_aged;
  output wire [DIST_W-1:0] tr_rdist_aged;
  output wire [DIST_W-1:0] tr_dist_kept;
  output wire tr_take_pair;
  output wire [TIME_W-1:0] tr_pair_span;  // signed
  output wire [RATE_W-1:0] tr_rpos;
  output wire tr_near_fits;
  output wire [DIST_W-1:0] tr_near_dist;

  // WINDOW STATE
  reg         [WORDS_W-1:0] tr_swords_q;  // words of the search window
  reg         [TOTAL_W-1:0] tr_best_q;  // total of the best ranked pair
  reg         [ RANK_W-1:0] tr_brank_q;
  reg         [ DIST_W-1:0] tr_bdist_q;
  reg         [ DIST_W-1:0] tr_baged_q;  // tr_bdist_q aged by this word
  reg         [ DIST_W-1:0] tr_bkept_q;  // tr_baged_q, at most DIST_KEPT
  reg                       tr_bwide_q;
  reg                       tr_bnarrow_q;
  reg                       tr_blast_q;  // the best pair is the last pair formed
  reg                       tr_btie_q;  // the best pair ties with its neighbour
  reg                       tr_bnext_q;  // the pair after the best was ineligible
  reg         [ RANK_W-1:0] tr_runner_q;  // rank of the runner-up
  reg         [TOTAL_W-1:0] tr_rtotal_q;
  reg         [ DIST_W-1:0] tr_rdist_q;
  reg         [ DIST_W-1:0] tr_raged_q;  // tr_rdist_q aged by this word
  reg                       tr_rwide_q;
  reg                       tr_rnext_q;
  reg                       tr_wdef_q;

  // BEST WIDE PAIR NEAR THE EXPECTED SYNC
  reg         [ RANK_W-1:0] tr_near_q;  // its rank, zero when none
  reg         [TOTAL_W-1:0] tr_ntotal_q;
  reg         [ DIST_W-1:0] tr_naged_q;  // its distance aged by this word
  reg                       tr_nfits_q;  // its total fits the span at this word

  // CANDIDATES OF THE LAST SEARCH WINDOW
  reg                       tr_prev_q;
  reg         [ DIST_W-1:0] tr_prev_bdist_q;
  reg                       tr_prev_bwide_q;
  reg         [ DIST_W-1:0] tr_prev_rdist_q;
  reg                       tr_prev_rwide_q;

  // Spans of the cross-window rule, from the registers above
  reg signed  [CROSS_W-1:0] tr_span_bb_q;
  reg signed  [CROSS_W-1:0] tr_span_br_q;
  reg signed  [CROSS_W-1:0] tr_span_rb_q;
  reg signed  [CROSS_W-1:0] tr_span_rr_q;

  reg         [ RATE_W-1:0] tr_rpos_q;  // aged distance of the best pair, times 611

  // WINDOW DECISION
  wire signed [ TIME_W-1:0] tr_sync_time;
  wire signed [ TIME_W-1:0] tr_width;
  wire                      tr_lead_ok;
  wire        [ DIST_W-1:0] tr_pair_gap;
  wire                      tr_two_syncs;

  assign tr_sync_time = tr_time;
  assign tr_best = tr_best_q;
  assign tr_dist_aged = tr_baged_q;
  assign tr_rdist_aged = tr_raged_q;
  assign tr_dist_kept = tr_bkept_q;
  assign tr_rpos = tr_rpos_q;
  assign tr_width = tr_second ? WINDOW_TWO : WINDOW;
  assign tr_search_close = !tr_refok && (tr_swords_q == SEARCH_WORDS);
  assign tr_lead_ok = (tr_brank_q - tr_runner_q) >= {{(RANK_W - COUNT_W - 1) {1'b0}}, tr_cfg_sync_margin, 1'b0};
  assign tr_winner = !tr_wdef_q && !tr_btie_q && !tr_bnext_q && tr_lead_ok &&
      (tr_freq_lock ? tr_bnarrow_q : tr_bwide_q);

  // Before frequency lock the two-frame window takes its winner on dev alone.
  assign tr_track_winner = (tr_second && !tr_freq_lock) ?
      (!tr_wdef_q && !tr_btie_q && !tr_bnext_q && tr_bwide_q) : tr_winner;

  // TWO SYNCS IN A SEARCH WINDOW
  // The margin fails when the window holds two syncs, so a wide runner-up
  // one frame from a wide maximum gives the later of the two as the reference.
  assign tr_pair_gap = (tr_rdist_aged > tr_dist_aged) ? tr_rdist_aged - tr_dist_aged
      : tr_dist_aged - tr_rdist_aged;
  assign tr_two_syncs = !tr_wdef_q && tr_bwide_q && tr_rwide_q && (tr_pair_gap >= PAIR_GAP_LO) &&
      (tr_pair_gap <= PAIR_GAP_HI);
  assign tr_later_dist = (tr_rdist_aged < tr_dist_aged) ? tr_rdist_aged : tr_dist_aged;
  assign tr_later_total = (tr_rdist_aged < tr_dist_aged) ? tr_rtotal_q : tr_best_q;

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
  // A span that follows lies within 1024, so its top bit is a copy of the sign.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [CROSS_W-1:0] tr_cross_span;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tr_span_bb = tr_span_bb_q;
  assign tr_span_br = tr_span_br_q;
  assign tr_span_rb = tr_span_rb_q;
  assign tr_span_rr = tr_span_rr_q;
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

  assign tr_search_take = tr_search_close && (tr_winner || tr_two_syncs || tr_cross);

  // PAIR INTO THE WINDOW
  // A closed window, and a search window restarted by a defect, start empty.
  // The pair of a closing search word enters as if the search went on, and a
  // reference taken there clears the window at the register, which keeps the
  // search decision off the compare and select paths below.
  wire                      tr_closed;
  wire signed [ TIME_W-1:0] tr_pair_offset;
  wire                      tr_in_window;
  wire                      tr_enter;
  wire                      tr_fresh;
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
  assign tr_pair_offset = tr_sync_time - $signed({{(TIME_W - PDIST_W) {1'b0}}, tr_pair_dist_s3});
  assign tr_pair_span = tr_pair_offset;
  assign tr_in_window = (tr_pair_offset <= tr_width) && (tr_pair_offset >= -tr_width);
  assign tr_enter = tr_pair_s3 && tr_pair_eligible_s3 &&
      (tr_refok ? (!tr_track_close && tr_in_window) : !tr_defect_s3);
  assign tr_fresh = tr_closed || (!tr_refok && tr_defect_s3);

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
  assign tr_refuse = tr_pair_s3 && !tr_pair_eligible_s3 && tr_beside && (!tr_refok || tr_in_window);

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
    if (tr_refok && !tr_closed && (tr_sync_time >= -tr_width) && tr_defect_s3) begin
      tr_wdef_next = 1'b1;
    end
  end

  // AGED DISTANCES OF THE NEXT WORD
  wire [DIST_W-1:0] tr_baged_next;
  wire [DIST_W-1:0] tr_raged_next;
  wire [DIST_W-1:0] tr_bkept_next;

  assign tr_baged_next = (tr_bdist_next > DIST_MAX - DIST_STEP) ? DIST_MAX
      : tr_bdist_next + DIST_STEP;
  assign tr_raged_next = (tr_rdist_next > DIST_MAX - DIST_STEP) ? DIST_MAX
      : tr_rdist_next + DIST_STEP;
  assign tr_bkept_next = (tr_bdist_next > DIST_KEPT - DIST_STEP) ? DIST_KEPT
      : tr_bdist_next + DIST_STEP;

  // PAIR NEAR THE EXPECTED SYNC
  // A near pair enters within 4*FINE_DEAD of t, and no reference correction
  // falls between its entry and a close that can take it, so the span term
  // of its dev is -1 for a negative span and 0 otherwise. The fit allows a
  // total read long by up to twice TOTAL_TOL and is registered one word
  // ahead like the span of the maximum.
  function automatic near_fit;
    input [TOTAL_W-1:0] total;
    input late;
    input [COUNT_W-1:0] tol;
    reg signed [DEV_W-1:0] dev;
    reg signed [DEV_W-1:0] tol_wide;
    reg signed [DEV_W-1:0] tol_long;
    begin
      dev = $signed({2'b00, total}) - SYNC_TOTAL + $signed({{(DEV_W - 1) {1'b0}}, late});
      tol_wide = $signed({{(DEV_W - COUNT_W) {1'b0}}, tol});
      tol_long = $signed({{(DEV_W - COUNT_W - 1) {1'b0}}, tol, 1'b0});
      near_fit = (dev <= tol_long) && (dev >= -tol_wide);
    end
  endfunction

  wire signed [ TIME_W-1:0] tr_dead_wide;
  wire signed [   TIME_W:0] tr_near_span_keep;
  wire                      tr_near_zone;
  wire                      tr_near_enter;
  wire        [ RANK_W-1:0] tr_near_next;
  wire        [TOTAL_W-1:0] tr_ntotal_next;
  wire        [ DIST_W-1:0] tr_ndist_next;
  wire        [ DIST_W-1:0] tr_naged_next;
  wire                      tr_nfits_next;

  assign tr_dead_wide = $signed({{(TIME_W - COUNT_W - 2) {1'b0}}, tr_cfg_fine_dead, 2'b00});
  assign tr_near_span_keep = $signed(
      {tr_sync_time[TIME_W-1], tr_sync_time}
  ) - $signed(
      {2'b00, tr_naged_q}
  );
  assign tr_near_zone = (tr_pair_offset <= tr_dead_wide) && (tr_pair_offset >= -tr_dead_wide);
  assign tr_near_enter = tr_enter && tr_refok && tr_pair_wide_s3 && tr_near_zone &&
      (tr_pair_rank_s3 > tr_near_q);
  assign tr_near_next = tr_near_enter ? tr_pair_rank_s3 : tr_fresh ? {RANK_W{1'b0}} : tr_near_q;
  assign tr_ntotal_next = tr_near_enter ? tr_pair_total_s3 : tr_fresh ? {TOTAL_W{1'b0}}
      : tr_ntotal_q;
  assign tr_ndist_next = tr_near_enter ? {{(DIST_W - PDIST_W) {1'b0}}, tr_pair_dist_s3}
      : tr_fresh ? {DIST_W{1'b0}} : tr_naged_q;
  assign tr_naged_next = (tr_ndist_next > DIST_MAX - DIST_STEP) ? DIST_MAX
      : tr_ndist_next + DIST_STEP;
  assign tr_nfits_next = tr_near_enter ? near_fit(
      tr_pair_total_s3, tr_pair_offset[TIME_W-1], tr_cfg_total_tol
  ) : !tr_fresh && near_fit(
      tr_ntotal_q, tr_near_span_keep[TIME_W], tr_cfg_total_tol
  );

  // The near pair takes the close when it ranks at least with the maximum.
  assign tr_near_fits = !tr_wdef_q && (tr_near_q != {RANK_W{1'b0}}) && (tr_near_q >= tr_brank_q) &&
      tr_nfits_q;
  assign tr_near_dist = tr_naged_q;

  // SCALED TIMES
  // The constant multiply by 611 is shift-adds from registers, off the close path.
  function automatic [RATE_W-1:0] rate_scaled;
    input [RATE_W-1:0] value;
    begin
      rate_scaled = ((value << 9) + (value << 6)) + ((value << 5) + (value << 1)) + value;
    end
  endfunction

  wire [RATE_W-1:0] tr_rpair;
  wire [RATE_W-1:0] tr_rpos_next;

  assign tr_take_pair = tr_enter && tr_greater;
  assign tr_rpair = rate_scaled({{(RATE_W - PDIST_W) {1'b0}}, tr_pair_dist_s3}) + RATE_WORD;
  assign tr_rpos_next = tr_search_take ? RATE_WORD : tr_take_pair ? tr_rpair
      : tr_fresh ? RATE_WORD : (tr_dist_aged > DIST_MAX - DIST_STEP) ? RATE_MAX
      : tr_rpos_q + RATE_WORD;

  // SEARCH WINDOW LENGTH
  wire [WORDS_W-1:0] tr_swords_next;

  assign tr_swords_next = (tr_refok || tr_defect_s3 || tr_search_take) ? {WORDS_W{1'b0}}
      : tr_search_close ? {{(WORDS_W - 1) {1'b0}}, 1'b1} : tr_swords_q + 1'b1;

  // CANDIDATES KEPT FOR THE NEXT SEARCH WINDOW
  wire tr_prev_keep;
  wire tr_prev_next;

  assign tr_prev_keep = tr_search_close && !tr_search_take && !tr_defect_s3;
  assign tr_prev_next = tr_search_close ? tr_prev_keep : tr_prev_q && !tr_refok && !tr_defect_s3;

  // CROSS-WINDOW SPANS OF THE NEXT WORD
  // The spans are registered from the values that the distance registers
  // load, which keeps the subtracts off the search close.
  function automatic signed [CROSS_W-1:0] cross_span;
    input [DIST_W-1:0] earlier;
    input [DIST_W-1:0] later;
    begin
      cross_span = $signed({2'b00, earlier}) - $signed({2'b00, later}) + CROSS_OFFSET;
    end
  endfunction

  // A search window that takes a reference keeps no candidates, so only the
  // last select waits for the take.
  wire [DIST_W-1:0] tr_prev_bdist_next;
  wire [DIST_W-1:0] tr_prev_rdist_next;
  wire              tr_prev_held;

  assign tr_prev_held = tr_search_close && !tr_defect_s3;
  assign tr_prev_bdist_next = tr_prev_held ? tr_dist_aged : tr_prev_bdist_q;
  assign tr_prev_rdist_next = tr_prev_held ? tr_rdist_aged : tr_prev_rdist_q;

  // STAGE 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_swords_q     <= {WORDS_W{1'b0}};
      tr_best_q       <= {TOTAL_W{1'b0}};
      tr_brank_q      <= {RANK_W{1'b0}};
      tr_bdist_q      <= {DIST_W{1'b0}};
      tr_baged_q      <= DIST_STEP;
      tr_bkept_q      <= DIST_STEP;
      tr_bwide_q      <= 1'b0;
      tr_bnarrow_q    <= 1'b0;
      tr_blast_q      <= 1'b0;
      tr_btie_q       <= 1'b0;
      tr_bnext_q      <= 1'b0;
      tr_runner_q     <= {RANK_W{1'b0}};
      tr_rtotal_q     <= {TOTAL_W{1'b0}};
      tr_rdist_q      <= {DIST_W{1'b0}};
      tr_raged_q      <= DIST_STEP;
      tr_rwide_q      <= 1'b0;
      tr_rnext_q      <= 1'b0;
      tr_wdef_q       <= 1'b0;
      tr_prev_q       <= 1'b0;
      tr_prev_bdist_q <= {DIST_W{1'b0}};
      tr_prev_bwide_q <= 1'b0;
      tr_prev_rdist_q <= {DIST_W{1'b0}};
      tr_prev_rwide_q <= 1'b0;
      tr_span_bb_q    <= CROSS_OFFSET;
      tr_span_br_q    <= CROSS_OFFSET;
      tr_span_rb_q    <= CROSS_OFFSET;
      tr_span_rr_q    <= CROSS_OFFSET;
      tr_rpos_q       <= RATE_WORD;
      tr_near_q       <= {RANK_W{1'b0}};
      tr_ntotal_q     <= {TOTAL_W{1'b0}};
      tr_naged_q      <= DIST_STEP;
      tr_nfits_q      <= 1'b0;
    end else if (!regs_enable) begin
      tr_swords_q     <= {WORDS_W{1'b0}};
      tr_best_q       <= {TOTAL_W{1'b0}};
      tr_brank_q      <= {RANK_W{1'b0}};
      tr_bdist_q      <= {DIST_W{1'b0}};
      tr_baged_q      <= DIST_STEP;
      tr_bkept_q      <= DIST_STEP;
      tr_bwide_q      <= 1'b0;
      tr_bnarrow_q    <= 1'b0;
      tr_blast_q      <= 1'b0;
      tr_btie_q       <= 1'b0;
      tr_bnext_q      <= 1'b0;
      tr_runner_q     <= {RANK_W{1'b0}};
      tr_rtotal_q     <= {TOTAL_W{1'b0}};
      tr_rdist_q      <= {DIST_W{1'b0}};
      tr_raged_q      <= DIST_STEP;
      tr_rwide_q      <= 1'b0;
      tr_rnext_q      <= 1'b0;
      tr_wdef_q       <= 1'b0;
      tr_prev_q       <= 1'b0;
      tr_prev_bdist_q <= {DIST_W{1'b0}};
      tr_prev_bwide_q <= 1'b0;
      tr_prev_rdist_q <= {DIST_W{1'b0}};
      tr_prev_rwide_q <= 1'b0;
      tr_span_bb_q    <= CROSS_OFFSET;
      tr_span_br_q    <= CROSS_OFFSET;
      tr_span_rb_q    <= CROSS_OFFSET;
      tr_span_rr_q    <= CROSS_OFFSET;
      tr_rpos_q       <= RATE_WORD;
      tr_near_q       <= {RANK_W{1'b0}};
      tr_ntotal_q     <= {TOTAL_W{1'b0}};
      tr_naged_q      <= DIST_STEP;
      tr_nfits_q      <= 1'b0;
    end else if (tr_valid_s3) begin
      tr_swords_q <= tr_swords_next;
      tr_rpos_q   <= tr_rpos_next;
      if (tr_search_take) begin
        tr_span_bb_q <= cross_span(tr_prev_bdist_q, {DIST_W{1'b0}});
        tr_span_br_q <= cross_span(tr_prev_rdist_q, {DIST_W{1'b0}});
        tr_span_rb_q <= cross_span(tr_prev_bdist_q, {DIST_W{1'b0}});
        tr_span_rr_q <= cross_span(tr_prev_rdist_q, {DIST_W{1'b0}});
      end else begin
        tr_span_bb_q <= cross_span(tr_prev_bdist_next, tr_bdist_next);
        tr_span_br_q <= cross_span(tr_prev_rdist_next, tr_bdist_next);
        tr_span_rb_q <= cross_span(tr_prev_bdist_next, tr_rdist_next);
        tr_span_rr_q <= cross_span(tr_prev_rdist_next, tr_rdist_next);
      end

      // A reference taken by a search window starts the tracking window empty.
      if (tr_search_take) begin
        tr_best_q    <= {TOTAL_W{1'b0}};
        tr_brank_q   <= {RANK_W{1'b0}};
        tr_bdist_q   <= {DIST_W{1'b0}};
        tr_baged_q   <= DIST_STEP;
        tr_bkept_q   <= DIST_STEP;
        tr_bwide_q   <= 1'b0;
        tr_bnarrow_q <= 1'b0;
        tr_blast_q   <= 1'b0;
        tr_btie_q    <= 1'b0;
        tr_bnext_q   <= 1'b0;
        tr_runner_q  <= {RANK_W{1'b0}};
        tr_rtotal_q  <= {TOTAL_W{1'b0}};
        tr_rdist_q   <= {DIST_W{1'b0}};
        tr_raged_q   <= DIST_STEP;
        tr_rwide_q   <= 1'b0;
        tr_rnext_q   <= 1'b0;
        tr_wdef_q    <= 1'b0;
        tr_near_q    <= {RANK_W{1'b0}};
        tr_ntotal_q  <= {TOTAL_W{1'b0}};
        tr_naged_q   <= DIST_STEP;
        tr_nfits_q   <= 1'b0;
      end else begin
        tr_best_q    <= tr_best_next;
        tr_brank_q   <= tr_brank_next;
        tr_bdist_q   <= tr_bdist_next;
        tr_baged_q   <= tr_baged_next;
        tr_bkept_q   <= tr_bkept_next;
        tr_bwide_q   <= tr_bwide_next;
        tr_bnarrow_q <= tr_bnarrow_next;
        tr_blast_q   <= tr_blast_next;
        tr_btie_q    <= tr_btie_next;
        tr_bnext_q   <= tr_bnext_next;
        tr_runner_q  <= tr_runner_next;
        tr_rtotal_q  <= tr_rtotal_next;
        tr_rdist_q   <= tr_rdist_next;
        tr_raged_q   <= tr_raged_next;
        tr_rwide_q   <= tr_rwide_next;
        tr_rnext_q   <= tr_rnext_next;
        tr_wdef_q    <= tr_wdef_next;
        tr_near_q    <= tr_near_next;
        tr_ntotal_q  <= tr_ntotal_next;
        tr_naged_q   <= tr_naged_next;
        tr_nfits_q   <= tr_nfits_next;
      end

      tr_prev_q <= tr_prev_next;
      // A flagged candidate is kept as not wide.
      if (tr_prev_keep) begin
        tr_prev_bdist_q <= tr_dist_aged;
        tr_prev_bwide_q <= tr_bwide_q && !tr_bnext_q;
        tr_prev_rdist_q <= tr_rdist_aged;
        tr_prev_rwide_q <= tr_rwide_q && !tr_rnext_q;
      end
    end
  end

endmodule
