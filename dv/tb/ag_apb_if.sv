`timescale 1fs / 1fs

interface ag_apb_if;
  logic        pclk = 1'b0;
  logic        presetn = 1'b1;  // falls just after time zero, so the reset has an edge
  logic [11:0] paddr = '0;
  logic        psel = 1'b0;
  logic        penable = 1'b0;
  logic        pwrite = 1'b0;
  logic [31:0] pwdata = '0;
  logic [ 3:0] pstrb = '0;
  logic [ 2:0] pprot = '0;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
endinterface
