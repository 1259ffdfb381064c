// Step metrics and their pair sums for the radix-16 Viterbi detector.
module ag_vit_bmu (
    clk,
    eq_valid_s4,
    eq_word_s4,
    lvl_levels,
    vit_valid_s1,
    vit_pair_metric_s2
);

  `include "ag_defs.vh"

  localparam integer STEP_METRIC_W = 7;  // |y - L| saturated
  localparam integer PAIR_METRIC_W = STEP_METRIC_W + 1;
  localparam integer DIFF_W = AG_YW + 1;
  localparam [DIFF_W-1:0] STEP_METRIC_MAX = (1 << STEP_METRIC_W) - 1;
  localparam integer NWINDOW = 26;  // six-bit windows without an isolated bit
  localparam integer NPAIR = 2;  // steps 0 and 1, steps 2 and 3

  input wire clk;
  input wire eq_valid_s4;
  input wire [AG_YWORD_W-1:0] eq_word_s4;
  input wire [AG_LVL_BUS_W-1:0] lvl_levels;
  input wire vit_valid_s1;
  output wire [NPAIR*NWINDOW*PAIR_METRIC_W-1:0] vit_pair_metric_s2;

  // TRELLIS TABLES
  function automatic integer is_run_limited(input integer value, input integer width);
    integer position;
    integer previous;
    integer current;
    integer next;
    begin
      is_run_limited = 1;
      for (position = 1; position < width - 1; position = position + 1) begin
        previous = (value >> (position - 1)) & 1;
        current  = (value >> position) & 1;
        next     = (value >> (position + 1)) & 1;
        if (previous != current && current != next) is_run_limited = 0;
      end
    end
  endfunction

  function automatic integer rank_of(input integer value, input integer width);
    integer lower;
    begin
      rank_of = 0;
      for (lower = 0; lower < value; lower = lower + 1) begin
        rank_of = rank_of + is_run_limited(lower, width);
      end
    end
  endfunction

  function automatic integer value_of(input integer rank, input integer width);
    integer value;
    integer count;
    begin
      value_of = 0;
      count = 0;
      for (value = 0; value < (1 << width); value = value + 1) begin
        if (is_run_limited(value, width) != 0) begin
          if (count == rank) value_of = value;
          count = count + 1;
        end
      end
    end
  endfunction

  // SAMPLES AND LEVELS
  reg [  AG_YWORD_W-1:0] vit_word_s1;
  reg [AG_LVL_BUS_W-1:0] vit_levels_s1;

  always @(posedge clk) begin
    if (eq_valid_s4) begin
      vit_word_s1   <= eq_word_s4;
      vit_levels_s1 <= lvl_levels;
    end
  end

  // STEP METRICS
  wire [STEP_METRIC_W-1:0] vit_step_metric_s1[0:AG_NLANE*AG_NLVL-1];

  genvar lane, level, pair, window;
  generate
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin : g_lane
      for (level = 0; level < AG_NLVL; level = level + 1) begin : g_level
        wire signed [AG_YW-1:0] sample = vit_word_s1[lane*AG_YW+:AG_YW];
        wire signed [AG_LW-1:0] target = vit_levels_s1[level*AG_LW+:AG_LW];
        wire signed [DIFF_W-1:0] difference = sample - target;
        wire [DIFF_W-1:0] magnitude = difference[DIFF_W-1] ? -difference : difference;

        assign vit_step_metric_s1[lane*AG_NLVL+level] =
            (magnitude > STEP_METRIC_MAX) ? STEP_METRIC_MAX[STEP_METRIC_W-1:0] :
            magnitude[STEP_METRIC_W-1:0];
      end
    end

    // PAIR SUMS
    for (pair = 0; pair < NPAIR; pair = pair + 1) begin : g_pair
      for (window = 0; window < NWINDOW; window = window + 1) begin : g_window
        localparam integer WINDOW_VALUE = value_of(window, 6);
        localparam integer FIRST = 2 * pair * AG_NLVL + rank_of(WINDOW_VALUE >> 1, 5);
        localparam integer SECOND = (2 * pair + 1) * AG_NLVL + rank_of(WINDOW_VALUE & 31, 5);

        reg [PAIR_METRIC_W-1:0] vit_pair_metric_q;

        always @(posedge clk) begin
          if (vit_valid_s1) begin
            vit_pair_metric_q <= vit_step_metric_s1[FIRST] + vit_step_metric_s1[SECOND];
          end
        end

        assign vit_pair_metric_s2[(pair*NWINDOW+window)*PAIR_METRIC_W+:PAIR_METRIC_W] =
            vit_pair_metric_q;
      end
    end
  endgenerate

endmodule
