// PI loop filter with gear shift, fine frequency corrections and the DCO word.
module ag_tr_loop (
    clk,
    rst_n,
    regs_enable,
    regs_loop_gain,
    regs_commit_mask,
    regs_dco_init,
    regs_dco_min,
    regs_dco_max,
    regs_nco_init,
    regs_nco_max,
    tr_valid_s3,
    tr_perr_s3,
    tr_defect_s3,
    tr_marker_s3,
    tr_score_lock,
    tr_phase_acquired,
    tr_phase_settled,
    tr_event_s4,
    tr_event_err_s4,
    tr_freq_lost_s4,
    tr_dco_word,
    tr_nco_step,
    tr_nco_corr,
    tr_clamp_min,
    tr_clamp_max,
    tr_integ
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  localparam integer PERR_W = 6;
  localparam signed [PERR_W-1:0] PERR_CLIP = 6'sd2;  // clip in phase lock
  localparam integer SPAN_W = 12;
  localparam integer ACC_W = 32;  // signed sums, 16 fraction bits below a code
  localparam integer FRAC_BITS = 16;
  localparam integer INT_W = (VARIANT == AG_VARIANT_A) ? 32 : 30;  // integrator, unsigned
  localparam integer INTEG_PAD = AG_INTEG_W - INT_W;
  localparam integer CORR_W = 16;  // relative correction, 2^-18 units
  localparam integer RATE_W = (VARIANT == AG_VARIANT_A) ? 16 : 15;  // 10000 + code, or the step
  localparam integer CODE_W = ACC_W - FRAC_BITS;
  localparam signed [11:0] FINE_SCALE = 12'sd1085;  // 2^24 / 15456
  localparam integer P_BASE = 24;
  localparam integer G_BASE = 16;

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [4*AG_GAIN_W-1:0] regs_loop_gain;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  input wire [AG_DCO_W-1:0] regs_dco_init;
  input wire [AG_DCO_W-1:0] regs_dco_min;
  input wire [AG_DCO_W-1:0] regs_dco_max;
  input wire [AG_NCO_W-1:0] regs_nco_init;
  input wire [AG_NCO_W-1:0] regs_nco_max;
  input wire tr_valid_s3;
  input wire [PERR_W-1:0] tr_perr_s3;
  input wire tr_defect_s3;
  input wire tr_marker_s3;
  input wire tr_score_lock;
  input wire tr_phase_acquired;
  input wire tr_phase_settled;
  input wire tr_event_s4;
  input wire [SPAN_W-1:0] tr_event_err_s4;
  input wire tr_freq_lost_s4;
  output reg [AG_DCO_W-1:0] tr_dco_word;
  output wire [AG_NCO_W-1:0] tr_nco_step;
  output wire [AG_NCO_W-1:0] tr_nco_corr;
  output reg tr_clamp_min;
  output reg tr_clamp_max;
  output wire [AG_INTEG_W-1:0] tr_integ;

  localparam [4*AG_GAIN_W-1:0] GAIN_RESET = AG_LOOP_GAIN_RESET[4*AG_GAIN_W-1:0];

  // LIVE GAINS
  reg  [4*AG_GAIN_W-1:0] tr_gain_q;
  wire [4*AG_GAIN_W-1:0] tr_gain_s3;
  wire                   tr_gain_load;
  wire [  AG_GAIN_W-1:0] tr_kp_acq_s3;
  wire [  AG_GAIN_W-1:0] tr_ki_acq_s3;
  wire [  AG_GAIN_W-1:0] tr_kp_trk_s3;
  wire [  AG_GAIN_W-1:0] tr_ki_trk_s3;
  wire [  AG_GAIN_W-1:0] tr_kp_mid_s3;
  wire [  AG_GAIN_W-1:0] tr_ki_mid_s3;
  wire [  AG_GAIN_W-1:0] tr_kp_s3;
  wire [  AG_GAIN_W-1:0] tr_ki_s3;

  assign tr_gain_load = tr_valid_s3 && tr_marker_s3 && regs_commit_mask[AG_GRP_LOOP];
  assign tr_gain_s3 = tr_gain_load ? regs_loop_gain : tr_gain_q;
  assign tr_kp_acq_s3 = tr_gain_s3[AG_LG_KP_ACQ+:AG_GAIN_W];
  assign tr_ki_acq_s3 = tr_gain_s3[AG_LG_KI_ACQ+:AG_GAIN_W];
  assign tr_kp_trk_s3 = tr_gain_s3[AG_LG_KP_TRK+:AG_GAIN_W];
  assign tr_ki_trk_s3 = tr_gain_s3[AG_LG_KI_TRK+:AG_GAIN_W];

  // Middle gear, twice the tracking gains
  assign tr_kp_mid_s3 = (tr_kp_trk_s3 == {AG_GAIN_W{1'b0}}) ? tr_kp_trk_s3 : tr_kp_trk_s3 - 1'b1;
  assign tr_ki_mid_s3 = (tr_ki_trk_s3 == {AG_GAIN_W{1'b0}}) ? tr_ki_trk_s3 : tr_ki_trk_s3 - 1'b1;

  assign tr_kp_s3 = !tr_phase_acquired ? tr_kp_acq_s3
      : tr_phase_settled ? tr_kp_trk_s3 : tr_kp_mid_s3;
  assign tr_ki_s3 = !tr_phase_acquired ? tr_ki_acq_s3
      : tr_phase_settled ? tr_ki_trk_s3 : tr_ki_mid_s3;

  // PROPORTIONAL AND INTEGRAL TERMS
  wire                     tr_perr_clip_s3;
  wire                     tr_perr_high_s3;
  wire                     tr_perr_low_s3;
  wire signed [PERR_W-1:0] tr_perr_loop_s3;
  wire signed [ ACC_W-1:0] tr_perr_wide_s3;
  wire signed [ ACC_W-1:0] tr_prop_s3;
  wire signed [ ACC_W-1:0] tr_intg_s3;
  reg                      tr_valid_s4;
  reg                      tr_defect_s4;
  reg signed  [ ACC_W-1:0] tr_prop_s4;
  reg signed  [ ACC_W-1:0] tr_intg_s4;

  // Variant S clips the word error from phase lock to the second good sync. Both flags are
  // registered after the previous word, so the clip sits ahead of the shifters on a path
  // that starts at flops.
  assign tr_perr_clip_s3 = (VARIANT == AG_VARIANT_S) && tr_score_lock && !tr_phase_acquired;
  assign tr_perr_high_s3 = tr_perr_clip_s3 && ($signed(tr_perr_s3) > PERR_CLIP);
  assign tr_perr_low_s3 = tr_perr_clip_s3 && ($signed(tr_perr_s3) < -PERR_CLIP);
  assign tr_perr_loop_s3 = tr_perr_high_s3 ? PERR_CLIP : tr_perr_low_s3 ? -PERR_CLIP : tr_perr_s3;
  assign tr_perr_wide_s3 = {{(ACC_W - PERR_W) {tr_perr_loop_s3[PERR_W-1]}}, tr_perr_loop_s3};
  assign tr_prop_s3 = (tr_perr_wide_s3 <<< P_BASE) >>> tr_kp_s3;
  assign tr_intg_s3 = (tr_perr_wide_s3 <<< G_BASE) >>> tr_ki_s3;

  // INTEGRATOR AND EVENT STEPS
  reg         [ INT_W-1:0] tr_intg_q;
  reg signed  [CORR_W-1:0] tr_q0_q;
  reg signed  [CORR_W-1:0] tr_q1_q;
  reg signed  [ ACC_W-1:0] tr_q2_q;
  reg         [RATE_W-1:0] tr_rate_q;
  reg         [RATE_W-1:0] tr_rate_next_q;

  // EVENT STEPS
  // The shifts below drop low product bits on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [      23:0] tr_err_neg;
  wire signed [      23:0] tr_q0_full;
  wire signed [CORR_W-1:0] tr_q0_next;
  wire signed [CORR_W-1:0] tr_q1_next;
  wire signed [      31:0] tr_q1_rate;
  wire signed [ ACC_W-1:0] tr_q2_next;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tr_err_neg = -$signed({{12{tr_event_err_s4[SPAN_W-1]}}, tr_event_err_s4});
  assign tr_q0_full = tr_err_neg * FINE_SCALE;
  assign tr_q0_next = tr_event_s4 ? tr_q0_full[CORR_W+5:6] : {CORR_W{1'b0}};
  assign tr_q1_rate = tr_q1_q * $signed({1'b0, tr_rate_q});

  // STAGE 4, TERMS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_gain_q    <= GAIN_RESET;
      tr_valid_s4  <= 1'b0;
      tr_defect_s4 <= 1'b0;
      tr_prop_s4   <= {ACC_W{1'b0}};
      tr_intg_s4   <= {ACC_W{1'b0}};
    end else if (!regs_enable) begin
      tr_gain_q    <= regs_loop_gain;
      tr_valid_s4  <= 1'b0;
      tr_defect_s4 <= 1'b0;
      tr_prop_s4   <= {ACC_W{1'b0}};
      tr_intg_s4   <= {ACC_W{1'b0}};
    end else begin
      tr_valid_s4 <= tr_valid_s3;
      if (tr_valid_s3) begin
        tr_gain_q    <= tr_gain_s3;
        tr_defect_s4 <= tr_defect_s3;
        tr_prop_s4   <= tr_prop_s3;
        tr_intg_s4   <= tr_intg_s3;
      end
    end
  end

  // VARIANT SPECIFIC LOOP STEP
  generate
    if (VARIANT == AG_VARIANT_A) begin : g_nco
      localparam integer SUM_W = INT_W + 2;  // signed, room for the terms
      localparam integer STEP_W = SUM_W - FRAC_BITS;
      localparam [AG_NCO_W-1:0] STEP_MIN = 16'h4000;  // 1.0 ADC sample

      // Unused in variant A
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3*AG_DCO_W-1:0] unused_dco = {regs_dco_init, regs_dco_min, regs_dco_max};
      /* verilator lint_on UNUSEDSIGNAL */

      // NCO OUTPUTS
      reg  [  AG_NCO_W-1:0] tr_step_q;
      reg  [  AG_NCO_W-1:0] tr_corr_q;
      reg  [ FRAC_BITS-1:0] tr_resid_q;  // fraction dropped from the last spacing

      // EVENT STEPS
      // A relative rate error is the same relative step error with the sign
      // reversed, so the second-order term of the DCO path does not apply.
      assign tr_q1_next = tr_q0_q;
      assign tr_q2_next = (-tr_q1_rate) >>> 2;

      // LOOP STEP
      wire signed [ SUM_W-1:0] tr_intg_wide;
      wire signed [ SUM_W-1:0] tr_prop_wide;
      wire signed [ SUM_W-1:0] tr_term_wide;
      wire signed [ SUM_W-1:0] tr_q2_wide;
      wire signed [ SUM_W-1:0] tr_resid_wide;
      wire signed [ SUM_W-1:0] tr_raw_sum;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [STEP_W-1:0] tr_corr_next;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [STEP_W-1:0] tr_raw_step;
      wire signed [STEP_W-1:0] tr_step_now;
      wire signed [ SUM_W-1:0] tr_intg_sum;
      wire signed [STEP_W-1:0] tr_intg_step;
      wire signed [STEP_W-1:0] tr_min_step;
      wire signed [STEP_W-1:0] tr_max_step;
      wire                     tr_raw_low;
      wire                     tr_raw_high;
      wire                     tr_intg_low;
      wire                     tr_intg_high;
      wire        [ INT_W-1:0] tr_intg_next;
      wire        [ INT_W-1:0] tr_intg_init;

      // Late samples need a shorter spacing, so both terms are subtracted.
      assign tr_intg_wide = $signed({{(SUM_W - INT_W) {1'b0}}, tr_intg_q});
      assign tr_prop_wide = {{(SUM_W - ACC_W) {tr_prop_s4[ACC_W-1]}}, tr_prop_s4};
      assign tr_term_wide = {{(SUM_W - ACC_W) {tr_intg_s4[ACC_W-1]}}, tr_intg_s4};
      assign tr_q2_wide = {{(SUM_W - ACC_W) {tr_q2_q[ACC_W-1]}}, tr_q2_q};
      assign tr_resid_wide = $signed({{(SUM_W - FRAC_BITS) {1'b0}}, tr_resid_q});

      // The dropped fraction is carried into the next spacing. A proportional
      // term of whole units would otherwise never pass the integrator fraction
      // on to the NCO, and the phase would wander until the integrator crossed
      // a unit.
      assign tr_raw_sum = tr_intg_wide - tr_prop_wide + tr_resid_wide;
      assign tr_raw_step = tr_raw_sum[SUM_W-1:FRAC_BITS];
      assign tr_step_now = $signed({{(STEP_W - AG_NCO_W) {1'b0}}, tr_intg_q[INT_W-1:FRAC_BITS]});
      assign tr_corr_next = tr_raw_step - tr_step_now;
      assign tr_intg_sum = tr_intg_wide - tr_term_wide + tr_q2_wide;
      assign tr_intg_step = tr_intg_sum[SUM_W-1:FRAC_BITS];
      assign tr_min_step = $signed({{(STEP_W - AG_NCO_W) {1'b0}}, STEP_MIN});
      assign tr_max_step = $signed({{(STEP_W - AG_NCO_W) {1'b0}}, regs_nco_max});
      assign tr_raw_low = tr_raw_step < tr_min_step;
      assign tr_raw_high = !tr_raw_low && (tr_raw_step > tr_max_step);

      // Comparing the step part is exact because both clamps have zero fraction bits.
      assign tr_intg_low = tr_intg_step < tr_min_step;
      assign tr_intg_high = !tr_intg_low && (tr_intg_sum > $signed(
          {tr_max_step, {FRAC_BITS{1'b0}}}
      ));
      assign tr_intg_next = tr_intg_low ? {STEP_MIN, {FRAC_BITS{1'b0}}}
          : tr_intg_high ? {regs_nco_max, {FRAC_BITS{1'b0}}} : tr_intg_sum[INT_W-1:0];
      assign tr_intg_init = {regs_nco_init, {FRAC_BITS{1'b0}}};

      // STAGE 5, LOOP STEP
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tr_intg_q      <= {AG_NCO_INIT_RESET, {FRAC_BITS{1'b0}}};
          tr_q0_q        <= {CORR_W{1'b0}};
          tr_q1_q        <= {CORR_W{1'b0}};
          tr_q2_q        <= {ACC_W{1'b0}};
          tr_rate_q      <= AG_NCO_INIT_RESET;
          tr_rate_next_q <= AG_NCO_INIT_RESET;
          tr_step_q      <= AG_NCO_INIT_RESET;
          tr_corr_q      <= {AG_NCO_W{1'b0}};
          tr_resid_q     <= {FRAC_BITS{1'b0}};
          tr_dco_word    <= AG_DCO_INIT_RESET;  // never loads in variant A
          tr_clamp_min   <= 1'b0;
          tr_clamp_max   <= 1'b0;
        end else if (!regs_enable) begin
          tr_intg_q      <= tr_intg_init;
          tr_q0_q        <= {CORR_W{1'b0}};
          tr_q1_q        <= {CORR_W{1'b0}};
          tr_q2_q        <= {ACC_W{1'b0}};
          tr_rate_q      <= regs_nco_init;
          tr_rate_next_q <= regs_nco_init;
          tr_step_q      <= regs_nco_init;
          tr_corr_q      <= {AG_NCO_W{1'b0}};
          tr_resid_q     <= {FRAC_BITS{1'b0}};
          tr_clamp_min   <= 1'b0;
          tr_clamp_max   <= 1'b0;
        end else if (tr_valid_s4) begin
          tr_step_q    <= tr_intg_q[INT_W-1:FRAC_BITS];
          tr_corr_q    <= tr_corr_next[AG_NCO_W-1:0];
          tr_resid_q   <= tr_raw_sum[FRAC_BITS-1:0];
          tr_clamp_min <= tr_raw_low;
          tr_clamp_max <= tr_raw_high;
          if (tr_freq_lost_s4) begin
            // Lost frequency lock, acquisition starts again from the start value
            tr_intg_q <= tr_intg_init;
            tr_q0_q   <= {CORR_W{1'b0}};
            tr_q1_q   <= {CORR_W{1'b0}};
            tr_q2_q   <= {ACC_W{1'b0}};
          end else begin
            if (!tr_defect_s4) tr_intg_q <= tr_intg_next;
            tr_q0_q <= tr_q0_next;
            tr_q1_q <= tr_q1_next;
            tr_q2_q <= tr_q2_next;
          end
          tr_rate_q      <= tr_rate_next_q;
          tr_rate_next_q <= tr_intg_q[INT_W-1:FRAC_BITS];
        end else begin
          tr_clamp_min <= 1'b0;
          tr_clamp_max <= 1'b0;
        end
      end

      assign tr_nco_step = tr_step_q;
      assign tr_nco_corr = tr_corr_q;
    end else begin : g_dco
      localparam [RATE_W-1:0] RATE_BASE = 15'd10000;

      // Unused in variant S
      /* verilator lint_off UNUSEDSIGNAL */
      wire        [2*AG_NCO_W-1:0] unused_nco = {regs_nco_init, regs_nco_max};
      wire signed [          31:0] tr_q0_square;
      /* verilator lint_on UNUSEDSIGNAL */

      // EVENT STEPS
      assign tr_q0_square = tr_q0_q * tr_q0_q;
      assign tr_q1_next   = tr_q0_q + $signed({2'b00, tr_q0_square[31:18]});
      assign tr_q2_next   = tr_q1_rate >>> 2;

      // LOOP STEP
      wire signed [ ACC_W-1:0] tr_intg_wide;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [ ACC_W-1:0] tr_raw_sum;
      /* verilator lint_on UNUSEDSIGNAL */
      wire signed [CODE_W-1:0] tr_raw_code;
      wire signed [ ACC_W-1:0] tr_intg_sum;
      wire signed [CODE_W-1:0] tr_intg_code;
      wire signed [CODE_W-1:0] tr_min_code;
      wire signed [CODE_W-1:0] tr_max_code;
      wire                     tr_raw_low;
      wire                     tr_raw_high;
      wire                     tr_intg_low;
      wire                     tr_intg_high;
      wire        [ INT_W-1:0] tr_intg_next;
      wire        [ INT_W-1:0] tr_intg_init;

      assign tr_intg_wide = $signed({{(ACC_W - INT_W) {1'b0}}, tr_intg_q});
      assign tr_raw_sum = tr_intg_wide + tr_prop_s4;
      assign tr_raw_code = tr_raw_sum[ACC_W-1:FRAC_BITS];
      assign tr_intg_sum = tr_intg_wide + tr_intg_s4 + tr_q2_q;
      assign tr_intg_code = tr_intg_sum[ACC_W-1:FRAC_BITS];
      assign tr_min_code = $signed({{(CODE_W - AG_DCO_W) {1'b0}}, regs_dco_min});
      assign tr_max_code = $signed({{(CODE_W - AG_DCO_W) {1'b0}}, regs_dco_max});
      assign tr_raw_low = tr_raw_code < tr_min_code;
      assign tr_raw_high = !tr_raw_low && (tr_raw_code > tr_max_code);

      // Comparing the code part is exact because both clamps have zero fraction bits.
      assign tr_intg_low = tr_intg_code < tr_min_code;
      assign tr_intg_high = !tr_intg_low && (tr_intg_sum > $signed(
          {tr_max_code, {FRAC_BITS{1'b0}}}
      ));
      assign tr_intg_next = tr_intg_low ? {regs_dco_min, {FRAC_BITS{1'b0}}}
          : tr_intg_high ? {regs_dco_max, {FRAC_BITS{1'b0}}} : tr_intg_sum[INT_W-1:0];
      assign tr_intg_init = {regs_dco_init, {FRAC_BITS{1'b0}}};

      // STAGE 5, LOOP STEP
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tr_intg_q      <= {AG_DCO_INIT_RESET, {FRAC_BITS{1'b0}}};
          tr_q0_q        <= {CORR_W{1'b0}};
          tr_q1_q        <= {CORR_W{1'b0}};
          tr_q2_q        <= {ACC_W{1'b0}};
          tr_rate_q      <= RATE_BASE;
          tr_rate_next_q <= RATE_BASE;
          tr_dco_word    <= AG_DCO_INIT_RESET;
          tr_clamp_min   <= 1'b0;
          tr_clamp_max   <= 1'b0;
        end else if (!regs_enable) begin
          tr_intg_q      <= tr_intg_init;
          tr_q0_q        <= {CORR_W{1'b0}};
          tr_q1_q        <= {CORR_W{1'b0}};
          tr_q2_q        <= {ACC_W{1'b0}};
          tr_rate_q      <= RATE_BASE;
          tr_rate_next_q <= RATE_BASE;
          tr_dco_word    <= regs_dco_init;
          tr_clamp_min   <= 1'b0;
          tr_clamp_max   <= 1'b0;
        end else if (tr_valid_s4) begin
          tr_dco_word <= tr_raw_low ? regs_dco_min
              : tr_raw_high ? regs_dco_max : tr_raw_code[AG_DCO_W-1:0];
          tr_clamp_min <= tr_raw_low;
          tr_clamp_max <= tr_raw_high;
          if (tr_freq_lost_s4) begin
            // Lost frequency lock, acquisition starts again from the start value
            tr_intg_q <= tr_intg_init;
            tr_q0_q   <= {CORR_W{1'b0}};
            tr_q1_q   <= {CORR_W{1'b0}};
            tr_q2_q   <= {ACC_W{1'b0}};
          end else begin
            if (!tr_defect_s4) tr_intg_q <= tr_intg_next;
            tr_q0_q <= tr_q0_next;
            tr_q1_q <= tr_q1_next;
            tr_q2_q <= tr_q2_next;
          end
          tr_rate_q      <= tr_rate_next_q;
          tr_rate_next_q <= RATE_BASE + {1'b0, tr_intg_q[INT_W-1:FRAC_BITS]};
        end else begin
          tr_clamp_min <= 1'b0;
          tr_clamp_max <= 1'b0;
        end
      end

      assign tr_nco_step = {AG_NCO_W{1'b0}};
      assign tr_nco_corr = {AG_NCO_W{1'b0}};
    end
  endgenerate

  // INTEGRATOR READBACK
  generate
    if (INTEG_PAD > 0) begin : g_integ_pad
      assign tr_integ = {{INTEG_PAD{1'b0}}, tr_intg_q};
    end else begin : g_integ_full
      assign tr_integ = tr_intg_q;
    end
  endgenerate

endmodule
