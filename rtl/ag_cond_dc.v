// DC offset removal of one lane, integrating its own corrected output.
module ag_cond_dc (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s0,
    cond_sample_s0,
    cond_freeze_s0,
    cond_gain,
    cond_dc_s1
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s0;
  input wire [AG_SW-1:0] cond_sample_s0;
  input wire cond_freeze_s0;
  input wire [AG_GAIN_W-1:0] cond_gain;
  output wire [AG_CW-1:0] cond_dc_s1;

  localparam integer ACC_W = 24;  // codes, FRAC_W fraction bits
  localparam integer FRAC_W = 16;
  localparam integer DIFF_W = AG_CW + 1;
  localparam integer SUM_W = ACC_W + 1;
  localparam signed [DIFF_W-1:0] OUT_MAX = (1 <<< (AG_CW - 1)) - 1;
  localparam signed [DIFF_W-1:0] OUT_MIN = -(1 <<< (AG_CW - 1));
  localparam signed [SUM_W-1:0] ACC_MAX = (1 <<< (ACC_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ACC_MIN = -(1 <<< (ACC_W - 1));
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] FRAC_SHIFT = FRAC_W[SHIFT_W-1:0];

  reg signed  [  ACC_W-1:0] cond_acc_q;
  reg signed  [  AG_CW-1:0] cond_dc_q;  // d of the latest valid word

  wire signed [ DIFF_W-1:0] cond_sample_ext_s0;
  wire signed [ DIFF_W-1:0] cond_offset_s0;
  wire signed [ DIFF_W-1:0] cond_diff_s0;
  reg signed  [  AG_CW-1:0] cond_dc_next;
  wire        [SHIFT_W-1:0] cond_shift;
  wire signed [  SUM_W-1:0] cond_dc_ext_s1;
  wire signed [  SUM_W-1:0] cond_acc_ext;
  wire signed [  SUM_W-1:0] cond_step_s1;
  wire signed [  SUM_W-1:0] cond_acc_sum;
  reg signed  [  ACC_W-1:0] cond_acc_next;

  // SUBTRACT AND SATURATE
  assign cond_sample_ext_s0 = {{(DIFF_W - AG_SW) {cond_sample_s0[AG_SW-1]}}, cond_sample_s0};
  assign cond_offset_s0 = {cond_acc_q[ACC_W-1], cond_acc_q[ACC_W-1-:AG_CW]};
  assign cond_diff_s0 = cond_sample_ext_s0 - cond_offset_s0;

  always @* begin
    if (cond_diff_s0 > OUT_MAX) begin
      cond_dc_next = OUT_MAX[AG_CW-1:0];
    end else if (cond_diff_s0 < OUT_MIN) begin
      cond_dc_next = OUT_MIN[AG_CW-1:0];
    end else begin
      cond_dc_next = cond_diff_s0[AG_CW-1:0];
    end
  end

  // INTEGRATE PREVIOUS OUTPUT
  assign cond_shift = FRAC_SHIFT - {1'b0, cond_gain};
  assign cond_dc_ext_s1 = {{(SUM_W - AG_CW) {cond_dc_q[AG_CW-1]}}, cond_dc_q};
  assign cond_acc_ext = {cond_acc_q[ACC_W-1], cond_acc_q};
  assign cond_step_s1 = cond_dc_ext_s1 <<< cond_shift;
  assign cond_acc_sum = cond_acc_ext + cond_step_s1;

  always @* begin
    if (cond_acc_sum > ACC_MAX) begin
      cond_acc_next = ACC_MAX[ACC_W-1:0];
    end else if (cond_acc_sum < ACC_MIN) begin
      cond_acc_next = ACC_MIN[ACC_W-1:0];
    end else begin
      cond_acc_next = cond_acc_sum[ACC_W-1:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_acc_q <= {ACC_W{1'b0}};
      cond_dc_q  <= {AG_CW{1'b0}};
    end else if (!regs_enable) begin
      cond_acc_q <= {ACC_W{1'b0}};
      cond_dc_q  <= {AG_CW{1'b0}};
    end else if (cond_valid_s0) begin
      if (!cond_freeze_s0) begin
        cond_acc_q <= cond_acc_next;
      end
      cond_dc_q <= cond_dc_next;
    end
  end

  assign cond_dc_s1 = cond_dc_q;

endmodule
