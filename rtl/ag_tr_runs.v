// Runs between crossings and the pair total at the first crossing of a word.
module ag_tr_runs (
    clk,
    rst_n,
    regs_enable,
    tr_run_lo,
    tr_run_hi,
    tr_run_tol,
    tr_valid_s2,
    tr_cross_s2,
    tr_frac_s2,
    tr_defect_s2,
    tr_pair_s3,
    tr_pair_total_s3,
    tr_pair_rank_s3,
    tr_pair_dist_s3,
    tr_pair_eligible_s3,
    tr_pair_wide_s3,
    tr_pair_narrow_s3,
    tr_pair_neighbour_s3
);

  `include "ag_defs.vh"

  localparam integer FRAC_W = 4;
  localparam integer FRAC_BUS_W = AG_NLANE * FRAC_W;
  localparam integer RUN_W = 8;  // eighths of a sample
  localparam integer POS_W = 6;  // crossing position -8 to 24, signed
  localparam integer LEN_W = 10;  // signed run length
  localparam integer TOTAL_W = AG_TR_TOTAL_W;
  localparam integer RANK_W = AG_TR_RANK_W;
  localparam integer DIST_W = AG_TR_PAIR_DIST_W;
  localparam integer TOL_W = 4;
  localparam [RUN_W-1:0] AGE_MAX = 8'd255;
  localparam [RUN_W-1:0] WORD_EIGHTHS = 8'd32;
  localparam [RUN_W-1:0] RUN_SYNC = 8'd72;  // 9T

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [RUN_W-1:0] tr_run_lo;
  input wire [RUN_W-1:0] tr_run_hi;  // at most 88
  input wire [TOL_W-1:0] tr_run_tol;
  input wire tr_valid_s2;
  input wire [AG_NLANE-1:0] tr_cross_s2;
  input wire [FRAC_BUS_W-1:0] tr_frac_s2;
  input wire tr_defect_s2;
  output reg tr_pair_s3;
  output reg [TOTAL_W-1:0] tr_pair_total_s3;
  output reg [RANK_W-1:0] tr_pair_rank_s3;
  output reg [DIST_W-1:0] tr_pair_dist_s3;
  output reg tr_pair_eligible_s3;
  output reg tr_pair_wide_s3;
  output reg tr_pair_narrow_s3;
  output reg tr_pair_neighbour_s3;

  // STATE
  reg [RUN_W-1:0] tr_age_q;
  reg [RUN_W-1:0] tr_prevlen_q;
  reg tr_single_q;  // the last run ended at the only crossing of its word
  reg tr_chain_q;  // a pair was formed at the last crossing

  // FIRST AND LAST CROSSING
  wire [FRAC_W-1:0] tr_frac_lane[0:AG_NLANE-1];
  reg [1:0] tr_first_lane;
  reg [1:0] tr_last_lane;
  wire tr_any;
  wire tr_one;

  assign tr_frac_lane[0] = tr_frac_s2[0*FRAC_W+:FRAC_W];
  assign tr_frac_lane[1] = tr_frac_s2[1*FRAC_W+:FRAC_W];
  assign tr_frac_lane[2] = tr_frac_s2[2*FRAC_W+:FRAC_W];
  assign tr_frac_lane[3] = tr_frac_s2[3*FRAC_W+:FRAC_W];

  assign tr_any = |tr_cross_s2;
  assign tr_one = (tr_cross_s2 == 4'b0001) || (tr_cross_s2 == 4'b0010) ||
      (tr_cross_s2 == 4'b0100) || (tr_cross_s2 == 4'b1000);

  always @(*) begin
    if (tr_cross_s2[0]) tr_first_lane = 2'd0;
    else if (tr_cross_s2[1]) tr_first_lane = 2'd1;
    else if (tr_cross_s2[2]) tr_first_lane = 2'd2;
    else tr_first_lane = 2'd3;
  end

  always @(*) begin
    if (tr_cross_s2[3]) tr_last_lane = 2'd3;
    else if (tr_cross_s2[2]) tr_last_lane = 2'd2;
    else if (tr_cross_s2[1]) tr_last_lane = 2'd1;
    else tr_last_lane = 2'd0;
  end

  // Position 8*(j-1) + f relative to d(4n).
  wire signed [POS_W-1:0] tr_first_pos;
  wire signed [POS_W-1:0] tr_last_pos;

  assign tr_first_pos = $signed(
      {1'b0, tr_first_lane, 3'b000}
  ) - 6'sd8 + $signed(
      {2'b00, tr_frac_lane[tr_first_lane]}
  );
  assign tr_last_pos = $signed(
      {1'b0, tr_last_lane, 3'b000}
  ) - 6'sd8 + $signed(
      {2'b00, tr_frac_lane[tr_last_lane]}
  );

  // RUN THAT ENDS AT THE FIRST CROSSING
  wire signed [LEN_W-1:0] tr_len;
  wire        [RUN_W-1:0] tr_len_sat;
  wire        [RUN_W-1:0] tr_age_next;

  assign tr_len = $signed(
      {2'b00, tr_age_q}
  ) + {{(LEN_W - POS_W) {tr_first_pos[POS_W-1]}}, tr_first_pos};
  assign tr_len_sat = (tr_len > $signed({2'b00, AGE_MAX})) ? AGE_MAX : tr_len[RUN_W-1:0];
  assign tr_age_next = WORD_EIGHTHS - {{(RUN_W - POS_W) {tr_last_pos[POS_W-1]}}, tr_last_pos};

  // PAIR TOTAL AND THREE-CROSSING POINT
  // The reference point is (c0 + 2*c1 + c2) / 4 of the three crossings.
  wire signed [  LEN_W-1:0] tr_prevlen_wide;
  wire signed [  LEN_W-1:0] tr_len_diff;
  wire signed [  LEN_W-1:0] tr_dist;
  wire        [TOTAL_W-1:0] tr_total;
  wire                      tr_pair;

  assign tr_prevlen_wide = $signed({2'b00, tr_prevlen_q});
  assign tr_len_diff = tr_len - tr_prevlen_wide;
  assign tr_dist = $signed(
      {2'b00, tr_age_q}
  ) + $signed(
      {2'b00, WORD_EIGHTHS}
  ) - (tr_len_diff >>> 2);
  assign tr_total = tr_prevlen_wide[TOTAL_W-1:0] + tr_len[TOTAL_W-1:0];
  assign tr_pair = !tr_defect_s2 && tr_any && tr_single_q;

  // PAIR RANK
  // Twice the total less the imbalance is the total plus twice the shorter run.
  wire [ RUN_W-1:0] tr_shorter;
  wire [RANK_W-1:0] tr_rank;

  assign tr_shorter = tr_len_diff[LEN_W-1] ? tr_len[RUN_W-1:0] : tr_prevlen_q;
  assign tr_rank = tr_total + {tr_shorter, 1'b0};

  // RUN-LENGTH LIMITS
  // Both runs of an eligible pair are at most RUN_HI, so its total fits.
  wire signed [  LEN_W-1:0] tr_hi_wide;
  wire        [TOTAL_W-1:0] tr_total_lo;
  wire        [TOTAL_W-1:0] tr_total_hi;
  wire        [  RUN_W-1:0] tr_narrow_lo;
  wire        [  RUN_W-1:0] tr_narrow_hi;
  wire                      tr_eligible;
  wire                      tr_wide;
  wire                      tr_narrow;

  assign tr_hi_wide = $signed({2'b00, tr_run_hi});
  assign tr_total_lo = {1'b0, tr_run_lo, 1'b0};
  assign tr_total_hi = {1'b0, tr_run_hi, 1'b0};
  assign tr_narrow_lo = RUN_SYNC - {4'd0, tr_run_tol};
  assign tr_narrow_hi = RUN_SYNC + {4'd0, tr_run_tol};
  assign tr_eligible = (tr_len <= tr_hi_wide) && (tr_prevlen_q <= tr_run_hi);
  assign tr_wide = (tr_total >= tr_total_lo) && (tr_total <= tr_total_hi);
  assign tr_narrow = (tr_len >= $signed(
      {2'b00, tr_narrow_lo}
  )) && (tr_len <= $signed(
      {2'b00, tr_narrow_hi}
  )) && (tr_prevlen_q >= tr_narrow_lo) && (tr_prevlen_q <= tr_narrow_hi);

  // STAGE 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_age_q             <= AGE_MAX;
      tr_prevlen_q         <= {RUN_W{1'b0}};
      tr_single_q          <= 1'b0;
      tr_chain_q           <= 1'b0;
      tr_pair_s3           <= 1'b0;
      tr_pair_total_s3     <= {TOTAL_W{1'b0}};
      tr_pair_rank_s3      <= {RANK_W{1'b0}};
      tr_pair_dist_s3      <= {DIST_W{1'b0}};
      tr_pair_eligible_s3  <= 1'b0;
      tr_pair_wide_s3      <= 1'b0;
      tr_pair_narrow_s3    <= 1'b0;
      tr_pair_neighbour_s3 <= 1'b0;
    end else if (!regs_enable) begin
      tr_age_q             <= AGE_MAX;
      tr_prevlen_q         <= {RUN_W{1'b0}};
      tr_single_q          <= 1'b0;
      tr_chain_q           <= 1'b0;
      tr_pair_s3           <= 1'b0;
      tr_pair_total_s3     <= {TOTAL_W{1'b0}};
      tr_pair_rank_s3      <= {RANK_W{1'b0}};
      tr_pair_dist_s3      <= {DIST_W{1'b0}};
      tr_pair_eligible_s3  <= 1'b0;
      tr_pair_wide_s3      <= 1'b0;
      tr_pair_narrow_s3    <= 1'b0;
      tr_pair_neighbour_s3 <= 1'b0;
    end else if (tr_valid_s2) begin
      tr_pair_s3           <= tr_pair;
      tr_pair_total_s3     <= tr_total;
      tr_pair_rank_s3      <= tr_rank;
      tr_pair_dist_s3      <= tr_dist[DIST_W-1:0];
      tr_pair_eligible_s3  <= tr_eligible;
      tr_pair_wide_s3      <= tr_wide;
      tr_pair_narrow_s3    <= tr_narrow;
      tr_pair_neighbour_s3 <= tr_chain_q;

      if (tr_defect_s2) begin
        tr_age_q    <= AGE_MAX;
        tr_single_q <= 1'b0;
        tr_chain_q  <= 1'b0;
      end else if (!tr_any) begin
        tr_age_q <= (tr_age_q > AGE_MAX - WORD_EIGHTHS) ? AGE_MAX : tr_age_q + WORD_EIGHTHS;
      end else begin
        tr_age_q     <= tr_age_next;
        tr_prevlen_q <= tr_len_sat;
        tr_single_q  <= tr_one;
        tr_chain_q   <= tr_single_q && tr_one;
      end
    end
  end

endmodule
