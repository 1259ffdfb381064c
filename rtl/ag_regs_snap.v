// Snapshot of the live coefficients, levels and loop state at one word, with its readback copy.
module ag_regs_snap (
    clk,
    rst_n,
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
    snap_read_index,
    snap_read,
    snap_busy,
    snap_valid,
    snap_seq,
    snap_done
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer DATA_W = 32;
  localparam integer INDEX_W = 4;  // register index inside a 64-byte block
  localparam integer LOCK_W = 3;  // STATUS bits [2:0]
  localparam integer CNT_W = AG_CNT_W;

  // REGISTER INDEX IN THE BLOCK AT SNAP_WORD
  localparam [INDEX_W-1:0] MISC_WORD = AG_REG_SNAP_WORD[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_DCO = AG_REG_SNAP_DCO[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_INTEG = AG_REG_SNAP_INTEG[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_LOCK = AG_REG_SNAP_LOCK[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_LOCK_WORDS = AG_REG_SNAP_LOCK_WORDS[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_CNT_DROP = AG_REG_SNAP_CNT_DROP[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_CNT_DEFECT = AG_REG_SNAP_CNT_DEFECT[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_CNT_REPAIR = AG_REG_SNAP_CNT_REPAIR[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_CNT_SYNC_MISS = AG_REG_SNAP_CNT_SYNC_MISS[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_CNT_LOCK_LOSS = AG_REG_SNAP_CNT_LOCK_LOSS[INDEX_W+1:2];
  localparam [INDEX_W-1:0] MISC_QUAL_SUM = AG_REG_SNAP_QUAL_SUM[INDEX_W+1:2];

  input wire clk;
  input wire rst_n;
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
  input wire [AG_NCO_W-1:0] tr_rate;  // DCO word (S) or NCO step (A)
  input wire [AG_INTEG_W-1:0] tr_integ;
  input wire [LOCK_W-1:0] snap_lock_bits;
  input wire [DATA_W-1:0] snap_lock_words;
  input wire [CNT_W-1:0] status_cnt_drop;
  input wire [CNT_W-1:0] status_cnt_defect;
  input wire [CNT_W-1:0] status_cnt_repair;
  input wire [CNT_W-1:0] status_cnt_sync_miss;
  input wire [CNT_W-1:0] status_cnt_lock_loss;
  input wire [DATA_W-1:0] qual_sum;
  input wire snap_read_coef;
  input wire snap_read_level;
  input wire snap_read_misc;
  input wire [INDEX_W-1:0] snap_read_index;
  output reg [DATA_W-1:0] snap_read;
  output wire snap_busy;
  output wire snap_valid;
  output wire [AG_SS_SEQ_W-1:0] snap_seq;
  output wire snap_done;

  // CONTROL
  reg                      snap_busy_q;
  reg                      snap_staged_q;  // the parts of word n at the equalizer input are held
  reg                      snap_valid_q;
  reg  [  AG_SS_SEQ_W-1:0] snap_seq_q;
  reg  [       DATA_W-1:0] snap_count_s3_q;  // words of the run past the equalizer input
  reg  [       DATA_W-1:0] snap_count_s4_q;  // words of the run past the detector input
  wire                     snap_first;
  wire                     snap_last;
  wire                     snap_replace_run;
  wire                     snap_replace_now;

  // STAGING COPY
  reg  [       DATA_W-1:0] stage_word_q;
  reg  [AG_COEF_BUS_W-1:0] stage_coef_q;
  reg  [     AG_NCO_W-1:0] stage_dco_q;
  reg  [   AG_INTEG_W-1:0] stage_integ_q;
  reg  [       LOCK_W-1:0] stage_lock_q;
  reg  [       DATA_W-1:0] stage_lock_words_q;
  reg  [        CNT_W-1:0] stage_cnt_drop_q;
  reg  [        CNT_W-1:0] stage_cnt_defect_q;
  reg  [        CNT_W-1:0] stage_cnt_repair_q;
  reg  [        CNT_W-1:0] stage_cnt_sync_miss_q;
  reg  [        CNT_W-1:0] stage_cnt_lock_loss_q;
  reg  [       DATA_W-1:0] stage_qual_sum_q;

  // READABLE COPY
  reg  [       DATA_W-1:0] copy_word_q;
  reg  [AG_COEF_BUS_W-1:0] copy_coef_q;
  reg  [ AG_LVL_BUS_W-1:0] copy_level_q;
  reg  [     AG_NCO_W-1:0] copy_dco_q;
  reg  [   AG_INTEG_W-1:0] copy_integ_q;
  reg  [       LOCK_W-1:0] copy_lock_q;
  reg  [       DATA_W-1:0] copy_lock_words_q;
  reg  [        CNT_W-1:0] copy_cnt_drop_q;
  reg  [        CNT_W-1:0] copy_cnt_defect_q;
  reg  [        CNT_W-1:0] copy_cnt_repair_q;
  reg  [        CNT_W-1:0] copy_cnt_sync_miss_q;
  reg  [        CNT_W-1:0] copy_cnt_lock_loss_q;
  reg  [       DATA_W-1:0] copy_qual_sum_q;

  // WORD POSITIONS
  // Words pass both points in order and none is lost in between, so the
  // count at each point gives the number of the word there.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_count_s3_q <= {DATA_W{1'b0}};
      snap_count_s4_q <= {DATA_W{1'b0}};
    end else if (!regs_enable) begin
      snap_count_s3_q <= {DATA_W{1'b0}};
      snap_count_s4_q <= {DATA_W{1'b0}};
    end else begin
      if (cond_valid_s3) begin
        snap_count_s3_q <= snap_count_s3_q + 1'b1;
      end
      if (eq_valid_s4) begin
        snap_count_s4_q <= snap_count_s4_q + 1'b1;
      end
    end
  end

  // PARTS OF WORD N
  assign snap_first = snap_busy_q & ~snap_staged_q & cond_valid_s3;
  assign snap_last = snap_busy_q & snap_staged_q & eq_valid_s4 & (snap_count_s4_q == stage_word_q);

  // The clearing write of the enable abandons a snapshot even if its last
  // part arrives at the same edge.
  assign snap_replace_run = snap_last & ~snap_abandon;
  assign snap_replace_now = snap_take & ~regs_enable;
  assign snap_done = snap_replace_run | snap_replace_now;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_busy_q   <= 1'b0;
      snap_staged_q <= 1'b0;
      snap_valid_q  <= 1'b0;
      snap_seq_q    <= {AG_SS_SEQ_W{1'b0}};
    end else begin
      if (snap_abandon | snap_replace_run) begin
        snap_busy_q   <= 1'b0;
        snap_staged_q <= 1'b0;
      end else if (snap_take & regs_enable) begin
        snap_busy_q <= 1'b1;
      end else if (snap_first) begin
        snap_staged_q <= 1'b1;
      end

      if (snap_done) begin
        snap_valid_q <= 1'b1;
        snap_seq_q   <= snap_seq_q + 1'b1;
      end
    end
  end

  // STAGING COPY
  // Without reset, because every field loads at the first part and is read
  // only while the staged flag is set.
  always @(posedge clk) begin
    if (snap_first) begin
      stage_word_q          <= snap_count_s3_q;
      stage_coef_q          <= eq_coef_live;
      stage_dco_q           <= tr_rate;
      stage_integ_q         <= tr_integ;
      stage_lock_q          <= snap_lock_bits;
      stage_lock_words_q    <= snap_lock_words;
      stage_cnt_drop_q      <= status_cnt_drop;
      stage_cnt_defect_q    <= status_cnt_defect;
      stage_cnt_repair_q    <= status_cnt_repair;
      stage_cnt_sync_miss_q <= status_cnt_sync_miss;
      stage_cnt_lock_loss_q <= status_cnt_lock_loss;
      stage_qual_sum_q      <= qual_sum;
    end
  end

  // READABLE COPY
  // Without reset, because it reads as zero until the first snapshot sets
  // VALID, and it is loaded whole.
  always @(posedge clk) begin
    if (snap_replace_run) begin
      copy_word_q          <= stage_word_q;
      copy_coef_q          <= stage_coef_q;
      copy_level_q         <= lvl_levels;
      copy_dco_q           <= stage_dco_q;
      copy_integ_q         <= stage_integ_q;
      copy_lock_q          <= stage_lock_q;
      copy_lock_words_q    <= stage_lock_words_q;
      copy_cnt_drop_q      <= stage_cnt_drop_q;
      copy_cnt_defect_q    <= stage_cnt_defect_q;
      copy_cnt_repair_q    <= stage_cnt_repair_q;
      copy_cnt_sync_miss_q <= stage_cnt_sync_miss_q;
      copy_cnt_lock_loss_q <= stage_cnt_lock_loss_q;
      copy_qual_sum_q      <= stage_qual_sum_q;
    end else if (snap_replace_now) begin
      copy_word_q          <= regs_word_count;
      copy_coef_q          <= regs_coef;
      copy_level_q         <= regs_level;
      copy_dco_q           <= tr_rate;
      copy_integ_q         <= tr_integ;
      copy_lock_q          <= snap_lock_bits;
      copy_lock_words_q    <= snap_lock_words;
      copy_cnt_drop_q      <= status_cnt_drop;
      copy_cnt_defect_q    <= status_cnt_defect;
      copy_cnt_repair_q    <= status_cnt_repair;
      copy_cnt_sync_miss_q <= status_cnt_sync_miss;
      copy_cnt_lock_loss_q <= status_cnt_lock_loss;
      copy_qual_sum_q      <= qual_sum;
    end
  end

  // READBACK
  always @(*) begin
    snap_read = {DATA_W{1'b0}};
    if (snap_read_coef) begin
      snap_read[AG_COEF_W-1:0] = copy_coef_q[snap_read_index*AG_COEF_W+:AG_COEF_W];
    end
    if (snap_read_level) begin
      snap_read[AG_LW-1:0] = copy_level_q[snap_read_index*AG_LW+:AG_LW];
    end
    if (snap_read_misc) begin
      case (snap_read_index)
        MISC_WORD: snap_read = copy_word_q;
        MISC_DCO: snap_read[AG_NCO_W-1:0] = copy_dco_q;
        MISC_INTEG: snap_read[AG_INTEG_W-1:0] = copy_integ_q;
        MISC_LOCK: snap_read[LOCK_W-1:0] = copy_lock_q;
        MISC_LOCK_WORDS: snap_read = copy_lock_words_q;
        MISC_CNT_DROP: snap_read = copy_cnt_drop_q;
        MISC_CNT_DEFECT: snap_read = copy_cnt_defect_q;
        MISC_CNT_REPAIR: snap_read = copy_cnt_repair_q;
        MISC_CNT_SYNC_MISS: snap_read = copy_cnt_sync_miss_q;
        MISC_CNT_LOCK_LOSS: snap_read = copy_cnt_lock_loss_q;
        MISC_QUAL_SUM: snap_read = copy_qual_sum_q;
        default: snap_read = {DATA_W{1'b0}};
      endcase
    end
    if (!snap_valid_q) begin
      snap_read = {DATA_W{1'b0}};
    end
  end

  // OUTPUTS
  assign snap_busy  = snap_busy_q;
  assign snap_valid = snap_valid_q;
  assign snap_seq   = snap_seq_q;

endmodule
