// Interpolator against its copy with one changed reset value, outputs and state compared.
module ag_interp_miter (
    clk,
    regs_enable,
    adc_data,
    regs_nco_max,
    tr_nco_step,
    tr_nco_corr
);

  `include "ag_defs.vh"

  input wire clk;
  input wire regs_enable;
  input wire [AG_WORD_W-1:0] adc_data;
  input wire [AG_NCO_W-1:0] regs_nco_max;
  input wire [AG_NCO_W-1:0] tr_nco_step;
  input wire [AG_NCO_W-1:0] tr_nco_corr;

  // RESET AND ENABLE SEQUENCE
  `include "ag_mutant_sequence.vh"

  // UNIT AND MUTANT
  wire gold_interp_valid;
  wire [AG_WORD_W-1:0] gold_interp_word;
  wire gate_interp_valid;
  wire [AG_WORD_W-1:0] gate_interp_word;

  ag_interp u_gold (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .interp_valid(gold_interp_valid),
      .interp_word(gold_interp_word)
  );

  ag_interp_mutant u_gate (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .interp_valid(gate_interp_valid),
      .interp_word(gate_interp_word)
  );

  // EQUAL STATE
  // A changed reset value reaches at most the behind register and the lanes,
  // which are clear of it four edges after the reset.
  always @* begin
    `AG_MUTANT_SAME(interp_captured_q)
    `AG_MUTANT_SAME(interp_ahead_q)
    `AG_MUTANT_SAME(interp_valid_s1)
    `AG_MUTANT_SAME(interp_valid_s2)
    `AG_MUTANT_SAME(interp_count_s2)
    `AG_MUTANT_SAME(u_nco.interp_phase_q)
    `AG_MUTANT_SAME(u_nco.interp_valid_s0)
    `AG_MUTANT_SAME(u_nco.interp_count_s0)
    `AG_MUTANT_SAME(u_nco.interp_position_s0)
    `AG_MUTANT_SAME(u_regroup.interp_held_q)
    `AG_MUTANT_SAME(u_regroup.interp_store_q)
    `AG_MUTANT_SAME(u_regroup.interp_valid)
    `AG_MUTANT_SAME(u_regroup.interp_word)
    `AG_MUTANT_AFTER(1, interp_count_s1)
    `AG_MUTANT_AFTER(1, interp_current_q)
    `AG_MUTANT_AFTER(2, interp_behind_q)
    `AG_MUTANT_AFTER(3, g_lane[0].u_lane.interp_taps_s1)
    `AG_MUTANT_AFTER(3, g_lane[1].u_lane.interp_taps_s1)
    `AG_MUTANT_AFTER(3, g_lane[2].u_lane.interp_taps_s1)
    `AG_MUTANT_AFTER(3, g_lane[3].u_lane.interp_taps_s1)
    `AG_MUTANT_SAME(g_lane[0].u_lane.interp_coef_s1)
    `AG_MUTANT_SAME(g_lane[1].u_lane.interp_coef_s1)
    `AG_MUTANT_SAME(g_lane[2].u_lane.interp_coef_s1)
    `AG_MUTANT_SAME(g_lane[3].u_lane.interp_coef_s1)
    `AG_MUTANT_AFTER(4, g_lane[0].u_lane.interp_sample_s2)
    `AG_MUTANT_AFTER(4, g_lane[1].u_lane.interp_sample_s2)
    `AG_MUTANT_AFTER(4, g_lane[2].u_lane.interp_sample_s2)
    `AG_MUTANT_AFTER(4, g_lane[3].u_lane.interp_sample_s2)
  end

  // EQUAL OUTPUTS
  always @* begin
    assert (gold_interp_valid == gate_interp_valid);
    assert (gold_interp_word == gate_interp_word);
  end

endmodule
