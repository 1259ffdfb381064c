// Zero crossings of the detector samples and the word phase error.
module ag_tr_phase (
    clk,
    rst_n,
    regs_enable,
    tr_valid_s1,
    tr_det_s1,
    tr_det_prev_s1,
    tr_defect_s1,
    tr_marker_s1,
    tr_valid_s2,
    tr_cross_s2,
    tr_frac_s2,
    tr_defect_s2,
    tr_valid_s3,
    tr_perr_s3,
    tr_score_s3,
    tr_defect_s3,
    tr_marker_s3
);

  `include "ag_defs.vh"

  localparam integer D_W = 9;
  localparam integer DWORD_W = AG_NLANE * D_W;
  localparam integer MAG_W = D_W;
  localparam integer PROD_W = MAG_W + 4;
  localparam integer FRAC_W = 4;  // crossing fraction 0 to 8, eighths
  localparam integer FRAC_BUS_W = AG_NLANE * FRAC_W;
  localparam integer PERR_W = 6;  // word phase error -16 to 16, eighths
  localparam integer SCORE_W = 4;  // word score -4 to 4
  localparam integer ROWS = 8;
  localparam [FRAC_W-1:0] FRAC_HALF = 4'd4;
  localparam [FRAC_W-1:0] FRAC_NEAR_LO = 4'd3;  // |e| <= 1 scores +1
  localparam [FRAC_W-1:0] FRAC_NEAR_HI = 4'd5;
  localparam [FRAC_W-1:0] FRAC_FAR_LO = 4'd1;  // |e| >= 3 scores -1
  localparam [FRAC_W-1:0] FRAC_FAR_HI = 4'd7;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire tr_valid_s1;
  input wire [DWORD_W-1:0] tr_det_s1;
  input wire [D_W-1:0] tr_det_prev_s1;
  input wire tr_defect_s1;
  input wire tr_marker_s1;
  output reg tr_valid_s2;
  output reg [AG_NLANE-1:0] tr_cross_s2;
  output reg [FRAC_BUS_W-1:0] tr_frac_s2;
  output reg tr_defect_s2;
  output reg tr_valid_s3;
  output reg signed [PERR_W-1:0] tr_perr_s3;
  output reg signed [SCORE_W-1:0] tr_score_s3;
  output reg tr_defect_s3;
  output reg tr_marker_s3;

  reg                   tr_marker_s2;

  // PAIRS, d(4n+j-1) AND d(4n+j)
  wire [       D_W-1:0] tr_pair_a_s1 [0:AG_NLANE-1];
  wire [       D_W-1:0] tr_pair_b_s1 [0:AG_NLANE-1];
  wire [  AG_NLANE-1:0] tr_cross_s1;
  wire [FRAC_BUS_W-1:0] tr_frac_s1;

  genvar pair;
  generate
    for (pair = 0; pair < AG_NLANE; pair = pair + 1) begin : g_pair
      wire [ MAG_W-1:0] mag_a;
      wire [ MAG_W-1:0] mag_b;
      wire [  ROWS-1:0] above;
      wire [FRAC_W-1:0] count;

      if (pair == 0) begin : g_first
        assign tr_pair_a_s1[pair] = tr_det_prev_s1;
      end else begin : g_inner
        assign tr_pair_a_s1[pair] = tr_det_s1[(pair-1)*D_W+:D_W];
      end
      assign tr_pair_b_s1[pair] = tr_det_s1[pair*D_W+:D_W];

      assign tr_cross_s1[pair] = tr_pair_a_s1[pair][D_W-1] ^ tr_pair_b_s1[pair][D_W-1];

      assign mag_a = tr_pair_a_s1[pair][D_W-1] ? (~tr_pair_a_s1[pair] + 1'b1) : tr_pair_a_s1[pair];
      assign mag_b = tr_pair_b_s1[pair][D_W-1] ? (~tr_pair_b_s1[pair] + 1'b1) : tr_pair_b_s1[pair];

      // Row i tests |a|/(|a|+|b|) >= (2i-1)/16 with weights 17-2i and 2i-1.
      genvar row;
      for (row = 1; row <= ROWS; row = row + 1) begin : g_row
        wire [PROD_W-1:0] lhs;
        wire [PROD_W-1:0] rhs;

        assign lhs = mag_a * (17 - 2 * row);
        assign rhs = mag_b * (2 * row - 1);
        assign above[row-1] = lhs >= rhs;
      end

      assign count = {3'd0, above[0]} + {3'd0, above[1]} + {3'd0, above[2]} + {3'd0, above[3]}
          + {3'd0, above[4]} + {3'd0, above[5]} + {3'd0, above[6]} + {3'd0, above[7]};
      assign tr_frac_s1[pair*FRAC_W+:FRAC_W] = count;
    end
  endgenerate

  // WORD ERROR AND SCORE
  wire signed [ PERR_W-1:0] tr_perr_s2;
  wire signed [ PERR_W-1:0] tr_lane_err_s2  [0:AG_NLANE-1];
  wire signed [SCORE_W-1:0] tr_score_s2;
  wire signed [SCORE_W-1:0] tr_lane_score_s2[0:AG_NLANE-1];

  generate
    for (pair = 0; pair < AG_NLANE; pair = pair + 1) begin : g_err
      wire [FRAC_W-1:0] frac;
      wire [PERR_W-1:0] frac_wide;
      wire              near;
      wire              far;

      assign frac = tr_frac_s2[pair*FRAC_W+:FRAC_W];
      assign frac_wide = {2'b00, frac};
      assign tr_lane_err_s2[pair] = tr_cross_s2[pair] ? ({2'b00, FRAC_HALF} - frac_wide)
          : {PERR_W{1'b0}};

      assign near = (frac >= FRAC_NEAR_LO) && (frac <= FRAC_NEAR_HI);
      assign far = (frac <= FRAC_FAR_LO) || (frac >= FRAC_FAR_HI);
      assign tr_lane_score_s2[pair] = !tr_cross_s2[pair] ? {SCORE_W{1'b0}}
          : near ? 4'sd1 : far ? -4'sd1 : {SCORE_W{1'b0}};
    end
  endgenerate

  assign tr_perr_s2 = tr_lane_err_s2[0] + tr_lane_err_s2[1] + tr_lane_err_s2[2] + tr_lane_err_s2[3];
  assign tr_score_s2 = tr_lane_score_s2[0] + tr_lane_score_s2[1] + tr_lane_score_s2[2]
      + tr_lane_score_s2[3];

  // STAGES 2 AND 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_valid_s2  <= 1'b0;
      tr_cross_s2  <= {AG_NLANE{1'b0}};
      tr_frac_s2   <= {FRAC_BUS_W{1'b0}};
      tr_defect_s2 <= 1'b0;
      tr_marker_s2 <= 1'b0;
      tr_valid_s3  <= 1'b0;
      tr_perr_s3   <= {PERR_W{1'b0}};
      tr_score_s3  <= {SCORE_W{1'b0}};
      tr_defect_s3 <= 1'b0;
      tr_marker_s3 <= 1'b0;
    end else if (!regs_enable) begin
      tr_valid_s2  <= 1'b0;
      tr_cross_s2  <= {AG_NLANE{1'b0}};
      tr_frac_s2   <= {FRAC_BUS_W{1'b0}};
      tr_defect_s2 <= 1'b0;
      tr_marker_s2 <= 1'b0;
      tr_valid_s3  <= 1'b0;
      tr_perr_s3   <= {PERR_W{1'b0}};
      tr_score_s3  <= {SCORE_W{1'b0}};
      tr_defect_s3 <= 1'b0;
      tr_marker_s3 <= 1'b0;
    end else begin
      tr_valid_s2 <= tr_valid_s1;
      if (tr_valid_s1) begin
        tr_cross_s2  <= tr_cross_s1;
        tr_frac_s2   <= tr_frac_s1;
        tr_defect_s2 <= tr_defect_s1;
        tr_marker_s2 <= tr_marker_s1;
      end
      tr_valid_s3 <= tr_valid_s2;
      if (tr_valid_s2) begin
        tr_perr_s3   <= tr_defect_s2 ? {PERR_W{1'b0}} : tr_perr_s2;
        tr_score_s3  <= tr_defect_s2 ? {SCORE_W{1'b0}} : tr_score_s2;
        tr_defect_s3 <= tr_defect_s2;
        tr_marker_s3 <= tr_marker_s2;
      end
    end
  end

endmodule
