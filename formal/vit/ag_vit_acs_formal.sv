module ag_vit_acs_formal #(
    parameter int PAIR_METRIC_W = 8,
    parameter int METRIC_W = 12,
    parameter int PAIR_MAX = 254
) (
    input logic                        clk,
    input logic                        vit_enable,
    input logic                        vit_valid_s2,
    input logic [52*PAIR_METRIC_W-1:0] vit_pair_metric_s2
);

  localparam int NSTATE = 10;
  localparam int EXACT_W = METRIC_W + 2;
  localparam int SPREAD_MAX = 4 * PAIR_MAX;  // two words of four steps

  logic [NSTATE*METRIC_W-1:0] vit_metric_s3;
  logic [NSTATE*4-1:0] vit_column_s3;
  logic [NSTATE*EXACT_W-1:0] exact_metric_s3;
  logic [EXACT_W-1:0] exact_lowest_s3;
  logic [67:0] exact_select_s2;
  logic [NSTATE-1:0] exact_decided_s2;

  ag_vit_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .SURVIVOR_W   (12)
  ) u_acs (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .vit_metric_s3     (vit_metric_s3),
      .vit_column_s3     (vit_column_s3)
  );

  ag_vit_exact_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .EXACT_W      (EXACT_W)
  ) u_exact (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .exact_metric_s3   (exact_metric_s3),
      .exact_lowest_s3   (exact_lowest_s3),
      .exact_select_s2   (exact_select_s2),
      .exact_decided_s2  (exact_decided_s2)
  );

  // START AND BRANCH METRIC BOUND
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!vit_enable);
    for (int pair = 0; pair < 52; pair++) begin
      assume (vit_pair_metric_s2[pair*PAIR_METRIC_W+:PAIR_METRIC_W] <= PAIR_MAX);
    end
  end

  // SPREAD OF THE EXACT METRICS
  // The spread task proves this on the same exact model.
  always_comb begin
    assume (exact_lowest_s3 < (1 << METRIC_W));
    for (int state = 0; state < NSTATE; state++) begin
      assume (exact_metric_s3[state*EXACT_W+:EXACT_W] >= exact_lowest_s3);
      assume (exact_metric_s3[state*EXACT_W+:EXACT_W] <= exact_lowest_s3 + SPREAD_MAX);
    end
  end

  // ORDER
  // The detector picks the exact winner of every state, and its metrics
  // equal the exact ones modulo 2^METRIC_W.
  always_comb begin
    if (started) begin
      if (vit_enable && vit_valid_s2) assert (u_acs.vit_select_s2 == exact_select_s2);
      for (int state = 0; state < NSTATE; state++) begin
        assert (vit_metric_s3[state*METRIC_W+:METRIC_W] ==
                exact_metric_s3[state*EXACT_W+:METRIC_W]);
      end
    end
  end

endmodule
