// Input register of the conditioning unit, one ADC word per enabled edge.
module ag_cond_capture (
    clk,
    rst_n,
    regs_enable,
    cond_in_valid,
    adc_data,
    regs_marker_req,
    cond_take,
    cond_marker_take,
    cond_valid_s0,
    cond_marker_s0,
    cond_word_s0
);

  `include "ag_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_in_valid;
  input wire [AG_WORD_W-1:0] adc_data;
  input wire regs_marker_req;
  output wire cond_take;
  output wire cond_marker_take;
  output wire cond_valid_s0;
  output wire cond_marker_s0;
  output wire [AG_WORD_W-1:0] cond_word_s0;

  reg                 cond_valid_q;
  reg                 cond_marker_q;
  reg [AG_WORD_W-1:0] cond_word_q;

  assign cond_take = regs_enable & cond_in_valid;
  assign cond_marker_take = cond_take & regs_marker_req;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_valid_q  <= 1'b0;
      cond_marker_q <= 1'b0;
    end else begin
      cond_valid_q  <= cond_take;
      cond_marker_q <= cond_marker_take;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cond_word_q <= {AG_WORD_W{1'b0}};
    end else if (cond_take) begin
      cond_word_q <= adc_data;
    end
  end

  assign cond_valid_s0  = cond_valid_q;
  assign cond_marker_s0 = cond_marker_q;
  assign cond_word_s0   = cond_word_q;

endmodule
