// Model of the ASAP7 flop with asynchronous set and reset for the Verilator gate build.
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);

  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule
