// Model of the ASAP7 flop without reset for the Verilator gate build.
module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);

  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) Q <= D;

endmodule
