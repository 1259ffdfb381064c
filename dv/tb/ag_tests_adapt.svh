// ADAPTATION TEST BASE
virtual class ag_test_adapt extends ag_test;
  function new(string test_name, virtual ag_core_if core, virtual ag_apb_if apb_port,
               virtual ag_axis_if axis, int unsigned seed_value);
    super.new(test_name, core, apb_port, axis, seed_value);
  endfunction

  static function logic [31:0] adapt_value(int mu, int level_shift, bit lms_en, bit level_en);
    logic [31:0] value;
    value = 0;
    value[AG_AD_MU+:4] = 4'(mu);
    value[AG_AD_LVL+:4] = 4'(level_shift);
    value[AG_AD_LMS_EN] = lms_en;
    value[AG_AD_LVL_EN] = level_en;
    return value;
  endfunction

  function longint committed_coef(int tap);
    return ag_regs_mirror::signed_field(env.regs.committed[AG_REG_COEF0+4*tap], AG_COEF_W);
  endfunction

  static function longint clamp(longint value, int width);
    longint limit;
    limit = 64'sd1 <<< (width - 1);
    if (value >= limit) return limit - 1;
    if (value < -limit) return -limit;
    return value;
  endfunction

  // shadow coefficients, a scaled copy of a set
  task write_coefficients(longint source[AG_NTAP], int percent);
    for (int i = 0; i < AG_NTAP; i++)
      env.write_ok(AG_REG_COEF0 + 12'(4 * i), 32'(clamp(source[i] * percent / 100, AG_COEF_W
                   )) & 32'h3FF);
  endtask

  task write_levels(int offset);
    for (int i = 0; i < AG_NLVL; i++) begin
      longint ideal;
      ideal = ag_regs_mirror::signed_field(32'(AG_LEVEL_RESET[8*i+:8]), AG_LW);
      env.write_ok(AG_REG_LEVEL0 + 12'(4 * i), 32'(clamp(ideal + offset, AG_LW)) & 32'hFF);
    end
  endtask

  task commit_checked(logic [3:0] mask, string what);
    ag_apb_status_e status;
    env.commit(mask, status);
    env.check(status == AG_APB_OK, $sformatf("COMMIT %b (%s) ended %s", mask, what, status.name()));
  endtask

  task load_mmse_set(int rate_mbps, output longint mmse_set[AG_NTAP]);
    for (int i = 0; i < AG_NTAP; i++) mmse_set[i] = 0;
    load_mmse(rate_mbps);
    for (int i = 0; i < AG_NTAP; i++) mmse_set[i] = committed_coef(i);
  endtask

  // Waits until the bridge answers again after a core reset.
  task wait_core_ready();
    logic [31:0] value;
    ag_apb_status_e status;
    for (int i = 0; i < 50; i++) begin
      env.read(AG_REG_ID, value, status);
      if (status == AG_APB_OK) return;
    end
    env.check(1'b0, "bridge never answered after the core reset");
  endtask
endclass

// EXTREME ASYMMETRY WITH LEVEL ADAPTATION
// Each channel runs twice from the same start: levels adapting, then
// levels fixed. The equalizer keeps the MMSE set in both runs, so the
// level loop alone makes the difference.
class ag_test_adapt_asym extends ag_test_adapt;
  localparam longint SettleBits = 8000;
  localparam longint MeasureBits = 24000;
  localparam int Tolerance = 4;  // codes, a quarter of the spacing of the ideal levels

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("adapt_asym", c, a, x, s);
    env.required_covers = '{"locked_beat", "live_levels_adapted", "live_run_start"};
  endfunction

  // one run: errors and bits after the settling stretch
  task automatic measured_run(ag_channel_cfg cfg, bit level_en, output longint errors,
                              output longint bits, output longint slips);
    ag_scoreboard board;
    longint end_fs;
    board = env.scoreboard;
    env.write_ok(AG_REG_ADAPT, adapt_value(2, 6, 1'b0, level_en));
    commit_checked(4'b1000, "ADAPT while disabled");
    board.analysis_on = 1'b1;
    board.clear_analysis(SettleBits * cfg.bit_fs());
    env.live.levels.start_sums(board.run + 1, SettleBits / 4);
    env.start_run(cfg, 15000);
    end_fs = (SettleBits + MeasureBits) * cfg.bit_fs();
    while (env.frontend.channel_time_fs() < end_fs) env.wait_edges(64);
    env.wait_edges(AG_LAT_S + 4);
    stop_run();
    board.count_true_errors();
    errors = board.bit_errors;
    bits = board.bits_counted;
    slips = board.slips;
    board.analysis_on = 1'b0;
    $display("INFO %s, LEVEL_EN %0d: %0d errors in %0d bits, %0d slips", cfg.describe(), level_en,
             errors, bits, slips);
    env.check(bits >= MeasureBits * 9 / 10, $sformatf(
              "%s: only %0d bits compared with the true data", cfg.describe(), bits));
    env.check(slips == 0, $sformatf("%s: %0d bit slips", cfg.describe(), slips));
  endtask

  // Live levels averaged over the counted stretch against the mean
  // equalizer output of each true pattern, from the floating-point twin.
  task check_levels(ag_channel_cfg cfg);
    ag_vec_t args;
    ag_vec_t result;
    bit ok;
    int far_levels;
    args = '{env.channel.handle, SettleBits, adapt_value(2, 6, 1'b0, 1'b0)};
    for (int i = 0; i < AG_NTAP; i++) args.push_back(committed_coef(i));
    result = ag_py::call("level_means", args, ok);
    env.check(ok && result.size() == 2 * AG_NLVL, "twin level means not available");
    if (!ok || result.size() != 2 * AG_NLVL) return;
    env.check(
        env.live.levels.sum_words > MeasureBits / 8, $sformatf(
        "%s: live levels averaged over %0d words only", cfg.describe(), env.live.levels.sum_words));
    far_levels = 0;
    for (int i = 0; i < AG_NLVL; i++) begin
      real mean;
      real live;
      real ideal;
      mean  = real'(result[i]) / 256.0;
      live  = env.live.levels.average(i);
      ideal = real'(ag_regs_mirror::signed_field(32'(AG_LEVEL_RESET[8*i+:8]), AG_LW));
      $display("INFO level %0d: ideal %0.0f, true mean %0.2f over %0d samples, live %0.2f", i,
               ideal, mean, result[AG_NLVL+i], live);
      env.check(result[AG_NLVL+i] > 0, $sformatf(
                "%s: pattern of level %0d never occurs", cfg.describe(), i));
      env.check(
          live - mean <= Tolerance && mean - live <= Tolerance, $sformatf(
          "%s: level %0d averages %0.2f, the true mean is %0.2f", cfg.describe(), i, live, mean));
      if (mean - ideal > Tolerance || ideal - mean > Tolerance) begin
        far_levels++;
        env.check(
            (live - ideal) * (mean - ideal) > 0 &&
                      (live - mean) * (live - mean) < (ideal - mean) * (ideal - mean),
            $sformatf(
            "%s: level %0d at %0.2f did not move from %0.0f toward the true mean %0.2f",
            cfg.describe(),
            i,
            live,
            ideal,
            mean
            ));
      end
    end
    env.check(
        far_levels > 0, $sformatf(
        "%s: no true mean lies more than %0d codes from its ideal level", cfg.describe(), Tolerance
        ));
  endtask

  virtual task body();
    env.time_limit_fs = 64'd400_000_000_000;
    load_mmse(1600);
    for (int i = 0; i < 2; i++) begin
      ag_channel_cfg cfg;
      longint errors[2];
      longint bits[2];
      longint slips[2];
      cfg = new(seed * 10 + i, 1600, 0);
      cfg.snr_mdb = 20000;
      cfg.mark_asym_ppm = (i == 0) ? 250000 : -250000;
      cfg.amp_asym_ppm = (i == 0) ? 200000 : -200000;
      cfg.nbits = int'(SettleBits + MeasureBits + 4000);
      measured_run(cfg, 1'b1, errors[1], bits[1], slips[1]);
      check_levels(cfg);
      measured_run(cfg, 1'b0, errors[0], bits[0], slips[0]);
      env.check(
          errors[0] >= 20, $sformatf(
          "%s: fixed levels made only %0d errors, too few to compare", cfg.describe(), errors[0]));
      env.check(errors[1] < errors[0], $sformatf(
                "%s: %0d errors with adapted levels, not fewer than %0d with fixed levels",
                cfg.describe(),
                errors[1],
                errors[0]
                ));
    end
  endtask
endclass

// SHADOW SWAP WITH ADAPTATION RUNNING
class ag_test_adapt_commit extends ag_test_adapt;
  // The burst lies past the last saturation try, each of which can take
  // some 10,000 channel bits of shadow writes and waits.
  localparam longint BlankStart = 64000;
  localparam longint BlankLength = 2000;
  localparam int SaturationTries = 4;
  localparam int PinnedWords = 8;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("adapt_commit", c, a, x, s);
    env.required_covers = '{
        "commit_under_traffic",
        "commit_beat",
        "defect_beat",
        "live_commit_word",
        "live_coefficients_adapted",
        "live_levels_adapted",
        "live_coefficients_frozen_by_defect",
        "live_levels_frozen_by_defect",
        "commit_on_saturated_word",
        "stall_cycle"
    };
  endfunction

  // Levels the model shows at a limit of their range in every one of the
  // words before a marked word. At LEVEL 0 a step is the whole error, up to
  // four times over, so a level that stays at a limit is held there by
  // saturation.
  function int pinned_levels(longint word);
    ag_vec_t result;
    bit ok;
    result = ag_py::call("model_rails",
                         '{env.scoreboard.model_handle, word - PinnedWords, PinnedWords}, ok);
    env.check(ok && result.size() == 2, $sformatf("model rails before word %0d not available", word
              ));
    if (!ok || result.size() != 2) return 0;
    $display("INFO %0d coefficients and %0d levels at their limits in words %0d to %0d", result[0],
             result[1], word - PinnedWords, word - 1);
    return int'(result[1]);
  endfunction

  task write_extreme_set(longint mmse_set[AG_NTAP]);
    write_coefficients(mmse_set, 100);
    env.write_ok(AG_REG_COEF0, 32'h1FF);
    env.write_ok(AG_REG_COEF0 + 4 * (AG_NTAP - 1), 32'h200);
    write_levels(0);
    env.write_ok(AG_REG_LEVEL0, 32'h80);
    env.write_ok(AG_REG_LEVEL0 + 4 * (AG_NLVL - 1), 32'h7F);
    env.write_ok(AG_REG_ADAPT, adapt_value(0, 0, 1'b1, 1'b1));
  endtask

  task write_normal_set(longint mmse_set[AG_NTAP], int percent, int level_offset);
    write_coefficients(mmse_set, percent);
    write_levels(level_offset);
    env.write_ok(AG_REG_ADAPT, 32'(AG_ADAPT_RESET));
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    longint mmse_set[AG_NTAP];
    logic [31:0] value;
    bit defect_seen;
    bit saturated;
    env.time_limit_fs = 64'd200_000_000_000;
    load_mmse_set(1600, mmse_set);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.blank_start = int'(BlankStart);
    cfg.blank_length = int'(BlankLength);
    cfg.nbits = int'(BlankStart + BlankLength + 12000);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 200;
    env.start_run(cfg, 15000);
    env.wait_edges(1500);

    // SWAP WHILE BOTH LOOPS RUN
    write_coefficients(mmse_set, 90);
    write_levels(3);
    env.write_ok(AG_REG_ADAPT, adapt_value(3, 5, 1'b1, 1'b1));
    commit_checked(4'b1011, "coefficients, levels and ADAPT under traffic");
    env.wait_edges(600);

    // SWAP ON A SATURATING WORD
    // The extreme set drives accumulators into saturation at MU 0 and
    // LEVEL 0, and the next swap must land while they are saturating.
    saturated = 1'b0;
    for (int i = 0; i < SaturationTries && !saturated; i++) begin
      longint marked;
      write_extreme_set(mmse_set);
      commit_checked(4'b1011, "extreme set");
      env.wait_edges(200 + 50 * i);
      write_normal_set(mmse_set, 100, 0);
      commit_checked(4'b1011, "swap out of saturation");
      marked = env.commit_word;
      env.wait_edges(400);
      env.scoreboard.flush();
      saturated = pinned_levels(marked) > 0;
    end
    if (saturated) ag_cover::hit("commit_on_saturated_word");
    env.check(saturated, $sformatf(
              "no swap in %0d tries landed on a saturating word", SaturationTries));

    // SWAP DURING A DEFECT
    // The shadow writes take longer than the burst, so they go first.
    write_normal_set(mmse_set, 95, -2);
    while (env.frontend.channel_time_fs() < (BlankStart + 600) * cfg.bit_fs()) env.wait_edges(16);
    defect_seen = 1'b0;
    for (int i = 0; i < 8 && !defect_seen; i++) begin
      env.read_ok(AG_REG_STATUS, value);
      defect_seen = value[AG_ST_DEFECT];
    end
    env.check(defect_seen, "STATUS.DEFECT never set in the blank burst");
    commit_checked(4'b1011, "coefficients, levels and ADAPT during a defect");

    while (env.frontend.channel_time_fs() < (BlankStart + BlankLength + 8000) * cfg.bit_fs())
      env.wait_edges(16);
    stop_run();
  endtask
endclass

// RESTARTS WITH ADAPTATION RUNNING
// Every run must start from the committed set, never from the adapted one.
// The live checker compares the first words of each run with the values
// written, and every word with the model.
class ag_test_adapt_restart extends ag_test_adapt;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("adapt_restart", c, a, x, s);
    env.required_covers = '{
        "live_run_start",
        "live_coefficients_adapted",
        "live_levels_adapted",
        "core_reset_in_run",
        "stall_cycle"
    };
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    longint mmse_set[AG_NTAP];
    ag_apb_status_e status;
    int runs;
    longint starts_before;
    env.time_limit_fs = 64'd200_000_000_000;
    load_mmse_set(1600, mmse_set);
    starts_before = ag_cover::count("live_run_start");
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 150;
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = 60000;
    env.start_run(cfg, 15000);
    runs = 1;
    // past the reported lock near bit 6,000, so that the set adapts
    env.wait_edges(2000);

    // IMMEDIATE RESTART, the adapted set must not survive
    env.enable(1'b0);
    env.enable(1'b1);
    runs++;
    env.wait_edges(800);

    // COMMIT UNDER TRAFFIC, then a restart from the new set
    write_coefficients(mmse_set, 90);
    env.write_ok(AG_REG_ADAPT, adapt_value(3, 6, 1'b1, 1'b1));
    commit_checked(4'b1001, "coefficients and ADAPT under traffic");
    env.wait_edges(400);
    env.enable(1'b0);
    env.drain();
    env.enable(1'b1);
    runs++;
    env.wait_edges(600);

    // DISABLE WHILE PENDING, the next run starts from the pending set
    write_coefficients(mmse_set, 105);
    write_levels(2);
    env.commit(4'b0011, status, 1'b0);
    env.check(status == AG_APB_OK, "COMMIT before the disable failed");
    env.enable(1'b0);
    env.resolve_commit();
    env.drain();
    env.enable(1'b1);
    runs++;
    env.wait_edges(500);

    // COMMIT WHILE DISABLED, levels adapt and the coefficients stay
    stop_run();
    write_levels(-3);
    env.write_ok(AG_REG_ADAPT, adapt_value(2, 5, 1'b0, 1'b1));
    commit_checked(4'b1010, "levels and ADAPT while disabled");
    env.enable(1'b1);
    runs++;
    env.wait_edges(2200);

    // CORE RESET IN THE RUN, the next run starts from the reset values
    env.core_reset(20_000_000);
    wait_core_ready();
    cfg = new(seed + 1, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = 20000;
    env.start_run(cfg, 15000);
    runs++;
    env.wait_edges(1500);
    stop_run();

    env.scoreboard.flush();
    env.check(ag_cover::count("live_run_start") - starts_before == 2 * runs, $sformatf(
              "first words of %0d runs checked against the written sets, expected %0d",
              (ag_cover::count(
                  "live_run_start"
              ) - starts_before) / 2,
              runs
              ));
  endtask
endclass

// PR TARGET WITH SATURATED IDEAL LEVELS
class ag_test_target_saturation extends ag_test_adapt;
  localparam logic [31:0] Target = 32'h2_4542;  // taps a to e: 2, 4, 5, 4, 2
  localparam int ScalePercent = 212;  // MMSE set of PR(1,2,2,2,1), tap sum 8, scaled to 17
  localparam longint RunBits = 40000;
  localparam longint FirstSnapshotBit = 2000;
  localparam longint SettleBits = 8000;  // start of the true-data count
  localparam int Snapshots = 5;
  localparam longint SaturatedFloor = 1000;  // decided samples at each limit, in phase lock
  localparam longint AdaptedFloor = 1000;  // words whose model coefficients left the loaded set

  int level_of[32];  // level index of a five-bit pattern, -1 with an isolated bit
  longint unsaturated[AG_NLVL];
  longint ideal[AG_NLVL];
  longint loaded[AG_NTAP];
  int snapshots_compared;
  bit snapshot_adapted;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("target_saturation", c, a, x, s);
    env.required_covers = '{
        "locked_beat",
        "live_coefficients_adapted",
        "ideal_level_saturated_low",
        "ideal_level_saturated_high"
    };
  endfunction

  // Ideal levels of the level notes, computed here from the taps. The
  // patterns are the five-bit values without an isolated inner bit, in
  // increasing order, bit 0 the newest.
  function void make_ideal_table();
    int index;
    int patterns;
    index = 0;
    patterns = 0;
    for (int value = 0; value < 32; value++) begin
      bit isolated;
      isolated = 1'b0;
      for (int age = 1; age < 4; age++)
      if (value[age] != value[age-1] && value[age] != value[age+1]) isolated = 1'b1;
      level_of[value] = -1;
      if (isolated) continue;
      patterns++;
      if (index >= AG_NLVL) continue;
      level_of[value] = index;
      unsaturated[index] = 0;
      for (int age = 0; age < 5; age++) begin
        longint tap;
        tap = longint'(Target[AG_TAP_W*age+:AG_TAP_W]);
        unsaturated[index] += value[age] ? tap : -tap;
      end
      unsaturated[index] = unsaturated[index] * (64'sd1 <<< AG_LVL_SHIFT);
      ideal[index] = clamp(unsaturated[index], AG_LW);
      index++;
    end
    env.check(patterns == AG_NLVL, $sformatf("%0d level patterns, not %0d", patterns, AG_NLVL));
  endfunction

  function longint run_edge();
    return env.frontend.clock_edge - env.scoreboard.run_first_edge[env.scoreboard.run];
  endfunction

  // One TAKE under traffic. Coefficients and levels of the copy must equal
  // the model's snapshot of SNAP_WORD, the word that reaches the equalizer
  // input three edges after its capture.
  task take_snapshot(string what);
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] copy[AG_NTAP+AG_NLVL];
    logic [31:0] snap_word;
    longint first;
    longint last;
    longint word;
    ag_vec_t result;
    bit ok;
    int mismatches;
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    first = run_edge();
    env.write_ok(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE);
    last   = run_edge();
    status = status_before;
    for (int i = 0; i < 40; i++) begin
      env.read_ok(AG_REG_SNAP_STATUS, status);
      if (!status[AG_SS_BUSY]) break;
    end
    env.check(
        !status[AG_SS_BUSY] && status[AG_SS_VALID] &&
                  status[AG_SS_SEQ+:AG_SS_SEQ_W] == status_before[AG_SS_SEQ+:AG_SS_SEQ_W] + 8'd1,
        $sformatf("%s: SNAP_STATUS %h after a TAKE from %h", what, status, status_before));
    for (int i = 0; i < AG_NTAP; i++) env.read_ok(AG_REG_SNAP_COEF0 + 12'(4 * i), copy[i]);
    for (int i = 0; i < AG_NLVL; i++) env.read_ok(AG_REG_SNAP_LEVEL0 + 12'(4 * i), copy[AG_NTAP+i]);
    env.read_ok(AG_REG_SNAP_WORD, snap_word);
    word = longint'(snap_word);
    env.check(word >= first - 2 && word <= last - 3, $sformatf(
              "%s: SNAP_WORD %0d outside %0d to %0d for a TAKE at run edges %0d to %0d",
              what,
              word,
              first - 2,
              last - 3,
              first,
              last
              ));

    env.scoreboard.flush();
    result = ag_py::call("model_status", '{env.scoreboard.model_handle, env.scoreboard.run, word},
                         ok, "snapshot");
    if (!ok || result.size() < 1 + AG_NTAP + AG_NLVL || result[0] != 1) begin
      env.check(1'b0, $sformatf("%s: model has no snapshot of word %0d", what, word));
      return;
    end
    mismatches = 0;
    for (int i = 0; i < AG_NTAP + AG_NLVL; i++) begin
      if (copy[i] == 32'(result[1+i])) continue;
      mismatches++;
      env.check(1'b0, $sformatf(
                "%s: word %0d %s%0d reads %h, model %h",
                what,
                word,
                i < AG_NTAP ? "SNAP_COEF" : "SNAP_LEVEL",
                i < AG_NTAP ? i : i - AG_NTAP,
                copy[i],
                result[1+i]
                ));
    end
    if (mismatches > 0) return;
    snapshots_compared++;
    for (int i = 0; i < AG_NTAP; i++)
      if (ag_regs_mirror::signed_field(32'(result[1+i]), AG_COEF_W) != loaded[i])
        snapshot_adapted = 1'b1;
    $display("INFO %s: word %0d, coefficients and levels equal the model's", what, word);
  endtask

  // Decided patterns of the compared beats in phase lock, by level. The
  // NRZ decisions are rebuilt from the NRZI bits, starting from zero.
  task count_decided(output longint decided[AG_NLVL], output longint illegal);
    ag_scoreboard board;
    int window;
    longint bits_seen;
    bit nrz;
    board = env.scoreboard;
    foreach (decided[i]) decided[i] = 0;
    illegal = 0;
    window = 0;
    bits_seen = 0;
    nrz = 1'b0;
    env.check(board.trace_bits.size() >= RunBits / 4 * 9 / 10, $sformatf(
              "only %0d beats of the run traced", board.trace_bits.size()));
    foreach (board.trace_bits[i]) begin
      if (board.trace_word[i] != i) begin
        env.check(1'b0, $sformatf("traced beat %0d carries word %0d", i, board.trace_word[i]));
        return;
      end
      for (int lane = 0; lane < 4; lane++) begin
        int level;
        nrz = nrz ^ board.trace_bits[i][lane];
        window = ((window << 1) | int'(nrz)) & 31;
        bits_seen++;
        if (bits_seen < 5 || board.trace_nolock[i]) continue;
        level = level_of[window];
        if (level < 0) begin
          illegal++;
          continue;
        end
        decided[level]++;
        if (unsaturated[level] < ideal[level]) ag_cover::hit("ideal_level_saturated_low");
        if (unsaturated[level] > ideal[level]) ag_cover::hit("ideal_level_saturated_high");
      end
    end
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    longint mmse_set[AG_NTAP];
    longint decided[AG_NLVL];
    longint illegal;
    longint low_hits;
    longint high_hits;
    bit low_found;
    bit high_found;
    logic [31:0] status_value;
    env.time_limit_fs = 64'd120_000_000_000;
    make_ideal_table();
    low_found  = 1'b0;
    high_found = 1'b0;
    for (int i = 0; i < AG_NLVL; i++) begin
      $display("INFO level %0d: ideal %0d, unsaturated %0d", i, ideal[i], unsaturated[i]);
      if (unsaturated[i] < ideal[i]) low_found = 1'b1;
      if (unsaturated[i] > ideal[i]) high_found = 1'b1;
    end
    env.check(low_found && high_found, $sformatf(
              "TARGET %h leaves an ideal level inside the range at one limit", Target));

    // STATIC TARGET AND MATCHING SETS
    load_mmse_set(1600, mmse_set);
    env.write_ok(AG_REG_TARGET, Target);
    env.read_check(AG_REG_TARGET, Target, "TARGET written while disabled");
    write_coefficients(mmse_set, ScalePercent);
    for (int i = 0; i < AG_NLVL; i++)
      env.write_ok(AG_REG_LEVEL0 + 12'(4 * i), 32'(ideal[i]) & 32'hFF);
    env.write_ok(AG_REG_ADAPT, adapt_value(2, 6, 1'b1, 1'b1));
    commit_checked(4'b1011, "scaled set, ideal levels and ADAPT while disabled");
    for (int i = 0; i < AG_NTAP; i++) loaded[i] = committed_coef(i);

    // RUN WITH SNAPSHOTS
    // The channel runs on past the last snapshot, whose register reads take
    // some thousand bits.
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = int'(RunBits + 12000);
    env.sink.mode = AG_READY_ALWAYS;
    env.scoreboard.analysis_on = 1'b1;
    env.scoreboard.clear_analysis(SettleBits * cfg.bit_fs());
    env.scoreboard.start_trace();
    env.start_run(cfg, dco_code(1600));
    for (int i = 0; i < Snapshots; i++) begin
      longint bit_index;
      bit_index = FirstSnapshotBit + i * (RunBits - FirstSnapshotBit) / (Snapshots - 1);
      while (env.frontend.channel_time_fs() < bit_index * cfg.bit_fs()) env.wait_edges(64);
      if (i == 0) begin
        env.read_ok(AG_REG_STATUS, status_value);
        env.check(
            !status_value[AG_ST_PHASE_LOCK], $sformatf(
            "STATUS %h at bit %0d, phase lock before the first snapshot", status_value, bit_index));
      end
      take_snapshot($sformatf("snapshot at bit %0d", bit_index));
    end
    stop_run();
    env.scoreboard.flush();
    env.scoreboard.count_true_errors();
    env.scoreboard.analysis_on = 1'b0;
    $display("INFO %s: %0d errors in %0d bits against the true data, %0d slips", cfg.describe(),
             env.scoreboard.bit_errors, env.scoreboard.bits_counted, env.scoreboard.slips);

    // COMPARISONS MADE
    env.check(env.scoreboard.checked_beats >= RunBits / 4 * 9 / 10, $sformatf(
              "only %0d beats compared with the model", env.scoreboard.checked_beats));
    env.check(
        env.live.coef.compared >= RunBits / 4 * 9 / 10 &&
                  env.live.levels.compared >= RunBits / 4 * 9 / 10,
        $sformatf(
        "only %0d coefficient and %0d level words compared with the model",
        env.live.coef.compared,
        env.live.levels.compared
        ));
    env.check(snapshots_compared == Snapshots, $sformatf(
              "%0d of %0d snapshots matched the model", snapshots_compared, Snapshots));

    // SATURATED LEVELS EXERCISED
    env.check(env.live.coef.moved >= AdaptedFloor, $sformatf(
              "model coefficients left the loaded set in %0d words only", env.live.coef.moved));
    env.check(snapshot_adapted, "no snapshot of the model shows adapted coefficients");
    count_decided(decided, illegal);
    low_hits  = 0;
    high_hits = 0;
    for (int i = 0; i < AG_NLVL; i++) begin
      $display("INFO level %0d: decided %0d times in phase lock", i, decided[i]);
      if (unsaturated[i] < ideal[i]) low_hits += decided[i];
      if (unsaturated[i] > ideal[i]) high_hits += decided[i];
    end
    env.check(illegal == 0, $sformatf("%0d decided patterns hold an isolated bit", illegal));
    env.check(low_hits >= SaturatedFloor && high_hits >= SaturatedFloor, $sformatf(
              "patterns at the saturated ideal levels decided %0d (low) and %0d (high) times",
              low_hits,
              high_hits
              ));
  endtask
endclass
