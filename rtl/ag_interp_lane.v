// One cubic interpolator: window select, coefficient lookup, sum and saturation.
module ag_interp_lane (
    clk,
    interp_position_s0,
    interp_window_s0,
    interp_sample_s2
);

  `include "ag_defs.vh"

  localparam integer WINDOW = 7;  // s(4c-1) to s(4c+5)
  localparam integer TAPS = 4;
  localparam integer INDEX_W = 2;
  localparam integer POINT_W = INDEX_W + AG_INTERP_PHASE_W;
  localparam integer INNER_1 = AG_INTERP_OUTER_W;  // table fields
  localparam integer INNER_2 = AG_INTERP_OUTER_W + AG_INTERP_INNER_W;
  localparam integer OUTER_3 = AG_INTERP_OUTER_W + 2 * AG_INTERP_INNER_W;
  localparam signed [AG_INTERP_ACC_W-1:0] ROUND = 1 << (AG_INTERP_COEF_FRAC - 1);
  localparam integer ROUNDED_W = AG_INTERP_ACC_W - AG_INTERP_COEF_FRAC;
  localparam signed [ROUNDED_W-1:0] SAMPLE_MAX = (1 << (AG_SW - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] SAMPLE_MIN = -(1 << (AG_SW - 1));

  input wire clk;
  input wire [POINT_W-1:0] interp_position_s0;  // sample index and table phase
  input wire [WINDOW*AG_SW-1:0] interp_window_s0;  // s(4c-1) in the low bits
  output reg [AG_SW-1:0] interp_sample_s2;

  // WINDOW AND COEFFICIENTS
  // Position idx reads s(4c+idx-1) to s(4c+idx+2), which start at window
  // entry idx.
  wire [INDEX_W-1:0] interp_index_s0 = interp_position_s0[POINT_W-1-:INDEX_W];
  wire [AG_INTERP_PHASE_W-1:0] interp_phase_s0 = interp_position_s0[0+:AG_INTERP_PHASE_W];
  wire [AG_INTERP_TABLE_W-1:0] interp_coef_s0;

  ag_interp_table u_table (
      .interp_phase(interp_phase_s0),
      .interp_coef (interp_coef_s0)
  );

  reg [TAPS*AG_SW-1:0] interp_taps_s1;
  reg [AG_INTERP_TABLE_W-1:0] interp_coef_s1;

  always @(posedge clk) begin
    interp_taps_s1 <= interp_window_s0[interp_index_s0*AG_SW+:TAPS*AG_SW];
    interp_coef_s1 <= interp_coef_s0;
  end

  // SUM OF PRODUCTS
  // The outer coefficients are stored as magnitudes, so their products are
  // subtracted.
  wire signed [AG_INTERP_OUTER_W:0] interp_outer_0_s1 = {
    1'b0, interp_coef_s1[0+:AG_INTERP_OUTER_W]
  };
  wire signed [AG_INTERP_INNER_W:0] interp_inner_1_s1 = {
    1'b0, interp_coef_s1[INNER_1+:AG_INTERP_INNER_W]
  };
  wire signed [AG_INTERP_INNER_W:0] interp_inner_2_s1 = {
    1'b0, interp_coef_s1[INNER_2+:AG_INTERP_INNER_W]
  };
  wire signed [AG_INTERP_OUTER_W:0] interp_outer_3_s1 = {
    1'b0, interp_coef_s1[OUTER_3+:AG_INTERP_OUTER_W]
  };
  wire signed [AG_SW-1:0] interp_tap_0_s1 = interp_taps_s1[0*AG_SW+:AG_SW];
  wire signed [AG_SW-1:0] interp_tap_1_s1 = interp_taps_s1[1*AG_SW+:AG_SW];
  wire signed [AG_SW-1:0] interp_tap_2_s1 = interp_taps_s1[2*AG_SW+:AG_SW];
  wire signed [AG_SW-1:0] interp_tap_3_s1 = interp_taps_s1[3*AG_SW+:AG_SW];

  // Rounding drops the low bits of the sum.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AG_INTERP_ACC_W-1:0] interp_acc_s1 = ROUND +
      interp_inner_1_s1 * interp_tap_1_s1 + interp_inner_2_s1 * interp_tap_2_s1 -
      interp_outer_0_s1 * interp_tap_0_s1 - interp_outer_3_s1 * interp_tap_3_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [ROUNDED_W-1:0] interp_rounded_s1 =
      interp_acc_s1[AG_INTERP_ACC_W-1:AG_INTERP_COEF_FRAC];

  // SATURATION
  always @(posedge clk) begin
    if (interp_rounded_s1 > SAMPLE_MAX) begin
      interp_sample_s2 <= SAMPLE_MAX[AG_SW-1:0];
    end else if (interp_rounded_s1 < SAMPLE_MIN) begin
      interp_sample_s2 <= SAMPLE_MIN[AG_SW-1:0];
    end else begin
      interp_sample_s2 <= interp_rounded_s1[AG_SW-1:0];
    end
  end

endmodule
