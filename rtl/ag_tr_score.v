// Phase score blocks of the lock detector.
module ag_tr_score (
    clk,
    rst_n,
    regs_enable,
    tr_cfg_score_log2,
    tr_cfg_score_min,
    tr_cfg_lock_count,
    tr_cfg_unlock_blocks,
    tr_valid_s3,
    tr_score_s3,
    tr_perr_s3,
    tr_defect_s3,
    tr_miss_clear,
    tr_score_restart,
    tr_block_pass,
    tr_block_fail
);

  localparam integer COUNT_W = 4;
  localparam integer SCORE_W = 4;  // word score -4 to 4
  localparam integer MIN_W = 8;
  localparam integer WORD_W = 8;  // words of a block before the current one, 0 to 255
  localparam integer SUM_W = 12;  // block score -1024 to 1024
  localparam integer PERR_W = 6;  // word phase error -16 to 16
  localparam integer ERR_W = 14;  // block sum of the word errors, -4096 to 4096
  localparam integer TAIL_W = 9;  // score of the last 32 words of a block, -128 to 128
  localparam integer SHORT_BITS = 7;  // 128-word block
  localparam integer TAIL_BITS = 5;  // the last 32 words
  localparam [COUNT_W-1:0] COUNT_MAX = 4'd15;
  localparam [COUNT_W-1:0] COUNT_ONE = 4'd1;
  localparam [COUNT_W-1:0] LONG_LOG2 = 4'd8;
  localparam [MIN_W-1:0] MIN_ONE = 8'd1;
  localparam signed [ERR_W-1:0] SETTLE_ERR = 14'sd48;  // largest |block error| that passes

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire [COUNT_W-1:0] tr_cfg_score_log2;
  input wire [MIN_W-1:0] tr_cfg_score_min;
  input wire [COUNT_W-1:0] tr_cfg_lock_count;
  input wire [COUNT_W-1:0] tr_cfg_unlock_blocks;
  input wire tr_valid_s3;
  input wire [SCORE_W-1:0] tr_score_s3;  // signed
  input wire [PERR_W-1:0] tr_perr_s3;  // signed
  input wire tr_defect_s3;
  input wire tr_miss_clear;  // no sync missed since the last confirmed one
  input wire tr_score_restart;
  output wire tr_block_pass;
  output wire tr_block_fail;

  // SETTINGS
  wire               tr_long_block;
  wire [  MIN_W-1:0] tr_score_min;
  wire [COUNT_W-1:0] tr_lock_count;
  wire [COUNT_W-1:0] tr_unlock_blocks;

  assign tr_long_block = tr_cfg_score_log2 >= LONG_LOG2;
  assign tr_score_min = (tr_cfg_score_min == {MIN_W{1'b0}}) ? MIN_ONE : tr_cfg_score_min;
  assign tr_lock_count = (tr_cfg_lock_count == 4'd0) ? COUNT_ONE : tr_cfg_lock_count;
  assign tr_unlock_blocks = (tr_cfg_unlock_blocks == 4'd0) ? COUNT_ONE : tr_cfg_unlock_blocks;

  // STATE
  reg         [ WORD_W-1:0] tr_bword_q;
  reg signed  [  SUM_W-1:0] tr_bsum_q;
  reg signed  [  ERR_W-1:0] tr_berr_q;
  reg signed  [ TAIL_W-1:0] tr_btail_q;
  reg                       tr_bdef_q;
  reg         [COUNT_W-1:0] tr_passes_q;
  reg         [COUNT_W-1:0] tr_fails_q;
  reg                       tr_restart_q;  // restart of the last valid word, not yet applied

  // STATE AFTER A RESTART
  // The restart decision comes late in its word, so it is registered and the
  // block state reads as cleared on the next valid word instead.
  wire        [ WORD_W-1:0] tr_bword;
  wire signed [  SUM_W-1:0] tr_bsum;
  wire signed [  ERR_W-1:0] tr_berr;
  wire signed [ TAIL_W-1:0] tr_btail;
  wire                      tr_bdef;
  wire        [COUNT_W-1:0] tr_passes;
  wire        [COUNT_W-1:0] tr_fails;

  assign tr_bword  = tr_restart_q ? {WORD_W{1'b0}} : tr_bword_q;
  assign tr_bsum   = tr_restart_q ? {SUM_W{1'b0}} : tr_bsum_q;
  assign tr_berr   = tr_restart_q ? {ERR_W{1'b0}} : tr_berr_q;
  assign tr_btail  = tr_restart_q ? {TAIL_W{1'b0}} : tr_btail_q;
  assign tr_bdef   = !tr_restart_q && tr_bdef_q;
  assign tr_passes = tr_restart_q ? {COUNT_W{1'b0}} : tr_passes_q;
  assign tr_fails  = tr_restart_q ? {COUNT_W{1'b0}} : tr_fails_q;

  // BLOCK SUMS
  wire signed [ SUM_W-1:0] tr_bsum_new;
  wire signed [ ERR_W-1:0] tr_berr_new;
  wire signed [TAIL_W-1:0] tr_btail_new;
  wire                     tr_bdef_new;
  wire                     tr_tail_word;
  wire                     tr_block_end;
  wire                     tr_score_pass;
  wire                     tr_settled;
  wire                     tr_pass;
  wire                     tr_fail;

  assign tr_bsum_new = tr_bsum + {{(SUM_W - SCORE_W) {tr_score_s3[SCORE_W-1]}}, tr_score_s3};
  assign tr_berr_new = tr_berr + {{(ERR_W - PERR_W) {tr_perr_s3[PERR_W-1]}}, tr_perr_s3};
  assign tr_bdef_new = tr_bdef || tr_defect_s3;
  assign tr_tail_word = (&tr_bword[SHORT_BITS-1:TAIL_BITS]) &&
      (!tr_long_block || tr_bword[WORD_W-1]);
  assign tr_btail_new = tr_tail_word ?
      tr_btail + {{(TAIL_W - SCORE_W) {tr_score_s3[SCORE_W-1]}}, tr_score_s3} : tr_btail;
  assign tr_block_end = tr_tail_word && (&tr_bword[TAIL_BITS-1:0]);
  assign tr_score_pass = tr_bsum_new >= $signed({{(SUM_W - MIN_W) {1'b0}}, tr_score_min});
  assign tr_settled = (tr_berr_new <= SETTLE_ERR) && (tr_berr_new >= -SETTLE_ERR) &&
      !tr_btail_new[TAIL_W-1] && tr_miss_clear;
  assign tr_pass = tr_score_pass && tr_settled;
  assign tr_fail = tr_bsum_new[SUM_W-1];

  // BLOCKS IN A ROW
  wire [COUNT_W-1:0] tr_passes_inc;
  wire [COUNT_W-1:0] tr_fails_inc;
  wire               tr_judged;

  assign tr_passes_inc = (tr_passes == COUNT_MAX) ? COUNT_MAX : tr_passes + 4'd1;
  assign tr_fails_inc = (tr_fails == COUNT_MAX) ? COUNT_MAX : tr_fails + 4'd1;
  assign tr_judged = tr_valid_s3 && tr_block_end && !tr_bdef_new;

  assign tr_block_pass = tr_judged && tr_pass && (tr_passes_inc >= tr_lock_count);
  assign tr_block_fail = tr_judged && tr_fail && (tr_fails_inc >= tr_unlock_blocks);

  // STAGE 4
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tr_bword_q   <= {WORD_W{1'b0}};
      tr_bsum_q    <= {SUM_W{1'b0}};
      tr_berr_q    <= {ERR_W{1'b0}};
      tr_btail_q   <= {TAIL_W{1'b0}};
      tr_bdef_q    <= 1'b0;
      tr_passes_q  <= {COUNT_W{1'b0}};
      tr_fails_q   <= {COUNT_W{1'b0}};
      tr_restart_q <= 1'b0;
    end else if (!regs_enable) begin
      tr_bword_q   <= {WORD_W{1'b0}};
      tr_bsum_q    <= {SUM_W{1'b0}};
      tr_berr_q    <= {ERR_W{1'b0}};
      tr_btail_q   <= {TAIL_W{1'b0}};
      tr_bdef_q    <= 1'b0;
      tr_passes_q  <= {COUNT_W{1'b0}};
      tr_fails_q   <= {COUNT_W{1'b0}};
      tr_restart_q <= 1'b0;
    end else if (tr_valid_s3) begin
      tr_restart_q <= tr_score_restart;
      if (tr_block_end) begin
        tr_bword_q <= {WORD_W{1'b0}};
        tr_bsum_q  <= {SUM_W{1'b0}};
        tr_berr_q  <= {ERR_W{1'b0}};
        tr_btail_q <= {TAIL_W{1'b0}};
        tr_bdef_q  <= 1'b0;
        if (!tr_bdef_new) begin
          tr_passes_q <= tr_pass ? tr_passes_inc : {COUNT_W{1'b0}};
          tr_fails_q  <= tr_fail ? tr_fails_inc : {COUNT_W{1'b0}};
        end else begin
          tr_passes_q <= tr_passes;
          tr_fails_q  <= tr_fails;
        end
      end else begin
        tr_bword_q  <= tr_bword + 8'd1;
        tr_bsum_q   <= tr_bsum_new;
        tr_berr_q   <= tr_berr_new;
        tr_btail_q  <= tr_btail_new;
        tr_bdef_q   <= tr_bdef_new;
        tr_passes_q <= tr_passes;
        tr_fails_q  <= tr_fails;
      end
    end
  end

endmodule
