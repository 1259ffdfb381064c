module ag_vit_link_formal #(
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
  localparam int SPREAD_MAX = 4 * PAIR_MAX;

  logic [NSTATE*EXACT_W-1:0] rebased_metric;
  logic [EXACT_W-1:0] rebased_lowest;
  logic [67:0] rebased_select;
  logic [NSTATE*EXACT_W-1:0] normal_metric;
  logic [EXACT_W-1:0] normal_lowest;
  logic [67:0] normal_select;

  ag_vit_exact_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .EXACT_W      (EXACT_W),
      .REBASE       (1)
  ) u_rebased (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .exact_metric_s3   (rebased_metric),
      .exact_lowest_s3   (rebased_lowest),
      .exact_select_s2   (rebased_select)
  );

  ag_vit_exact_acs #(
      .PAIR_METRIC_W(PAIR_METRIC_W),
      .METRIC_W     (METRIC_W),
      .EXACT_W      (EXACT_W),
      .REBASE       (0)
  ) u_normal (
      .clk               (clk),
      .vit_enable        (vit_enable),
      .vit_valid_s2      (vit_valid_s2),
      .vit_pair_metric_s2(vit_pair_metric_s2),
      .exact_metric_s3   (normal_metric),
      .exact_lowest_s3   (normal_lowest),
      .exact_select_s2   (normal_select)
  );

  // START AND BOUNDS
  // The spread of the normalized model is proved by the spread task.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!vit_enable);
    for (int pair = 0; pair < 52; pair++) begin
      assume (vit_pair_metric_s2[pair*PAIR_METRIC_W+:PAIR_METRIC_W] <= PAIR_MAX);
    end
    for (int state = 0; state < NSTATE; state++) begin
      assume (normal_metric[state*EXACT_W+:EXACT_W] <= SPREAD_MAX);
    end
  end

  // LINK
  // The rebased model decides as the normalized one and differs from it by
  // its own minimum, so it meets the bound that the order task assumes.
  always_comb begin
    if (started) begin
      assert (rebased_lowest < (1 << METRIC_W));
      assert (normal_select == rebased_select);
      for (int state = 0; state < NSTATE; state++) begin
        assert (rebased_metric[state*EXACT_W+:EXACT_W] ==
                normal_metric[state*EXACT_W+:EXACT_W] + rebased_lowest);
        assert (rebased_metric[state*EXACT_W+:EXACT_W] >= rebased_lowest);
        assert (rebased_metric[state*EXACT_W+:EXACT_W] <= rebased_lowest + SPREAD_MAX);
      end
    end
  end

endmodule
