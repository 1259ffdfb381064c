// Flop FIFO that holds detector bundles until the word that pairs them.
module ag_bundle_fifo (
    clk,
    rst_n,
    clear,
    push,
    push_data,
    pop,
    head_data
);

  parameter integer WIDTH = 5;
  parameter integer ADDR_W = 4;

  localparam integer DEPTH = 1 << ADDR_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire push;
  input wire [WIDTH-1:0] push_data;
  input wire pop;
  output wire [WIDTH-1:0] head_data;

  reg [ WIDTH-1:0] fifo_data_q  [0:DEPTH-1];
  reg [ADDR_W-1:0] fifo_read_q;
  reg [ADDR_W-1:0] fifo_write_q;
  reg [  ADDR_W:0] fifo_count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_q  <= {ADDR_W{1'b0}};
      fifo_write_q <= {ADDR_W{1'b0}};
      fifo_count_q <= {(ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      fifo_read_q  <= {ADDR_W{1'b0}};
      fifo_write_q <= {ADDR_W{1'b0}};
      fifo_count_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      if (push && !pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (pop && !push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      fifo_data_q[fifo_write_q] <= push_data;
    end
  end

  assign head_data = fifo_data_q[fifo_read_q];

endmodule
