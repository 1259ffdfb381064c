// Quality measure: sum of squared equalizer errors over a window of non-defect words.
module ag_regs_qual (
    clk,
    rst_n,
    regs_run_start,
    regs_qual_log2,
    eq_err_valid,
    eq_err_defect,
    eq_err_sumsq,
    qual_sum,
    qual_count,
    qual_done
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer DATA_W = 32;
  localparam [DATA_W-1:0] ALL_ONES = {DATA_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire regs_run_start;
  input wire [AG_QW_LOG2_W-1:0] regs_qual_log2;
  input wire eq_err_valid;
  input wire eq_err_defect;
  input wire [AG_ERRSQ_W-1:0] eq_err_sumsq;
  output wire [DATA_W-1:0] qual_sum;
  output wire [DATA_W-1:0] qual_count;
  output wire qual_done;

  reg  [DATA_W-1:0] qual_acc_q;  // partial window, saturating
  reg  [DATA_W-1:0] qual_words_q;  // words in the partial window
  reg  [DATA_W-1:0] qual_sum_q;
  reg  [DATA_W-1:0] qual_count_q;

  wire [DATA_W-1:0] qual_span;  // 2^LOG2 - 1
  wire              qual_word;
  wire              qual_last;
  wire [  DATA_W:0] qual_add;
  wire [DATA_W-1:0] qual_acc_next;

  // WINDOW
  assign qual_span = ~(ALL_ONES << regs_qual_log2);
  assign qual_word = eq_err_valid & ~eq_err_defect;
  assign qual_last = &(qual_words_q | ~qual_span);
  assign qual_done = qual_word & qual_last;

  // SATURATING SUM
  assign qual_add = {1'b0, qual_acc_q} + {{(DATA_W + 1 - AG_ERRSQ_W) {1'b0}}, eq_err_sumsq};
  assign qual_acc_next = qual_add[DATA_W] ? ALL_ONES : qual_add[DATA_W-1:0];

  // The partial window of a run is dropped when the next run starts. The
  // error of a word formed at the edge that clears the enable still counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_acc_q   <= {DATA_W{1'b0}};
      qual_words_q <= {DATA_W{1'b0}};
    end else if (regs_run_start || qual_done) begin
      qual_acc_q   <= {DATA_W{1'b0}};
      qual_words_q <= {DATA_W{1'b0}};
    end else if (qual_word) begin
      qual_acc_q   <= qual_acc_next;
      qual_words_q <= qual_words_q + 1'b1;
    end
  end

  // RESULT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qual_sum_q   <= {DATA_W{1'b0}};
      qual_count_q <= {DATA_W{1'b0}};
    end else begin
      if (qual_done) begin
        qual_sum_q <= qual_acc_next;
      end

      if (regs_run_start) begin
        qual_count_q <= {DATA_W{1'b0}};
      end else if (qual_done) begin
        qual_count_q <= qual_count_q + 1'b1;
      end
    end
  end

  // OUTPUTS
  assign qual_sum   = qual_sum_q;
  assign qual_count = qual_count_q;

endmodule
