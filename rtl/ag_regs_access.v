// Core side of the APB handshake, with the access copy and the registered address decode.
module ag_regs_access (
    clk,
    rst_n,
    apb_req,
    apb_addr,
    apb_write,
    apb_wdata,
    apb_strb,
    regs_enable,
    regs_pending,
    snap_busy,
    regs_read,
    regs_ack,
    regs_rdata,
    regs_err,
    regs_core_ready,
    regs_access,
    regs_error,
    regs_write_q,
    regs_wdata_q,
    regs_strb_q,
    regs_index,
    class_static,
    class_shadow,
    hit_id,
    hit_version,
    hit_hwcfg,
    hit_ctrl,
    hit_commit,
    hit_commit_status,
    hit_commit_word,
    hit_word_count,
    hit_lock_words,
    hit_status,
    hit_sticky,
    hit_int_status,
    hit_int_enable,
    hit_cnt_drop,
    hit_cnt_defect,
    hit_cnt_repair,
    hit_cnt_clear,
    hit_cnt_sync_miss,
    hit_cnt_lock_loss,
    hit_qual_sum,
    hit_qual_count,
    hit_snap_ctrl,
    hit_snap_status,
    hit_target,
    hit_dco_init,
    hit_dco_min,
    hit_dco_max,
    hit_defect_level,
    hit_defect_time,
    hit_lock_cfg,
    hit_lock_time,
    hit_nco_init,
    hit_nco_max,
    hit_prefilter,
    hit_qual_window,
    hit_coef,
    hit_level,
    hit_loop_gain,
    hit_adapt,
    hit_snap_coef,
    hit_snap_level,
    hit_snap_misc
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = DATA_W / 8;
  localparam integer INDEX_W = 4;  // register index inside a 64-byte block
  localparam integer BLOCK_LSB = INDEX_W + 2;
  localparam integer SYNC_N = 2;  // synchronizer depth
  localparam integer STAGE_N = 2;  // edges from the answer edge to the access

  input wire clk;
  input wire rst_n;
  // BRIDGE ACCESS
  input wire apb_req;
  input wire [ADDR_W-1:0] apb_addr;
  input wire apb_write;
  input wire [DATA_W-1:0] apb_wdata;
  input wire [STRB_W-1:0] apb_strb;
  // REGISTER STATE
  input wire regs_enable;
  input wire regs_pending;
  input wire snap_busy;
  input wire [DATA_W-1:0] regs_read;
  // RESPONSE
  output wire regs_ack;  // performed
  output wire [DATA_W-1:0] regs_rdata;
  output wire regs_err;  // refused
  output wire regs_core_ready;
  // ACCESS
  output wire regs_access;
  output wire regs_error;
  output reg regs_write_q;
  output reg [DATA_W-1:0] regs_wdata_q;
  output reg [STRB_W-1:0] regs_strb_q;
  output wire [INDEX_W-1:0] regs_index;
  output wire class_static;
  output wire class_shadow;
  // DECODE
  output reg hit_id;
  output reg hit_version;
  output reg hit_hwcfg;
  output reg hit_ctrl;
  output reg hit_commit;
  output reg hit_commit_status;
  output reg hit_commit_word;
  output reg hit_word_count;
  output reg hit_lock_words;
  output reg hit_status;
  output reg hit_sticky;
  output reg hit_int_status;
  output reg hit_int_enable;
  output reg hit_cnt_drop;
  output reg hit_cnt_defect;
  output reg hit_cnt_repair;
  output reg hit_cnt_clear;
  output reg hit_cnt_sync_miss;
  output reg hit_cnt_lock_loss;
  output reg hit_qual_sum;
  output reg hit_qual_count;
  output reg hit_snap_ctrl;
  output reg hit_snap_status;
  output reg hit_target;
  output reg hit_dco_init;
  output reg hit_dco_min;
  output reg hit_dco_max;
  output reg hit_defect_level;
  output reg hit_defect_time;
  output reg hit_lock_cfg;
  output reg hit_lock_time;
  output reg hit_nco_init;
  output reg hit_nco_max;
  output reg hit_prefilter;
  output reg hit_qual_window;
  output reg hit_coef;
  output reg hit_level;
  output reg hit_loop_gain;
  output reg hit_adapt;
  output reg hit_snap_coef;
  output reg hit_snap_level;
  output reg hit_snap_misc;

  // HANDSHAKE
  wire                      regs_req_s;
  reg  [        SYNC_N-1:0] regs_settle;  // edges since reset release
  wire                      regs_settled;
  wire                      regs_idle;
  wire                      regs_respond;
  wire                      regs_done;  // performed without error
  wire                      regs_refuse;
  reg  [       STAGE_N-1:0] regs_go_q;  // access copy, then decode
  reg                       regs_stale_q;  // request predates the reset
  reg  [        ADDR_W-1:0] regs_addr_q;
  reg                       regs_ready_q;
  reg                       regs_ack_q;
  reg  [        DATA_W-1:0] regs_rdata_q;
  reg                       regs_err_q;

  // DECODE
  wire                      regs_aligned;
  wire [ADDR_W-1:BLOCK_LSB] regs_block;
  wire                      decode_id;
  wire                      decode_version;
  wire                      decode_hwcfg;
  wire                      decode_ctrl;
  wire                      decode_commit;
  wire                      decode_commit_status;
  wire                      decode_commit_word;
  wire                      decode_word_count;
  wire                      decode_lock_words;
  wire                      decode_status;
  wire                      decode_sticky;
  wire                      decode_int_status;
  wire                      decode_int_enable;
  wire                      decode_cnt_drop;
  wire                      decode_cnt_defect;
  wire                      decode_cnt_repair;
  wire                      decode_cnt_clear;
  wire                      decode_cnt_sync_miss;
  wire                      decode_cnt_lock_loss;
  wire                      decode_qual_sum;
  wire                      decode_qual_count;
  wire                      decode_snap_ctrl;
  wire                      decode_snap_status;
  wire                      decode_target;
  wire                      decode_dco_init;
  wire                      decode_dco_min;
  wire                      decode_dco_max;
  wire                      decode_defect_level;
  wire                      decode_defect_time;
  wire                      decode_lock_cfg;
  wire                      decode_lock_time;
  wire                      decode_nco_init;
  wire                      decode_nco_max;
  wire                      decode_prefilter;
  wire                      decode_qual_window;
  wire                      decode_coef;
  wire                      decode_level;
  wire                      decode_loop_gain;
  wire                      decode_adapt;
  wire                      decode_snap_coef;
  wire                      decode_snap_level;
  wire                      decode_snap_misc;
  wire                      class_status;
  wire                      class_counter;
  wire                      class_command;
  wire                      regs_mapped;

  // REQUEST SYNCHRONIZER
  ag_sync #(
      .RESET_VALUE(1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (apb_req),
      .q    (regs_req_s)
  );

  // The synchronized request is current SYNC_N edges after reset. A request
  // that is high by then was raised before or during the reset, so it is
  // refused and never performed. The core is ready once it has seen the
  // request low with no answer left, and from then on it performs every
  // rising request exactly once.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs_settle  <= {SYNC_N{1'b0}};
      regs_ready_q <= 1'b0;
      regs_go_q    <= {STAGE_N{1'b0}};
      regs_stale_q <= 1'b0;
      regs_ack_q   <= 1'b0;
      regs_err_q   <= 1'b0;
    end else begin
      regs_settle  <= {regs_settle[SYNC_N-2:0], 1'b1};
      regs_ready_q <= regs_ready_q | (regs_settled & ~regs_req_s & regs_idle);
      regs_go_q    <= {regs_go_q[STAGE_N-2:0], regs_respond};
      regs_stale_q <= regs_respond ? ~regs_ready_q : regs_stale_q;
      regs_ack_q   <= regs_done | (regs_ack_q & regs_req_s);
      regs_err_q   <= regs_refuse | (regs_err_q & regs_req_s);
    end
  end

  assign regs_settled = regs_settle[SYNC_N-1];
  assign regs_idle    = ~|regs_go_q & ~regs_ack_q & ~regs_err_q;
  assign regs_respond = regs_settled & regs_req_s & regs_idle;
  assign regs_access  = regs_go_q[STAGE_N-1] & ~regs_stale_q;
  assign regs_done    = regs_access & ~regs_error;
  assign regs_refuse  = regs_go_q[STAGE_N-1] & (regs_stale_q | regs_error);

  // Access copy. The bridge holds its fields stable while the request is
  // high, so the copy taken at the answer edge is clean and the decode below
  // starts from flops of this domain.
  always @(posedge clk) begin
    if (regs_respond) begin
      regs_addr_q  <= apb_addr;
      regs_write_q <= apb_write;
      regs_wdata_q <= apb_wdata;
      regs_strb_q  <= apb_strb;
    end
  end

  // Read data is loaded only with a performed answer and has no reset. The
  // bridge may still be taking it after a core reset, so neither the reset
  // nor the refusal of a stale request may touch it.
  always @(posedge clk) begin
    if (regs_done) begin
      regs_rdata_q <= regs_read;
    end
  end

  // ADDRESS DECODE
  assign regs_aligned = (regs_addr_q[1:0] == 2'b00);
  assign regs_index = regs_addr_q[BLOCK_LSB-1:2];
  assign regs_block = regs_addr_q[ADDR_W-1:BLOCK_LSB];

  assign decode_id = (regs_addr_q == AG_REG_ID);
  assign decode_version = (regs_addr_q == AG_REG_VERSION);
  assign decode_hwcfg = (regs_addr_q == AG_REG_HWCFG);
  assign decode_ctrl = (regs_addr_q == AG_REG_CTRL);
  assign decode_commit = (regs_addr_q == AG_REG_COMMIT);
  assign decode_commit_status = (regs_addr_q == AG_REG_COMMIT_STATUS);
  assign decode_commit_word = (regs_addr_q == AG_REG_COMMIT_WORD);
  assign decode_word_count = (regs_addr_q == AG_REG_WORD_COUNT);
  assign decode_lock_words = (regs_addr_q == AG_REG_LOCK_WORDS);
  assign decode_status = (regs_addr_q == AG_REG_STATUS);
  assign decode_sticky = (regs_addr_q == AG_REG_STICKY);
  assign decode_int_status = (regs_addr_q == AG_REG_INT_STATUS);
  assign decode_int_enable = (regs_addr_q == AG_REG_INT_ENABLE);
  assign decode_cnt_drop = (regs_addr_q == AG_REG_CNT_DROP);
  assign decode_cnt_defect = (regs_addr_q == AG_REG_CNT_DEFECT);
  assign decode_cnt_repair = (regs_addr_q == AG_REG_CNT_REPAIR);
  assign decode_cnt_clear = (regs_addr_q == AG_REG_CNT_CLEAR);
  assign decode_cnt_sync_miss = (regs_addr_q == AG_REG_CNT_SYNC_MISS);
  assign decode_cnt_lock_loss = (regs_addr_q == AG_REG_CNT_LOCK_LOSS);
  assign decode_qual_sum = (regs_addr_q == AG_REG_QUAL_SUM);
  assign decode_qual_count = (regs_addr_q == AG_REG_QUAL_COUNT);
  assign decode_snap_ctrl = (regs_addr_q == AG_REG_SNAP_CTRL);
  assign decode_snap_status = (regs_addr_q == AG_REG_SNAP_STATUS);
  assign decode_target = (regs_addr_q == AG_REG_TARGET);
  assign decode_dco_init = (regs_addr_q == AG_REG_DCO_INIT);
  assign decode_dco_min = (regs_addr_q == AG_REG_DCO_MIN);
  assign decode_dco_max = (regs_addr_q == AG_REG_DCO_MAX);
  assign decode_defect_level = (regs_addr_q == AG_REG_DEFECT_LEVEL);
  assign decode_defect_time = (regs_addr_q == AG_REG_DEFECT_TIME);
  assign decode_lock_cfg = (regs_addr_q == AG_REG_LOCK_CFG);
  assign decode_lock_time = (regs_addr_q == AG_REG_LOCK_TIME);
  assign decode_nco_init = (regs_addr_q == AG_REG_NCO_INIT);
  assign decode_nco_max = (regs_addr_q == AG_REG_NCO_MAX);
  assign decode_prefilter = (regs_addr_q == AG_REG_PREFILTER);
  assign decode_qual_window = (regs_addr_q == AG_REG_QUAL_WINDOW);
  assign decode_coef = regs_aligned & (regs_block == AG_REG_COEF0[ADDR_W-1:BLOCK_LSB]) &
      (regs_index < AG_NTAP[INDEX_W-1:0]);
  assign decode_level = regs_aligned & (regs_block == AG_REG_LEVEL0[ADDR_W-1:BLOCK_LSB]);
  assign decode_loop_gain = (regs_addr_q == AG_REG_LOOP_GAIN);
  assign decode_adapt = (regs_addr_q == AG_REG_ADAPT);
  assign decode_snap_coef = regs_aligned &
      (regs_block == AG_REG_SNAP_COEF0[ADDR_W-1:BLOCK_LSB]) & (regs_index < AG_NTAP[INDEX_W-1:0]);
  assign decode_snap_level = regs_aligned & (regs_block == AG_REG_SNAP_LEVEL0[ADDR_W-1:BLOCK_LSB]);
  assign decode_snap_misc = regs_aligned & (regs_block == AG_REG_SNAP_WORD[ADDR_W-1:BLOCK_LSB]) &
      (regs_index <= AG_REG_SNAP_QUAL_SUM[BLOCK_LSB-1:2]);

  // Registered decode, loaded while the access copy is stable
  always @(posedge clk) begin
    if (regs_go_q[0]) begin
      hit_id <= decode_id;
      hit_version <= decode_version;
      hit_hwcfg <= decode_hwcfg;
      hit_ctrl <= decode_ctrl;
      hit_commit <= decode_commit;
      hit_commit_status <= decode_commit_status;
      hit_commit_word <= decode_commit_word;
      hit_word_count <= decode_word_count;
      hit_lock_words <= decode_lock_words;
      hit_status <= decode_status;
      hit_sticky <= decode_sticky;
      hit_int_status <= decode_int_status;
      hit_int_enable <= decode_int_enable;
      hit_cnt_drop <= decode_cnt_drop;
      hit_cnt_defect <= decode_cnt_defect;
      hit_cnt_repair <= decode_cnt_repair;
      hit_cnt_clear <= decode_cnt_clear;
      hit_cnt_sync_miss <= decode_cnt_sync_miss;
      hit_cnt_lock_loss <= decode_cnt_lock_loss;
      hit_qual_sum <= decode_qual_sum;
      hit_qual_count <= decode_qual_count;
      hit_snap_ctrl <= decode_snap_ctrl;
      hit_snap_status <= decode_snap_status;
      hit_target <= decode_target;
      hit_dco_init <= decode_dco_init;
      hit_dco_min <= decode_dco_min;
      hit_dco_max <= decode_dco_max;
      hit_defect_level <= decode_defect_level;
      hit_defect_time <= decode_defect_time;
      hit_lock_cfg <= decode_lock_cfg;
      hit_lock_time <= decode_lock_time;
      hit_nco_init <= decode_nco_init;
      hit_nco_max <= decode_nco_max;
      hit_prefilter <= decode_prefilter;
      hit_qual_window <= decode_qual_window;
      hit_coef <= decode_coef;
      hit_level <= decode_level;
      hit_loop_gain <= decode_loop_gain;
      hit_adapt <= decode_adapt;
      hit_snap_coef <= decode_snap_coef;
      hit_snap_level <= decode_snap_level;
      hit_snap_misc <= decode_snap_misc;
    end
  end

  // ACCESS CLASSES
  assign class_status = hit_id | hit_version | hit_hwcfg | hit_commit_status | hit_commit_word |
      hit_word_count | hit_lock_words | hit_status | hit_qual_sum | hit_qual_count |
      hit_snap_status | hit_snap_coef | hit_snap_level | hit_snap_misc;
  assign class_counter = hit_cnt_drop | hit_cnt_defect | hit_cnt_repair | hit_cnt_sync_miss |
      hit_cnt_lock_loss;
  assign class_static = hit_target | hit_dco_init | hit_dco_min | hit_dco_max | hit_defect_level |
      hit_defect_time | hit_lock_cfg | hit_lock_time | hit_nco_init | hit_nco_max | hit_prefilter |
      hit_qual_window;
  assign class_shadow = hit_coef | hit_level | hit_loop_gain | hit_adapt;
  assign class_command = hit_ctrl | hit_commit | hit_sticky | hit_int_status | hit_int_enable |
      hit_cnt_clear | hit_snap_ctrl;
  assign regs_mapped = class_status | class_counter | class_static | class_shadow | class_command;

  assign regs_error = ~regs_mapped | (regs_write_q & class_status) |
      (regs_write_q & class_static & regs_enable) |
      (regs_write_q & (class_shadow | hit_commit) & regs_pending) |
      (regs_write_q & hit_snap_ctrl & snap_busy);

  // OUTPUTS
  assign regs_ack = regs_ack_q;
  assign regs_rdata = regs_rdata_q;
  assign regs_err = regs_err_q;
  assign regs_core_ready = regs_ready_q;

endmodule
