// Snapshot unit against its copy with one changed reset value, outputs compared.
module ag_regs_snap_miter (
    clk,
    regs_enable,
    regs_word_count,
    snap_take,
    snap_abandon,
    cond_valid_s3,
    eq_valid_s4,
    eq_coef_live,
    lvl_levels,
    regs_coef,
    regs_level,
    tr_rate,
    tr_integ,
    snap_lock_bits,
    snap_lock_words,
    status_cnt_drop,
    status_cnt_defect,
    status_cnt_repair,
    status_cnt_sync_miss,
    status_cnt_lock_loss,
    qual_sum,
    snap_read_coef,
    snap_read_level,
    snap_read_misc,
    snap_read_index
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer DATA_W = 32;
  localparam integer INDEX_W = 4;
  localparam integer LOCK_W = 3;

  input wire clk;
  input wire regs_enable;
  input wire [DATA_W-1:0] regs_word_count;
  input wire snap_take;
  input wire snap_abandon;
  input wire cond_valid_s3;
  input wire eq_valid_s4;
  input wire [AG_COEF_BUS_W-1:0] eq_coef_live;
  input wire [AG_LVL_BUS_W-1:0] lvl_levels;
  input wire [AG_COEF_BUS_W-1:0] regs_coef;
  input wire [AG_LVL_BUS_W-1:0] regs_level;
  input wire [AG_NCO_W-1:0] tr_rate;
  input wire [AG_INTEG_W-1:0] tr_integ;
  input wire [LOCK_W-1:0] snap_lock_bits;
  input wire [DATA_W-1:0] snap_lock_words;
  input wire [AG_CNT_W-1:0] status_cnt_drop;
  input wire [AG_CNT_W-1:0] status_cnt_defect;
  input wire [AG_CNT_W-1:0] status_cnt_repair;
  input wire [AG_CNT_W-1:0] status_cnt_sync_miss;
  input wire [AG_CNT_W-1:0] status_cnt_lock_loss;
  input wire [DATA_W-1:0] qual_sum;
  input wire snap_read_coef;
  input wire snap_read_level;
  input wire snap_read_misc;
  input wire [INDEX_W-1:0] snap_read_index;

  // RESET AND ENABLE SEQUENCE
  `include "ag_mutant_sequence.vh"

  // UNIT AND MUTANT
  wire [DATA_W-1:0] gold_snap_read;
  wire gold_snap_busy;
  wire gold_snap_valid;
  wire [AG_SS_SEQ_W-1:0] gold_snap_seq;
  wire gold_snap_done;
  wire [DATA_W-1:0] gate_snap_read;
  wire gate_snap_busy;
  wire gate_snap_valid;
  wire [AG_SS_SEQ_W-1:0] gate_snap_seq;
  wire gate_snap_done;

  ag_regs_snap u_gold (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .snap_read(gold_snap_read),
      .snap_busy(gold_snap_busy),
      .snap_valid(gold_snap_valid),
      .snap_seq(gold_snap_seq),
      .snap_done(gold_snap_done)
  );

  ag_regs_snap_mutant u_gate (
      .*,
      .rst_n(mutant_rst_n),
      .regs_enable(mutant_enable),
      .snap_read(gate_snap_read),
      .snap_busy(gate_snap_busy),
      .snap_valid(gate_snap_valid),
      .snap_seq(gate_snap_seq),
      .snap_done(gate_snap_done)
  );

  // EQUAL STATE
  always @* begin
    `AG_MUTANT_SAME(snap_busy_q)
    `AG_MUTANT_SAME(snap_staged_q)
    `AG_MUTANT_SAME(snap_valid_q)
    `AG_MUTANT_SAME(snap_seq_q)
    `AG_MUTANT_SAME(snap_count_s4_q)
    `AG_MUTANT_SAME(stage_word_q)
    `AG_MUTANT_SAME(stage_coef_q)
    `AG_MUTANT_SAME(stage_dco_q)
    `AG_MUTANT_SAME(stage_integ_q)
    `AG_MUTANT_SAME(stage_lock_q)
    `AG_MUTANT_SAME(stage_lock_words_q)
    `AG_MUTANT_SAME(stage_cnt_drop_q)
    `AG_MUTANT_SAME(stage_cnt_defect_q)
    `AG_MUTANT_SAME(stage_cnt_repair_q)
    `AG_MUTANT_SAME(stage_cnt_sync_miss_q)
    `AG_MUTANT_SAME(stage_cnt_lock_loss_q)
    `AG_MUTANT_SAME(stage_qual_sum_q)
    `AG_MUTANT_SAME(copy_word_q)
    `AG_MUTANT_SAME(copy_coef_q)
    `AG_MUTANT_SAME(copy_level_q)
    `AG_MUTANT_SAME(copy_dco_q)
    `AG_MUTANT_SAME(copy_integ_q)
    `AG_MUTANT_SAME(copy_lock_q)
    `AG_MUTANT_SAME(copy_lock_words_q)
    `AG_MUTANT_SAME(copy_cnt_drop_q)
    `AG_MUTANT_SAME(copy_cnt_defect_q)
    `AG_MUTANT_SAME(copy_cnt_repair_q)
    `AG_MUTANT_SAME(copy_cnt_sync_miss_q)
    `AG_MUTANT_SAME(copy_cnt_lock_loss_q)
    `AG_MUTANT_SAME(copy_qual_sum_q)
    `AG_MUTANT_AFTER(1, snap_count_s3_q)
  end

  // EQUAL OUTPUTS
  always @* begin
    assert (gold_snap_read == gate_snap_read);
    assert (gold_snap_busy == gate_snap_busy);
    assert (gold_snap_valid == gate_snap_valid);
    assert (gold_snap_seq == gate_snap_seq);
    assert (gold_snap_done == gate_snap_done);
  end

endmodule
