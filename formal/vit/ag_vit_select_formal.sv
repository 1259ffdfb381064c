module ag_vit_select_formal #(
    parameter int PAIR_METRIC_W = 8,
    parameter int METRIC_W = 12
) (
    input logic                        clk,
    input logic                        vit_enable,
    input logic                        vit_valid_s2,
    input logic [52*PAIR_METRIC_W-1:0] vit_pair_metric_s2
);

  localparam int NSTATE = 10;
  localparam int EXACT_W = METRIC_W + 2;

  logic [NSTATE*EXACT_W-1:0] exact_metric_s3;
  logic [EXACT_W-1:0] exact_lowest_s3;
  logic [67:0] exact_select_s2;
  logic [NSTATE-1:0] exact_decided_s2;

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

  // WINNER
  // Metrics and pair sums are free, so this holds in every state.
  always_comb begin
    assert (&exact_decided_s2);
  end

endmodule
