// Decision pairing, quantized error and block gradient of the coefficient update.
module ag_eq_grad (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    eq_pair,
    eq_window_g0,
    eq_y_e0,
    eq_lock_e0,
    eq_fifo_head,
    lvl_ideal,
    eq_grad,
    eq_grad_lock,
    eq_grad_fall,
    eq_err_valid,
    eq_err_defect,
    eq_err_sumsq
);

  `include "ag_defs.vh"

  localparam integer GRAD_BUS_W = AG_NTAP * AG_GRAD_W;
  localparam integer PROD_W = AG_QERR_W + AG_CW;
  localparam integer ROUNDED_W = AG_ERR_W - AG_QERR_SHIFT + 1;
  localparam integer SQUARE_W = 2 * AG_ERR_W;
  localparam integer WINDOW_W = 4 * AG_CWORD_W;  // words m-3 to m
  localparam signed [ROUNDED_W-1:0] QERR_MAX = (1 <<< (AG_QERR_W - 1)) - 1;
  localparam signed [ROUNDED_W-1:0] QERR_MIN = -(1 <<< (AG_QERR_W - 1));
  localparam [AG_ERR_W:0] QERR_ROUND = 1 << (AG_QERR_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire eq_pair;  // word m + 25 at the input pairs bundle m
  input wire [WINDOW_W-1:0] eq_window_g0;  // one word after pairing
  input wire [AG_YWORD_W-1:0] eq_y_e0;
  input wire eq_lock_e0;
  input wire [AG_BUNDLE_W-1:0] eq_fifo_head;
  input wire [AG_LVL_BUS_W-1:0] lvl_ideal;
  output wire [GRAD_BUS_W-1:0] eq_grad;
  output wire eq_grad_lock;  // phase lock after the word of eq_grad
  output wire eq_grad_fall;  // phase lock fell at the word of eq_grad
  output wire eq_err_valid;
  output wire eq_err_defect;
  output wire [AG_ERRSQ_W-1:0] eq_err_sumsq;

  // PAIRING
  wire                                eq_advance;
  reg        [          AG_NLANE-1:0] eq_prev_bits_q;  // decisions of bundle m-1
  reg                                 eq_prev_lock_q;  // phase lock after word m-1

  // ERROR STAGE
  wire       [        2*AG_NLANE-1:0] eq_decisions_e0;
  reg        [ AG_NLANE*AG_ERR_W-1:0] eq_err_e0;
  reg        [AG_NLANE*AG_QERR_W-1:0] eq_qerr_e0;
  reg        [ AG_NLANE*AG_ERR_W-1:0] eq_err_e1;
  reg        [AG_NLANE*AG_QERR_W-1:0] eq_qerr_e1;
  reg                                 eq_defect_e1;
  reg                                 eq_paired_e1;
  reg                                 eq_lock_e1;
  reg                                 eq_fall_e1;

  // GRADIENT STAGE
  reg        [        GRAD_BUS_W-1:0] eq_grad_g0;
  reg        [        AG_ERRSQ_W-1:0] eq_sumsq_g0;
  reg        [        GRAD_BUS_W-1:0] eq_grad_q;
  reg                                 eq_grad_defect_q;
  reg                                 eq_grad_lock_q;
  reg                                 eq_grad_fall_q;
  reg        [        AG_ERRSQ_W-1:0] eq_sumsq_q;
  reg                                 eq_err_valid_q;

  integer                             lane;
  integer                             level;
  integer                             tap;
  integer                             term;
  reg        [                   4:0] pattern;
  reg        [             AG_LW-1:0] ideal;
  reg        [          AG_ERR_W-1:0] error;
  // The quantizer shift drops the low bits of the rounded sum.
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [            AG_ERR_W:0] rounded_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [         ROUNDED_W-1:0] rounded;
  reg        [         AG_QERR_W-1:0] qerr;
  reg signed [         AG_QERR_W-1:0] factor;
  reg signed [             AG_CW-1:0] sample;
  reg signed [            PROD_W-1:0] product;
  reg        [         AG_GRAD_W-1:0] grad_sum;
  reg signed [          AG_ERR_W-1:0] lane_error;
  reg signed [          SQUARE_W-1:0] square;
  reg        [        AG_ERRSQ_W-1:0] sumsq;

  assign eq_advance = regs_enable & cond_valid_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_prev_bits_q <= {AG_NLANE{1'b0}};
      eq_prev_lock_q <= 1'b0;
    end else if (!regs_enable) begin
      eq_prev_bits_q <= {AG_NLANE{1'b0}};
      eq_prev_lock_q <= 1'b0;
    end else if (eq_pair) begin
      eq_prev_bits_q <= eq_fifo_head[AG_NLANE-1:0];
      eq_prev_lock_q <= eq_lock_e0;
    end
  end

  // ERROR AND QUANTIZER
  assign eq_decisions_e0 = {eq_fifo_head[AG_NLANE-1:0], eq_prev_bits_q};

  always @* begin
    for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
      pattern = {
        eq_decisions_e0[lane],
        eq_decisions_e0[lane+1],
        eq_decisions_e0[lane+2],
        eq_decisions_e0[lane+3],
        eq_decisions_e0[lane+4]
      };
      ideal = {AG_LW{1'b0}};
      for (level = 0; level < AG_NLVL; level = level + 1) begin
        if (pattern == AG_LVL_PATTERNS[level*5+:5]) begin
          ideal = lvl_ideal[level*AG_LW+:AG_LW];
        end
      end

      error = {eq_y_e0[lane*AG_YW+AG_YW-1], eq_y_e0[lane*AG_YW+:AG_YW]} - {ideal[AG_LW-1], ideal};
      rounded_sum = {error[AG_ERR_W-1], error} + QERR_ROUND;
      rounded = rounded_sum[AG_ERR_W:AG_QERR_SHIFT];
      if ($signed(rounded) > QERR_MAX) begin
        qerr = QERR_MAX[AG_QERR_W-1:0];
      end else if ($signed(rounded) < QERR_MIN) begin
        qerr = QERR_MIN[AG_QERR_W-1:0];
      end else begin
        qerr = rounded[AG_QERR_W-1:0];
      end

      eq_err_e0[lane*AG_ERR_W+:AG_ERR_W] = error;
      eq_qerr_e0[lane*AG_QERR_W+:AG_QERR_W] = eq_fifo_head[AG_NLANE] ? {AG_QERR_W{1'b0}} : qerr;
    end
  end

  always @(posedge clk) begin
    if (eq_advance) begin
      eq_err_e1    <= eq_err_e0;
      eq_qerr_e1   <= eq_qerr_e0;
      eq_defect_e1 <= eq_fifo_head[AG_NLANE];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_paired_e1 <= 1'b0;
      eq_lock_e1   <= 1'b0;
      eq_fall_e1   <= 1'b0;
    end else if (!regs_enable) begin
      eq_paired_e1 <= 1'b0;
      eq_lock_e1   <= 1'b0;
      eq_fall_e1   <= 1'b0;
    end else if (eq_advance) begin
      eq_paired_e1 <= eq_pair;
      eq_lock_e1   <= eq_lock_e0;
      eq_fall_e1   <= eq_prev_lock_q & ~eq_lock_e0;
    end
  end

  // GRADIENT AND SQUARED ERROR
  always @* begin
    for (tap = 0; tap < AG_NTAP; tap = tap + 1) begin
      grad_sum = {AG_GRAD_W{1'b0}};
      for (term = 0; term < AG_NLANE; term = term + 1) begin
        factor   = eq_qerr_e1[term*AG_QERR_W+:AG_QERR_W];
        sample   = eq_window_g0[(3*AG_NLANE+term-tap)*AG_CW+:AG_CW];
        product  = factor * sample;
        grad_sum = grad_sum + {{(AG_GRAD_W - PROD_W) {product[PROD_W-1]}}, product};
      end
      eq_grad_g0[tap*AG_GRAD_W+:AG_GRAD_W] = grad_sum;
    end

    sumsq = {AG_ERRSQ_W{1'b0}};
    for (term = 0; term < AG_NLANE; term = term + 1) begin
      lane_error = eq_err_e1[term*AG_ERR_W+:AG_ERR_W];
      square = lane_error * lane_error;
      sumsq = sumsq + square;
    end
    eq_sumsq_g0 = sumsq;
  end

  always @(posedge clk) begin
    if (eq_advance) begin
      eq_grad_q        <= eq_grad_g0;
      eq_grad_defect_q <= eq_defect_e1;
      eq_sumsq_q       <= eq_sumsq_g0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_err_valid_q <= 1'b0;
    end else begin
      eq_err_valid_q <= eq_advance & eq_paired_e1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_grad_lock_q <= 1'b0;
      eq_grad_fall_q <= 1'b0;
    end else if (!regs_enable) begin
      eq_grad_lock_q <= 1'b0;
      eq_grad_fall_q <= 1'b0;
    end else if (eq_advance) begin
      eq_grad_lock_q <= eq_lock_e1;
      eq_grad_fall_q <= eq_fall_e1;
    end
  end

  assign eq_grad       = eq_grad_q;
  assign eq_grad_lock  = eq_grad_lock_q;
  assign eq_grad_fall  = eq_grad_fall_q;
  assign eq_err_valid  = eq_err_valid_q;
  assign eq_err_defect = eq_grad_defect_q;
  assign eq_err_sumsq  = eq_sumsq_q;

endmodule
