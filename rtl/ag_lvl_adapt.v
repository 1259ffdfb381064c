// Level accumulators, one update per word from the decisions of AG_D_LVL words earlier.
module ag_lvl_adapt (
    clk,
    rst_n,
    regs_enable,
    cond_valid_s3,
    cond_marker_s3,
    eq_lvl_word,
    eq_lvl_lock,
    eq_lvl_bundle,
    regs_level,
    regs_adapt,
    regs_commit_mask,
    lvl_pair_s1,
    lvl_levels
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam integer STAGE_N = AG_LAT_EQ;
  localparam integer COUNT_W = 5;
  localparam integer TARGET_W = AG_LVL_ACC_W + 1;  // y * 256 plus the rounding half
  localparam integer FRAC_W = AG_LVL_ACC_W;  // target bits below the shift
  localparam integer PART_W = TARGET_W + 2;  // four lanes on one level
  localparam integer SUM_W = AG_LVL_ACC_W + 4;
  localparam integer HOT_W = AG_NLANE * AG_NLVL;
  localparam integer EDGE_HIGH = AG_NLVL - 1;  // 11111, the other level four lanes can share
  localparam [COUNT_W-1:0] PAIR_WORDS = AG_D_LVL[COUNT_W-1:0];
  localparam [COUNT_W-1:0] READY_WORDS = AG_D_LVL[COUNT_W-1:0];
  localparam signed [SUM_W-1:0] ACC_MAX = (1 <<< (AG_LVL_ACC_W - 1)) - 1;
  localparam signed [SUM_W-1:0] ACC_MIN = -(1 <<< (AG_LVL_ACC_W - 1));
  localparam [AG_LVL_ACC_W-1:0] LIVE_ROUND = 1 << (AG_LVL_ACC_SHIFT - 1);

  input wire clk;
  input wire rst_n;
  input wire regs_enable;
  input wire cond_valid_s3;
  input wire cond_marker_s3;
  input wire [AG_YWORD_W-1:0] eq_lvl_word;  // word m while word m + AG_D_LVL is in stage 1
  input wire eq_lvl_lock;  // phase lock after word m
  input wire [AG_BUNDLE_W-1:0] eq_lvl_bundle;  // bundle m, read by lvl_pair_s1
  input wire [AG_LVL_BUS_W-1:0] regs_level;
  input wire [AG_ADAPT_W-1:0] regs_adapt;
  input wire [AG_NGRP-1:0] regs_commit_mask;
  output wire lvl_pair_s1;
  output wire [AG_LVL_BUS_W-1:0] lvl_levels;

  // WORD POSITION IN THE EQUALIZER
  // The equalizer latency is fixed in cycles, so a copy of the input valid
  // and marker tells where each word is before it reaches eq_word_s4.
  reg     [             STAGE_N-1:1] lvl_valid_q;
  reg     [             STAGE_N-1:1] lvl_marker_q;
  reg     [             COUNT_W-1:0] lvl_run_words_q;

  // PAIRED BUNDLE
  reg     [            AG_NLANE-1:0] lvl_prev_bits_q;
  reg                                lvl_prev_lock_q;

  // LIVE ADAPT FIELDS
  wire                               lvl_mark_adapt_s1;
  reg     [       AG_LVL_GAIN_W-1:0] lvl_gain_q;
  reg                                lvl_level_en_q;
  wire    [       AG_LVL_GAIN_W-1:0] lvl_gain_s1;
  wire                               lvl_level_en_s1;

  // STAGE 1 PATTERNS
  wire    [          2*AG_NLANE-1:0] lvl_decisions_s1;
  reg     [               HOT_W-1:0] lvl_hot_s1;
  reg     [          AG_YWORD_W-1:0] lvl_y_s2;
  reg     [               HOT_W-1:0] lvl_hot_s2;
  reg     [       AG_LVL_GAIN_W-1:0] lvl_gain_s2;
  reg                                lvl_level_en_s2;
  reg                                lvl_defect_s2;
  reg                                lvl_lock_s2;
  reg                                lvl_fall_s2;

  // STAGE 2 TARGETS
  reg     [   AG_NLANE*TARGET_W-1:0] lvl_high_s2;
  reg     [     AG_NLANE*FRAC_W-1:0] lvl_low_s2;
  reg     [            2*PART_W-1:0] lvl_part_s2;  // levels 0 and 15
  reg     [                     5:0] lvl_share_s2;
  reg     [   AG_NLANE*TARGET_W-1:0] lvl_high_s3;
  reg     [     AG_NLANE*FRAC_W-1:0] lvl_low_s3;
  reg     [            2*PART_W-1:0] lvl_part_s3;
  reg     [                     5:0] lvl_share_s3;
  reg     [               HOT_W-1:0] lvl_hot_s3;
  reg     [       AG_LVL_GAIN_W-1:0] lvl_gain_s3;
  reg                                lvl_level_en_s3;
  reg                                lvl_defect_s3;
  reg                                lvl_lock_s3;
  reg                                lvl_fall_s3;

  // STAGE 3 ACCUMULATORS
  wire                               lvl_load_s3;
  wire                               lvl_step_s3;
  wire                               lvl_reload_s3;
  reg     [        AG_LVL_BUS_W-1:0] lvl_start_q;  // set of the last load
  reg     [             COUNT_W-1:0] lvl_load_words_q;  // words since the last load
  reg     [AG_NLVL*AG_LVL_ACC_W-1:0] lvl_acc_q;
  reg     [AG_NLVL*AG_LVL_ACC_W-1:0] lvl_acc_next;
  reg     [        AG_LVL_BUS_W-1:0] lvl_live;

  integer                            lane;
  integer                            level;
  integer                            edge_index;
  reg     [                     4:0] pattern;
  reg     [            TARGET_W-1:0] target;
  reg     [              PART_W-1:0] part;
  reg     [                     2:0] share;
  reg     [        AG_LVL_ACC_W-1:0] acc;
  reg     [        AG_LVL_ACC_W-1:0] acc_high;
  reg     [        AG_LVL_ACC_W-1:0] acc_low;
  reg     [        AG_LVL_ACC_W-1:0] low_mask;
  reg     [            TARGET_W-1:0] lane_high;
  reg     [              FRAC_W-1:0] lane_low;
  reg                                lane_hit;
  reg     [                     2:0] borrows;
  reg     [               SUM_W-1:0] sum;
  reg     [               SUM_W-1:0] high_sum;
  reg     [               SUM_W-1:0] high_part;
  reg     [        AG_LVL_ACC_W-1:0] live_sum;
  integer                            target_lane;
  integer                            target_level;
  integer                            edge_lane;
  integer                            edge_sel;
  integer                            live_level;
  integer                            decode_lane;
  integer                            decode_level;
  integer                            reset_level;
  reg     [              PART_W-1:0] edge_part;
  reg     [                     2:0] edge_share;
  reg     [        AG_LVL_ACC_W-1:0] target_mask;
  reg     [        AG_LVL_ACC_W-1:0] live_acc;

  // POSITION IN THE EQUALIZER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_valid_q  <= {(STAGE_N - 1) {1'b0}};
      lvl_marker_q <= {(STAGE_N - 1) {1'b0}};
    end else if (!regs_enable) begin
      lvl_valid_q  <= {(STAGE_N - 1) {1'b0}};
      lvl_marker_q <= {(STAGE_N - 1) {1'b0}};
    end else begin
      lvl_valid_q  <= {lvl_valid_q[STAGE_N-2:1], cond_valid_s3};
      lvl_marker_q <= {lvl_marker_q[STAGE_N-2:1], cond_valid_s3 & cond_marker_s3};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_run_words_q <= {COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      lvl_run_words_q <= {COUNT_W{1'b0}};
    end else if (lvl_valid_q[1] && !lvl_pair_s1) begin
      lvl_run_words_q <= lvl_run_words_q + 1'b1;
    end
  end

  assign lvl_pair_s1 = lvl_valid_q[1] & (lvl_run_words_q == PAIR_WORDS);

  // PAIRED BUNDLE
  // The bundle FIFO and the equalized line are kept in ag_eq, which presents
  // bundle m and word m while word m + AG_D_LVL is in stage 1.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_prev_bits_q <= {AG_NLANE{1'b0}};
      lvl_prev_lock_q <= 1'b0;
    end else if (!regs_enable) begin
      lvl_prev_bits_q <= {AG_NLANE{1'b0}};
      lvl_prev_lock_q <= 1'b0;
    end else if (lvl_pair_s1) begin
      lvl_prev_bits_q <= eq_lvl_bundle[AG_NLANE-1:0];
      lvl_prev_lock_q <= eq_lvl_lock;
    end
  end

  // LIVE ADAPT FIELDS
  assign lvl_mark_adapt_s1 = lvl_valid_q[1] & lvl_marker_q[1] & regs_commit_mask[AG_GRP_ADAPT];
  assign lvl_gain_s1 = (!regs_enable || lvl_mark_adapt_s1) ?
      regs_adapt[AG_AD_LVL+:AG_LVL_GAIN_W] : lvl_gain_q;
  assign lvl_level_en_s1 = (!regs_enable || lvl_mark_adapt_s1) ?
      regs_adapt[AG_AD_LVL_EN] : lvl_level_en_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_gain_q     <= AG_ADAPT_RESET[AG_AD_LVL+:AG_LVL_GAIN_W];
      lvl_level_en_q <= AG_ADAPT_RESET[AG_AD_LVL_EN];
    end else begin
      lvl_gain_q     <= lvl_gain_s1;
      lvl_level_en_q <= lvl_level_en_s1;
    end
  end

  // STAGE 1 LEVEL INDICES
  assign lvl_decisions_s1 = {eq_lvl_bundle[AG_NLANE-1:0], lvl_prev_bits_q};

  always @* begin
    for (decode_lane = 0; decode_lane < AG_NLANE; decode_lane = decode_lane + 1) begin
      pattern = {
        lvl_decisions_s1[decode_lane],
        lvl_decisions_s1[decode_lane+1],
        lvl_decisions_s1[decode_lane+2],
        lvl_decisions_s1[decode_lane+3],
        lvl_decisions_s1[decode_lane+4]
      };
      for (decode_level = 0; decode_level < AG_NLVL; decode_level = decode_level + 1) begin
        lvl_hot_s1[decode_lane*AG_NLVL+decode_level] =
            (pattern == AG_LVL_PATTERNS[decode_level*5+:5]);
      end
    end
  end

  always @(posedge clk) begin
    lvl_y_s2        <= eq_lvl_word;
    lvl_hot_s2      <= lvl_hot_s1;
    lvl_gain_s2     <= lvl_gain_s1;
    lvl_level_en_s2 <= lvl_level_en_s1;
    lvl_defect_s2   <= eq_lvl_bundle[AG_NLANE];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_lock_s2 <= 1'b0;
      lvl_fall_s2 <= 1'b0;
      lvl_lock_s3 <= 1'b0;
      lvl_fall_s3 <= 1'b0;
    end else begin
      lvl_lock_s2 <= eq_lvl_lock;
      lvl_fall_s2 <= lvl_prev_lock_q & ~eq_lvl_lock;
      lvl_lock_s3 <= lvl_lock_s2;
      lvl_fall_s3 <= lvl_fall_s2;
    end
  end

  // STAGE 2 SHIFTED TARGETS
  // Each lane splits y * 256 plus the rounding half at the shift. The loop
  // then needs only the accumulator split at the same place, because
  // (t - q) >> s = (t >> s) - (q >> s) - borrow of the low parts.
  always @* begin
    target_mask = ~({AG_LVL_ACC_W{1'b1}} << lvl_gain_s2);
    for (target_lane = 0; target_lane < AG_NLANE; target_lane = target_lane + 1) begin
      target = {
        lvl_y_s2[target_lane*AG_YW+AG_YW-1],
        lvl_y_s2[target_lane*AG_YW+:AG_YW],
        {AG_LVL_ACC_SHIFT{1'b0}}
      };
      if (lvl_gain_s2 != {AG_LVL_GAIN_W{1'b0}}) begin
        target = target + ({{(TARGET_W - 1) {1'b0}}, 1'b1} << (lvl_gain_s2 - 1'b1));
      end
      lvl_high_s2[target_lane*TARGET_W+:TARGET_W] = $signed(target) >>> lvl_gain_s2;
      lvl_low_s2[target_lane*FRAC_W+:FRAC_W] = target[FRAC_W-1:0] & target_mask;
    end

    for (edge_sel = 0; edge_sel < 2; edge_sel = edge_sel + 1) begin
      target_level = edge_sel * EDGE_HIGH;
      edge_part = {PART_W{1'b0}};
      edge_share = 3'd0;
      for (edge_lane = 0; edge_lane < AG_NLANE; edge_lane = edge_lane + 1) begin
        if (lvl_hot_s2[edge_lane*AG_NLVL+target_level]) begin
          edge_part = edge_part + {
            {(PART_W - TARGET_W) {lvl_high_s2[edge_lane*TARGET_W+TARGET_W-1]}},
            lvl_high_s2[edge_lane*TARGET_W+:TARGET_W]
          };
          edge_share = edge_share + 3'd1;
        end
      end
      lvl_part_s2[edge_sel*PART_W+:PART_W] = edge_part;
      lvl_share_s2[edge_sel*3+:3] = edge_share;
    end
  end

  always @(posedge clk) begin
    lvl_high_s3     <= lvl_high_s2;
    lvl_low_s3      <= lvl_low_s2;
    lvl_part_s3     <= lvl_part_s2;
    lvl_share_s3    <= lvl_share_s2;
    lvl_hot_s3      <= lvl_hot_s2;
    lvl_gain_s3     <= lvl_gain_s2;
    lvl_level_en_s3 <= lvl_level_en_s2;
    lvl_defect_s3   <= lvl_defect_s2;
  end

  // STAGE 3 LOAD AND UPDATE WINDOW
  assign lvl_load_s3 = !regs_enable ||
      (lvl_valid_q[3] && lvl_marker_q[3] && regs_commit_mask[AG_GRP_LEVEL]);
  assign lvl_step_s3 = lvl_valid_q[3] && lvl_level_en_s3 && lvl_lock_s3 && !lvl_defect_s3 &&
      (lvl_load_words_q == READY_WORDS);

  // Levels learnt while the loop slipped are dropped where phase lock fell,
  // as for the coefficients, and the word counts as a load.
  assign lvl_reload_s3 = lvl_valid_q[3] && lvl_level_en_s3 && lvl_fall_s3 &&
      (lvl_load_words_q == READY_WORDS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_start_q <= AG_LEVEL_RESET;
    end else if (lvl_load_s3) begin
      lvl_start_q <= regs_level;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lvl_load_words_q <= {COUNT_W{1'b0}};
    end else if (!regs_enable) begin
      lvl_load_words_q <= {COUNT_W{1'b0}};
    end else if (lvl_load_s3 || lvl_reload_s3) begin
      lvl_load_words_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (lvl_valid_q[3] && lvl_load_words_q != READY_WORDS) begin
      lvl_load_words_q <= lvl_load_words_q + 1'b1;
    end
  end

  // STAGE 3 ACCUMULATORS
  // Only the constant patterns 00000 and 11111 can repeat within one word of
  // a stream without isolated bits, so every other level takes at most one
  // lane and its update needs no multi-lane sum.
  always @* begin
    low_mask = ~({AG_LVL_ACC_W{1'b1}} << lvl_gain_s3);
    for (level = 0; level < AG_NLVL; level = level + 1) begin
      acc      = lvl_acc_q[level*AG_LVL_ACC_W+:AG_LVL_ACC_W];
      acc_high = $signed(acc) >>> lvl_gain_s3;
      acc_low  = acc & low_mask;

      if (level == 0 || level == EDGE_HIGH) begin
        edge_index = (level == 0) ? 0 : 1;
        part = lvl_part_s3[edge_index*PART_W+:PART_W];
        share = lvl_share_s3[edge_index*3+:3];
        borrows = 3'd0;
        for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
          lane_low = lvl_low_s3[lane*FRAC_W+:FRAC_W];
          if (lvl_hot_s3[lane*AG_NLVL+level] && lane_low < acc_low) begin
            borrows = borrows + 3'd1;
          end
        end
        high_sum  = {{(SUM_W - AG_LVL_ACC_W) {acc_high[AG_LVL_ACC_W-1]}}, acc_high};
        high_part = {SUM_W{1'b0}};
        if (share[0]) high_part = high_part + high_sum;
        if (share[1]) high_part = high_part + (high_sum << 1);
        if (share[2]) high_part = high_part + (high_sum << 2);
        sum = {{(SUM_W - AG_LVL_ACC_W) {acc[AG_LVL_ACC_W-1]}}, acc} +
            {{(SUM_W - PART_W) {part[PART_W-1]}}, part} - high_part -
            {{(SUM_W - 3) {1'b0}}, borrows};
      end else begin
        lane_hit  = 1'b0;
        lane_high = {TARGET_W{1'b0}};
        lane_low  = {FRAC_W{1'b0}};
        for (lane = 0; lane < AG_NLANE; lane = lane + 1) begin
          if (lvl_hot_s3[lane*AG_NLVL+level]) begin
            lane_hit  = 1'b1;
            lane_high = lane_high | lvl_high_s3[lane*TARGET_W+:TARGET_W];
            lane_low  = lane_low | lvl_low_s3[lane*FRAC_W+:FRAC_W];
          end
        end
        sum = {{(SUM_W - AG_LVL_ACC_W) {acc[AG_LVL_ACC_W-1]}}, acc};
        if (lane_hit) begin
          sum = sum + {{(SUM_W - TARGET_W) {lane_high[TARGET_W-1]}}, lane_high} -
              {{(SUM_W - AG_LVL_ACC_W) {acc_high[AG_LVL_ACC_W-1]}}, acc_high} -
              {{(SUM_W - 1) {1'b0}}, (lane_low < acc_low)};
        end
      end

      if (lvl_load_s3) begin
        acc = {regs_level[level*AG_LW+:AG_LW], {AG_LVL_ACC_SHIFT{1'b0}}};
      end else if (lvl_reload_s3) begin
        acc = {lvl_start_q[level*AG_LW+:AG_LW], {AG_LVL_ACC_SHIFT{1'b0}}};
      end else if (lvl_step_s3) begin
        if ($signed(sum) > ACC_MAX) begin
          acc = ACC_MAX[AG_LVL_ACC_W-1:0];
        end else if ($signed(sum) < ACC_MIN) begin
          acc = ACC_MIN[AG_LVL_ACC_W-1:0];
        end else begin
          acc = sum[AG_LVL_ACC_W-1:0];
        end
      end
      lvl_acc_next[level*AG_LVL_ACC_W+:AG_LVL_ACC_W] = acc;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (reset_level = 0; reset_level < AG_NLVL; reset_level = reset_level + 1) begin
        lvl_acc_q[reset_level*AG_LVL_ACC_W+:AG_LVL_ACC_W] <= {
          AG_LEVEL_RESET[reset_level*AG_LW+:AG_LW], {AG_LVL_ACC_SHIFT{1'b0}}
        };
      end
    end else begin
      lvl_acc_q <= lvl_acc_next;
    end
  end

  // LIVE LEVELS
  // The update of word n is written at the edge before word n reaches
  // eq_word_s4, so the rounded accumulators are the levels of that word.
  always @* begin
    for (live_level = 0; live_level < AG_NLVL; live_level = live_level + 1) begin
      live_acc = lvl_acc_q[live_level*AG_LVL_ACC_W+:AG_LVL_ACC_W];
      live_sum = live_acc + LIVE_ROUND;
      if (!live_acc[AG_LVL_ACC_W-1] && live_sum[AG_LVL_ACC_W-1]) begin
        lvl_live[live_level*AG_LW+:AG_LW] = {1'b0, {(AG_LW - 1) {1'b1}}};
      end else begin
        lvl_live[live_level*AG_LW+:AG_LW] = live_sum[AG_LVL_ACC_W-1-:AG_LW];
      end
    end
  end

  assign lvl_levels = lvl_live;

endmodule
