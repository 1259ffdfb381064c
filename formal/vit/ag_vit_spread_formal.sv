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

  // Every state has a winning candidate, as the select task proves for any
  // metrics. Without this the solver has to rebuild the transitivity of the
  // comparisons at every step, and the task runs far longer.
  always_comb begin
    assume (&exact_decided_s2);
  end

  // SPREAD
  // Every state reaches every state in two words, so no metric exceeds the
  // minimum by more than two largest path metrics. The rebased minimum stays
  // below 2^METRIC_W.
  always_comb begin
    if (started) begin
      assert (exact_lowest_s3 < (1 << METRIC_W));
      for (int state = 0; state < NSTATE; state++) begin
        assert (exact_metric_s3[state*EXACT_W+:EXACT_W] >= exact_lowest_s3);
        assert (exact_metric_s3[state*EXACT_W+:EXACT_W] <= exact_lowest_s3 + SPREAD_MAX);
      end
    end
  end

endmodule
