// Register addresses, fields and reset values of the APB map.

// IDENTIFICATION
localparam [11:0] AG_REG_ID = 12'h000;
localparam [11:0] AG_REG_VERSION = 12'h004;
localparam [11:0] AG_REG_HWCFG = 12'h008;
localparam [31:0] AG_ID_VALUE = 32'h4147_5052;  // "AGPR"
localparam [31:0] AG_VERSION_VALUE = 32'h0001_0000;

// COMMANDS AND STATUS
localparam [11:0] AG_REG_CTRL = 12'h010;
localparam [11:0] AG_REG_COMMIT = 12'h014;
localparam [11:0] AG_REG_COMMIT_STATUS = 12'h018;
localparam [11:0] AG_REG_COMMIT_WORD = 12'h01C;
localparam [11:0] AG_REG_WORD_COUNT = 12'h020;
localparam [11:0] AG_REG_LOCK_WORDS = 12'h024;
localparam [11:0] AG_REG_STATUS = 12'h030;
localparam [11:0] AG_REG_STICKY = 12'h034;
localparam [11:0] AG_REG_INT_STATUS = 12'h040;
localparam [11:0] AG_REG_INT_ENABLE = 12'h044;
localparam [11:0] AG_REG_CNT_DROP = 12'h050;
localparam [11:0] AG_REG_CNT_DEFECT = 12'h054;
localparam [11:0] AG_REG_CNT_REPAIR = 12'h058;
localparam [11:0] AG_REG_CNT_CLEAR = 12'h05C;
localparam [11:0] AG_REG_CNT_SYNC_MISS = 12'h060;
localparam [11:0] AG_REG_CNT_LOCK_LOSS = 12'h064;
localparam [11:0] AG_REG_QUAL_SUM = 12'h070;
localparam [11:0] AG_REG_QUAL_COUNT = 12'h074;
localparam [11:0] AG_REG_SNAP_CTRL = 12'h080;
localparam [11:0] AG_REG_SNAP_STATUS = 12'h084;

// STATIC CONFIGURATION, writable only while disabled
localparam [11:0] AG_REG_TARGET = 12'h100;
localparam [11:0] AG_REG_DCO_INIT = 12'h104;
localparam [11:0] AG_REG_DCO_MIN = 12'h108;
localparam [11:0] AG_REG_DCO_MAX = 12'h10C;
localparam [11:0] AG_REG_DEFECT_LEVEL = 12'h110;
localparam [11:0] AG_REG_DEFECT_TIME = 12'h114;
localparam [11:0] AG_REG_LOCK_CFG = 12'h118;
localparam [11:0] AG_REG_LOCK_TIME = 12'h11C;
localparam [11:0] AG_REG_NCO_INIT = 12'h120;
localparam [11:0] AG_REG_NCO_MAX = 12'h124;
localparam [11:0] AG_REG_PREFILTER = 12'h128;
localparam [11:0] AG_REG_QUAL_WINDOW = 12'h12C;

// SHADOW BANK
localparam [11:0] AG_REG_COEF0 = 12'h200;  // COEF0 to COEF10, 4 bytes apart
localparam [11:0] AG_REG_LEVEL0 = 12'h240;  // LEVEL0 to LEVEL15, 4 bytes apart
localparam [11:0] AG_REG_LOOP_GAIN = 12'h280;
localparam [11:0] AG_REG_ADAPT = 12'h284;

// SNAPSHOT COPY, read only
localparam [11:0] AG_REG_SNAP_COEF0 = 12'h300;  // SNAP_COEF0 to SNAP_COEF10, 4 bytes apart
localparam [11:0] AG_REG_SNAP_LEVEL0 = 12'h340;  // SNAP_LEVEL0 to SNAP_LEVEL15, 4 bytes apart
localparam [11:0] AG_REG_SNAP_WORD = 12'h380;
localparam [11:0] AG_REG_SNAP_DCO = 12'h384;
localparam [11:0] AG_REG_SNAP_INTEG = 12'h388;
localparam [11:0] AG_REG_SNAP_LOCK = 12'h38C;
localparam [11:0] AG_REG_SNAP_LOCK_WORDS = 12'h390;
localparam [11:0] AG_REG_SNAP_CNT_DROP = 12'h394;
localparam [11:0] AG_REG_SNAP_CNT_DEFECT = 12'h398;
localparam [11:0] AG_REG_SNAP_CNT_REPAIR = 12'h39C;
localparam [11:0] AG_REG_SNAP_CNT_SYNC_MISS = 12'h3A0;
localparam [11:0] AG_REG_SNAP_CNT_LOCK_LOSS = 12'h3A4;
localparam [11:0] AG_REG_SNAP_QUAL_SUM = 12'h3A8;

// CTRL FIELDS
localparam integer AG_CTRL_ENABLE = 0;

// COMMIT_STATUS FIELDS
localparam integer AG_CS_PENDING = 0;
localparam integer AG_CS_MASK = 4;  // [7:4], mask of the latest commit

// STATUS FIELDS
localparam integer AG_ST_FREQ_LOCK = 0;
localparam integer AG_ST_PHASE_LOCK = 1;
localparam integer AG_ST_DEFECT = 2;
localparam integer AG_ST_ENABLED = 3;

// STICKY FIELDS
localparam integer AG_SK_DCO_MIN = 0;
localparam integer AG_SK_DCO_MAX = 1;

// SNAP_CTRL AND SNAP_STATUS FIELDS
localparam integer AG_SNAP_TAKE = 0;
localparam integer AG_SS_BUSY = 0;
localparam integer AG_SS_VALID = 1;
localparam integer AG_SS_SEQ = 8;  // [15:8], completed snapshots modulo 256
localparam integer AG_SS_SEQ_W = 8;

// QUAL_WINDOW FIELDS
localparam integer AG_QW_LOG2_W = 5;  // [4:0], the window is 2^LOG2 words

// INTERRUPT SOURCES
localparam integer AG_IRQ_LOCK_GAIN = 0;
localparam integer AG_IRQ_DEFECT_START = 1;
localparam integer AG_IRQ_DEFECT_END = 2;
localparam integer AG_IRQ_DROP = 3;
localparam integer AG_IRQ_COMMIT = 4;
localparam integer AG_IRQ_LOCK_LOSS = 5;
localparam integer AG_IRQ_CNT_SAT = 6;
localparam integer AG_IRQ_QUAL = 7;
localparam integer AG_IRQ_SNAP = 8;
localparam integer AG_NIRQ = 9;

// COUNTER CLEAR FIELDS
localparam integer AG_CC_DROP = 0;
localparam integer AG_CC_DEFECT = 1;
localparam integer AG_CC_REPAIR = 2;
localparam integer AG_CC_SYNC_MISS = 3;
localparam integer AG_CC_LOCK_LOSS = 4;
localparam integer AG_NCNT = 5;
localparam integer AG_CNT_W = 32;  // every counter, saturating

// RESET VALUES
localparam [19:0] AG_TARGET_RESET = 20'h1_2221;  // PR(1,2,2,2,1), tap a in [3:0]
localparam [13:0] AG_DCO_INIT_RESET = 14'd15000;  // 1.6 GHz
localparam [13:0] AG_DCO_MIN_RESET = 14'd1875;  // 0.76 GHz
localparam [13:0] AG_DCO_MAX_RESET = 14'd16250;  // 1.68 GHz
localparam [15:0] AG_DEFECT_LEVEL_RESET = {8'd64, 8'd56};  // leave, enter
localparam [31:0] AG_DEFECT_TIME_RESET = {16'd64, 16'd8};  // hold-off, enter words
localparam [31:0] AG_LOCK_CFG_RESET = 32'h6487_5440;  // fields in the timing notes
localparam [31:0] AG_LOCK_TIME_RESET = 32'h8220_7332;  // fields in the timing notes
localparam [15:0] AG_NCO_INIT_RESET = 16'h4000;  // 1.0 ADC samples, unsigned Q2.14
localparam [15:0] AG_NCO_MAX_RESET = 16'h8800;  // 2.125 ADC samples
localparam [4:0] AG_QUAL_WINDOW_RESET = 5'd12;  // 4,096 words
localparam AG_PREFILTER_RESET = 1'b0;  // raises phase detector noise on the nominal channel
localparam [23:0] AG_LOOP_GAIN_RESET = {4'd12, 4'd10, 4'd9, 4'd7, 4'd4, 4'd3};
localparam [9:0] AG_ADAPT_RESET = {1'b1, 1'b1, 4'd6, 4'd2};  // both loops on, MU 2, LEVEL 6
localparam [9:0] AG_COEF_CENTER_RESET = 10'd128;  // 1.0 at tap 5, other taps 0
localparam integer AG_COEF_CENTER = 5;

// IDEAL LEVELS OF PR(1,2,2,2,1), index order of the level table
localparam [127:0] AG_LEVEL_RESET = {
  8'sd64,
  8'sd48,
  8'sd16,
  8'sd0,
  -8'sd16,
  8'sd0,
  -8'sd32,
  -8'sd48,
  8'sd48,
  8'sd32,
  8'sd0,
  8'sd16,
  8'sd0,
  -8'sd16,
  -8'sd48,
  -8'sd64
};
