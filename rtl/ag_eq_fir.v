// Four-lane 11-tap FIR of the equalizer, from the stage 1 window to the output word.
module ag_eq_fir (
    clk,
    eq_window_s1,
    eq_coef_live,
    eq_word_s4
);

  `include "ag_defs.vh"

  localparam integer HIST_N = AG_NTAP - 1;
  localparam integer WINDOW_N = HIST_N + AG_NLANE;
  localparam integer WINDOW_W = WINDOW_N * AG_CW;
  localparam integer PROD_W = AG_CW + AG_COEF_W;
  localparam integer NPROD = AG_NLANE * AG_NTAP;
  localparam integer GROUP_N = 4;  // products per partial sum
  localparam integer NGROUP = (AG_NTAP + GROUP_N - 1) / GROUP_N;
  localparam integer PART_W = PROD_W + 2;
  localparam integer ACC_W = PROD_W + 3;
  localparam integer SHIFT_W = ACC_W - AG_COEF_FRAC;
  localparam [ACC_W-1:0] ROUND = 1 << (AG_COEF_FRAC - 1);
  localparam signed [SHIFT_W-1:0] Y_MAX = (1 <<< (AG_YW - 1)) - 1;
  localparam signed [SHIFT_W-1:0] Y_MIN = -(1 <<< (AG_YW - 1));

  input wire clk;
  input wire [WINDOW_W-1:0] eq_window_s1;  // x[4n-10] in the low byte
  input wire [AG_COEF_BUS_W-1:0] eq_coef_live;  // c(n) while word n enters
  output wire [AG_YWORD_W-1:0] eq_word_s4;

  reg     [         AG_COEF_BUS_W-1:0] eq_coef_s1;
  wire    [          NPROD*PROD_W-1:0] eq_prod_s2;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_next;
  reg     [AG_NLANE*NGROUP*PART_W-1:0] eq_part_s3;
  reg     [            AG_YWORD_W-1:0] eq_word_next;
  reg     [            AG_YWORD_W-1:0] eq_word_q;

  integer                              lane;
  integer                              group;
  integer                              tap;
  reg     [                PART_W-1:0] part_sum;
  reg     [                 ACC_W-1:0] acc_sum;
  reg     [               SHIFT_W-1:0] shifted;

  // STAGE 1 COEFFICIENTS
  always @(posedge clk) begin
    eq_coef_s1 <= eq_coef_live;
  end

  // STAGE 2 PRODUCTS
  genvar g_lane;
  genvar g_tap;
  generate
    for (g_lane = 0; g_lane < AG_NLANE; g_lane = g_lane + 1) begin : g_lanes
      for (g_tap = 0; g_tap < AG_NTAP; g_tap = g_tap + 1) begin : g_taps
        wire signed [AG_CW-1:0] eq_sample_s1;
        wire signed [AG_COEF_W-1:0] eq_tap_s1;
        reg signed [PROD_W-1:0] eq_product_s2;

        assign eq_sample_s1 = eq_window_s1[(HIST_N+g_lane-g_tap)*AG_CW+:AG_CW];
        assign eq_tap_s1 = eq_coef_s1[g_tap*AG_COEF_W+:AG_COEF_W];

        always @(posedge clk) begin
          eq_product_s2 <= eq_sample_s1 * eq_tap_s1;
        end

        assign eq_prod_s2[(g_lane*AG_NTAP+g_tap)*PROD_W+:PROD_W] = eq_product_s2;
      end
    end
  endgenerate

  // STAGE 3 PARTIAL SUMS
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      for (group = 0; group < NGROUP; group = group + 1) begin
        part_sum = {PART_W{1'b0}};
        for (tap = group * GROUP_N; tap < (group + 1) * GROUP_N; tap = tap + 1) begin
          if (tap < AG_NTAP) begin
            part_sum = part_sum + {{(PART_W - PROD_W) {eq_prod_s2[(lane*AG_NTAP+tap+1)*PROD_W-1]}},
                                   eq_prod_s2[(lane*AG_NTAP+tap)*PROD_W+:PROD_W]};
          end
        end
        eq_part_next[(lane*NGROUP+group)*PART_W+:PART_W] = part_sum;
      end
    end
  end

  always @(posedge clk) begin
    eq_part_s3 <= eq_part_next;
  end

  // STAGE 4 LANE SUMS, SCALE AND SATURATE
  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      acc_sum = ROUND;
      for (group = 0; group < NGROUP; group = group + 1) begin
        acc_sum = acc_sum + {{(ACC_W - PART_W) {eq_part_s3[(lane*NGROUP+group+1)*PART_W-1]}},
                             eq_part_s3[(lane*NGROUP+group)*PART_W+:PART_W]};
      end
      shifted = acc_sum[AG_COEF_FRAC+:SHIFT_W];
      if ($signed(shifted) > Y_MAX) begin
        eq_word_next[lane*AG_YW+:AG_YW] = Y_MAX[AG_YW-1:0];
      end else if ($signed(shifted) < Y_MIN) begin
        eq_word_next[lane*AG_YW+:AG_YW] = Y_MIN[AG_YW-1:0];
      end else begin
        eq_word_next[lane*AG_YW+:AG_YW] = shifted[AG_YW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    eq_word_q <= eq_word_next;
  end

  assign eq_word_s4 = eq_word_q;

endmodule
