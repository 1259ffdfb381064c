// Radix-16 add-compare-select over the 10-state trellis with register-exchange survivors.
module ag_vit_acs (
    clk,
    vit_enable,
    vit_valid_s2,
    vit_pair_metric_s2,
    vit_metric_s3,
    vit_column_s3
);

  `include "ag_defs.vh"

  parameter integer PAIR_METRIC_W = 8;
  parameter integer METRIC_W = 12;  // modulo path metric, see the detector notes
  parameter integer SURVIVOR_W = 48;

  localparam integer STATE_W = 4;
  localparam integer NWINDOW = 26;  // six-bit windows without an isolated bit
  localparam integer NPAIR = 2;
  localparam integer STORED_W = SURVIVOR_W - STATE_W;  // the newest four bits are the state
  localparam integer COLUMN_W = AG_NSTATE * STATE_W;

  input wire clk;
  input wire vit_enable;
  input wire vit_valid_s2;
  input wire [NPAIR*NWINDOW*PAIR_METRIC_W-1:0] vit_pair_metric_s2;
  output wire [AG_NSTATE*METRIC_W-1:0] vit_metric_s3;
  output wire [COLUMN_W-1:0] vit_column_s3;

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

  function automatic integer state_value(input integer index);
    integer value;
    integer count;
    begin
      state_value = 0;
      count = 0;
      for (value = 0; value < (1 << STATE_W); value = value + 1) begin
        if (is_run_limited(value, STATE_W) != 0) begin
          if (count == index) state_value = value;
          count = count + 1;
        end
      end
    end
  endfunction

  function automatic integer window_rank(input integer value);
    integer lower;
    begin
      window_rank = 0;
      for (lower = 0; lower < value; lower = lower + 1) begin
        window_rank = window_rank + is_run_limited(lower, 2 * STATE_W - 2);
      end
    end
  endfunction

  function automatic integer is_path(input integer source, input integer destination);
    begin
      is_path =
          is_run_limited((state_value(source) << STATE_W) | state_value(destination), 2 * STATE_W);
    end
  endfunction

  function automatic integer candidate_count(input integer destination);
    integer source;
    begin
      candidate_count = 0;
      for (source = 0; source < AG_NSTATE; source = source + 1) begin
        candidate_count = candidate_count + is_path(source, destination);
      end
    end
  endfunction

  function automatic integer first_path(input integer destination);
    integer lower;
    begin
      first_path = 0;
      for (lower = 0; lower < destination; lower = lower + 1) begin
        first_path = first_path + candidate_count(lower);
      end
    end
  endfunction

  function automatic integer candidate_source(input integer destination, input integer candidate);
    integer source;
    integer count;
    begin
      candidate_source = 0;
      count = 0;
      for (source = 0; source < AG_NSTATE; source = source + 1) begin
        if (is_path(source, destination) != 0) begin
          if (count == candidate) candidate_source = source;
          count = count + 1;
        end
      end
    end
  endfunction

  // STATE REGISTERS
  wire [AG_NPATH-1:0] vit_select_s2;  // one-hot per destination
  wire [AG_NSTATE*STORED_W-1:0] vit_stored_s3;

  genvar destination, candidate, other, position;
  generate
    for (destination = 0; destination < AG_NSTATE; destination = destination + 1) begin : g_state
      localparam integer NCAND = candidate_count(destination);
      localparam integer FIRST = first_path(destination);

      wire [METRIC_W-1:0] vit_candidate[0:NCAND-1];
      wire [STORED_W-1:0] vit_shifted  [0:NCAND-1];
      wire [   NCAND-1:0] vit_win;

      // ADD
      for (candidate = 0; candidate < NCAND; candidate = candidate + 1) begin : g_add
        localparam integer SOURCE = candidate_source(destination, candidate);
        localparam integer SOURCE_VALUE = state_value(SOURCE);
        localparam integer PATH_VALUE = (SOURCE_VALUE << STATE_W) | state_value(destination);
        localparam integer FIRST_WINDOW = window_rank(PATH_VALUE >> 2);
        localparam integer SECOND_WINDOW = NWINDOW + window_rank(PATH_VALUE & 63);

        // The four-step metric is added here as its two pair sums. Folding
        // that add into the loop saves 68 adders and their registers, and
        // the loop has the slack for it.
        wire [PAIR_METRIC_W-1:0] first_pair =
            vit_pair_metric_s2[FIRST_WINDOW*PAIR_METRIC_W+:PAIR_METRIC_W];
        wire [PAIR_METRIC_W-1:0] second_pair =
            vit_pair_metric_s2[SECOND_WINDOW*PAIR_METRIC_W+:PAIR_METRIC_W];

        assign vit_candidate[candidate] = vit_metric_s3[SOURCE*METRIC_W+:METRIC_W] +
            {{(METRIC_W - PAIR_METRIC_W) {1'b0}}, first_pair} +
            {{(METRIC_W - PAIR_METRIC_W) {1'b0}}, second_pair};
        assign vit_shifted[candidate] = {
          vit_stored_s3[SOURCE*STORED_W+:STORED_W-STATE_W], SOURCE_VALUE[STATE_W-1:0]
        };
      end

      // COMPARE
      // Bit other of vit_beats is set when candidate beats candidate other. A
      // pair is decided by the sign of its difference modulo 2^METRIC_W, and
      // the lower candidate wins a tie.
      for (candidate = 0; candidate < NCAND; candidate = candidate + 1) begin : g_compare
        wire [NCAND-1:0] vit_beats;

        for (other = 0; other < NCAND; other = other + 1) begin : g_other
          if (other < candidate) begin : g_below
            wire [METRIC_W-1:0] difference = vit_candidate[candidate] - vit_candidate[other];
            assign vit_beats[other] = difference[METRIC_W-1];
          end else if (other > candidate) begin : g_above
            wire [METRIC_W-1:0] difference = vit_candidate[other] - vit_candidate[candidate];
            assign vit_beats[other] = ~difference[METRIC_W-1];
          end else begin : g_self
            assign vit_beats[other] = 1'b1;
          end
        end

        assign vit_win[candidate] = &vit_beats;
      end

      // SELECT
      wire [METRIC_W-1:0] vit_metric_or[0:NCAND];
      wire [STORED_W-1:0] vit_stored_or[0:NCAND];

      assign vit_metric_or[0] = {METRIC_W{1'b0}};
      assign vit_stored_or[0] = {STORED_W{1'b0}};

      for (candidate = 0; candidate < NCAND; candidate = candidate + 1) begin : g_select
        assign vit_metric_or[candidate+1] = vit_metric_or[candidate] |
            ({METRIC_W{vit_select_s2[FIRST+candidate]}} & vit_candidate[candidate]);
        assign vit_stored_or[candidate+1] = vit_stored_or[candidate] |
            ({STORED_W{vit_select_s2[FIRST+candidate]}} & vit_shifted[candidate]);
      end

      assign vit_select_s2[FIRST+:NCAND] = vit_win;

      // UPDATE
      reg [METRIC_W-1:0] vit_metric_q;
      reg [STORED_W-1:0] vit_stored_q;

      always @(posedge clk) begin
        if (!vit_enable) begin
          vit_metric_q <= {METRIC_W{1'b0}};
          vit_stored_q <= {STORED_W{1'b0}};
        end else if (vit_valid_s2) begin
          vit_metric_q <= vit_metric_or[NCAND];
          vit_stored_q <= vit_stored_or[NCAND];
        end
      end

      assign vit_metric_s3[destination*METRIC_W+:METRIC_W] = vit_metric_q;
      assign vit_stored_s3[destination*STORED_W+:STORED_W] = vit_stored_q;

      // The oldest bit of the survivor is the earliest bit of the column.
      for (position = 0; position < STATE_W; position = position + 1) begin : g_column
        assign vit_column_s3[destination*STATE_W+position] =
            vit_stored_s3[(destination+1)*STORED_W-1-position];
      end
    end
  endgenerate

endmodule
