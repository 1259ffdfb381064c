// Two-cycle best-state search with the survivor columns delayed to match.
module ag_vit_best (
    clk,
    rst_n,
    vit_enable,
    vit_column_valid_s14,
    vit_metric_s3,
    vit_column_s14,
    vit_defect_s14,
    vit_marker_s14,
    vit_raw_valid_s16,
    vit_raw_s16,
    vit_defect_s16,
    vit_marker_s16
);

  `include "ag_defs.vh"

  parameter integer METRIC_W = 12;

  localparam integer STATE_W = 4;
  localparam integer NGROUP = 3;  // winners kept after the first cycle
  localparam integer ENTRY_W = METRIC_W + STATE_W;

  input wire clk;
  input wire rst_n;
  input wire vit_enable;
  input wire vit_column_valid_s14;
  input wire [AG_NSTATE*METRIC_W-1:0] vit_metric_s3;
  input wire [AG_NSTATE*STATE_W-1:0] vit_column_s14;
  input wire vit_defect_s14;
  input wire vit_marker_s14;
  output wire vit_raw_valid_s16;
  output wire [STATE_W-1:0] vit_raw_s16;
  output wire vit_defect_s16;
  output wire vit_marker_s16;

  // The left entry holds the lower state indices and wins a tie. Metrics are
  // compared by the sign of their difference modulo 2^METRIC_W.
  function automatic [ENTRY_W-1:0] better(input reg [ENTRY_W-1:0] left,
                                          input reg [ENTRY_W-1:0] right);
    reg [METRIC_W-1:0] difference;
    begin
      difference = right[ENTRY_W-1:STATE_W] - left[ENTRY_W-1:STATE_W];
      better = difference[METRIC_W-1] ? right : left;
    end
  endfunction

  // FIRST CYCLE, TEN TO THREE
  wire [ENTRY_W-1:0] vit_entry_s14[0:AG_NSTATE-1];

  genvar state;
  generate
    for (state = 0; state < AG_NSTATE; state = state + 1) begin : g_entry
      assign vit_entry_s14[state] = {
        vit_metric_s3[state*METRIC_W+:METRIC_W], vit_column_s14[state*STATE_W+:STATE_W]
      };
    end
  endgenerate

  wire [ENTRY_W-1:0] vit_low_s14 = better(
      better(vit_entry_s14[0], vit_entry_s14[1]), better(vit_entry_s14[2], vit_entry_s14[3])
  );
  wire [ENTRY_W-1:0] vit_middle_s14 = better(
      better(vit_entry_s14[4], vit_entry_s14[5]), better(vit_entry_s14[6], vit_entry_s14[7])
  );
  wire [ENTRY_W-1:0] vit_high_s14 = better(vit_entry_s14[8], vit_entry_s14[9]);

  reg [ENTRY_W-1:0] vit_group_s15[0:NGROUP-1];
  reg [STATE_W-1:0] vit_raw_q;
  reg [16:15] vit_valid_q;
  reg [16:15] vit_defect_q;
  reg [16:15] vit_marker_q;

  always @(posedge clk) begin
    if (vit_column_valid_s14) begin
      vit_group_s15[0] <= vit_low_s14;
      vit_group_s15[1] <= vit_middle_s14;
      vit_group_s15[2] <= vit_high_s14;
    end
  end

  // SECOND CYCLE, THREE TO ONE
  wire [ENTRY_W-1:0] vit_pair_s15 = better(vit_group_s15[0], vit_group_s15[1]);
  wire [METRIC_W-1:0] vit_margin_s15 = vit_group_s15[2][ENTRY_W-1:STATE_W] -
      vit_pair_s15[ENTRY_W-1:STATE_W];

  always @(posedge clk) begin
    if (vit_valid_q[15]) begin
      vit_raw_q <= vit_margin_s15[METRIC_W-1] ? vit_group_s15[2][STATE_W-1:0] :
          vit_pair_s15[STATE_W-1:0];
    end
  end

  // VALID AND FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vit_valid_q  <= 2'b00;
      vit_defect_q <= 2'b00;
      vit_marker_q <= 2'b00;
    end else if (!vit_enable) begin
      vit_valid_q  <= 2'b00;
      vit_defect_q <= 2'b00;
      vit_marker_q <= 2'b00;
    end else begin
      vit_valid_q  <= {vit_valid_q[15], vit_column_valid_s14};
      vit_defect_q <= {vit_defect_q[15], vit_defect_s14};
      vit_marker_q <= {vit_marker_q[15], vit_marker_s14};
    end
  end

  assign vit_raw_valid_s16 = vit_valid_q[16];
  assign vit_raw_s16 = vit_raw_q;
  assign vit_defect_s16 = vit_defect_q[16];
  assign vit_marker_s16 = vit_marker_q[16];

endmodule
