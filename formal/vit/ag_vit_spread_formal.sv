module ag_vit_spread_formal #(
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

  logic [NSTATE*EXACT_W-1:0] exact_metric_s3;
  logic [EXACT_W-1:0] exact_lowest_s3;
  logic [67:0] exact_select_s2;

  ag_vit_exact_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .EXACT_W      (EXACT_W),
      .REBASE       (0)
  ) u_exact (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .exact_metric_s3   (exact_metric_s3),
      .exact_lowest_s3   (exact_lowest_s3),
      .exact_select_s2   (exact_select_s2)
  );

  // START AND BRANCH METRIC BOUND
  // The metrics change only on valid words, so a cycle without one repeats
  // the state. Valid is held high to keep the induction over words.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!vit_enable);
    assume (vit_valid_s2);
    for (int pair = 0; pair < 52; pair++) begin
      assume (vit_pair_metric_s2[pair*PAIR_METRIC_W+:PAIR_METRIC_W] <= PAIR_MAX);
    end
  end

  // SPREAD
  // Every state reaches every state in two words, so no metric exceeds the
  // minimum, which is zero here, by more than two largest path metrics.
  always_comb begin
    if (started) begin
      for (int state = 0; state < NSTATE; state++) begin
        assert (exact_metric_s3[state*EXACT_W+:EXACT_W] <= SPREAD_MAX);
      end
    end
  end

endmodule
