// Run tracker of the sync detector, one 9T window.
module ag_tr_runs (
    clk,
    rst_n,
    regs_enable,
    tr_run_lo,
    tr_run_hi,
    tr_cluster_margin,
    tr_valid_s2,
    tr_cross_s2,
    tr_frac_s2,
    tr_defect_s2,
    tr_cand_s3,
    tr_cand_total_s3,
    tr_cand_pos_s3
);

  `include "ag_defs.vh"

  localparam integer FRAC_W = 4;
  localparam integer FRAC_BUS_W = AG_NLANE * FRAC_W;
  localparam integer RUN_W = 8;  // eighths of a sample
  localparam integer POS_W = 6;  // crossing position -8 to 24, signed
  localparam integer LEN_W = 10;  // signed run length
  localparam integer TOTAL_W = 10;
  localparam integer DIST_W = 10;  // candidate distance, saturates
  localparam integer MARGIN_W = 4;
  localparam integer LIMIT_W = TOTAL_W + 1;  // signed, first run less the margin
  localparam [RUN_W-1:0] AGE_MAX = 8'd255;
  localparam [DIST_W-1:0] DIST_MAX = 10'd1023;
  localparam [DIST_W-1:0] WORD_EIGHTHS = 10'd32;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [RUN_W-1:0] tr_run_lo;
  input wire [RUN_W-1:0] tr_run_hi;
  input wire [MARGIN_W-1:0] tr_cluster_margin;
  input wire tr_valid_s2;
  input wire [AG_NLANE-1:0] tr_cross_s2;
  input wire [FRAC_BUS_W-1:0] tr_frac_s2;
  input wire tr_defect_s2;
  output reg tr_cand_s3;
  output reg [TOTAL_W-1:0] tr_cand_total_s3;
  output reg [DIST_W-1:0] tr_cand_pos_s3;

  // STATE
  reg  [  RUN_W-1:0] tr_age_q;
  reg                tr_prev9_q;
  reg  [  RUN_W-1:0] tr_prevlen_q;
  reg                tr_pend_q;
  reg  [TOTAL_W-1:0] tr_ptotal_q;
  reg  [ DIST_W-1:0] tr_ppos_q;

  // FIRST AND LAST CROSSING
  wire [ FRAC_W-1:0] tr_frac_lane  [0:AG_NLANE-1];
  reg  [        1:0] tr_first_lane;
  reg  [        1:0] tr_last_lane;
  wire               tr_any;
  wire               tr_several;

  assign tr_frac_lane[0] = tr_frac_s2[0*FRAC_W+:FRAC_W];
  assign tr_frac_lane[1] = tr_frac_s2[1*FRAC_W+:FRAC_W];
  assign tr_frac_lane[2] = tr_frac_s2[2*FRAC_W+:FRAC_W];
  assign tr_frac_lane[3] = tr_frac_s2[3*FRAC_W+:FRAC_W];

  assign tr_any = |tr_cross_s2;
  assign tr_several = (tr_cross_s2 != 4'b0001) && (tr_cross_s2 != 4'b0010) &&
      (tr_cross_s2 != 4'b0100) && (tr_cross_s2 != 4'b1000) && tr_any;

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
  wire                    tr_ok;
  wire        [RUN_W-1:0] tr_len_sat;
  wire        [RUN_W-1:0] tr_age_next;

  assign tr_len = $signed(
      {2'b00, tr_age_q}
  ) + {{(LEN_W - POS_W) {tr_first_pos[POS_W-1]}}, tr_first_pos};
  assign tr_ok = (tr_len >= $signed({2'b00, tr_run_lo})) && (tr_len <= $signed({2'b00, tr_run_hi}));
  assign tr_len_sat = (tr_len > $signed({2'b00, AGE_MAX})) ? AGE_MAX : tr_len[RUN_W-1:0];
  assign tr_age_next = 8'd32 - {{(RUN_W - POS_W) {tr_last_pos[POS_W-1]}}, tr_last_pos};

  // CLUSTER OF THREE QUALIFYING RUNS
  // The first run of the waiting pair is ptotal - prevlen. Its margin is
  // taken off ahead of the run length, so only a compare follows the adder.
  wire signed [LIMIT_W-1:0] tr_first_run;
  wire signed [LIMIT_W-1:0] tr_keep_limit;
  wire signed [LIMIT_W-1:0] tr_len_wide;
  wire                      tr_keep;

  assign tr_first_run = {1'b0, tr_ptotal_q} - {3'b000, tr_prevlen_q};
  assign tr_keep_limit = tr_first_run - {7'd0, tr_cluster_margin};
  assign tr_len_wide = {tr_len[LEN_W-1], tr_len};
  assign tr_keep = tr_pend_q && tr_ok && (tr_len_wide < tr_keep_limit);

  // CANDIDATES
  // The reference point is (c0 + 2*c1 + c2) / 4 of the three crossings.
  wire        [ DIST_W-1:0] tr_ppos_inc;
  wire signed [  LEN_W-1:0] tr_len_diff;
  wire signed [  LEN_W-1:0] tr_here_pos;
  wire        [TOTAL_W-1:0] tr_here_total;
  wire                      tr_len_within;
  wire                      tr_pend_accept;
  wire                      tr_here_pair;
  wire                      tr_here_accept;

  assign tr_ppos_inc = (tr_ppos_q > DIST_MAX - WORD_EIGHTHS) ? DIST_MAX : tr_ppos_q + WORD_EIGHTHS;
  assign tr_len_diff = tr_len - $signed({2'b00, tr_prevlen_q});
  assign tr_here_pos = $signed({2'b00, tr_age_q}) + $signed(WORD_EIGHTHS) - (tr_len_diff >>> 2);
  assign tr_here_total = {2'b00, tr_prevlen_q} + tr_len[TOTAL_W-1:0];
  assign tr_len_within = tr_len <= $signed({2'b00, tr_run_hi});
  assign tr_pend_accept = !tr_defect_s2 && tr_any && tr_pend_q &&
      ((!tr_ok && tr_len_within) || tr_keep);
  assign tr_here_pair = !tr_defect_s2 && tr_any && tr_prev9_q && tr_ok && !tr_keep;
  assign tr_here_accept = tr_here_pair && tr_several;

  // STAGE 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_age_q         <= AGE_MAX;
      tr_prev9_q       <= 1'b0;
      tr_prevlen_q     <= {RUN_W{1'b0}};
      tr_pend_q        <= 1'b0;
      tr_ptotal_q      <= {TOTAL_W{1'b0}};
      tr_ppos_q        <= {DIST_W{1'b0}};
      tr_cand_s3       <= 1'b0;
      tr_cand_total_s3 <= {TOTAL_W{1'b0}};
      tr_cand_pos_s3   <= {DIST_W{1'b0}};
    end else if (!regs_enable) begin
      tr_age_q         <= AGE_MAX;
      tr_prev9_q       <= 1'b0;
      tr_prevlen_q     <= {RUN_W{1'b0}};
      tr_pend_q        <= 1'b0;
      tr_ptotal_q      <= {TOTAL_W{1'b0}};
      tr_ppos_q        <= {DIST_W{1'b0}};
      tr_cand_s3       <= 1'b0;
      tr_cand_total_s3 <= {TOTAL_W{1'b0}};
      tr_cand_pos_s3   <= {DIST_W{1'b0}};
    end else if (tr_valid_s2) begin
      tr_cand_s3       <= tr_pend_accept || tr_here_accept;
      tr_cand_total_s3 <= tr_pend_accept ? tr_ptotal_q : tr_here_total;
      tr_cand_pos_s3   <= tr_pend_accept ? tr_ppos_inc : tr_here_pos[DIST_W-1:0];

      if (tr_defect_s2) begin
        tr_age_q   <= AGE_MAX;
        tr_prev9_q <= 1'b0;
        tr_pend_q  <= 1'b0;
        tr_ppos_q  <= tr_ppos_inc;
      end else if (!tr_any) begin
        tr_age_q  <= (tr_age_q > AGE_MAX - 8'd32) ? AGE_MAX : tr_age_q + 8'd32;
        tr_ppos_q <= tr_ppos_inc;
      end else begin
        tr_age_q     <= tr_age_next;
        tr_prev9_q   <= tr_ok && !tr_several && !tr_keep;
        tr_prevlen_q <= tr_len_sat;
        if (tr_here_pair && !tr_several) begin
          tr_pend_q   <= 1'b1;
          tr_ptotal_q <= tr_here_total;
          tr_ppos_q   <= tr_here_pos[DIST_W-1:0];
        end else begin
          tr_pend_q <= 1'b0;
          tr_ppos_q <= tr_ppos_inc;
        end
      end
    end
  end

endmodule
