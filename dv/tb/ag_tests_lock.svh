// LOCK PLAN
// Start points, 8T-8T pairs, asymmetry and blank bursts of the lock tests
// below. The model target tests draw the same start points.
class ag_lock_plan;
  localparam int FrameBits = 1932;
  localparam int Starts = 10;
  localparam int PairFrames = 3;  // syncs of frames 1 to 3 get pairs
  localparam int LockBits = 8000;  // the requirement's lock time
  localparam int CheckBits = 2000;
  localparam int TailBits = 4000;
  localparam int BlankBits = 2000;
  localparam int Blanks = 4;
  localparam int MarkAsymPpm = 250000;  // extreme asymmetry of the channel notes
  localparam int AmpAsymPpm = 200000;

  // Channel bit at edge 0 for start point index, drawn by a fixed LCG.
  static function int start_bit(int unsigned seed, int index);
    longint state;
    state = longint'(seed);
    for (int i = 0; i <= index; i++) state = (state * 1103515245 + 12345) % 64'd2147483648;
    return int'(state % FrameBits);
  endfunction

  // Word 0 of a run lies in frame 0 or 1, so the first two syncs it meets
  // are those of frames 1 and 2 or 2 and 3. Pairs go before the syncs of
  // frames 1 to 3, after them, or on both sides, by start point.
  static function void place_pairs(ag_channel_cfg cfg, int index);
    cfg.pairs.delete();
    for (int frame = 1; frame <= PairFrames; frame++) begin
      if (index % 3 != 1) cfg.pairs.push_back(-frame);
      if (index % 3 != 0) cfg.pairs.push_back(frame);
    end
  endfunction

  static function ag_channel_cfg random_start(int unsigned seed, int rate_mbps, int offset_ppm,
                                              int index);
    ag_channel_cfg cfg;
    cfg = new(seed * 100 + index, rate_mbps, offset_ppm);
    cfg.start_bit = start_bit(seed, index);
    place_pairs(cfg, index);
    cfg.nbits = cfg.start_bit + LockBits + CheckBits + TailBits;
    return cfg;
  endfunction

  // Extreme asymmetry for index 0 and 1, its mirror for 2 and 3
  static function void set_asymmetry(ag_channel_cfg cfg, int index);
    cfg.mark_asym_ppm = (index < 2) ? MarkAsymPpm : -MarkAsymPpm;
    cfg.amp_asym_ppm  = (index < 2) ? AmpAsymPpm : -AmpAsymPpm;
  endfunction

  // Bursts over the first sync, over the second, over the third near phase
  // lock, and after lock.
  static function int blank_start(int index);
    case (index)
      0: return 1000;
      1: return 3000;
      2: return 5000;
      default: return 12000;
    endcase
  endfunction

  static function ag_channel_cfg after_blank(int unsigned seed, int rate_mbps, int offset_ppm,
                                             int index);
    ag_channel_cfg cfg;
    cfg = new(seed * 100 + index, rate_mbps, offset_ppm);
    cfg.blank_start = blank_start(index);
    cfg.blank_length = BlankBits;
    cfg.nbits = cfg.blank_start + BlankBits + LockBits + CheckBits + TailBits;
    return cfg;
  endfunction

  // lock deadline in bits from channel edge 0
  static function int blank_deadline(ag_channel_cfg cfg);
    return int'(cfg.blank_start + cfg.blank_length) + LockBits;
  endfunction
endclass

// RANDOM START WITH 8T-8T PAIRS, VARIANT S
class ag_test_lock_random_start extends ag_test_lock;
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               int rate = 1200, string test_name = "lock_random_start");
    super.new(c, a, x, s, rate, test_name);
  endfunction

  virtual task body();
    int failed;
    int runs;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    runs = 0;
    for (int i = 0; i < ag_lock_plan::Starts; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lock_plan::random_start(seed, rate_mbps, sign * 40000, i);
        enables_before = env.in_monitor.enables;
        scenario_core(cfg, lock_bits, passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d random-start scenarios failed", failed, runs);
  endtask

  virtual task run_started(ag_channel_cfg cfg);
    ag_scoreboard board;
    longint first_edge;
    longint first_bit;
    board = env.scoreboard;
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    first_edge = board.run_first_edge[board.run];
    if (!board.words.exists(first_edge)) begin
      env.check(1'b0, $sformatf("%s: word 0 of the run not recorded", cfg.describe()));
      return;
    end
    first_bit = env.channel.bit_at(board.words[first_edge].start_fs);
    $display("INFO %s: word 0 at bit %0d (frame bit %0d)", cfg.describe(), first_bit,
             first_bit % ag_lock_plan::FrameBits);
  endtask
endclass

// EXTREME ASYMMETRY AT 1.2 AND 0.8 GBIT/S, VARIANT S
// The asym test runs 1.6 Gbit/s.
class ag_test_lock_asym extends ag_test_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1200, "lock_asym");
  endfunction

  virtual task body();
    int failed;
    int runs;
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    runs = 0;
    for (int r = 0; r < 2; r++) begin
      rate_mbps = (r == 0) ? 1200 : 800;
      load_mmse(rate_mbps);
      for (int i = 0; i < 4; i++) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = new(seed * 100 + 10 * r + i, rate_mbps, (i % 2) ? 40000 : -40000);
        ag_lock_plan::set_asymmetry(cfg, i);
        cfg.nbits = lock_bits + check_bits + ag_lock_plan::TailBits;
        scenario_core(cfg, lock_bits, passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d asymmetry scenarios failed", failed, runs);
  endtask
endclass

// LOCK AFTER A 2,000-BIT BLANK, VARIANT S
class ag_test_lock_after_blank extends ag_test_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1600, "lock_after_blank");
    env.required_covers = '{"locked_beat", "defect_beat"};
  endfunction

  virtual task body();
    int failed;
    int runs;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    runs = 0;
    for (int i = 0; i < ag_lock_plan::Blanks; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lock_plan::after_blank(seed, rate_mbps, sign * 40000, i);
        scenario_core(cfg, ag_lock_plan::blank_deadline(cfg), passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d blank scenarios failed", failed, runs);
  endtask
endclass

// RANDOM START WITH 8T-8T PAIRS, VARIANT A
class ag_test_va_lock_random_start extends ag_test_va_lock;
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               int rate = 1200, string test_name = "va_lock_random_start");
    super.new(c, a, x, s, rate, test_name);
  endfunction

  virtual task body();
    int failed;
    int runs;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd1_000_000_000_000;
    load_mmse(rate_mbps);
    failed = 0;
    runs   = 0;
    for (int i = 0; i < ag_lock_plan::Starts; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lock_plan::random_start(seed, rate_mbps, sign * 40000, i);
        enables_before = env.in_monitor.enables;
        scenario_core(cfg, offset_on_nco(cfg), passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d random-start scenarios failed", failed, runs);
  endtask

  // ADC word 0 of the run was sampled in the cycle before the edge that
  // raised adc_en.
  virtual task run_started(ag_channel_cfg cfg);
    longint first_bit;
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    first_bit = env.channel.bit_at(4 * (enable_edge() - 1) * 625000);
    $display("INFO %s: word 0 at bit %0d (frame bit %0d)", cfg.describe(), first_bit,
             first_bit % ag_lock_plan::FrameBits);
  endtask
endclass

// EXTREME ASYMMETRY AT EVERY RATE, VARIANT A
class ag_test_va_lock_asym extends ag_test_va_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1200, "va_lock_asym");
  endfunction

  virtual task body();
    int failed;
    int runs;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    failed = 0;
    runs = 0;
    for (int r = 0; r < 3; r++) begin
      rate_mbps = (r == 0) ? 1550 : (r == 1) ? 1200 : 800;
      load_mmse(rate_mbps);
      for (int i = 0; i < 4; i++) begin
        ag_channel_cfg cfg;
        int nco_init;
        bit passed;
        offset_start(seed * 100 + 10 * r + i, (i % 2) ? 40000 : -40000, cfg, nco_init);
        ag_lock_plan::set_asymmetry(cfg, i);
        scenario_core(cfg, nco_init, passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d asymmetry scenarios failed", failed, runs);
  endtask

  // As in the lock tests, an offset above the top rate goes on the NCO.
  function void offset_start(int unsigned channel_seed, int offset_ppm, output ag_channel_cfg cfg,
                             output int nco_init);
    if (longint'(rate_mbps) * (1_000_000 + offset_ppm) > longint'(TopRateMbps) * 1_000_000) begin
      cfg = new(channel_seed, rate_mbps, 0);
      nco_init =
          int'((longint'(nco_step(rate_mbps)) * (1_000_000 + offset_ppm) + 500_000) / 1_000_000);
    end else begin
      cfg = new(channel_seed, rate_mbps, offset_ppm);
      nco_init = nco_step(rate_mbps);
    end
    cfg.nbits = lock_bits + check_bits + ag_lock_plan::TailBits;
  endfunction
endclass

// LOCK AFTER A 2,000-BIT BLANK, VARIANT A
// The run checks lock at lock_bits from channel edge 0, so lock_bits is
// moved to the blank's end plus the requirement's lock time for each run.
class ag_test_va_lock_after_blank extends ag_test_va_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1200, "va_lock_after_blank");
    env.required_covers = '{"locked_beat", "defect_beat"};
  endfunction

  virtual task body();
    int failed;
    int runs;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    load_mmse(rate_mbps);
    failed = 0;
    runs   = 0;
    for (int i = 0; i < ag_lock_plan::Blanks; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lock_plan::after_blank(seed, rate_mbps, sign * 40000, i);
        lock_bits = ag_lock_plan::blank_deadline(cfg);
        scenario_core(cfg, nco_step(rate_mbps), passed);
        runs++;
        if (!passed) failed++;
      end
    end
    lock_bits = ag_lock_plan::LockBits;
    $display("INFO %0d of %0d blank scenarios failed", failed, runs);
  endtask
endclass

// CROSS-WINDOW TAKE ON A RUNNER-UP, VARIANT S
// One run at 1.6 Gbit/s +4% from a chosen start point, with 8T-8T pairs
// after the first syncs. The sync of the first search window misses the
// margin against the 8T-8T pair after it. The second window holds two
// syncs that miss it against each other, and its runner-up, the earlier
// sync, lies one frame after the sync of the first window and confirms at
// once. The windows are placed by the edge that raises adc_en, so the test
// checks that edge against the one of the model case.
class ag_test_lock_cross_window extends ag_test_lock;
  localparam int unsigned ChannelSeed = 72740;
  localparam int OffsetPpm = 40000;
  localparam int StartBit = 1420;
  localparam int PairIndex = 1;  // pairs after the syncs of frames 1 to 3
  localparam longint EnableEdge = 46;  // edge of the model case
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1600, "lock_cross_window");
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    bit passed;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd200_000_000_000;
    cfg = new(ChannelSeed, rate_mbps, OffsetPpm);
    cfg.start_bit = StartBit;
    ag_lock_plan::place_pairs(cfg, PairIndex);
    cfg.nbits = cfg.start_bit + lock_bits + check_bits + ag_lock_plan::TailBits;
    enables_before = env.in_monitor.enables;
    scenario_core(cfg, lock_bits, passed);
    if (!passed) $display("INFO cross-window scenario failed");
  endtask

  virtual task run_started(ag_channel_cfg cfg);
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    env.check(enable_edge() == EnableEdge, $sformatf(
              "%s: enable at edge %0d, the scenario needs edge %0d",
              cfg.describe(),
              enable_edge(),
              EnableEdge
              ));
  endtask
endclass

// CROSS-WINDOW TAKE ON TWO RUNNERS-UP, VARIANT S
// The take needs the search windows of the model case, which the enable
// edge places, so the test checks that edge.
class ag_test_lock_cross_runner extends ag_test_lock;
  localparam int unsigned ChannelSeed = 530767;
  localparam int OffsetPpm = 40000;
  localparam int StartBit = 231;
  localparam int SnrMdb = 19000;
  localparam longint EnableEdge = 45;  // edge of the model case
  // words up to the end of the checked bits, less room for the enable edge
  // and the pipeline
  localparam longint LeastCompared = (ag_lock_plan::LockBits + ag_lock_plan::CheckBits) / 4 - 200;
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1200, "lock_cross_runner");
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    bit passed;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd200_000_000_000;
    cfg = new(ChannelSeed, rate_mbps, OffsetPpm);
    cfg.start_bit = StartBit;
    cfg.snr_mdb = SnrMdb;
    ag_lock_plan::set_asymmetry(cfg, 0);
    cfg.nbits = cfg.start_bit + lock_bits + check_bits + ag_lock_plan::TailBits;

    // DCO_INIT is written ahead of the channel, because dco_word holds the
    // reset code of 1.6 GHz until then and the model case runs at the start
    // code from channel edge 0.
    env.write_ok(AG_REG_DCO_INIT, 32'(dco_code(rate_mbps)));
    enables_before = env.in_monitor.enables;
    scenario_core(cfg, lock_bits, passed);
    env.check(env.scoreboard.checked_beats >= LeastCompared, $sformatf(
              "only %0d beats compared with the model", env.scoreboard.checked_beats));
    env.check(env.scoreboard.checked_dco >= LeastCompared, $sformatf(
              "only %0d DCO words compared with the model", env.scoreboard.checked_dco));
    if (!passed) $display("INFO cross-window runner-up scenario failed");
  endtask

  virtual task run_started(ag_channel_cfg cfg);
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    env.check(enable_edge() == EnableEdge, $sformatf(
              "%s: enable at edge %0d, the scenario needs edge %0d",
              cfg.describe(),
              enable_edge(),
              EnableEdge
              ));
  endtask
endclass

// TEST SELECTION
class ag_test_select_lock;
  static function ag_test create(string name, virtual ag_core_if c, virtual ag_apb_if a,
                                 virtual ag_axis_if x, int unsigned seed);
    ag_test_lock_random_start random_start;
    ag_test_lock_asym asym;
    ag_test_lock_after_blank after_blank;
    ag_test_va_lock_random_start va_random_start;
    ag_test_va_lock_asym va_asym;
    ag_test_va_lock_after_blank va_after_blank;
    ag_test_lock_cross_window cross_window;
    ag_test_lock_cross_runner cross_runner;
    ag_test_lock_d3 d3;
    ag_test_lock_slip_random slip_random;
    ag_test_va_lock_slip_wiped slip_wiped;
    ag_test_lock_guard guard;
    ag_test_lock_slip_guard slip_guard;
    ag_test_lock_time_guard time_guard;
    ag_test_lock_slip_planned slip_planned;
    ag_test_va_lock_slip_planned va_slip_planned;
    ag_test_lock_settle_lock settle_lock;
    case (name)
      "lock_random_start": begin
        random_start = new(c, a, x, seed);
        return random_start;
      end
      "lock_asym": begin
        asym = new(c, a, x, seed);
        return asym;
      end
      "lock_after_blank": begin
        after_blank = new(c, a, x, seed);
        return after_blank;
      end
      "lock_random_start_1600": begin
        random_start = new(c, a, x, seed, 1600, name);
        return random_start;
      end
      "lock_cross_window": begin
        cross_window = new(c, a, x, seed);
        return cross_window;
      end
      "lock_cross_runner": begin
        cross_runner = new(c, a, x, seed);
        return cross_runner;
      end
      "va_lock_random_start": begin
        va_random_start = new(c, a, x, seed);
        return va_random_start;
      end
      "va_lock_random_start_1550": begin
        va_random_start = new(c, a, x, seed, 1550, name);
        return va_random_start;
      end
      "va_lock_asym": begin
        va_asym = new(c, a, x, seed);
        return va_asym;
      end
      "va_lock_after_blank": begin
        va_after_blank = new(c, a, x, seed);
        return va_after_blank;
      end
      "lock_d3": begin
        d3 = new(c, a, x, seed);
        return d3;
      end
      "va_lock_d3": begin
        d3 = new(c, a, x, seed, name, 1'b1);
        return d3;
      end
      "lock_slip_random": begin
        slip_random = new(c, a, x, seed);
        return slip_random;
      end
      "va_lock_slip_wiped": begin
        slip_wiped = new(c, a, x, seed);
        return slip_wiped;
      end
      "lock_guard": begin
        guard = new(c, a, x, seed);
        return guard;
      end
      "va_lock_guard": begin
        guard = new(c, a, x, seed, name, 1'b1);
        return guard;
      end
      "lock_slip_guard": begin
        slip_guard = new(c, a, x, seed);
        return slip_guard;
      end
      "va_lock_slip_guard": begin
        slip_guard = new(c, a, x, seed, name, 1'b1);
        return slip_guard;
      end
      "lock_time_guard": begin
        time_guard = new(c, a, x, seed);
        return time_guard;
      end
      "va_lock_time_guard": begin
        time_guard = new(c, a, x, seed, name, 1'b1);
        return time_guard;
      end
      "lock_slip_planned": begin
        slip_planned = new(c, a, x, seed);
        return slip_planned;
      end
      "va_lock_slip_planned": begin
        va_slip_planned = new(c, a, x, seed);
        return va_slip_planned;
      end
      "lock_settle_lock": begin
        settle_lock = new(c, a, x, seed);
        return settle_lock;
      end
      "va_lock_settle_lock": begin
        settle_lock = new(c, a, x, seed, name, 1'b1);
        return settle_lock;
      end
      default: return null;
    endcase
  endfunction
endclass
