`timescale 1fs / 1fs

interface ag_axis_if;
  logic        tvalid;
  logic        tready = 1'b0;
  logic [ 7:0] tdata;
  logic [11:0] tuser;
endinterface
