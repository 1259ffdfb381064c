// Level adaptation against its copy with one changed reset value, outputs and state compared.
module ag_lvl_adapt_miter (
    clk,
    regs_enable,
    cond_valid_s3,
    cond_marker_s3,
    eq_lvl_word,
    eq_lvl_lock,
    eq_lvl_bundle,
    regs_level,
    regs_adapt,
    regs_commit_mask
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  input wire clk;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire cond_marker_s3;
  input wire [AG_YWORD_W-1:0] eq_lvl_word;
  input wire eq_lvl_lock;
  input wire [AG_BUNDLE_W-1:0] eq_lvl_bundle;
  input wire [AG_LVL_BUS_W-1:0] regs_level;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;

  // RESET AND ENABLE SEQUENCE
  `include "ag_mutant_sequence.vh"

  // UNIT AND MUTANT
  wire gold_lvl_pair_s1;
  wire [AG_LVL_BUS_W-1:0] gold_lvl_levels;
  wire gate_lvl_pair_s1;
  wire [AG_LVL_BUS_W-1:0] gate_lvl_levels;

  ag_lvl_adapt u_gold (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .lvl_pair_s1(gold_lvl_pair_s1),
      .lvl_levels(gold_lvl_levels)
  );

  ag_lvl_adapt_mutant u_gate (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .lvl_pair_s1(gate_lvl_pair_s1),
      .lvl_levels(gate_lvl_levels)
  );

  // EQUAL STATE
  always @* begin
    `AG_MUTANT_SAME(lvl_valid_q)
    `AG_MUTANT_SAME(lvl_marker_q)
    `AG_MUTANT_SAME(lvl_run_words_q)
    `AG_MUTANT_SAME(lvl_prev_bits_q)
    `AG_MUTANT_SAME(lvl_prev_lock_q)
    `AG_MUTANT_SAME(lvl_gain_q)
    `AG_MUTANT_SAME(lvl_level_en_q)
    `AG_MUTANT_SAME(lvl_y_s2)
    `AG_MUTANT_SAME(lvl_hot_s2)
    `AG_MUTANT_SAME(lvl_gain_s2)
    `AG_MUTANT_SAME(lvl_level_en_s2)
    `AG_MUTANT_SAME(lvl_defect_s2)
    `AG_MUTANT_SAME(lvl_lock_s2)
    `AG_MUTANT_SAME(lvl_fall_s2)
    `AG_MUTANT_SAME(lvl_high_s3)
    `AG_MUTANT_SAME(lvl_low_s3)
    `AG_MUTANT_SAME(lvl_part_s3)
    `AG_MUTANT_SAME(lvl_share_s3)
    `AG_MUTANT_SAME(lvl_hot_s3)
    `AG_MUTANT_SAME(lvl_gain_s3)
    `AG_MUTANT_SAME(lvl_level_en_s3)
    `AG_MUTANT_SAME(lvl_defect_s3)
    `AG_MUTANT_SAME(lvl_lock_s3)
    `AG_MUTANT_SAME(lvl_fall_s3)
    `AG_MUTANT_SAME(lvl_start_q)
    `AG_MUTANT_SAME(lvl_acc_q)
    `AG_MUTANT_AFTER(1, lvl_load_words_q)
  end

  // EQUAL OUTPUTS
  always @* begin
    assert (gold_lvl_pair_s1 == gate_lvl_pair_s1);
    assert (gold_lvl_levels == gate_lvl_levels);
  end

endmodule
