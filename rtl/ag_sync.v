// Two-flop synchronizer for one level signal.
module ag_sync #(
    parameter integer RESET_VALUE = 0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire d,
    output wire q
);

  reg meta_q;
  reg sync_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_q <= (RESET_VALUE != 0);
      sync_q <= (RESET_VALUE != 0);
    end else begin
      meta_q <= d;
      sync_q <= meta_q;
    end
  end

  assign q = sync_q;

endmodule
