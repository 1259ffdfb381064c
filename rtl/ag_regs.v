// Core-domain register file, commit control and APB handshake target.
module ag_regs (
    clk,
    rst_n,
    apb_req,
    apb_addr,
    apb_write,
    apb_wdata,
    apb_strb,
    regs_ack,
    regs_rdata,
    regs_err,
    regs_core_ready,
    cond_take,
    cond_marker_take,
    cond_defect,
    cond_valid_s3,
    tr_freq_lock,
    tr_phase_lock,
    tr_clamp_min,
    tr_clamp_max,
    tr_sync_miss,
    tr_rate,
    tr_integ,
    eq_valid_s4,
    eq_coef_live,
    eq_err_valid,
    eq_err_defect,
    eq_err_sumsq,
    lvl_levels,
    out_drop,
    out_marker_done,
    vit_repair,
    regs_enable,
    regs_marker_req,
    regs_target,
    regs_dco_init,
    regs_dco_min,
    regs_dco_max,
    regs_defect_level,
    regs_defect_time,
    regs_lock_cfg,
    regs_lock_time,
    regs_nco_init,
    regs_nco_max,
    regs_prefilter,
    regs_coef,
    regs_level,
    regs_loop_gain,
    regs_adapt,
    regs_commit_mask,
    irq
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer MASK_W = AG_NGRP;
  localparam integer DCO_W = AG_DCO_W;
  localparam integer DEFECT_LEVEL_W = 16;
  localparam integer NCO_W = 16;
  localparam integer INDEX_W = 4;  // register index inside a 64-byte block
  localparam integer STICKY_W = 2;
  localparam integer HW_VARIANT = 0;  // HWCFG fields
  localparam integer HW_LANES = 8;
  localparam integer HW_TAPS = 12;
  localparam integer HW_LEVELS = 20;
  localparam integer LOCK_W = 3;  // STATUS bits [2:0], copied by the snapshot

  input wire clk;
  input wire rst_n;
  // BRIDGE ACCESS
  input wire apb_req;
  input wire [ADDR_W-1:0] apb_addr;
  input wire apb_write;
  input wire [DATA_W-1:0] apb_wdata;
  input wire [STRB_W-1:0] apb_strb;
  output wire regs_ack;
  output wire [DATA_W-1:0] regs_rdata;
  output wire regs_err;
  output wire regs_core_ready;
  // DATA PATH EVENTS
  input wire cond_take;
  input wire cond_marker_take;
  input wire cond_defect;
  input wire cond_valid_s3;
  input wire tr_freq_lock;
  input wire tr_phase_lock;
  input wire tr_clamp_min;
  input wire tr_clamp_max;
  input wire tr_sync_miss;
  input wire [AG_NCO_W-1:0] tr_rate;
  input wire [AG_INTEG_W-1:0] tr_integ;
  input wire eq_valid_s4;
  input wire [AG_COEF_BUS_W-1:0] eq_coef_live;
  input wire eq_err_valid;
  input wire eq_err_defect;
  input wire [AG_ERRSQ_W-1:0] eq_err_sumsq;
  input wire [AG_LVL_BUS_W-1:0] lvl_levels;
  input wire out_drop;
  input wire out_marker_done;
  input wire vit_repair;
  // CONTROL AND CONFIGURATION
  output wire regs_enable;
  output wire regs_marker_req;
  output wire [AG_TARGET_W-1:0] regs_target;
  output wire [AG_DCO_W-1:0] regs_dco_init;
  output wire [AG_DCO_W-1:0] regs_dco_min;
  output wire [AG_DCO_W-1:0] regs_dco_max;
  output wire [DEFECT_LEVEL_W-1:0] regs_defect_level;
  output wire [DATA_W-1:0] regs_defect_time;
  output wire [DATA_W-1:0] regs_lock_cfg;
  output wire [DATA_W-1:0] regs_lock_time;
  output wire [NCO_W-1:0] regs_nco_init;
  output wire [NCO_W-1:0] regs_nco_max;
  output wire regs_prefilter;
  output wire [AG_COEF_BUS_W-1:0] regs_coef;
  output wire [AG_LVL_BUS_W-1:0] regs_level;
  output wire [AG_LOOP_GAIN_W-1:0] regs_loop_gain;
  output wire [AG_ADAPT_W-1:0] regs_adapt;
  output wire [AG_NGRP-1:0] regs_commit_mask;
  output wire irq;

  // ACCESS
  wire                      regs_access;
  wire                      regs_error;
  wire                      regs_write_q;
  wire [        DATA_W-1:0] regs_wdata_q;
  wire [        STRB_W-1:0] regs_strb_q;
  wire [       INDEX_W-1:0] regs_index;
  wire                      regs_wr;
  wire [        DATA_W-1:0] regs_wmask;
  wire [        DATA_W-1:0] regs_wbits;
  wire                      class_static;
  wire                      class_shadow;
  reg  [        DATA_W-1:0] regs_read;

  // DECODE
  wire                      hit_id;
  wire                      hit_version;
  wire                      hit_hwcfg;
  wire                      hit_ctrl;
  wire                      hit_commit;
  wire                      hit_commit_status;
  wire                      hit_commit_word;
  wire                      hit_word_count;
  wire                      hit_lock_words;
  wire                      hit_status;
  wire                      hit_sticky;
  wire                      hit_int_status;
  wire                      hit_int_enable;
  wire                      hit_cnt_drop;
  wire                      hit_cnt_defect;
  wire                      hit_cnt_repair;
  wire                      hit_cnt_clear;
  wire                      hit_cnt_sync_miss;
  wire                      hit_cnt_lock_loss;
  wire                      hit_qual_sum;
  wire                      hit_qual_count;
  wire                      hit_snap_ctrl;
  wire                      hit_snap_status;
  wire                      hit_target;
  wire                      hit_dco_init;
  wire                      hit_dco_min;
  wire                      hit_dco_max;
  wire                      hit_defect_level;
  wire                      hit_defect_time;
  wire                      hit_lock_cfg;
  wire                      hit_lock_time;
  wire                      hit_nco_init;
  wire                      hit_nco_max;
  wire                      hit_prefilter;
  wire                      hit_qual_window;
  wire                      hit_coef;
  wire                      hit_level;
  wire                      hit_loop_gain;
  wire                      hit_adapt;
  wire                      hit_snap_coef;
  wire                      hit_snap_level;
  wire                      hit_snap_misc;

  // CONTROL AND COMMIT
  reg                       regs_enable_q;
  wire                      regs_enable_next;
  wire                      regs_enable_rise;
  wire                      regs_enable_fall;
  reg                       regs_pending_q;
  reg                       regs_marker_req_q;
  reg  [        MASK_W-1:0] regs_mask_q;
  wire                      regs_commit_wr;
  wire                      regs_commit_done;
  reg  [        DATA_W-1:0] regs_word_count_q;
  reg  [        DATA_W-1:0] regs_commit_word_q;
  reg  [        DATA_W-1:0] regs_lock_words_q;
  reg                       regs_lock_seen_q;  // LOCK_WORDS taken in this run

  // STATIC CONFIGURATION
  reg  [   AG_TARGET_W-1:0] regs_target_q;
  reg  [         DCO_W-1:0] regs_dco_init_q;
  reg  [         DCO_W-1:0] regs_dco_min_q;
  reg  [         DCO_W-1:0] regs_dco_max_q;
  reg  [DEFECT_LEVEL_W-1:0] regs_defect_level_q;
  reg  [        DATA_W-1:0] regs_defect_time_q;
  reg  [        DATA_W-1:0] regs_lock_cfg_q;
  reg  [        DATA_W-1:0] regs_lock_time_q;
  reg  [         NCO_W-1:0] regs_nco_init_q;
  reg  [         NCO_W-1:0] regs_nco_max_q;
  reg                       regs_prefilter_q;
  reg  [  AG_QW_LOG2_W-1:0] regs_qual_log2_q;
  wire                      regs_static_wr;

  // SHADOW BANK READBACK
  wire [ AG_COEF_BUS_W-1:0] bank_shadow_coef;
  wire [  AG_LVL_BUS_W-1:0] bank_shadow_level;
  wire [AG_LOOP_GAIN_W-1:0] bank_shadow_loop_gain;
  wire [    AG_ADAPT_W-1:0] bank_shadow_adapt;
  wire                      bank_wr;

  // STATUS BLOCK
  wire [      STICKY_W-1:0] status_sticky;
  wire [       AG_NIRQ-1:0] status_int;
  wire [       AG_NIRQ-1:0] status_int_enable;
  wire [        DATA_W-1:0] status_cnt_drop;
  wire [        DATA_W-1:0] status_cnt_defect;
  wire [        DATA_W-1:0] status_cnt_repair;
  wire [        DATA_W-1:0] status_cnt_sync_miss;
  wire [        DATA_W-1:0] status_cnt_lock_loss;
  wire [       AG_NCNT-1:0] status_count_wr;

  // QUALITY MEASURE
  wire [        DATA_W-1:0] qual_sum;
  wire [        DATA_W-1:0] qual_count;
  wire                      qual_done;

  // SNAPSHOT
  wire                      snap_take;
  wire [        LOCK_W-1:0] snap_lock_bits;
  wire [        DATA_W-1:0] snap_read;
  wire                      snap_busy;
  wire                      snap_valid;
  wire [   AG_SS_SEQ_W-1:0] snap_seq;
  wire                      snap_done;

  // ACCESS AND DECODE
  ag_regs_access u_access (
      .clk              (clk),
      .rst_n            (rst_n),
      .apb_req          (apb_req),
      .apb_addr         (apb_addr),
      .apb_write        (apb_write),
      .apb_wdata        (apb_wdata),
      .apb_strb         (apb_strb),
      .regs_enable      (regs_enable_q),
      .regs_pending     (regs_pending_q),
      .snap_busy        (snap_busy),
      .regs_read        (regs_read),
      .regs_ack         (regs_ack),
      .regs_rdata       (regs_rdata),
      .regs_err         (regs_err),
      .regs_core_ready  (regs_core_ready),
      .regs_access      (regs_access),
      .regs_error       (regs_error),
      .regs_write_q     (regs_write_q),
      .regs_wdata_q     (regs_wdata_q),
      .regs_strb_q      (regs_strb_q),
      .regs_index       (regs_index),
      .class_static     (class_static),
      .class_shadow     (class_shadow),
      .hit_id           (hit_id),
      .hit_version      (hit_version),
      .hit_hwcfg        (hit_hwcfg),
      .hit_ctrl         (hit_ctrl),
      .hit_commit       (hit_commit),
      .hit_commit_status(hit_commit_status),
      .hit_commit_word  (hit_commit_word),
      .hit_word_count   (hit_word_count),
      .hit_lock_words   (hit_lock_words),
      .hit_status       (hit_status),
      .hit_sticky       (hit_sticky),
      .hit_int_status   (hit_int_status),
      .hit_int_enable   (hit_int_enable),
      .hit_cnt_drop     (hit_cnt_drop),
      .hit_cnt_defect   (hit_cnt_defect),
      .hit_cnt_repair   (hit_cnt_repair),
      .hit_cnt_clear    (hit_cnt_clear),
      .hit_cnt_sync_miss(hit_cnt_sync_miss),
      .hit_cnt_lock_loss(hit_cnt_lock_loss),
      .hit_qual_sum     (hit_qual_sum),
      .hit_qual_count   (hit_qual_count),
      .hit_snap_ctrl    (hit_snap_ctrl),
      .hit_snap_status  (hit_snap_status),
      .hit_target       (hit_target),
      .hit_dco_init     (hit_dco_init),
      .hit_dco_min      (hit_dco_min),
      .hit_dco_max      (hit_dco_max),
      .hit_defect_level (hit_defect_level),
      .hit_defect_time  (hit_defect_time),
      .hit_lock_cfg     (hit_lock_cfg),
      .hit_lock_time    (hit_lock_time),
      .hit_nco_init     (hit_nco_init),
      .hit_nco_max      (hit_nco_max),
      .hit_prefilter    (hit_prefilter),
      .hit_qual_window  (hit_qual_window),
      .hit_coef         (hit_coef),
      .hit_level        (hit_level),
      .hit_loop_gain    (hit_loop_gain),
      .hit_adapt        (hit_adapt),
      .hit_snap_coef    (hit_snap_coef),
      .hit_snap_level   (hit_snap_level),
      .hit_snap_misc    (hit_snap_misc)
  );

  // WRITE DATA
  assign regs_wr = regs_access & regs_write_q & ~regs_error;
  assign regs_wmask = {
    {8{regs_strb_q[3]}}, {8{regs_strb_q[2]}}, {8{regs_strb_q[1]}}, {8{regs_strb_q[0]}}
  };
  assign regs_wbits = regs_wdata_q & regs_wmask;

  // CTRL
  assign regs_enable_next = (regs_wr & hit_ctrl & regs_strb_q[0]) ? regs_wdata_q[AG_CTRL_ENABLE] :
      regs_enable_q;
  assign regs_enable_rise = ~regs_enable_q & regs_enable_next;
  assign regs_enable_fall = regs_enable_q & ~regs_enable_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_enable_q <= 1'b0;
    end else begin
      regs_enable_q <= regs_enable_next;
    end
  end

  // COMMIT
  // A COMMIT needs its mask byte. A write with pstrb[0] low writes nothing.
  assign regs_commit_wr = regs_wr & hit_commit & regs_strb_q[0];
  assign regs_commit_done = (regs_commit_wr & ~regs_enable_q) |
      (regs_pending_q & (out_marker_done | regs_enable_fall));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_pending_q    <= 1'b0;
      regs_marker_req_q <= 1'b0;
      regs_mask_q       <= {MASK_W{1'b0}};
    end else begin
      if (regs_commit_wr & regs_enable_q) begin
        regs_pending_q    <= 1'b1;
        regs_marker_req_q <= 1'b1;
      end else begin
        if (out_marker_done | regs_enable_fall) begin
          regs_pending_q <= 1'b0;
        end
        if (cond_marker_take | regs_enable_fall) begin
          regs_marker_req_q <= 1'b0;
        end
      end

      if (regs_commit_wr) begin
        regs_mask_q <= regs_wdata_q[MASK_W-1:0];
      end
    end
  end

  // WORD COUNTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_word_count_q  <= {DATA_W{1'b0}};
      regs_commit_word_q <= {DATA_W{1'b0}};
    end else begin
      if (regs_enable_rise) begin
        regs_word_count_q <= {DATA_W{1'b0}};
      end else if (cond_take) begin
        regs_word_count_q <= regs_word_count_q + 1'b1;
      end

      if (cond_marker_take) begin
        regs_commit_word_q <= regs_word_count_q;
      end
    end
  end

  // LOCK WORDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_lock_words_q <= {DATA_W{1'b0}};
      regs_lock_seen_q  <= 1'b0;
    end else if (regs_enable_rise) begin
      regs_lock_words_q <= {DATA_W{1'b0}};
      regs_lock_seen_q  <= 1'b0;
    end else if (regs_enable_q & tr_phase_lock & ~regs_lock_seen_q) begin
      regs_lock_words_q <= regs_word_count_q;
      regs_lock_seen_q  <= 1'b1;
    end
  end

  // STATIC CONFIGURATION
  assign regs_static_wr = regs_wr & class_static;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_target_q       <= AG_TARGET_RESET;
      regs_dco_init_q     <= AG_DCO_INIT_RESET;
      regs_dco_min_q      <= AG_DCO_MIN_RESET;
      regs_dco_max_q      <= AG_DCO_MAX_RESET;
      regs_defect_level_q <= AG_DEFECT_LEVEL_RESET;
      regs_defect_time_q  <= AG_DEFECT_TIME_RESET;
      regs_lock_cfg_q     <= AG_LOCK_CFG_RESET;
      regs_lock_time_q    <= AG_LOCK_TIME_RESET;
      regs_nco_init_q     <= AG_NCO_INIT_RESET;
      regs_nco_max_q      <= AG_NCO_MAX_RESET;
      regs_prefilter_q    <= AG_PREFILTER_RESET;
      regs_qual_log2_q    <= AG_QUAL_WINDOW_RESET;
    end else if (regs_static_wr) begin
      if (hit_target) begin
        regs_target_q <= (regs_target_q & ~regs_wmask[AG_TARGET_W-1:0]) |
            regs_wbits[AG_TARGET_W-1:0];
      end
      if (hit_dco_init) begin
        regs_dco_init_q <= (regs_dco_init_q & ~regs_wmask[DCO_W-1:0]) | regs_wbits[DCO_W-1:0];
      end
      if (hit_dco_min) begin
        regs_dco_min_q <= (regs_dco_min_q & ~regs_wmask[DCO_W-1:0]) | regs_wbits[DCO_W-1:0];
      end
      if (hit_dco_max) begin
        regs_dco_max_q <= (regs_dco_max_q & ~regs_wmask[DCO_W-1:0]) | regs_wbits[DCO_W-1:0];
      end
      if (hit_defect_level) begin
        regs_defect_level_q <= (regs_defect_level_q & ~regs_wmask[DEFECT_LEVEL_W-1:0]) |
            regs_wbits[DEFECT_LEVEL_W-1:0];
      end
      if (hit_defect_time) begin
        regs_defect_time_q <= (regs_defect_time_q & ~regs_wmask) | regs_wbits;
      end
      if (hit_lock_cfg) begin
        regs_lock_cfg_q <= (regs_lock_cfg_q & ~regs_wmask) | regs_wbits;
      end
      if (hit_lock_time) begin
        regs_lock_time_q <= (regs_lock_time_q & ~regs_wmask) | regs_wbits;
      end
      if (hit_nco_init) begin
        regs_nco_init_q <= (regs_nco_init_q & ~regs_wmask[NCO_W-1:0]) | regs_wbits[NCO_W-1:0];
      end
      if (hit_nco_max) begin
        regs_nco_max_q <= (regs_nco_max_q & ~regs_wmask[NCO_W-1:0]) | regs_wbits[NCO_W-1:0];
      end
      if (hit_prefilter & regs_strb_q[0]) begin
        regs_prefilter_q <= regs_wdata_q[0];
      end
      if (hit_qual_window & regs_strb_q[0]) begin
        regs_qual_log2_q <= regs_wdata_q[AG_QW_LOG2_W-1:0];
      end
    end
  end

  // SHADOW AND COMMITTED BANKS
  assign bank_wr = regs_wr & class_shadow;

  ag_regs_bank u_bank (
      .clk                  (clk),
      .rst_n                (rst_n),
      .bank_write           (bank_wr),
      .bank_coef            (hit_coef),
      .bank_level           (hit_level),
      .bank_loop_gain       (hit_loop_gain),
      .bank_adapt           (hit_adapt),
      .bank_index           (regs_index),
      .bank_wmask           (regs_wmask[AG_LOOP_GAIN_W-1:0]),
      .bank_wbits           (regs_wbits[AG_LOOP_GAIN_W-1:0]),
      .bank_commit          (regs_commit_wr),
      .bank_mask            (regs_wdata_q[MASK_W-1:0]),
      .bank_shadow_coef     (bank_shadow_coef),
      .bank_shadow_level    (bank_shadow_level),
      .bank_shadow_loop_gain(bank_shadow_loop_gain),
      .bank_shadow_adapt    (bank_shadow_adapt),
      .regs_coef            (regs_coef),
      .regs_level           (regs_level),
      .regs_loop_gain       (regs_loop_gain),
      .regs_adapt           (regs_adapt)
  );

  // STICKY BITS, INTERRUPTS AND COUNTERS
  assign status_count_wr[AG_CC_DROP] = regs_wr & hit_cnt_drop;
  assign status_count_wr[AG_CC_DEFECT] = regs_wr & hit_cnt_defect;
  assign status_count_wr[AG_CC_REPAIR] = regs_wr & hit_cnt_repair;
  assign status_count_wr[AG_CC_SYNC_MISS] = regs_wr & hit_cnt_sync_miss;
  assign status_count_wr[AG_CC_LOCK_LOSS] = regs_wr & hit_cnt_lock_loss;

  ag_regs_status u_status (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable_q),
      .status_sticky_w1c   (regs_wr & hit_sticky),
      .status_int_w1c      (regs_wr & hit_int_status),
      .status_enable_wr    (regs_wr & hit_int_enable),
      .status_clear_wr     (regs_wr & hit_cnt_clear),
      .status_count_wr     (status_count_wr),
      .status_wmask        (regs_wmask),
      .status_wbits        (regs_wbits),
      .status_commit       (regs_commit_done),
      .cond_defect         (cond_defect),
      .tr_phase_lock       (tr_phase_lock),
      .tr_clamp_min        (tr_clamp_min),
      .tr_clamp_max        (tr_clamp_max),
      .tr_sync_miss        (tr_sync_miss),
      .out_drop            (out_drop),
      .vit_repair          (vit_repair),
      .qual_done           (qual_done),
      .snap_done           (snap_done),
      .status_sticky       (status_sticky),
      .status_int          (status_int),
      .status_int_enable   (status_int_enable),
      .status_cnt_drop     (status_cnt_drop),
      .status_cnt_defect   (status_cnt_defect),
      .status_cnt_repair   (status_cnt_repair),
      .status_cnt_sync_miss(status_cnt_sync_miss),
      .status_cnt_lock_loss(status_cnt_lock_loss),
      .irq                 (irq)
  );

  // QUALITY MEASURE
  ag_regs_qual u_qual (
      .clk           (clk),
      .rst_n         (rst_n),
      .regs_run_start(regs_enable_rise),
      .regs_qual_log2(regs_qual_log2_q),
      .eq_err_valid  (eq_err_valid),
      .eq_err_defect (eq_err_defect),
      .eq_err_sumsq  (eq_err_sumsq),
      .qual_sum      (qual_sum),
      .qual_count    (qual_count),
      .qual_done     (qual_done)
  );

  // SNAPSHOT
  assign snap_take = regs_wr & hit_snap_ctrl & regs_strb_q[0] & regs_wdata_q[AG_SNAP_TAKE];
  assign snap_lock_bits = {cond_defect, tr_phase_lock, tr_freq_lock};

  ag_regs_snap u_snap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_enable         (regs_enable_q),
      .regs_word_count     (regs_word_count_q),
      .snap_take           (snap_take),
      .snap_abandon        (regs_enable_fall),
      .cond_valid_s3       (cond_valid_s3),
      .eq_valid_s4         (eq_valid_s4),
      .eq_coef_live        (eq_coef_live),
      .lvl_levels          (lvl_levels),
      .regs_coef           (regs_coef),
      .regs_level          (regs_level),
      .tr_rate             (tr_rate),
      .tr_integ            (tr_integ),
      .snap_lock_bits      (snap_lock_bits),
      .snap_lock_words     (regs_lock_words_q),
      .status_cnt_drop     (status_cnt_drop),
      .status_cnt_defect   (status_cnt_defect),
      .status_cnt_repair   (status_cnt_repair),
      .status_cnt_sync_miss(status_cnt_sync_miss),
      .status_cnt_lock_loss(status_cnt_lock_loss),
      .qual_sum            (qual_sum),
      .snap_read_coef      (hit_snap_coef),
      .snap_read_level     (hit_snap_level),
      .snap_read_misc      (hit_snap_misc),
      .snap_read_index     (regs_index),
      .snap_read           (snap_read),
      .snap_busy           (snap_busy),
      .snap_valid          (snap_valid),
      .snap_seq            (snap_seq),
      .snap_done           (snap_done)
  );

  // READ MUX
  always @(*) begin
    regs_read = {DATA_W{1'b0}};
    if (hit_id) regs_read = AG_ID_VALUE;
    if (hit_version) regs_read = AG_VERSION_VALUE;
    if (hit_hwcfg) begin
      regs_read[HW_VARIANT]   = (VARIANT == AG_VARIANT_A);
      regs_read[HW_LANES+:4]  = AG_NLANE[3:0];
      regs_read[HW_TAPS+:8]   = AG_NTAP[7:0];
      regs_read[HW_LEVELS+:8] = AG_NLVL[7:0];
    end
    if (hit_ctrl) regs_read[AG_CTRL_ENABLE] = regs_enable_q;
    if (hit_commit_status) begin
      regs_read[AG_CS_PENDING] = regs_pending_q;
      regs_read[AG_CS_MASK+:MASK_W] = regs_mask_q;
    end
    if (hit_commit_word) regs_read = regs_commit_word_q;
    if (hit_word_count) regs_read = regs_word_count_q;
    if (hit_lock_words) regs_read = regs_lock_words_q;
    if (hit_status) begin
      regs_read[AG_ST_FREQ_LOCK] = tr_freq_lock;
      regs_read[AG_ST_PHASE_LOCK] = tr_phase_lock;
      regs_read[AG_ST_DEFECT] = cond_defect;
      regs_read[AG_ST_ENABLED] = regs_enable_q;
    end
    if (hit_sticky) regs_read[STICKY_W-1:0] = status_sticky;
    if (hit_int_status) regs_read[AG_NIRQ-1:0] = status_int;
    if (hit_int_enable) regs_read[AG_NIRQ-1:0] = status_int_enable;
    if (hit_cnt_drop) regs_read = status_cnt_drop;
    if (hit_cnt_defect) regs_read = status_cnt_defect;
    if (hit_cnt_repair) regs_read = status_cnt_repair;
    if (hit_cnt_sync_miss) regs_read = status_cnt_sync_miss;
    if (hit_cnt_lock_loss) regs_read = status_cnt_lock_loss;
    if (hit_qual_sum) regs_read = qual_sum;
    if (hit_qual_count) regs_read = qual_count;
    if (hit_snap_status) begin
      regs_read[AG_SS_BUSY] = snap_busy;
      regs_read[AG_SS_VALID] = snap_valid;
      regs_read[AG_SS_SEQ+:AG_SS_SEQ_W] = snap_seq;
    end
    if (hit_target) regs_read[AG_TARGET_W-1:0] = regs_target_q;
    if (hit_dco_init) regs_read[DCO_W-1:0] = regs_dco_init_q;
    if (hit_dco_min) regs_read[DCO_W-1:0] = regs_dco_min_q;
    if (hit_dco_max) regs_read[DCO_W-1:0] = regs_dco_max_q;
    if (hit_defect_level) regs_read[DEFECT_LEVEL_W-1:0] = regs_defect_level_q;
    if (hit_defect_time) regs_read = regs_defect_time_q;
    if (hit_lock_cfg) regs_read = regs_lock_cfg_q;
    if (hit_lock_time) regs_read = regs_lock_time_q;
    if (hit_nco_init) regs_read[NCO_W-1:0] = regs_nco_init_q;
    if (hit_nco_max) regs_read[NCO_W-1:0] = regs_nco_max_q;
    if (hit_prefilter) regs_read[0] = regs_prefilter_q;
    if (hit_qual_window) regs_read[AG_QW_LOG2_W-1:0] = regs_qual_log2_q;
    if (hit_coef) regs_read[AG_COEF_W-1:0] = bank_shadow_coef[regs_index*AG_COEF_W+:AG_COEF_W];
    if (hit_level) regs_read[AG_LW-1:0] = bank_shadow_level[regs_index*AG_LW+:AG_LW];
    if (hit_loop_gain) regs_read[AG_LOOP_GAIN_W-1:0] = bank_shadow_loop_gain;
    if (hit_adapt) regs_read[AG_ADAPT_W-1:0] = bank_shadow_adapt;
    if (hit_snap_coef | hit_snap_level | hit_snap_misc) regs_read = snap_read;
  end

  // OUTPUTS
  assign regs_enable = regs_enable_q;
  assign regs_marker_req = regs_marker_req_q;
  assign regs_commit_mask = regs_mask_q;
  assign regs_target = regs_target_q;
  assign regs_dco_init = regs_dco_init_q;
  assign regs_dco_min = regs_dco_min_q;
  assign regs_dco_max = regs_dco_max_q;
  assign regs_defect_level = regs_defect_level_q;
  assign regs_defect_time = regs_defect_time_q;
  assign regs_lock_cfg = regs_lock_cfg_q;
  assign regs_lock_time = regs_lock_time_q;
  assign regs_nco_init = regs_nco_init_q;
  assign regs_nco_max = regs_nco_max_q;
  assign regs_prefilter = regs_prefilter_q;

endmodule
