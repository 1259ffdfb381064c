`timescale 1fs / 1fs

interface ag_core_if;
  logic        clk = 1'b0;
  logic        rst_n = 1'b1;  // falls just after time zero, so the reset has an edge
  logic [27:0] adc_data = '0;
  logic        adc_en;
  logic [13:0] dco_word;
  logic        irq;
endinterface
