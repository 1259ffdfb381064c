module ag_vit_chk #(
    parameter int NSTATE = 10,
    parameter int NPATH = 68,
    parameter int NWINDOW = 26,
    parameter int PAIR_METRIC_W = 8,
    parameter int METRIC_W = 12
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               vit_enable,
    input logic                               vit_valid_s2,
    input logic [2*NWINDOW*PAIR_METRIC_W-1:0] vit_pair_metric_s2,
    input logic [                  NPATH-1:0] vit_select_s2,
    input logic [        NSTATE*METRIC_W-1:0] vit_metric_s3,
    input logic                               vit_valid,
    input logic [                        3:0] vit_bits
);

  localparam int PAIR_MAX = 2 * ((1 << (PAIR_METRIC_W - 1)) - 1);  // two saturated step metrics
  localparam int SPREAD_MAX = 4 * PAIR_MAX;  // two words of four steps

  // TRELLIS TABLES
  function automatic bit run_limited(int value, int width);
    for (int position = 1; position < width - 1; position++) begin
      bit previous = value[position-1];
      bit current = value[position];
      bit next = value[position+1];
      if (previous != current && current != next) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int state_value(int index);
    int count = 0;
    for (int value = 0; value < 16; value++) begin
      if (run_limited(value, 4)) begin
        if (count == index) return value;
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int window_rank(int value);
    int rank = 0;
    for (int lower = 0; lower < value; lower++) rank += int'(run_limited(lower, 6));
    return rank;
  endfunction

  // Path p of destination-major order: its source and destination index and
  // the two pair sums whose total is its four-step metric.
  int path_source[NPATH];
  int path_destination[NPATH];
  int path_first[NPATH];
  int path_second[NPATH];

  initial begin
    int path = 0;
    int value;
    for (int destination = 0; destination < NSTATE; destination++) begin
      for (int source = 0; source < NSTATE; source++) begin
        value = state_value(source) * 16 + state_value(destination);
        if (run_limited(value, 8)) begin
          path_source[path] = source;
          path_destination[path] = destination;
          path_first[path] = window_rank(value >> 2);
          path_second[path] = NWINDOW + window_rank(value & 63);
          path++;
        end
      end
    end
  end

  function automatic longint path_metric(int path);
    return longint'(vit_pair_metric_s2[path_first[path]*PAIR_METRIC_W+:PAIR_METRIC_W]) +
        longint'(vit_pair_metric_s2[path_second[path]*PAIR_METRIC_W+:PAIR_METRIC_W]);
  endfunction

  // EXACT METRICS
  // The checker follows the detector's own choices with unbounded metrics
  // and checks that every choice is the exact minimum.
  longint exact_metric[NSTATE];
  longint exact_next[NSTATE];
  logic select_onehot;
  logic select_minimal;
  logic metric_congruent;
  logic metric_spread;
  logic pair_bounded;

  always_comb begin
    int winners[NSTATE];
    longint candidate;
    select_onehot  = 1'b1;
    select_minimal = 1'b1;
    for (int state = 0; state < NSTATE; state++) begin
      winners[state] = 0;
      exact_next[state] = 0;
    end
    for (int path = 0; path < NPATH; path++) begin
      if (vit_select_s2[path]) begin
        winners[path_destination[path]]++;
        exact_next[path_destination[path]] = exact_metric[path_source[path]] + path_metric(path);
      end
    end
    for (int state = 0; state < NSTATE; state++) begin
      if (winners[state] != 1) select_onehot = 1'b0;
    end
    for (int path = 0; path < NPATH; path++) begin
      candidate = exact_metric[path_source[path]] + path_metric(path);
      if (candidate < exact_next[path_destination[path]]) select_minimal = 1'b0;
      if (candidate == exact_next[path_destination[path]] && !vit_select_s2[path]) begin
        // equal candidates: the lowest index must have won
        for (int later = path + 1; later < NPATH; later++) begin
          if (path_destination[later] == path_destination[path] && vit_select_s2[later])
            select_minimal = 1'b0;
        end
      end
    end
    metric_congruent = 1'b1;
    metric_spread = 1'b1;
    for (int state = 0; state < NSTATE; state++) begin
      if (vit_metric_s3[state*METRIC_W+:METRIC_W] != exact_metric[state][METRIC_W-1:0])
        metric_congruent = 1'b0;
      for (int other = 0; other < NSTATE; other++) begin
        if (exact_metric[state] - exact_metric[other] > SPREAD_MAX) metric_spread = 1'b0;
      end
    end
    pair_bounded = 1'b1;
    for (int pair = 0; pair < 2 * NWINDOW; pair++) begin
      if (vit_pair_metric_s2[pair*PAIR_METRIC_W+:PAIR_METRIC_W] > PAIR_MAX) pair_bounded = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !vit_enable) begin
      for (int state = 0; state < NSTATE; state++) exact_metric[state] <= 0;
    end else if (vit_valid_s2) begin
      for (int state = 0; state < NSTATE; state++) exact_metric[state] <= exact_next[state];
    end
  end

  // RUN LENGTH
  // The output stream restarts at every run as if preceded by zeros.
  logic last_bit;
  logic last_long;  // the current run already holds two bits
  logic short_run;
  logic next_bit;
  logic next_long;

  always_comb begin
    next_bit  = last_bit;
    next_long = last_long;
    short_run = 1'b0;
    for (int lane = 0; lane < 4; lane++) begin
      if (vit_bits[lane] == next_bit) begin
        next_long = 1'b1;
      end else begin
        if (!next_long) short_run = 1'b1;
        next_bit  = vit_bits[lane];
        next_long = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || !vit_enable) begin
      last_bit  <= 1'b0;
      last_long <= 1'b1;
    end else if (vit_valid) begin
      last_bit  <= next_bit;
      last_long <= next_long;
    end
  end

  // PROPERTIES
  logic acs_step;

  assign acs_step = vit_enable && vit_valid_s2;

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) acs_step |-> select_onehot);

  a_modulo_order :
  assert property (@(posedge clk) disable iff (!rst_n) acs_step |-> select_minimal);

  a_metric_congruent :
  assert property (@(posedge clk) disable iff (!rst_n) vit_enable |-> metric_congruent);

  a_metric_spread :
  assert property (@(posedge clk) disable iff (!rst_n) vit_enable |-> metric_spread);

  // The proof of the metric width assumes this bound.
  a_pair_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) acs_step |-> pair_bounded);

  a_no_short_run :
  assert property (@(posedge clk) disable iff (!rst_n) (vit_enable && vit_valid) |-> !short_run);

  c_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      vit_enable && vit_valid_s2 && (exact_metric[0] >= (longint'(1) << METRIC_W)));

endmodule
