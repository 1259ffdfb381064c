module ag_vit_exact_acs #(
    parameter int PAIR_METRIC_W = 8,
    parameter int METRIC_W = 12,
    parameter int EXACT_W = METRIC_W + 2
) (
    input  logic                        clk,
    input  logic                        vit_enable,
    input  logic                        vit_valid_s2,
    input  logic [52*PAIR_METRIC_W-1:0] vit_pair_metric_s2,
    output logic [      10*EXACT_W-1:0] exact_metric_s3,
    output logic [         EXACT_W-1:0] exact_lowest_s3,
    output logic [                67:0] exact_select_s2,
    output logic [                 9:0] exact_decided_s2     // some candidate won
);

  localparam int NSTATE = 10;
  localparam int NPATH = 68;

  // TRELLIS TABLES
  function automatic bit run_limited(int value, int width);
    for (int position = 1; position < width - 1; position++) begin
      if (value[position] != value[position-1] && value[position] != value[position+1]) return 0;
    end
    return 1;
  endfunction

  function automatic int state_value(int index);
    int count = 0;
    for (int value = 0; value < 16; value++) begin
      if (run_limited(value, 4)) begin
        if (count == index) return value;
        count++;
      end
    end
    return 0;
  endfunction

  function automatic int window_rank(int value);
    int rank = 0;
    for (int lower = 0; lower < value; lower++) rank += int'(run_limited(lower, 6));
    return rank;
  endfunction

  // Per path, destination-major: destination index in [7:0], source index
  // in [15:8], and the pair sums of steps 0 and 1 and of steps 2 and 3.
  function automatic logic [NPATH*32-1:0] path_table();
    int count = 0;
    int value;
    path_table = '0;
    for (int destination = 0; destination < NSTATE; destination++) begin
      for (int source = 0; source < NSTATE; source++) begin
        value = state_value(source) * 16 + state_value(destination);
        if (run_limited(value, 8)) begin
          path_table[count*32+:32] = {
            8'(26 + window_rank(value & 63)),
            8'(window_rank(value >> 2)),
            8'(source),
            8'(destination)
          };
          count++;
        end
      end
    end
  endfunction

  localparam logic [NPATH*32-1:0] PATHS = path_table();

  // EXACT ACS
  // Candidates are compared without wrap, every pair of one state once, and
  // the lowest candidate wins a tie. After each step the metrics drop by the
  // minimum rounded down to a multiple of 2^METRIC_W, which keeps them small
  // and leaves their low METRIC_W bits, and every difference, unchanged.
  logic [NSTATE-1:0][EXACT_W-1:0] metric;
  logic [NPATH-1:0][EXACT_W-1:0] candidate;
  logic [NSTATE-1:0][EXACT_W-1:0] best;
  logic [EXACT_W-1:0] floor;
  logic [EXACT_W-1:0] rebase;

  for (genvar path = 0; path < NPATH; path++) begin : g_path
    localparam int DESTINATION = PATHS[path*32+:8];
    localparam int SOURCE = PATHS[path*32+8+:8];
    localparam int FIRST = PATHS[path*32+16+:8];
    localparam int SECOND = PATHS[path*32+24+:8];

    logic [NPATH-1:0] beats;

    assign candidate[path] = metric[SOURCE] +
        EXACT_W'(vit_pair_metric_s2[FIRST*PAIR_METRIC_W+:PAIR_METRIC_W]) +
        EXACT_W'(vit_pair_metric_s2[SECOND*PAIR_METRIC_W+:PAIR_METRIC_W]);

    for (genvar other = 0; other < NPATH; other++) begin : g_other
      if (other == path || PATHS[other*32+:8] != DESTINATION) begin : g_none
        assign beats[other] = 1'b1;
      end else if (other < path) begin : g_below
        assign beats[other] = candidate[path] < candidate[other];
      end else begin : g_above
        assign beats[other] = candidate[path] <= candidate[other];
      end
    end

    assign exact_select_s2[path] = &beats;
  end

  always_comb begin
    for (int state = 0; state < NSTATE; state++) begin
      best[state] = '0;
      exact_decided_s2[state] = 1'b0;
    end
    for (int path = 0; path < NPATH; path++) begin
      if (exact_select_s2[path]) begin
        best[PATHS[path*32+:8]] = candidate[path];
        exact_decided_s2[PATHS[path*32+:8]] = 1'b1;
      end
    end
    floor = best[0];
    for (int state = 1; state < NSTATE; state++) begin
      if (best[state] < floor) floor = best[state];
    end
    rebase = {floor[EXACT_W-1:METRIC_W], {METRIC_W{1'b0}}};
  end

  // The smallest metric is kept with them, so a checker needs no search.
  logic [EXACT_W-1:0] lowest;

  always_ff @(posedge clk) begin
    if (!vit_enable) lowest <= '0;
    else if (vit_valid_s2) lowest <= floor - rebase;
    for (int state = 0; state < NSTATE; state++) begin
      if (!vit_enable) metric[state] <= '0;
      else if (vit_valid_s2) metric[state] <= best[state] - rebase;
    end
  end

  assign exact_lowest_s3 = lowest;

  always_comb begin
    for (int state = 0; state < NSTATE; state++) begin
      exact_metric_s3[state*EXACT_W+:EXACT_W] = metric[state];
    end
  end

endmodule
