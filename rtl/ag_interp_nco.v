// NCO that places the channel samples of each ADC word.
module ag_interp_nco (
    clk,
    rst_n,
    regs_enable,
    interp_step,
    tr_nco_step,
    tr_nco_corr,
    regs_nco_max,
    interp_valid_s0,
    interp_count_s0,
    interp_position_s0
);

  `include "ag_defs.vh"

  parameter integer FRAC_W = AG_NCO_FRAC;
  parameter integer PHASE_W = AG_INTERP_PHASE_W;  // fraction bits presented per position

  localparam integer POS_W = FRAC_W + 2;  // position in [0, 4.0)
  localparam integer REQUEST_W = POS_W + 2;  // step plus correction, signed
  localparam integer CANDIDATE_W = POS_W + 3;  // p + 4 * spacing
  localparam integer POINT_W = PHASE_W + 2;
  localparam signed [REQUEST_W-1:0] ONE = {{(REQUEST_W - FRAC_W - 1) {1'b0}}, 1'b1, {FRAC_W{1'b0}}};

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire interp_step;  // an ADC word is waiting for its step
  input wire [POS_W-1:0] tr_nco_step;
  input wire [POS_W-1:0] tr_nco_corr;
  input wire [POS_W-1:0] regs_nco_max;
  output reg interp_valid_s0;
  output reg [AG_INTERP_COUNT_W-1:0] interp_count_s0;
  output reg [AG_NLANE*POINT_W-1:0] interp_position_s0;  // lane 0 in the low bits

  reg [POS_W-1:0] interp_phase_q;  // position of the next channel sample

  // SPACING
  wire signed [REQUEST_W-1:0] interp_step_wide = {2'b00, tr_nco_step};
  wire signed [REQUEST_W-1:0] interp_corr_wide = {{2{tr_nco_corr[POS_W-1]}}, tr_nco_corr};
  wire signed [REQUEST_W-1:0] interp_max = {2'b00, regs_nco_max};
  wire signed [REQUEST_W-1:0] interp_request = interp_step_wide + interp_corr_wide;
  wire signed [REQUEST_W-1:0] interp_bounded = (interp_request > interp_max) ? interp_max :
      interp_request;
  wire [POS_W-1:0] interp_spacing = (interp_bounded < ONE) ? ONE[POS_W-1:0] :
      interp_bounded[POS_W-1:0];

  // CANDIDATES
  wire [CANDIDATE_W-1:0] interp_phase_wide = {3'b000, interp_phase_q};
  wire [CANDIDATE_W-1:0] interp_spacing_wide = {3'b000, interp_spacing};
  wire [CANDIDATE_W-1:0] interp_candidate_1 = interp_phase_wide + interp_spacing_wide;
  wire [CANDIDATE_W-1:0] interp_candidate_2 = interp_phase_wide + (interp_spacing_wide << 1);
  wire [CANDIDATE_W-1:0] interp_candidate_3 = interp_phase_wide + interp_spacing_wide +
      (interp_spacing_wide << 1);
  // Four spacings always reach 4.0, so only the wrapped low bits are kept.
  wire [POS_W-1:0] interp_candidate_4 = interp_phase_q + (interp_spacing << 2);

  wire interp_below_1 = (interp_candidate_1[CANDIDATE_W-1:POS_W] == 3'd0);
  wire interp_below_2 = (interp_candidate_2[CANDIDATE_W-1:POS_W] == 3'd0);
  wire interp_below_3 = (interp_candidate_3[CANDIDATE_W-1:POS_W] == 3'd0);

  // COUNT AND WRAP
  // The first candidate at or past 4.0 lies below 8.0, so its low bits are
  // the candidate less 4.0.
  reg [AG_INTERP_COUNT_W-1:0] interp_count;
  reg [POS_W-1:0] interp_beyond;

  always @(*) begin
    if (!interp_below_1) begin
      interp_count  = 3'd1;
      interp_beyond = interp_candidate_1[POS_W-1:0];
    end else if (!interp_below_2) begin
      interp_count  = 3'd2;
      interp_beyond = interp_candidate_2[POS_W-1:0];
    end else if (!interp_below_3) begin
      interp_count  = 3'd3;
      interp_beyond = interp_candidate_3[POS_W-1:0];
    end else begin
      interp_count  = 3'd4;
      interp_beyond = interp_candidate_4;
    end
  end

  // NCO STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_phase_q  <= {POS_W{1'b0}};
      interp_valid_s0 <= 1'b0;
      interp_count_s0 <= {AG_INTERP_COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      interp_phase_q  <= {POS_W{1'b0}};
      interp_valid_s0 <= 1'b0;
      interp_count_s0 <= {AG_INTERP_COUNT_W{1'b0}};
    end else begin
      interp_valid_s0 <= interp_step;
      if (interp_step) begin
        interp_phase_q  <= interp_beyond;
        interp_count_s0 <= interp_count;
      end else begin
        interp_count_s0 <= {AG_INTERP_COUNT_W{1'b0}};
      end
    end
  end

  // POSITIONS
  // Lanes at or past the count carry candidates beyond 4.0 and are not used.
  always @(posedge clk) begin
    if (interp_step) begin
      interp_position_s0 <= {
        interp_candidate_3[POS_W-1-:POINT_W],
        interp_candidate_2[POS_W-1-:POINT_W],
        interp_candidate_1[POS_W-1-:POINT_W],
        interp_phase_q[POS_W-1-:POINT_W]
      };
    end
  end

endmodule
