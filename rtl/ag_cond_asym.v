// DSV-driven asymmetry offset of one lane, behind its DC removal.
module ag_cond_asym (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s1,
    cond_dc_s1,
    cond_freeze_s1,
    cond_gain,
    cond_asym_s2
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s1;
  input wire [AG_CW-1:0] cond_dc_s1;
  input wire cond_freeze_s1;
  input wire [AG_GAIN_W-1:0] cond_gain;
  output wire [AG_CW-1:0] cond_asym_s2;

  localparam integer ACC_W = 24;  // codes, FRAC_W fraction bits
  localparam integer FRAC_W = 16;
  localparam integer SIGN_SHIFT = FRAC_W + 8;  // one sign is 2^(8-gain) codes
  localparam integer SUM_W = ACC_W + 2;
  localparam integer ADD_W = AG_CW + 1;
  localparam signed [ADD_W-1:0] OUT_MAX = (1 <<< (AG_CW - 1)) - 1;
  localparam signed [ADD_W-1:0] OUT_MIN = -(1 <<< (AG_CW - 1));
  localparam signed [SUM_W-1:0] ACC_MAX = (1 <<< (ACC_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ACC_MIN = -(1 <<< (ACC_W - 1));
  localparam integer SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SIGN_SHIFT_MAX = SIGN_SHIFT[SHIFT_W-1:0];
  localparam [SUM_W-1:0] UNIT = 1;

  reg signed  [  ACC_W-1:0] cond_acc_q;
  reg signed  [  AG_CW-1:0] cond_asym_q;  // y of the latest valid word

  wire signed [  ADD_W-1:0] cond_dc_ext_s1;
  wire signed [  ADD_W-1:0] cond_offset_s1;
  wire signed [  ADD_W-1:0] cond_add_s1;
  reg signed  [  AG_CW-1:0] cond_asym_next;
  wire                      cond_positive_s2;
  wire                      cond_negative_s2;
  wire        [SHIFT_W-1:0] cond_shift;
  wire signed [  SUM_W-1:0] cond_unit;
  wire signed [  SUM_W-1:0] cond_acc_ext;
  reg signed  [  SUM_W-1:0] cond_step_s2;
  wire signed [  SUM_W-1:0] cond_acc_sum;
  reg signed  [  ACC_W-1:0] cond_acc_next;

  // ADD OFFSET AND SATURATE
  assign cond_dc_ext_s1 = {cond_dc_s1[AG_CW-1], cond_dc_s1};
  assign cond_offset_s1 = {cond_acc_q[ACC_W-1], cond_acc_q[ACC_W-1-:AG_CW]};
  assign cond_add_s1 = cond_dc_ext_s1 + cond_offset_s1;

  always @* begin
    if (cond_add_s1 > OUT_MAX) begin
      cond_asym_next = OUT_MAX[AG_CW-1:0];
    end else if (cond_add_s1 < OUT_MIN) begin
      cond_asym_next = OUT_MIN[AG_CW-1:0];
    end else begin
      cond_asym_next = cond_add_s1[AG_CW-1:0];
    end
  end

  // INTEGRATE NEGATED SIGN OF PREVIOUS OUTPUT
  assign cond_positive_s2 = !cond_asym_q[AG_CW-1] && (cond_asym_q != {AG_CW{1'b0}});
  assign cond_negative_s2 = cond_asym_q[AG_CW-1];
  assign cond_shift = SIGN_SHIFT_MAX - {1'b0, cond_gain};
  assign cond_unit = UNIT << cond_shift;

  always @* begin
    if (cond_positive_s2) begin
      cond_step_s2 = -cond_unit;
    end else if (cond_negative_s2) begin
      cond_step_s2 = cond_unit;
    end else begin
      cond_step_s2 = {SUM_W{1'b0}};
    end
  end

  assign cond_acc_ext = {{(SUM_W - ACC_W) {cond_acc_q[ACC_W-1]}}, cond_acc_q};
  assign cond_acc_sum = cond_acc_ext + cond_step_s2;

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
      cond_acc_q  <= {ACC_W{1'b0}};
      cond_asym_q <= {AG_CW{1'b0}};
    end else if (!regs_enable) begin
      cond_acc_q  <= {ACC_W{1'b0}};
      cond_asym_q <= {AG_CW{1'b0}};
    end else if (cond_valid_s1) begin
      if (!cond_freeze_s1) begin
        cond_acc_q <= cond_acc_next;
      end
      cond_asym_q <= cond_asym_next;
    end
  end

  assign cond_asym_s2 = cond_asym_q;

endmodule
