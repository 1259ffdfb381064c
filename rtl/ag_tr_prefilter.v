// Boost prefilter of the timing detectors, one sample late.
module ag_tr_prefilter (
    clk,
    rst_n,
    regs_enable,
    regs_prefilter,
    cond_valid_s3,
    cond_word_s3,
    cond_defect_s3,
    cond_marker_s3,
    tr_valid_s1,
    tr_det_s1,
    tr_det_prev_s1,
    tr_defect_s1,
    tr_marker_s1
);

  `include "ag_defs.vh"

  localparam integer D_W = 9;  // detector sample, signed
  localparam integer DWORD_W = AG_NLANE * D_W;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire regs_prefilter;
  input wire cond_valid_s3;
  input wire [AG_CWORD_W-1:0] cond_word_s3;
  input wire cond_defect_s3;
  input wire cond_marker_s3;
  output reg tr_valid_s1;
  output reg [DWORD_W-1:0] tr_det_s1;
  output reg [D_W-1:0] tr_det_prev_s1;
  output reg tr_defect_s1;
  output reg tr_marker_s1;

  // SAMPLE WINDOW x(4n-2) TO x(4n+3)
  reg  signed [AG_CW-1:0] tr_hist2_s1;
  reg  signed [AG_CW-1:0] tr_hist3_s1;
  wire signed [AG_CW-1:0] tr_win_s0   [0:5];

  assign tr_win_s0[0] = tr_hist2_s1;
  assign tr_win_s0[1] = tr_hist3_s1;
  assign tr_win_s0[2] = cond_word_s3[0*AG_CW+:AG_CW];
  assign tr_win_s0[3] = cond_word_s3[1*AG_CW+:AG_CW];
  assign tr_win_s0[4] = cond_word_s3[2*AG_CW+:AG_CW];
  assign tr_win_s0[5] = cond_word_s3[3*AG_CW+:AG_CW];

  // FILTER
  wire [DWORD_W-1:0] tr_det_s0;

  genvar lane;
  generate
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin : g_lane
      wire signed [AG_CW+1:0] left_sample;
      wire signed [AG_CW+1:0] centre;
      wire signed [AG_CW+1:0] right_sample;
      wire signed [AG_CW+1:0] edge_sum;
      wire signed [  D_W-1:0] boost;
      wire signed [  D_W-1:0] boosted;

      assign left_sample = {{2{tr_win_s0[lane][AG_CW-1]}}, tr_win_s0[lane]};
      assign centre = {{2{tr_win_s0[lane+1][AG_CW-1]}}, tr_win_s0[lane+1]};
      assign right_sample = {{2{tr_win_s0[lane+2][AG_CW-1]}}, tr_win_s0[lane+2]};
      assign edge_sum = (centre <<< 1) - left_sample - right_sample;
      assign boost = {edge_sum[AG_CW+1], edge_sum[AG_CW+1:2]};
      assign boosted = centre[D_W-1:0] + boost;
      assign tr_det_s0[lane*D_W+:D_W] = regs_prefilter ? boosted : centre[D_W-1:0];
    end
  endgenerate

  // STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_hist2_s1    <= {AG_CW{1'b0}};
      tr_hist3_s1    <= {AG_CW{1'b0}};
      tr_valid_s1    <= 1'b0;
      tr_det_s1      <= {DWORD_W{1'b0}};
      tr_det_prev_s1 <= {D_W{1'b0}};
      tr_defect_s1   <= 1'b0;
      tr_marker_s1   <= 1'b0;
    end else if (!regs_enable) begin
      tr_hist2_s1    <= {AG_CW{1'b0}};
      tr_hist3_s1    <= {AG_CW{1'b0}};
      tr_valid_s1    <= 1'b0;
      tr_det_s1      <= {DWORD_W{1'b0}};
      tr_det_prev_s1 <= {D_W{1'b0}};
      tr_defect_s1   <= 1'b0;
      tr_marker_s1   <= 1'b0;
    end else begin
      tr_valid_s1 <= cond_valid_s3;
      if (cond_valid_s3) begin
        tr_hist2_s1    <= tr_win_s0[4];
        tr_hist3_s1    <= tr_win_s0[5];
        tr_det_s1      <= tr_det_s0;
        tr_det_prev_s1 <= tr_det_s1[(AG_NLANE-1)*D_W+:D_W];
        tr_defect_s1   <= cond_defect_s3;
        tr_marker_s1   <= cond_marker_s3;
      end
    end
  end

endmodule
