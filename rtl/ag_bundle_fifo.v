// Flop FIFO that holds detector bundles until the words that pair them, with a leading read port.
module ag_bundle_fifo (
    clk,
    rst_n,
    clear,
    push,
    push_data,
    lead_pop,
    lead_data,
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
  input wire lead_pop;  // must never run behind pop
  output wire [WIDTH-1:0] lead_data;
  input wire pop;
  output wire [WIDTH-1:0] head_data;

  reg [ WIDTH-1:0] fifo_data_q                                                 [0:DEPTH-1];
  reg [ADDR_W-1:0] fifo_read_q;
  reg [ADDR_W-1:0] fifo_lead_q;
  reg [ADDR_W-1:0] fifo_write_q;
  reg [  ADDR_W:0] fifo_count_q;  // entries not yet popped
  reg [  ADDR_W:0] fifo_lead_count_q;  // entries not yet read by the lead port

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_read_q       <= {ADDR_W{1'b0}};
      fifo_lead_q       <= {ADDR_W{1'b0}};
      fifo_write_q      <= {ADDR_W{1'b0}};
      fifo_count_q      <= {(ADDR_W + 1) {1'b0}};
      fifo_lead_count_q <= {(ADDR_W + 1) {1'b0}};
    end else if (clear) begin
      fifo_read_q       <= {ADDR_W{1'b0}};
      fifo_lead_q       <= {ADDR_W{1'b0}};
      fifo_write_q      <= {ADDR_W{1'b0}};
      fifo_count_q      <= {(ADDR_W + 1) {1'b0}};
      fifo_lead_count_q <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) begin
        fifo_write_q <= fifo_write_q + 1'b1;
      end
      if (lead_pop) begin
        fifo_lead_q <= fifo_lead_q + 1'b1;
      end
      if (pop) begin
        fifo_read_q <= fifo_read_q + 1'b1;
      end
      if (push && !pop) begin
        fifo_count_q <= fifo_count_q + 1'b1;
      end else if (pop && !push) begin
        fifo_count_q <= fifo_count_q - 1'b1;
      end
      if (push && !lead_pop) begin
        fifo_lead_count_q <= fifo_lead_count_q + 1'b1;
      end else if (lead_pop && !push) begin
        fifo_lead_count_q <= fifo_lead_count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always @(posedge clk) begin
    if (push) begin
      fifo_data_q[fifo_write_q] <= push_data;
    end
  end

  assign lead_data = fifo_data_q[fifo_lead_q];
  assign head_data = fifo_data_q[fifo_read_q];

endmodule
