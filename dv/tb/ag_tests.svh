// TEST BASE
virtual class ag_test;
  ag_env env;
  string name;
  int unsigned seed;

  function new(string test_name, virtual ag_core_if core, virtual ag_apb_if apb_port,
               virtual ag_axis_if axis, int unsigned seed_value);
    name = test_name;
    seed = seed_value;
    env = new(core, apb_port, axis, seed_value);
    env.test_name = test_name;
    env.forbidden_covers = '{"apb_no_wait_state"};
  endfunction

  pure virtual task body();

  // settings that must be in place before the environment starts
  virtual function void configure();
  endfunction

  task execute(output int status);
    configure();
    env.start();
    body();
    status = env.report(name) ? 0 : 1;
  endtask

  // DCO code of the nominal frequency of a channel rate
  static function int dco_code(int rate_mbps);
    return (rate_mbps * 1000 - 640_000 + 32) / 64;
  endfunction

  // MMSE coefficients of the model, committed while disabled
  task load_mmse(int rate_mbps);
    ag_vec_t coefficients;
    ag_apb_status_e status;
    bit ok;
    coefficients = ag_py::call("mmse_coefficients", '{rate_mbps}, ok);
    env.check(ok && coefficients.size() == AG_NTAP, "model MMSE coefficients not available");
    if (!ok || coefficients.size() != AG_NTAP) return;
    for (int i = 0; i < AG_NTAP; i++)
      env.write_ok(AG_REG_COEF0 + 12'(4 * i), 32'(coefficients[i]) & 32'h3FF);
    env.commit(4'b0001, status);
    env.check(status == AG_APB_OK, "COMMIT of the MMSE set while disabled failed");
  endtask

  task stop_run();
    env.enable(1'b0);
    env.drain();
  endtask

  // Edge that raised adc_en in the latest run, from channel edge 0
  function longint enable_edge();
    return env.scoreboard.run_first_edge[env.scoreboard.run] - 1 - env.frontend.channel_first_edge;
  endfunction

  // channel bit of an instant, counted from the bit at channel edge 0
  function longint run_bit(longint time_fs);
    return env.channel.bit_at(time_fs) - longint'(env.channel.cfg.start_bit);
  endfunction

  // NAMED CHECKS OF A RUN
  // A failed check of a channel run also prints a CHECK-FAIL line naming the
  // test, channel seed, offset and check, which is how the known issues in
  // README.md waive it. Without a channel it is a plain check.
  function void check_run(bit condition, ag_channel_cfg cfg, string check_name, string message);
    string sign;
    env.check(condition, message);
    if (condition || cfg == null) return;
    sign = "";
    if (cfg.ppm > 0) sign = "+";
    $display("CHECK-FAIL %s seed=%0d ppm=%s%0d check=%s", name, cfg.seed, sign, cfg.ppm,
             check_name);
  endfunction

  // NO SLIP AFTER LOCK
  // A run that never presents a locked beat fails here as well as on its
  // lock bound, so zero slips can never pass on their own.
  function void check_lock_slips(string what, longint least_bits, longint lock_bit,
                                 longint watched_bits, longint slips, longint first_slip_bit,
                                 ag_channel_cfg cfg = null);
    check_run(lock_bit >= 0, cfg, "locked_beat", $sformatf(
              "%s: no beat of the run presented without NOLOCK", what));
    if (lock_bit < 0) return;
    check_run(watched_bits >= least_bits, cfg, "slip_watch", $sformatf(
              "%s: only %0d bits watched for slips after the first locked beat at bit %0d",
              what,
              watched_bits,
              lock_bit
              ));
    check_run(slips == 0, cfg, "lock_slips", $sformatf(
              "%s: %0d bit slips after the first locked beat at bit %0d, the first at bit %0d",
              what,
              slips,
              lock_bit,
              first_slip_bit
              ));
  endfunction

  // the scoreboard's watch, variant S
  function void check_board_lock_slips(string what, longint least_bits, ag_channel_cfg cfg = null);
    ag_scoreboard board;
    board = env.scoreboard;
    check_lock_slips(what, least_bits, board.lock_seen_edge < 0 ? -1 : run_bit(board.lock_seen_fs),
                     board.lock_instants, board.lock_slips,
                     board.lock_first_slip_fs < 0 ? -1 : run_bit(board.lock_first_slip_fs), cfg);
    $display("INFO %s: enable at edge %0d, first locked beat at bit %0d, %0d slips after it", what,
             enable_edge(), board.lock_seen_edge < 0 ? -1 : run_bit(board.lock_seen_fs),
             board.lock_slips);
  endfunction
endclass

// END TO END, DIRECTED
class ag_test_e2e_directed extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("e2e_directed", c, a, x, s);
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    env.time_limit_fs = 64'd40_000_000_000;
    load_mmse(1600);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = 40000;
    env.start_run(cfg, 15000);
    env.wait_edges(4000);
    stop_run();

    // second run on the same channel position shows a clean restart
    cfg = new(seed + 1, 1600, 0);
    cfg.snr_mdb = 25000;
    cfg.nbits = 20000;
    env.start_run(cfg, 15000);
    env.wait_edges(2000);
    stop_run();
    env.check(env.scoreboard.checked_beats > 5000, "too few beats compared");
  endtask
endclass

// END TO END, RANDOM SCENARIOS
class ag_scenario;
  rand int unsigned    rate_mbps;
  rand int             offset_ppm;
  rand int             snr_mdb;
  rand int unsigned    words;
  rand ag_ready_mode_e ready_mode;
  rand int unsigned    low_permille;
  rand int             mark_asym_ppm;
  rand int             amp_asym_ppm;
  constraint rate_c {rate_mbps inside {[800 : 1600]};}
  constraint offset_c {offset_ppm inside {[-40000 : 40000]};}
  constraint snr_c {snr_mdb inside {[18000 : 30000]};}
  constraint words_c {words inside {[300 : 2500]};}
  constraint ready_c {low_permille inside {[0 : 600]};}
  constraint asym_c {
    mark_asym_ppm inside {[-80000 : 80000]};
    amp_asym_ppm inside {[-150000 : 150000]};
  }
endclass

class ag_test_e2e_random extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("e2e_random", c, a, x, s);
    env.required_covers = '{"stall_cycle", "live_coefficients_adapted", "live_levels_adapted"};
  endfunction

  virtual task body();
    ag_scenario scenario;
    ag_channel_cfg cfg;
    env.time_limit_fs = 64'd80_000_000_000;
    load_mmse(1600);
    scenario = new();
    for (int i = 0; i < 8; i++) begin
      if (!scenario.randomize()) env.check(1'b0, "scenario randomization failed");
      cfg = new(seed * 16 + i, scenario.rate_mbps, 0);
      cfg.snr_mdb = scenario.snr_mdb;
      cfg.ppm = scenario.offset_ppm;
      cfg.mark_asym_ppm = scenario.mark_asym_ppm;
      cfg.amp_asym_ppm = scenario.amp_asym_ppm;
      cfg.nbits = scenario.words * 5 + 8000;
      $display("INFO scenario %0d: %s offset %0d ppm, %0d words, ready %s", i, cfg.describe(),
               scenario.offset_ppm, scenario.words, scenario.ready_mode.name());
      env.sink.mode = scenario.ready_mode;
      env.sink.low_permille = scenario.low_permille;
      env.start_run(cfg, dco_code(scenario.rate_mbps));
      env.wait_edges(scenario.words);
      stop_run();
    end
  endtask
endclass

// FRONT END AGAINST THE PYTHON FRONT END
// The DCO word comes from the testbench here, so no device is needed.
class ag_test_fe_equal extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("fe_equal", c, a, x, s);
  endfunction

  virtual function void configure();
    env.scoreboard.model_enabled = 1'b0;
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_channel channel;
    ag_rng rng;
    ag_vec_t args;
    ag_vec_t words;
    bit ok;
    int mismatches;
    int code;
    env.scoreboard.model_enabled = 1'b0;
    env.time_limit_fs = 64'd40_000_000_000;
    rng = new(seed);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = 40000;
    // about 33,000 bits are sampled, so the later half sees the step
    cfg.step_bit = 16000;
    cfg.step_ppm = 10000;
    channel = env.new_channel(cfg);
    env.check(channel.ok, "channel could not be opened");
    if (!channel.ok) return;
    env.frontend.override_en   = 1'b1;
    env.frontend.override_code = 15000;
    env.wait_edges(4);
    env.frontend.attach(channel);
    env.frontend.log_en = 1'b1;
    env.wait_edges(2);  // cycles 0 and 1 run at the reset code, as in the Python front end
    code = 14200;
    for (int i = 0; i < 8000; i++) begin
      // random walk with clamped steps, as a loop would move it
      if (rng.chance(200)) code += int'(rng.below(41)) - 20;
      if (code < 1875) code = 1875;
      if (code > 16250) code = 16250;
      env.frontend.override_code = code;
      env.wait_edges(1);
    end
    env.frontend.log_en = 1'b0;

    // The log starts at the channel origin. Its codes are the ones applied
    // per cycle, so the Python front end sees exactly the same instants.
    args = '{channel.handle, env.frontend.log_codes.size()};
    foreach (env.frontend.log_codes[i]) args.push_back(env.frontend.log_codes[i]);
    words = ag_py::call("fe_sample", args, ok);
    env.check(ok, "Python front end call failed");
    if (!ok) return;
    env.check(
        words.size() == env.frontend.log_words.size(), $sformatf(
        "Python front end returned %0d words for %0d", words.size(), env.frontend.log_words.size()
        ));
    mismatches = 0;
    foreach (env.frontend.log_words[i]) begin
      if (i >= words.size()) break;
      if (env.frontend.log_words[i] != words[i][27:0]) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "ERROR word %0d: testbench %h, Python %h",
              i,
              env.frontend.log_words[i],
              words[i][27:0]
          );
      end
    end
    env.check(mismatches == 0, $sformatf(
              "%0d of %0d sampled words differ from the Python front end",
              mismatches,
              env.frontend.log_words.size()
              ));
    env.check(env.frontend.log_words.size() == 8000, "front-end log has the wrong length");
  endtask
endclass

// LOCK FROM A FREQUENCY OFFSET
class ag_test_lock extends ag_test;
  int rate_mbps;
  int seeds;
  int lock_bits;  // the requirement's lock time
  int check_bits;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               int rate, string test_name = "");
    super.new(test_name == "" ? $sformatf("lock_%0d", rate) : test_name, c, a, x, s);
    rate_mbps = rate;
    env.required_covers = '{"locked_beat"};
    seeds = 20;
    lock_bits = 8000;
    check_bits = 2000;
  endfunction

  virtual task body();
    int failed;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd2_000_000_000_000;
    failed = 0;
    for (int i = 0; i < seeds; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        bit passed;
        scenario(seed * 100 + i, sign * 40000, 50000, 50000, passed);
        if (!passed) failed++;
      end
    end
    // A failed run has counted its own errors, so the tally is only printed.
    $display("INFO %0d of %0d lock scenarios failed", failed, 2 * seeds);
  endtask

  // checks on the run just started, none here
  virtual task run_started(ag_channel_cfg cfg);
  endtask

  // One run: lock by lock_bits from the start, then check_bits of data.
  task automatic scenario_core(ag_channel_cfg cfg, int lock_at_bits, output bit passed);
    longint deadline_fs;
    longint end_fs;
    logic [31:0] status_value;
    ag_scoreboard board;
    longint errors_before;
    board = env.scoreboard;
    errors_before = board.errors;
    deadline_fs = longint'(lock_at_bits) * cfg.bit_fs();
    end_fs = deadline_fs + longint'(check_bits) * cfg.bit_fs();
    board.analysis_on = 1'b1;
    board.clear_analysis(deadline_fs);
    board.watch_lock(64'h7FFF_FFFF_FFFF_FFFF);
    env.start_run(cfg, dco_code(cfg.rate_mbps));
    run_started(cfg);
    while (env.frontend.channel_time_fs() < deadline_fs) env.wait_edges(16);
    env.read_ok(AG_REG_STATUS, status_value);
    check_run(status_value[AG_ST_FREQ_LOCK] && status_value[AG_ST_PHASE_LOCK], cfg, "lock_time",
              $sformatf(
              "%s: STATUS %h, not locked after %0d bits", cfg.describe(), status_value, lock_at_bits
              ));
    while (env.frontend.channel_time_fs() < end_fs) env.wait_edges(16);
    env.wait_edges(AG_LAT_S + 4);
    stop_run();
    board.count_true_errors();
    check_run(
        board.nolock_after == 0, cfg, "nolock_beats", $sformatf(
        "%s: %0d beats with NOLOCK after %0d bits", cfg.describe(), board.nolock_after, lock_at_bits
        ));
    check_run(board.bits_counted > check_bits * 9 / 10, cfg, "compared_bits", $sformatf(
              "%s: only %0d bits compared with the true data", cfg.describe(), board.bits_counted));
    check_run(board.slips == 0, cfg, "slips", $sformatf(
              "%s: %0d bit slips after lock", cfg.describe(), board.slips));
    check_board_lock_slips(cfg.describe(), check_bits, cfg);
    // A gross bound that separates a locked detector from a slipping one.
    // The BER target itself is the job of the BER run.
    check_run(board.bit_errors * 20 <= board.bits_counted, cfg, "bit_errors", $sformatf(
              "%s: %0d bit errors in %0d bits after lock",
              cfg.describe(),
              board.bit_errors,
              board.bits_counted
              ));
    $display("INFO %s: %0d errors in %0d bits after %0d bits, %0d slips, alignment %0d",
             cfg.describe(), board.bit_errors, board.bits_counted, lock_at_bits, board.slips,
             board.alignment);
    board.analysis_on = 1'b0;
    passed = (board.errors == errors_before);
  endtask

  task automatic scenario(int unsigned channel_seed, int offset_ppm, int mark_ppm, int amp_ppm,
                          output bit passed);
    ag_channel_cfg cfg;
    cfg = new(channel_seed, rate_mbps, offset_ppm);
    cfg.mark_asym_ppm = mark_ppm;
    cfg.amp_asym_ppm = amp_ppm;
    cfg.nbits = lock_bits + check_bits + 4000;
    scenario_core(cfg, lock_bits, passed);
  endtask
endclass

// LOST SYNC
// A run starts at a chosen bit of the frame, and a blank burst wipes out
// the second sync that the run meets. The channel starts ahead of edge 0 by
// the chosen bit less the bits that pass before word 0 is sampled, which
// depend on the APB access that sets ENABLE, so the test finds the first
// bit of word 0 and checks that the burst lies over the second sync after it.
class ag_lost_sync_plan;
  localparam int FrameBits = 1932;
  localparam int Starts = 10;
  localparam int SyncMargin = 16;  // a sync this close after word 0 may be unseen
  localparam int BlankLead = 224;  // blank bits ahead of the sync
  localparam int BlankBits = 480;
  localparam longint EnableFs = 64'd100_000_000;  // channel edge 0 to word 0, typical

  // frame bit of word 0 at a start point, the middles of ten equal slices
  static function int frame_point(int index);
    return FrameBits * (2 * index + 1) / (2 * Starts);
  endfunction

  // second sync starting SyncMargin bits or more after a bit
  static function longint second_sync(longint first_bit);
    return ((first_bit + SyncMargin + FrameBits - 1) / FrameBits + 1) * FrameBits;
  endfunction

  static function ag_channel_cfg channel(int unsigned seed, int rate_mbps, int offset_ppm,
                                         int index, int run_bits);
    ag_channel_cfg cfg;
    longint lead;
    longint start;
    cfg   = new(seed, rate_mbps, offset_ppm);
    lead  = (EnableFs + cfg.bit_fs() / 2) / cfg.bit_fs();
    start = frame_point(index) - lead;
    while (start < 0) start += FrameBits;
    cfg.start_bit = int'(start);
    cfg.blank_start = int'(second_sync(start + lead) - BlankLead);
    cfg.blank_length = BlankBits;
    cfg.nbits = int'(start) + run_bits;
    return cfg;
  endfunction

  // word 0 of the run starts at first_bit
  static function void check(ag_env env, ag_channel_cfg cfg, longint first_bit);
    longint sync;
    sync = second_sync(first_bit);
    env.check(sync - BlankLead == cfg.blank_start, $sformatf(
              "%s: word 0 at bit %0d, its second sync at bit %0d lies outside the blank burst",
              cfg.describe(),
              first_bit,
              sync
              ));
    $display("INFO %s: word 0 at bit %0d (frame bit %0d), second sync at bit %0d blanked",
             cfg.describe(), first_bit, first_bit % FrameBits, sync);
  endfunction
endclass

// LOCK WITH THE SECOND SYNC LOST
class ag_test_lock_lost_sync extends ag_test_lock;
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1600, "lock_lost_sync");
  endfunction

  virtual task body();
    int failed;
    int runs;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    runs = 0;
    for (int i = 0; i < ag_lost_sync_plan::Starts; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lost_sync_plan::channel(seed * 100 + i, rate_mbps, sign * 40000, i,
                                         lock_bits + check_bits + 4000);
        enables_before = env.in_monitor.enables;
        scenario_core(cfg, lock_bits, passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d lost-sync scenarios failed", failed, runs);
  endtask

  virtual task run_started(ag_channel_cfg cfg);
    ag_scoreboard board;
    longint first_edge;
    board = env.scoreboard;
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    first_edge = board.run_first_edge[board.run];
    if (!board.words.exists(first_edge)) begin
      env.check(1'b0, $sformatf("%s: word 0 of the run not recorded", cfg.describe()));
      return;
    end
    ag_lost_sync_plan::check(env, cfg, env.channel.bit_at(board.words[first_edge].start_fs));
  endtask
endclass

// LOCK WATCH
// STATUS is read over APB in a loop. A read shows the lock state at some
// point of the access, so a bit noted here is late by up to one access and
// the pause before it (about 100 bits at 1.6 Gbit/s).
class ag_lock_watch;
  localparam int PollEdges = 4;
  localparam int HoldPollEdges = 64;

  ag_env  env;
  string  what;
  longint fall_bit;  // -1 while PHASE_LOCK has not been read low
  longint relock_bit;  // -1 while both flags have not been read high again
  longint lock_losses;  // CNT_LOCK_LOSS when armed

  function new(ag_env environment, string scenario);
    env = environment;
    what = scenario;
    fall_bit = -1;
    relock_bit = -1;
  endfunction

  function longint bit_now();
    return env.channel.bit_at(env.frontend.channel_time_fs());
  endfunction

  task automatic wait_bit(longint index);
    while (bit_now() < index) env.wait_edges(16);
  endtask

  task automatic read_status(output bit freq_lock, output bit phase_lock);
    logic [31:0] value;
    env.read_ok(AG_REG_STATUS, value);
    freq_lock  = value[AG_ST_FREQ_LOCK];
    phase_lock = value[AG_ST_PHASE_LOCK];
  endtask

  // both flags by lock_bit as the requirement asks. A late lock is waited
  // for up to last_bit, so that the rest of the scenario can still run.
  task automatic check_locked_at(longint lock_bit, longint last_bit, output bit locked);
    bit freq_lock;
    bit phase_lock;
    longint lock_at;
    wait_bit(lock_bit);
    read_status(freq_lock, phase_lock);
    env.check(freq_lock && phase_lock, $sformatf(
              "%s: FREQ_LOCK %0d PHASE_LOCK %0d at bit %0d", what, freq_lock, phase_lock, lock_bit
              ));
    lock_at = lock_bit;
    if (!(freq_lock && phase_lock)) wait_locked(last_bit, lock_at);
    locked = lock_at >= 0;
    env.check(locked, $sformatf("%s: not locked by bit %0d, the rest is skipped", what, last_bit));
  endtask

  task automatic wait_locked(longint last_bit, output longint at_bit);
    bit freq_lock;
    bit phase_lock;
    at_bit = -1;
    while (at_bit < 0 && bit_now() <= last_bit) begin
      read_status(freq_lock, phase_lock);
      if (freq_lock && phase_lock) at_bit = bit_now();
      else env.wait_edges(PollEdges);
    end
  endtask

  // LOCK_LOSS cleared and CNT_LOCK_LOSS noted
  task automatic arm();
    logic [31:0] value;
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_LOCK_LOSS);
    env.read_ok(AG_REG_CNT_LOCK_LOSS, value);
    lock_losses = longint'(value);
  endtask

  task automatic wait_fall(longint last_bit);
    bit freq_lock;
    bit phase_lock;
    while (fall_bit < 0 && bit_now() <= last_bit) begin
      read_status(freq_lock, phase_lock);
      if (!phase_lock) fall_bit = bit_now();
      else env.wait_edges(PollEdges);
    end
  endtask

  // Both flags read at bound bits after the fall, because a lock time
  // counts to the point after which the flags stay set. A provisional lock
  // that a sync takes back before then is part of the relock.
  task automatic wait_relock(longint bound, longint last_bit);
    bit freq_lock;
    bit phase_lock;
    wait_bit(fall_bit + bound);
    read_status(freq_lock, phase_lock);
    if (freq_lock && phase_lock) relock_bit = fall_bit + bound;
    else wait_locked(last_bit, relock_bit);
  endtask

  // PHASE_LOCK down within bound bits of the step, with LOCK_LOSS and its count
  task automatic check_fall(longint step_bit, longint bound);
    logic [31:0] value;
    if (fall_bit < 0) begin
      env.check(1'b0, $sformatf(
                "%s: PHASE_LOCK high to bit %0d, not low within %0d bits of the step at bit %0d",
                what,
                bit_now(),
                bound,
                step_bit
                ));
      return;
    end
    env.check(fall_bit >= step_bit && fall_bit <= step_bit + bound, $sformatf(
              "%s: PHASE_LOCK read low at bit %0d, expected within %0d bits of the step at bit %0d",
              what,
              fall_bit,
              bound,
              step_bit
              ));
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_LOCK_LOSS], $sformatf(
              "%s: INT_STATUS %h after PHASE_LOCK fell, LOCK_LOSS not set", what, value));
    env.read_ok(AG_REG_CNT_LOCK_LOSS, value);
    env.check(
        longint'(value) > lock_losses, $sformatf(
        "%s: CNT_LOCK_LOSS %0d after PHASE_LOCK fell, %0d before the step", what, value, lock_losses
        ));
  endtask

  task automatic check_relock(longint bound);
    if (fall_bit < 0) return;
    if (relock_bit < 0) begin
      env.check(1'b0, $sformatf(
                "%s: not locked again at bit %0d, expected by %0d bits after the fall at bit %0d",
                what,
                bit_now(),
                bound,
                fall_bit
                ));
      return;
    end
    env.check(relock_bit - fall_bit <= bound, $sformatf(
              "%s: both lock flags high at bit %0d, expected by %0d bits after the fall at bit %0d",
              what,
              relock_bit,
              bound,
              fall_bit
              ));
  endtask

  // Both flags on every read up to last_bit, and no further LOCK_LOSS.
  task automatic hold(longint last_bit);
    bit freq_lock;
    bit phase_lock;
    longint unlocked;
    longint first_unlocked;
    logic [31:0] value;
    arm();
    unlocked = 0;
    first_unlocked = -1;
    while (bit_now() < last_bit) begin
      env.wait_edges(HoldPollEdges);
      read_status(freq_lock, phase_lock);
      if (!(freq_lock && phase_lock)) begin
        unlocked++;
        if (first_unlocked < 0) first_unlocked = bit_now();
      end
    end
    env.check(unlocked == 0, $sformatf(
              "%s: %0d STATUS reads not locked after the relock, the first at bit %0d",
              what,
              unlocked,
              first_unlocked
              ));
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(!value[AG_IRQ_LOCK_LOSS], $sformatf(
              "%s: INT_STATUS %h, LOCK_LOSS after the relock", what, value));
    env.read_ok(AG_REG_CNT_LOCK_LOSS, value);
    env.check(longint'(value) == lock_losses, $sformatf(
              "%s: CNT_LOCK_LOSS went from %0d to %0d after the relock", what, lock_losses, value));
  endtask
endclass

// SLIP AFTER A FREQUENCY STEP
// A locked loop meets a 1% step of the channel frequency, more than the
// tracking gains can follow, so it slips until the lock detector drops
// back to acquisition.
class ag_test_slip extends ag_test;
  localparam int RateMbps = 1600;
  localparam int StepPpm = 10000;
  localparam int LockBits = 8000;  // the requirement's lock time
  localparam int SettleBits = 1000;  // locked at least this long before the step
  localparam int Seeds = 4;
  localparam int StepBit = 12000;  // first scenario, later ones a quarter frame on each
  localparam int StepSpread = 483;
  // Bits from the step to the fall of PHASE_LOCK, four frames (timing
  // recovery notes, slip detection).
  localparam int SlipBound = 7728;
  localparam int RelockBits = 8000;  // from the fall to both flags
  localparam int HoldBits = 4000;
  localparam int LateReach = 4000;  // watched past a bound, to report a late event
  localparam int ChannelBits =
      StepBit + (Seeds - 1) * StepSpread + SlipBound + 2 * RelockBits + 2 * LateReach + HoldBits;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("slip", c, a, x, s);
    env.required_covers = '{"locked_beat"};
  endfunction

  virtual task body();
    int failed;
    load_mmse(RateMbps);
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    for (int i = 0; i < Seeds; i++) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        bit passed;
        scenario(seed * 100 + i, StepBit + i * StepSpread, sign * StepPpm, passed);
        if (!passed) failed++;
      end
    end
    env.check(failed == 0, $sformatf("%0d of %0d slip scenarios failed", failed, 2 * Seeds));
  endtask

  task automatic scenario(int unsigned channel_seed, int step_bit, int step_ppm, output bit passed);
    ag_channel_cfg cfg;
    ag_scoreboard board;
    ag_lock_watch watch;
    bit locked;
    longint errors_before;
    longint nolock_at_fall;
    board = env.scoreboard;
    errors_before = board.errors;
    cfg = new(channel_seed, RateMbps, 0);
    cfg.step_bit = step_bit;
    cfg.step_ppm = step_ppm;
    cfg.nbits = ChannelBits;
    board.watch_lock(64'h7FFF_FFFF_FFFF_FFFF);
    env.start_run(cfg, dco_code(RateMbps));
    if (!env.channel.ok) begin
      passed = 1'b0;
      return;
    end
    board.lock_until_fs = env.channel.bit_start_fs(step_bit);
    watch = new(env, cfg.describe());
    watch.check_locked_at(LockBits, step_bit - SettleBits, locked);
    if (!locked) begin
      stop_run();
      passed = 1'b0;
      return;
    end

    // SLIP
    // Sampling instants from the step on, against the channel's own bits.
    board.analysis_on = 1'b1;
    board.clear_analysis(env.channel.bit_start_fs(step_bit));
    watch.arm();
    watch.wait_fall(step_bit + SlipBound + LateReach);
    nolock_at_fall = board.nolock_after;
    check_board_lock_slips({cfg.describe(), ", before the step"}, SettleBits);
    watch.check_fall(step_bit, SlipBound);
    if (watch.fall_bit >= 0) watch.wait_relock(RelockBits, watch.fall_bit + RelockBits + LateReach);
    watch.check_relock(RelockBits);
    board.count_true_errors();
    env.check(board.slips > 0, $sformatf(
              "%s: no sampling instant skipped or repeated a bit between the step and bit %0d",
              cfg.describe(),
              watch.bit_now()
              ));
    if (watch.fall_bit >= 0)
      env.check(board.nolock_after > nolock_at_fall, $sformatf(
                "%s: no beat presented after the fall of PHASE_LOCK carried NOLOCK", cfg.describe()
                ));
    $display("INFO %s: PHASE_LOCK low at bit %0d, both flags at bit %0d, %0d slips from the step",
             cfg.describe(), watch.fall_bit, watch.relock_bit, board.slips);

    // AFTER THE RELOCK
    if (watch.relock_bit >= 0) begin
      board.clear_analysis(env.frontend.channel_time_fs());
      watch.hold(watch.relock_bit + HoldBits);
      env.wait_edges(AG_LAT_S + 4);
      stop_run();
      board.count_true_errors();
      env.check(board.nolock_after == 0, $sformatf(
                "%s: %0d beats with NOLOCK after the relock", cfg.describe(), board.nolock_after));
      env.check(board.bits_counted > HoldBits * 9 / 10, $sformatf(
                "%s: only %0d bits after the relock compared with the true data",
                cfg.describe(),
                board.bits_counted
                ));
      env.check(board.slips == 0, $sformatf(
                "%s: %0d bit slips after the relock", cfg.describe(), board.slips));
      env.check(board.bit_errors * 20 <= board.bits_counted, $sformatf(
                "%s: %0d bit errors in %0d bits after the relock",
                cfg.describe(),
                board.bit_errors,
                board.bits_counted
                ));
      $display("INFO %s: %0d errors in %0d bits after the relock, %0d slips", cfg.describe(),
               board.bit_errors, board.bits_counted, board.slips);
    end else stop_run();
    board.analysis_on = 1'b0;
    passed = (board.errors == errors_before);
  endtask
endclass

// STEADY-STATE TIMING ERROR
class ag_test_timing_rms extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("timing_rms", c, a, x, s);
    env.required_covers = '{"locked_beat"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    longint settle_bits;
    longint measure_bits;
    real rms;
    settle_bits = 20000;
    measure_bits = 80000;
    env.time_limit_fs = 64'd200_000_000_000;
    load_mmse(1600);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = int'(settle_bits + measure_bits + 4000);
    env.scoreboard.timing_from_fs = settle_bits * cfg.bit_fs();
    env.start_run(cfg, 15000);
    while (env.frontend.channel_time_fs() < (settle_bits + measure_bits) * cfg.bit_fs())
      env.wait_edges(64);
    stop_run();
    rms = env.scoreboard.timing_rms();
    $display("INFO timing error over %0d instants: RMS %f T, mean %f T",
             env.scoreboard.timing_samples, rms, env.scoreboard.timing_mean());
    env.check(env.scoreboard.timing_samples >= measure_bits * 9 / 10,
              "too few sampling instants measured");
    env.check(rms <= 0.03, $sformatf("RMS timing error %f T above 0.03 T", rms));
  endtask
endclass

// FIXED LATENCY ACROSS RUNS, RESTARTS AND BACKPRESSURE
// The scoreboard checks the schedule of every beat. This test varies what
// surrounds it.
class ag_test_latency extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("latency", c, a, x, s);
    env.required_covers = '{
        "gap_beat",
        "first_beat_of_run_behind_held_beat",
        "disable_with_held_beat",
        "stall_cycle"
    };
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_rng rng;
    int rates[3] = '{1600, 1200, 800};
    rng = new(seed);
    env.time_limit_fs = 64'd100_000_000_000;
    load_mmse(1600);
    for (int i = 0; i < 9; i++) begin
      cfg = new(seed * 10 + i, rates[i%3], 0);
      cfg.snr_mdb = 22000;
      cfg.nbits = 16000;
      case (i % 3)
        0: env.sink.mode = AG_READY_ALWAYS;
        1: env.sink.mode = AG_READY_RANDOM;
        default: env.sink.mode = AG_READY_BURSTS;
      endcase
      env.sink.low_permille = 100 + rng.below(400);
      cfg.ppm = int'(rng.below(40001)) - 20000;
      env.start_run(cfg, dco_code(rates[i%3]));
      env.wait_edges(200 + rng.below(1500));
      if (i % 2 == 0) begin
        // restart at once, behind a possibly held beat
        env.enable(1'b0);
        env.enable(1'b1);
        env.wait_edges(300 + rng.below(500));
      end
      env.enable(1'b0);
      if (i % 4 == 3) env.wait_edges(rng.below(30));
      else env.drain();
    end
    env.drain();
    env.check(env.scoreboard.checked_beats > 3000, "too few beats compared");
  endtask
endclass

// BACKPRESSURE AND DROPS
class ag_test_backpressure extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("backpressure", c, a, x, s);
    env.required_covers = '{"gap_beat", "gap_count_saturated", "stall_cycle"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    logic [31:0] value;
    env.time_limit_fs = 64'd60_000_000_000;
    load_mmse(1600);
    env.clear_drop_counter();
    env.write_ok(AG_REG_INT_STATUS, 32'hFFFF_FFFF);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 40000;
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 500;
    env.start_run(cfg, 15000);
    env.wait_edges(2000);
    env.sink.mode = AG_READY_BURSTS;
    env.sink.burst_max = 40;
    env.wait_edges(2000);

    // a stall longer than 255 beats saturates COUNT
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(600);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(200);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 900;
    env.wait_edges(1500);
    stop_run();
    env.check_drop_counter("after random backpressure");
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_DROP], $sformatf("INT_STATUS %h has no DROP after drops", value));
    env.check(env.out_monitor.gaps > 100, $sformatf("only %0d gap beats seen", env.out_monitor.gaps
              ));
    env.clear_drop_counter();
    env.read_check(AG_REG_CNT_DROP, 0, "CNT_DROP after clear");
  endtask
endclass

// SHADOW BANK AND COMMIT
class ag_test_commit extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("commit", c, a, x, s);
    env.required_covers = '{
        "commit_moved_to_gap_beat",
        "first_beat_of_run_behind_held_beat",
        "disable_with_held_beat",
        "commit_under_traffic",
        "commit_beat",
        "commit_refused_while_pending",
        "stall_cycle",
        "live_commit_word",
        "live_coefficients_adapted",
        "live_levels_adapted"
    };
  endfunction

  task write_coefficients(int scale_percent, output int errors);
    ag_apb_status_e status;
    errors = 0;
    for (int i = 0; i < AG_NTAP; i++) begin
      longint value;
      value = ag_regs_mirror::signed_field(env.regs.committed[AG_REG_COEF0+4*i], AG_COEF_W);
      value = (value * scale_percent) / 100;
      env.write(AG_REG_COEF0 + 12'(4 * i), 32'(value) & 32'h3FF, status);
      if (status != AG_APB_OK) errors++;
    end
  endtask

  // COMMIT OF A DROPPED BEAT
  // tready goes low before the COMMIT write and stays low until the marked
  // beat has reached ag_out, so the marked beat is dropped behind a held
  // beat of an earlier word and its COMMIT must ride on the next beat.
  task commit_on_dropped_beat();
    ag_scoreboard board;
    ag_beat_t moved;
    ag_apb_status_e status;
    logic [31:0] value;
    longint moved_before;
    longint marked_edge;
    longint arrival_edge;
    int errors;
    board = env.scoreboard;

    // Beats of earlier commits are checked first, so only this one counts.
    board.flush();
    moved_before = board.moved_commits;
    write_coefficients(100, errors);
    env.check(errors == 0, "shadow writes before the dropped-beat COMMIT failed");
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_COMMIT);
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(4);
    env.commit(4'b0001, status);
    env.check(status == AG_APB_OK, "COMMIT before a dropped beat failed");
    if (status != AG_APB_OK) return;

    // the marked beat reaches ag_out AG_LAT_S edges after its capture edge
    marked_edge  = board.run_first_edge[board.run] + env.commit_word;
    arrival_edge = marked_edge + AG_LAT_S;
    while (env.frontend.clock_edge <= arrival_edge) env.wait_edges(1);
    env.check(axis_held(), "no beat held while the marked beat reached ag_out");
    env.sink.mode = AG_READY_ALWAYS;

    // held beat accepted at arrival + 2, the next beat is presented from there
    while (env.frontend.clock_edge < arrival_edge + 2) env.wait_edges(1);
    @(negedge env.core_vif.clk);
    env.check(
        env.axis_vif.tvalid && env.axis_vif.tuser[AG_TU_COMMIT] && env.axis_vif.tuser[AG_TU_GAP],
        $sformatf(
        "beat after the dropped marked beat: tvalid %0d tuser %h, expected COMMIT and GAP",
        env.axis_vif.tvalid,
        env.axis_vif.tuser
        ));
    env.wait_edges(2);
    board.flush();
    env.check(board.moved_commits == moved_before + 1, $sformatf(
              "model marker of word %0d not seen on a dropped beat (%0d moved commits)",
              env.commit_word,
              board.moved_commits - moved_before
              ));
    moved = board.moved_commit_beat;
    if (board.moved_commits > moved_before)
      env.check(
          moved.capture == marked_edge + 2 && moved.tuser[AG_TU_COMMIT] &&
                moved.tuser[AG_TU_GAP] &&
                moved.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W] == 8'(board.moved_commit_count),
          $sformatf(
          "COMMIT of word %0d moved to beat of edge %0d, tuser %h, expected edge %0d COUNT %0d",
          env.commit_word,
          moved.capture,
          moved.tuser,
          marked_edge + 2,
          board.moved_commit_count
          ));

    env.read_ok(AG_REG_COMMIT_STATUS, value);
    env.check(!value[AG_CS_PENDING], $sformatf(
              "COMMIT_STATUS %h after the marked beat was dropped", value));
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_COMMIT], "INT_STATUS.COMMIT not set after the marked beat was dropped");
  endtask

  function bit axis_held();
    return env.axis_vif.tvalid && !env.axis_vif.tready;
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    int errors;
    env.time_limit_fs = 64'd200_000_000_000;
    load_mmse(800);

    // slow core clock and fast APB, so a commit stays pending for several accesses
    env.apb.set_frequency_mhz(500);
    env.apb.max_idle = 0;
    cfg = new(seed, 800, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 60000;
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 200;
    env.start_run(cfg, dco_code(800));
    env.wait_edges(800);

    // SWAP UNDER TRAFFIC
    write_coefficients(90, errors);
    env.check(errors == 0, "shadow writes while idle failed");
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_COMMIT);
    env.commit(4'b0001, status);
    env.check(status == AG_APB_OK, "COMMIT under traffic failed");
    env.wait_edges(100);
    env.read_ok(AG_REG_COMMIT_STATUS, value);
    env.check(!value[AG_CS_PENDING] && value[AG_CS_MASK+:4] == 4'b0001, $sformatf(
              "COMMIT_STATUS %h after the swap", value));
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_COMMIT], "INT_STATUS.COMMIT not set after a commit");

    // BACK TO BACK, second one while pending
    write_coefficients(95, errors);
    env.commit(4'b0011, status, 1'b0);
    env.check(status == AG_APB_OK, "first of two COMMITs failed");
    begin
      ag_apb_status_e second;
      logic [31:0] unused;
      env.apb.access(1'b1, AG_REG_COMMIT, 32'h1, 4'hF, unused, second);
      env.check(second == AG_APB_SLVERR, $sformatf(
                "second COMMIT while pending ended %s", second.name()));
      if (second == AG_APB_SLVERR) ag_cover::hit("commit_refused_while_pending");
      env.apb.access(1'b1, AG_REG_COEF0, 32'h5, 4'hF, unused, second);
      env.check(second == AG_APB_SLVERR, $sformatf(
                "shadow write while pending ended %s", second.name()));
    end
    env.resolve_commit();
    env.wait_edges(200);

    commit_on_dropped_beat();
    env.sink.mode = AG_READY_RANDOM;
    env.wait_edges(200);

    // DISABLE WHILE PENDING
    write_coefficients(105, errors);
    env.commit(4'b0001, status, 1'b0);
    env.enable(1'b0);
    env.resolve_commit();
    env.read_ok(AG_REG_COMMIT_STATUS, value);
    env.check(!value[AG_CS_PENDING], $sformatf("PENDING still set after disable: %h", value));
    env.write_ok(AG_REG_COEF0 + 4, 32'h3);  // accepted again
    env.drain();

    // HALF-WRITTEN SHADOW BANK, the run starts from the committed set
    write_coefficients(70, errors);
    env.write_ok(AG_REG_LEVEL0 + 8, 32'h10);
    env.enable(1'b1);
    env.wait_edges(1000);

    // COMMIT WHILE DISABLED
    stop_run();
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_COMMIT);
    write_coefficients(100, errors);
    env.commit(4'b0001, status);
    env.check(status == AG_APB_OK, "COMMIT while disabled failed");
    env.read_ok(AG_REG_COMMIT_STATUS, value);
    env.check(!value[AG_CS_PENDING], "PENDING set by a COMMIT while disabled");
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_COMMIT], "INT_STATUS.COMMIT not set by a COMMIT while disabled");
    env.enable(1'b1);
    env.wait_edges(800);

    // MASK ZERO
    env.commit(4'b0000, status);
    env.check(status == AG_APB_OK, "COMMIT with mask zero failed");
    env.wait_edges(400);

    // DISABLE WHILE TREADY IS LOW, the held beat stays until accepted
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(40);
    env.enable(1'b0);
    env.wait_edges(60);
    env.enable(1'b1);
    env.wait_edges(80);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(400);
    stop_run();
  endtask
endclass

// COMMIT DURING A DEFECT, BLANK BURST AND RELOCK
class ag_test_blank extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("blank", c, a, x, s);
    env.required_covers = '{"commit_under_traffic", "commit_beat", "defect_beat"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    longint blank_start;
    longint blank_end;
    bit defect_seen;
    env.time_limit_fs = 64'd100_000_000_000;
    load_mmse(1600);
    blank_start = 12000;
    blank_end = blank_start + 2000;
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 20000;
    cfg.blank_start = int'(blank_start);
    cfg.blank_length = 2000;
    cfg.nbits = int'(blank_end + 12000);
    env.scoreboard.analysis_on = 1'b1;
    env.scoreboard.clear_analysis((blank_end + 8000) * cfg.bit_fs());
    cfg.ppm = 20000;
    env.start_run(cfg, dco_code(1600));

    // into the burst, then a commit while the defect is active
    while (env.frontend.channel_time_fs() < (blank_start + 600) * cfg.bit_fs()) env.wait_edges(16);
    defect_seen = 1'b0;
    for (int i = 0; i < 8 && !defect_seen; i++) begin
      env.read_ok(AG_REG_STATUS, value);
      defect_seen = value[AG_ST_DEFECT];
    end
    env.check(defect_seen, "STATUS.DEFECT never set in the blank burst");
    env.commit(4'b0100, status);
    env.check(status == AG_APB_OK, "COMMIT during a defect failed");

    while (env.frontend.channel_time_fs() < (blank_end + 8000) * cfg.bit_fs()) env.wait_edges(16);
    env.read_ok(AG_REG_STATUS, value);
    env.check(value[AG_ST_PHASE_LOCK] && !value[AG_ST_DEFECT], $sformatf(
              "STATUS %h 8000 bits after the blank burst", value));
    while (env.frontend.channel_time_fs() < (blank_end + 10000) * cfg.bit_fs()) env.wait_edges(16);
    env.wait_edges(AG_LAT_S + 4);
    stop_run();
    env.scoreboard.count_true_errors();
    env.check(env.scoreboard.nolock_after == 0, $sformatf(
              "%0d beats with NOLOCK after relock time", env.scoreboard.nolock_after));
    env.check(env.scoreboard.defect_beats > 0, "no beat carried DEFECT in the blank burst");
    env.check(
        env.scoreboard.slips == 0 && env.scoreboard.bit_errors * 20 <= env.scoreboard.bits_counted
              && env.scoreboard.bits_counted > 1500,
        $sformatf(
        "after relock: %0d errors in %0d bits, %0d slips",
        env.scoreboard.bit_errors,
        env.scoreboard.bits_counted,
        env.scoreboard.slips
        ));
  endtask
endclass

// EXTREME ASYMMETRY
class ag_test_asym extends ag_test_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1600);
    name = "asym";
    env.required_covers = '{"locked_beat", "live_coefficients_adapted", "live_levels_adapted"};
  endfunction

  virtual task body();
    int failed;
    bit passed;
    load_mmse(rate_mbps);
    env.time_limit_fs = 64'd400_000_000_000;
    failed = 0;
    for (int i = 0; i < 4; i++) begin
      // the extreme case and its mirror, each from both offsets
      scenario(seed * 100 + i, (i % 2) ? 40000 : -40000, (i < 2) ? 250000 : -250000,
               (i < 2) ? 200000 : -200000, passed);
      if (!passed) failed++;
    end
    $display("INFO %0d of 4 asymmetry scenarios failed", failed);
  endtask
endclass

// RESET OF EACH DOMAIN ALONE
class ag_test_reset extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("reset", c, a, x, s);
    env.required_covers = '{
        "core_reset_in_run",
        "core_reset_access_in_flight_pclk_100",
        "core_reset_access_in_flight_pclk_600",
        "first_access_after_core_reset_ok|first_access_after_core_reset_error",
        "short_reset_write_ok|short_reset_write_error",
        "apb_abandoned_by_presetn",
        "stall_cycle",
        "live_run_start",
        "live_coefficients_adapted",
        "live_levels_adapted"
    };
  endfunction

  // every register back at its reset value
  task check_reset_values(string what);
    env.read_check(AG_REG_CTRL, 0, what);
    env.read_check(AG_REG_DCO_INIT, 32'(AG_DCO_INIT_RESET), what);
    env.read_check(AG_REG_TARGET, 32'(AG_TARGET_RESET), what);
    env.read_check(AG_REG_COEF0 + 4 * AG_COEF_CENTER, 32'(AG_COEF_CENTER_RESET), what);
    env.read_check(AG_REG_COEF0, 0, what);
    env.read_check(AG_REG_LOOP_GAIN, 32'(AG_LOOP_GAIN_RESET), what);
    env.read_check(AG_REG_COMMIT_STATUS, 0, what);
    env.read_check(AG_REG_CNT_DROP, 0, what);
    env.read_check(AG_REG_CNT_SYNC_MISS, 0, what);
    env.read_check(AG_REG_LOCK_WORDS, 0, what);
    env.read_check(AG_REG_SNAP_STATUS, 0, what);
    env.read_check(AG_REG_INT_ENABLE, 0, what);
  endtask

  // Waits until the bridge answers again after a core reset.
  task wait_ready();
    logic [31:0] value;
    ag_apb_status_e status;
    for (int i = 0; i < 50; i++) begin
      env.read(AG_REG_ID, value, status);
      if (status == AG_APB_OK) return;
    end
    env.check(1'b0, "bridge never answered after the core reset");
  endtask

  // Core reset in mid-traffic with a write in flight, then a write in the
  // first pclk cycle after the reset ends.
  task core_reset_case(int pclk_mhz);
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    ag_apb_status_e first;
    logic [31:0] value;
    logic [31:0] unused;
    env.apb.set_frequency_mhz(pclk_mhz);
    cfg = new(seed + pclk_mhz, 1600, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 20000;
    env.sink.mode = AG_READY_RANDOM;
    env.start_run(cfg, 15000);
    env.write_ok(AG_REG_INT_ENABLE, 32'h1F);
    env.wait_edges(600);
    fork
      env.apb.access(1'b1, AG_REG_INT_ENABLE, 32'h3, 4'hF, unused, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        @(env.apb.fall);
        env.core_reset(20_000_000);
      end
    join
    // Either outcome is legal. The write must leave no effect, which the
    // reset values below show.
    env.check(status == AG_APB_SLVERR || status == AG_APB_OK, $sformatf(
              "write in flight across rst_n ended %s at %0d MHz", status.name(), pclk_mhz));
    ag_cover::hit($sformatf("core_reset_access_in_flight_pclk_%0d", pclk_mhz));
    env.check(!env.core_vif.adc_en && !env.axis_vif.tvalid && !env.core_vif.irq,
              "adc_en, tvalid or irq high after rst_n");
    env.check(env.core_vif.dco_word == 15000, "dco_word not 15000 after rst_n");

    // first cycle after the reset: either outcome, and it is consistent
    env.apb.max_idle = 0;
    @(env.apb.fall);
    env.write(AG_REG_DCO_INIT, 32'd9000, first);
    env.apb.max_idle = 3;
    ag_cover::hit(
        first == AG_APB_OK ? "first_access_after_core_reset_ok"
                                     : "first_access_after_core_reset_error");
    wait_ready();
    env.read_ok(AG_REG_DCO_INIT, value);
    if (first == AG_APB_OK) begin
      env.check(value == 9000, $sformatf("write after rst_n ended OK but DCO_INIT reads %0d", value
                ));
      env.write_ok(AG_REG_DCO_INIT, 32'(AG_DCO_INIT_RESET));
    end else begin
      env.check(first == AG_APB_SLVERR, $sformatf("write after rst_n ended %s", first.name()));
      env.check(value == 32'(AG_DCO_INIT_RESET), $sformatf(
                "write after rst_n ended SLVERR but DCO_INIT reads %0d", value));
    end
    check_reset_values($sformatf("after rst_n at %0d MHz", pclk_mhz));
    env.wait_edges(AG_LAT_S + 8);
  endtask

  // APB reset in mid-traffic: the stream must not notice.
  task apb_reset_case(int pclk_mhz);
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    logic [31:0] unused;
    longint resets_before;
    env.apb.set_frequency_mhz(pclk_mhz);
    cfg = new(seed + 7 * pclk_mhz, 1600, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 20000;
    env.sink.mode = AG_READY_BURSTS;
    env.start_run(cfg, 15000);
    // past the reported lock near bit 6,000, so that the reset meets the
    // adapting loops
    env.wait_edges(1700);
    resets_before = env.in_monitor.resets;
    fork
      env.apb.access(1'b1, AG_REG_COEF0 + 4, 32'h22, 4'hF, unused, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        @(env.apb.fall);
        env.apb_reset(30_000_000);
      end
    join
    env.check(status == AG_APB_ABANDONED, "access across presetn was not abandoned");
    env.apb.max_idle = 0;
    @(env.apb.fall);
    env.read(AG_REG_ID, value, status);
    env.apb.max_idle = 3;
    env.check(status == AG_APB_OK && value == AG_ID_VALUE, $sformatf(
              "first access after presetn ended %s with %h", status.name(), value));
    env.read_ok(AG_REG_COEF0 + 4, value);
    env.check(value == 32'h22 || value == env.regs.shadow[AG_REG_COEF0+4], $sformatf(
              "abandoned shadow write left %h", value));
    env.regs.shadow[AG_REG_COEF0+4] = value;
    env.read_ok(AG_REG_CTRL, value);
    env.check(value == 1, "CTRL lost by presetn");
    env.wait_edges(800);
    env.check(env.in_monitor.resets == resets_before, "the core saw a reset");
    stop_run();
  endtask

  // A request left high across a short core reset is not performed.
  task short_reset_case();
    ag_apb_status_e status;
    logic [31:0] unused;
    logic [31:0] value;
    env.apb.set_frequency_mhz(50);
    fork
      env.write(AG_REG_DCO_INIT, 32'd12345, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        #(3_000_000);
        env.core_reset(3_000_000);
      end
    join
    env.check(status == AG_APB_SLVERR || status == AG_APB_OK, $sformatf(
              "write across a 3 ns rst_n ended %s", status.name()));
    ag_cover::hit(status == AG_APB_OK ? "short_reset_write_ok" : "short_reset_write_error");
    wait_ready();
    env.read_ok(AG_REG_DCO_INIT, value);
    env.check(value == 32'(AG_DCO_INIT_RESET), $sformatf("DCO_INIT %0d after a short reset", value
              ));
    env.wait_edges(20);
    env.check(env.core_vif.dco_word == 15000, "dco_word moved after a short reset");
  endtask

  virtual task body();
    env.time_limit_fs = 64'd100_000_000_000;
    load_mmse(1600);
    core_reset_case(100);
    load_mmse(1600);
    core_reset_case(600);
    load_mmse(1600);
    apb_reset_case(100);
    apb_reset_case(600);
    short_reset_case();
  endtask
endclass

// EVERY ERROR RESPONSE
class ag_test_apb_errors extends ag_test;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("apb_errors", c, a, x, s);
    env.required_covers = '{"apb_read_error", "apb_write_error"};
  endfunction

  task expect_error(bit write, logic [11:0] address, string what);
    ag_apb_status_e status;
    logic [31:0] value;
    env.apb.access(write, address, 32'hA5A5_5A5A, 4'hF, value, status);
    env.check(status == AG_APB_SLVERR, $sformatf("%s at %h ended %s", what, address, status.name()
              ));
    env.check(value == 0, $sformatf("%s at %h returned data %h", what, address, value));
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    logic [31:0] unused;
    logic [11:0] unmapped[8] = '{
        12'h00C,
        12'h028,
        12'h068,
        12'h130,
        12'h2C0,
        12'h32C,
        12'h3AC,
        12'hFFC
    };
    env.time_limit_fs = 64'd40_000_000_000;

    // IDENTIFICATION
    env.read_check(AG_REG_ID, AG_ID_VALUE, "ID");
    env.read_check(AG_REG_VERSION, AG_VERSION_VALUE, "VERSION");
    env.read_check(AG_REG_HWCFG, (32'd16 << 20) | (32'd11 << 12) | (32'd4 << 8), "HWCFG");

    // RESET VALUES of the static and shadow registers
    foreach (env.regs.static_value[address])
      env.read_check(12'(address), env.regs.static_value[address], "reset value");
    foreach (env.regs.shadow[address])
      env.read_check(12'(address), env.regs.shadow[address], "reset value");
    env.read_check(AG_REG_CTRL, 0, "reset value");
    env.read_check(AG_REG_COMMIT_STATUS, 0, "reset value");
    env.read_check(AG_REG_STATUS, 0, "reset value");
    env.read_check(AG_REG_INT_STATUS, 0, "reset value");
    env.read_check(AG_REG_LOCK_WORDS, 0, "reset value");
    env.read_check(AG_REG_QUAL_SUM, 0, "reset value");
    env.read_check(AG_REG_QUAL_COUNT, 0, "reset value");
    env.read_check(AG_REG_SNAP_STATUS, 0, "reset value");
    env.read_check(AG_REG_SNAP_WORD, 0, "reset value");

    // UNMAPPED AND MISALIGNED
    foreach (unmapped[i]) begin
      expect_error(1'b0, unmapped[i], "read of an unmapped address");
      expect_error(1'b1, unmapped[i], "write of an unmapped address");
    end
    expect_error(1'b1, AG_REG_DCO_INIT + 1, "misaligned write");
    expect_error(1'b0, AG_REG_DCO_INIT + 2, "misaligned read");
    env.read_check(AG_REG_DCO_INIT, 32'(AG_DCO_INIT_RESET), "DCO_INIT after a misaligned write");

    // STATUS WRITES
    expect_error(1'b1, AG_REG_ID, "write of a status register");
    expect_error(1'b1, AG_REG_STATUS, "write of a status register");
    expect_error(1'b1, AG_REG_COMMIT_STATUS, "write of a status register");
    expect_error(1'b1, AG_REG_WORD_COUNT, "write of a status register");
    expect_error(1'b1, AG_REG_LOCK_WORDS, "write of a status register");
    expect_error(1'b1, AG_REG_QUAL_SUM, "write of a status register");
    expect_error(1'b1, AG_REG_SNAP_STATUS, "write of a status register");
    expect_error(1'b1, AG_REG_SNAP_WORD, "write of a status register");
    expect_error(1'b1, AG_REG_SNAP_COEF0, "write of a status register");
    env.read_check(AG_REG_ID, AG_ID_VALUE, "ID after a write");

    // READS OF WRITE-ONLY COMMANDS
    env.read_check(AG_REG_COMMIT, 0, "COMMIT read");
    env.read_check(AG_REG_CNT_CLEAR, 0, "CNT_CLEAR read");
    env.read_check(AG_REG_SNAP_CTRL, 0, "SNAP_CTRL read");

    // COUNTERS are written like any read-write register
    env.write_ok(AG_REG_CNT_DROP, 32'h1234_5678);
    env.read_check(AG_REG_CNT_DROP, 32'h1234_5678, "counter write");
    env.write(AG_REG_CNT_LOCK_LOSS, 32'hFFFF_FFFF, status, 4'b1000);
    env.read_check(AG_REG_CNT_LOCK_LOSS, 32'hFF00_0000, "strobed counter write");
    env.write_ok(AG_REG_CNT_CLEAR, 32'h1F);
    env.read_check(AG_REG_CNT_DROP, 0, "counter after CNT_CLEAR");

    // BYTE STROBES
    env.write(AG_REG_DEFECT_TIME, 32'h1122_3344, status, 4'b0101);
    env.check(status == AG_APB_OK, "strobed write failed");
    env.read_check(AG_REG_DEFECT_TIME, env.regs.static_value[AG_REG_DEFECT_TIME], "strobed write");
    env.write(AG_REG_COEF0 + 8, 32'hFFFF_FF80, status, 4'b0010);
    env.read_check(AG_REG_COEF0 + 8, env.regs.shadow[AG_REG_COEF0+8], "strobed shadow write");
    env.write_ok(AG_REG_DEFECT_TIME, 32'(AG_DEFECT_TIME_RESET));

    // STATIC WHILE ENABLED
    load_mmse(1600);
    cfg = new(seed, 1600, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 10000;
    env.start_run(cfg, 15000);
    env.wait_edges(100);
    expect_error(1'b1, AG_REG_DCO_INIT, "static write while enabled");
    expect_error(1'b1, AG_REG_TARGET, "static write while enabled");
    expect_error(1'b1, AG_REG_PREFILTER, "static write while enabled");
    expect_error(1'b1, AG_REG_QUAL_WINDOW, "static write while enabled");
    env.read_check(AG_REG_DCO_INIT, 32'(15000), "DCO_INIT after a refused write");
    stop_run();

    // CORE NOT READY
    env.core_vif.rst_n = 1'b0;
    env.apb.access(1'b0, AG_REG_ID, '0, 4'h0, value, status);
    env.check(status == AG_APB_SLVERR, $sformatf("read while in core reset ended %s", status.name()
              ));
    env.write(AG_REG_DCO_INIT, 32'd7000, status);
    env.check(status == AG_APB_SLVERR, $sformatf("write while in core reset ended %s", status.name()
              ));
    env.core_vif.rst_n = 1'b1;
    env.regs.reset();
    for (int i = 0; i < 40; i++) begin
      env.read(AG_REG_ID, value, status);
      if (status == AG_APB_OK) break;
    end
    env.read_check(AG_REG_DCO_INIT, 32'(AG_DCO_INIT_RESET), "DCO_INIT after a write in reset");
  endtask
endclass

// REGISTER MAP AGAINST THE REGISTER MODEL
// Addresses, responses and read data all come from the model through the
// bridge, so a fault in the register header cannot move the expectation
// along with the design.
typedef struct {
  bit          write;
  logic [11:0] address;
  logic [31:0] data;
  logic [3:0]  strobe;
} ag_reg_access_t;

class ag_test_regmap extends ag_test;
  localparam int MapWords = 1024;
  localparam int Offsets = 3;  // misaligned byte offsets of a word
  localparam int Patterns = 3;  // all ones, all zeros, a random word
  localparam int StrobeKinds = 2;  // every byte, random bytes

  ag_rng                 rng;
  logic           [11:0] mapped          [$];
  logic           [11:0] writable        [$];
  logic           [31:0] start_bits[int];
  bit                    in_map[int];
  ag_reg_access_t        accesses        [$];
  string                 pass_names      [$];
  int                    pass_first      [$];
  longint                pass_compared   [$];
  longint                pass_mismatches [$];

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name);
    super.new(test_name, c, a, x, s);
    rng = new(64'(s) * 7 + 5);
    env.required_covers = '{
        "regmap_unmapped",
        "regmap_misaligned",
        "regmap_write_refused",
        "regmap_partial_strobe"
    };
  endfunction

  function int variant();
    return ag_build::variant_a() ? 1 : 0;
  endfunction

  // MAP OF THE MODEL
  function bit load_map();
    ag_vec_t result;
    bit ok;
    result = ag_py::call("reg_map", '{variant()}, ok);
    env.check(ok && result.size() > 0 && result.size() % 3 == 0,
              "register map of the model not available");
    if (!ok || result.size() == 0 || result.size() % 3 != 0) return 1'b0;
    for (int i = 0; i < result.size(); i += 3) begin
      logic [11:0] address;
      address = 12'(result[i]);
      mapped.push_back(address);
      in_map[address] = 1'b1;
      start_bits[address] = 32'(result[i+2]);
      if (result[i+1] != 0) writable.push_back(address);
    end
    return 1'b1;
  endfunction

  // SEQUENCE
  function void add(bit write, logic [11:0] address, logic [31:0] data = '0,
                    logic [3:0] strobe = 4'h0);
    ag_reg_access_t access;
    logic [31:0] held_low;
    held_low = start_bits.exists(address & 12'hFFC) ? start_bits[address&12'hFFC] : '0;
    access.write = write;
    access.address = address;
    access.data = write ? data & ~held_low : '0;
    access.strobe = write ? strobe : 4'h0;
    accesses.push_back(access);
  endfunction

  function void start_pass(string what);
    pass_names.push_back(what);
    pass_first.push_back(accesses.size());
    pass_compared.push_back(0);
    pass_mismatches.push_back(0);
  endfunction

  function void plan();
    start_pass("reset map");
    for (int i = 0; i < MapWords; i++) add(1'b0, 12'(4 * i));

    start_pass("misaligned");
    foreach (mapped[i]) begin
      for (int offset = 1; offset <= Offsets; offset++) begin
        add(1'b0, mapped[i] + 12'(offset));
        add(1'b1, mapped[i] + 12'(offset), 32'(rng.next()), 4'hF);
      end
      add(1'b0, mapped[i]);
    end

    // Each round visits every register in an order of its own, so commands,
    // W1C bits and the snapshot copy meet different states. The model
    // refuses the writes of status registers.
    start_pass("patterns");
    for (int pattern = 0; pattern < Patterns; pattern++)
    for (int kind = 0; kind < StrobeKinds; kind++) begin
      logic [11:0] order[$];
      order = mapped;
      for (int i = order.size() - 1; i > 0; i--) begin
        int j;
        logic [11:0] swap;
        j = int'(rng.below(i + 1));
        swap = order[i];
        order[i] = order[j];
        order[j] = swap;
      end
      foreach (order[i]) begin
        logic [31:0] data;
        data = (pattern == 0) ? '1 : (pattern == 1) ? '0 : 32'(rng.next());
        add(1'b1, order[i], data, (kind == 0) ? 4'hF : 4'(rng.below(16)));
        add(1'b0, order[i]);
      end
    end

    start_pass("final map");
    for (int i = 0; i < MapWords; i++) add(1'b0, 12'(4 * i));
  endfunction

  function int pass_of(int index);
    int pass;
    pass = 0;
    while (pass + 1 < pass_first.size() && index >= pass_first[pass+1]) pass++;
    return pass;
  endfunction

  task wait_ready();
    logic [31:0] value;
    ag_apb_status_e status;
    for (int i = 0; i < 50; i++) begin
      env.read(mapped[0], value, status);
      if (status == AG_APB_OK) return;
    end
    env.check(1'b0, "the bridge never saw the core ready after reset");
  endtask

  // COMPARISON ACCESS BY ACCESS
  task perform(ag_vec_t expected);
    foreach (accesses[i]) begin
      ag_reg_access_t access;
      ag_apb_status_e status;
      logic [31:0] data;
      logic [31:0] expected_data;
      bit expected_error;
      ag_apb_status_e expected_status;
      int pass;
      string what;
      access = accesses[i];
      expected_data = 32'(expected[2*i]);
      expected_error = expected[2*i+1] != 0;
      expected_status = expected_error ? AG_APB_SLVERR : AG_APB_OK;
      pass = pass_of(i);
      data = '0;
      if (access.write) env.write(access.address, access.data, status, access.strobe);
      else env.read(access.address, data, status);
      pass_compared[pass]++;
      if (status != expected_status || data != expected_data) begin
        pass_mismatches[pass]++;
        if (access.write)
          what = $sformatf(
              "write of %h to %h strobe %b", access.data, access.address, access.strobe
          );
        else what = $sformatf("read at %h", access.address);
        env.check(1'b0, $sformatf(
                  "%s, access %0d: %s ended %s with %h, the model gives %s with %h",
                  pass_names[pass],
                  i,
                  what,
                  status.name(),
                  data,
                  expected_status.name(),
                  expected_data
                  ));
        continue;
      end
      env.checks++;

      // OUTCOMES REACHED
      if (expected_error && access.address[1:0] != 2'b00) ag_cover::hit("regmap_misaligned");
      else if (expected_error && !in_map.exists(access.address)) ag_cover::hit("regmap_unmapped");
      else if (expected_error && access.write) ag_cover::hit("regmap_write_refused");
      if (!expected_error && access.write && access.strobe != 4'h0 && access.strobe != 4'hF)
        ag_cover::hit("regmap_partial_strobe");
    end
  endtask

  virtual task body();
    ag_vec_t args;
    ag_vec_t expected;
    bit ok;
    env.time_limit_fs = 64'd2_000_000_000_000;
    env.check(ag_build::variant_a() == (name.substr(0, 2) == "va_"), $sformatf(
              "%s runs on the binary of the other variant", name));
    if (!load_map()) return;
    plan();

    // EXPECTED OUTCOMES OF THE SEQUENCE
    args = '{variant()};
    foreach (accesses[i]) begin
      args.push_back(accesses[i].write);
      args.push_back(accesses[i].address);
      args.push_back(accesses[i].data);
      args.push_back(accesses[i].strobe);
    end
    expected = ag_py::call("reg_sequence", args, ok);
    env.check(
        ok && expected.size() == 2 * accesses.size(), $sformatf(
        "register model answered %0d values for %0d accesses", expected.size(), accesses.size()));
    if (!ok || expected.size() != 2 * accesses.size()) return;

    wait_ready();
    perform(expected);

    foreach (pass_compared[i])
      $display(
          "INFO %s: %s, %0d accesses compared, %0d mismatches",
          name,
          pass_names[i],
          pass_compared[i],
          pass_mismatches[i]
      );
    env.check(writable.size() > 0 && writable.size() < mapped.size(), $sformatf(
              "model map has %0d registers, %0d writable", mapped.size(), writable.size()));
  endtask
endclass

// CORE RESET AGAINST THE APB ANSWER
// clk runs at 2.35 ns rising at 1,175 + 2,350k ps, and pclk at 100 MHz
// rises at 4,575 + 10,000k ps until its frequency first changes.
class ag_test_apb_reset_race extends ag_test;
  localparam longint ClkSampleFs = 587_500;
  localparam longint ClkFirstFs = 1_175_000;
  localparam longint PclkFirstFs = 4_575_000;
  localparam logic [31:0] Pattern = 32'h0A5;
  localparam longint LowFs[3] = '{2_000_000, 500_000, 6_000_000};
  localparam int Gaps = 13;  // placements of the write after the read

  int trials;
  int outcomes[string];

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("apb_reset_race", c, a, x, s);
    env.required_covers = '{
        "apb_reset_race_read_ok",
        "apb_reset_race_read_error",
        "apb_reset_race_write_ok",
        "apb_reset_race_write_error"
    };
  endfunction

  virtual function void configure();
    env.frontend.fixed_sample_fs = ClkSampleFs;
    env.frontend.first_edge_fs = ClkFirstFs;
    env.apb.first_rise_fs = PclkFirstFs;
  endfunction

  task wait_ready();
    logic [31:0] value;
    ag_apb_status_e status;
    for (int i = 0; i < 50; i++) begin
      env.read(AG_REG_ID, value, status);
      if (status == AG_APB_OK) return;
    end
    env.check(1'b0, "bridge never answered after the core reset");
  endtask

  function void count(string name);
    ag_cover::hit(name);
    if (outcomes.exists(name)) outcomes[name]++;
    else outcomes[name] = 1;
  endfunction

  // A read of ID with rst_n low for low_fs, from delay_fs after the pclk
  // edge at which the bridge's acknowledge synchronizer takes the
  // acknowledge, or after the request rises. A write follows, up to four
  // pclk cycles after the core shows ready for gap below 5, else gap - 5
  // cycles after the read.
  task trial(bit from_ack, longint delay_fs, longint low_fs, int gap);
    logic [31:0] value;
    logic [31:0] readback;
    ag_apb_status_e status;
    ag_apb_status_e first;
    string where;
    wait_ready();
    fork
      env.read(AG_REG_ID, value, status);
      begin
        wait (ag_probe::vif.apb_req);
        if (from_ack) begin
          wait (ag_probe::vif.regs_ack);
          @(env.apb.rise);
        end
        #(delay_fs);
        env.core_reset(low_fs);
      end
    join
    trials++;
    where = $sformatf(
        "rst_n %0d fs after the %s for %0d fs",
        delay_fs,
        from_ack ? "acknowledge edge" : "request",
        low_fs
    );

    // READ OUTCOME
    if (status == AG_APB_OK) begin
      env.check(value == AG_ID_VALUE, $sformatf("read of ID returned %h with %s", value, where));
      count("apb_reset_race_read_ok");
    end else begin
      env.check(status == AG_APB_SLVERR && value == 0, $sformatf(
                "read of ID ended %s with %h, %s", status.name(), value, where));
      count("apb_reset_race_read_error");
    end

    // FIRST ACCESS AFTER THE READ
    env.apb.max_idle = 0;
    if (gap < 5) wait (ag_probe::vif.regs_core_ready);
    repeat ((gap < 5 ? gap : gap - 5) + 1) @(env.apb.fall);
    env.write(AG_REG_INT_ENABLE, Pattern, first);
    env.apb.max_idle = 3;
    wait_ready();
    env.read_ok(AG_REG_INT_ENABLE, readback);
    if (first == AG_APB_OK) begin
      env.check(readback == Pattern, $sformatf(
                "write after the read ended OK, INT_ENABLE reads %h, %s", readback, where));
      count("apb_reset_race_write_ok");
    end else begin
      env.check(
          first == AG_APB_SLVERR && readback == 0, $sformatf(
          "write after the read ended %s, INT_ENABLE reads %h, %s", first.name(), readback, where));
      count("apb_reset_race_write_error");
    end
  endtask

  task sweep(string what, bit from_ack, longint span_fs, longint step_fs, bit vary_low);
    int index;
    int earlier[string];
    earlier = outcomes;
    index   = 0;
    for (longint delay = 0; delay < span_fs; delay += step_fs) begin
      trial(from_ack, delay, vary_low ? LowFs[index%3] : LowFs[0], index % Gaps);
      index++;
    end
    $display("INFO %s: %0d trials, reads ok %0d, error %0d, writes ok %0d, error %0d", what, index,
             outcomes["apb_reset_race_read_ok"] - earlier["apb_reset_race_read_ok"],
             outcomes["apb_reset_race_read_error"] - earlier["apb_reset_race_read_error"],
             outcomes["apb_reset_race_write_ok"] - earlier["apb_reset_race_write_ok"],
             outcomes["apb_reset_race_write_error"] - earlier["apb_reset_race_write_error"]);
  endtask

  virtual task body();
    env.time_limit_fs = 64'd2_000_000_000_000;
    outcomes["apb_reset_race_read_ok"] = 0;
    outcomes["apb_reset_race_read_error"] = 0;
    outcomes["apb_reset_race_write_ok"] = 0;
    outcomes["apb_reset_race_write_error"] = 0;

    // pclk slower than clk
    trial(1'b1, 2_000_000, 2_000_000, 0);
    sweep("pclk 100 MHz, from the acknowledge edge", 1'b1, 30_000_000, 100_000, 1'b0);
    sweep("pclk 100 MHz, from the request", 1'b0, 60_000_000, 250_000, 1'b1);

    // pclk faster than clk
    env.apb.set_frequency_mhz(600);
    sweep("pclk 600 MHz, from the acknowledge edge", 1'b1, 6_000_000, 20_000, 1'b0);
    sweep("pclk 600 MHz, from the request", 1'b0, 25_000_000, 50_000, 1'b1);

    // pclk a little faster than clk
    env.apb.set_frequency_mhz(450);
    sweep("pclk 450 MHz, from the acknowledge edge", 1'b1, 7_000_000, 25_000, 1'b0);
    sweep("pclk 450 MHz, from the request", 1'b0, 30_000_000, 25_000, 1'b1);

    // pclk much slower than clk
    env.apb.set_frequency_mhz(40);
    sweep("pclk 40 MHz, from the acknowledge edge", 1'b1, 75_000_000, 250_000, 1'b0);
    sweep("pclk 40 MHz, from the request", 1'b0, 150_000_000, 500_000, 1'b1);
    $display("INFO apb_reset_race: %0d reads with a core reset", trials);
  endtask
endclass

// BER OVER A STRETCH OF THE MILLION BITS
// One job of the BER target: a preamble of 32 frames, then the counted
// frames. The Python BER counter aligns and counts the detected bits, and
// runs the floating-point twin on the same channel for the verdict step.
// +BER_START=reset keeps the reset coefficients and ideal levels, mmse
// commits the MMSE set. +BER_ADAPT gives the ADAPT value in hex.
class ag_test_ber extends ag_test;
  localparam int PreambleFrames = 32;
  localparam int FrameBits = 1932;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("ber_job", c, a, x, s);
  endfunction

  virtual function void configure();
    if (!$value$plusargs("BER_MODEL=%d", env.scoreboard.model_enabled))
      env.scoreboard.model_enabled = 1'b0;
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_vec_t args;
    ag_vec_t report;
    ag_scoreboard board;
    ag_apb_status_e status;
    bit ok;
    int bits;
    int counted_frames;
    int file;
    string out_name;
    string start;
    logic [31:0] adapt;
    longint stop_fs;
    board = env.scoreboard;
    if (!$value$plusargs("BER_BITS=%d", bits)) bits = 250000;
    if (!$value$plusargs("BER_OUT=%s", out_name)) out_name = "ber_result.txt";
    if (!$value$plusargs("BER_START=%s", start)) start = "reset";
    if (!$value$plusargs("BER_ADAPT=%h", adapt)) adapt = 32'(AG_ADAPT_RESET);
    counted_frames = (bits + FrameBits - 1) / FrameBits;
    env.time_limit_fs = longint'(PreambleFrames + counted_frames + 4) * FrameBits * 64'd700_000;
    env.check(start == "reset" || start == "mmse", {"unknown +BER_START=", start});
    if (start == "mmse") load_mmse(1600);
    env.write_ok(AG_REG_ADAPT, adapt);
    env.commit(4'b1000, status);
    env.check(status == AG_APB_OK, "COMMIT of ADAPT while disabled failed");
    cfg = new(seed, 1600, 0);
    cfg.nbits = (PreambleFrames + counted_frames + 2) * FrameBits;
    board.analysis_on = 1'b1;
    board.clear_analysis(64'h7FFF_FFFF_FFFF_FFFF);
    board.ber_on = 1'b1;
    board.ber_first_bit = PreambleFrames * FrameBits;
    env.start_run(cfg, 15000);
    if (!env.channel.ok) return;
    stop_fs = longint'(PreambleFrames + counted_frames + 1) * FrameBits * cfg.bit_fs();
    while (env.frontend.channel_time_fs() < stop_fs) env.wait_edges(256);
    env.wait_edges(AG_LAT_S + 4);
    stop_run();
    env.check(board.ber_breaks == 0, $sformatf(
              "%0d breaks in the detected bit stream", board.ber_breaks));

    args = '{
        env.channel.handle,
        PreambleFrames,
        counted_frames,
        board.ber_start,
        board.ber_first_sample,
        adapt,
        board.ber_bits.size()
    };
    foreach (board.ber_bits[i]) args.push_back(board.ber_bits[i]);
    report = ag_py::call("ber_count", args, ok, start);
    env.check(ok && report.size() >= 8, "BER counting or the floating-point twin failed");
    file = $fopen(out_name, "w");
    if (ok && report.size() >= 8) begin
      $fdisplay(file, "seed %0d adapt %0d bits %0d errors %0d slips %0d unaligned %0d", seed,
                adapt, report[0], report[1], report[2], report[3]);
      $fdisplay(file, "twin_bits %0d twin_errors %0d twin_slips %0d twin_unaligned %0d", report[4],
                report[5], report[6], report[7]);
      $display(
          "INFO BER job: %0d errors in %0d bits, %0d slips, %0d frames unaligned; twin %0d in %0d",
          report[1], report[0], report[2], report[3], report[5], report[4]);
    end else $fdisplay(file, "seed %0d failed", seed);
    $fclose(file);
  endtask
endclass

typedef class ag_test_adapt_asym;
typedef class ag_test_adapt_commit;
typedef class ag_test_adapt_restart;
typedef class ag_test_target_saturation;
typedef class ag_test_status_counters;
typedef class ag_test_status_snapshot;
typedef class ag_test_status_quality;
typedef class ag_test_status_reset;
typedef class ag_test_select_va;
typedef class ag_test_select_cov;

// TEST SELECTION
class ag_test_select;
  static function string test_name();
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "e2e_directed";
    return name;
  endfunction

  static function ag_test create(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x);
    int unsigned seed;
    ag_test_lock lock;
    ag_test_e2e_directed e2e_directed;
    ag_test_e2e_random e2e_random;
    ag_test_fe_equal fe_equal;
    ag_test_slip slip;
    ag_test_lock_lost_sync lock_lost_sync;
    ag_test_timing_rms timing_rms;
    ag_test_latency latency;
    ag_test_backpressure backpressure;
    ag_test_commit commit;
    ag_test_blank blank;
    ag_test_asym asym;
    ag_test_reset reset;
    ag_test_apb_errors apb_errors;
    ag_test_apb_reset_race apb_reset_race;
    ag_test_regmap regmap;
    ag_test_ber ber;
    ag_test_adapt_asym adapt_asym;
    ag_test_adapt_commit adapt_commit;
    ag_test_adapt_restart adapt_restart;
    ag_test_target_saturation target_saturation;
    ag_test_status_counters status_counters;
    ag_test_status_snapshot status_snapshot;
    ag_test_status_quality status_quality;
    ag_test_status_reset status_reset;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    case (test_name())
      "e2e_directed": begin
        e2e_directed = new(c, a, x, seed);
        return e2e_directed;
      end
      "e2e_random": begin
        e2e_random = new(c, a, x, seed);
        return e2e_random;
      end
      "fe_equal": begin
        fe_equal = new(c, a, x, seed);
        return fe_equal;
      end
      "lock_1600", "lock_1200", "lock_800": begin
        int rate;
        rate = (test_name() == "lock_1600") ? 1600 : (test_name() == "lock_1200") ? 1200 : 800;
        lock = new(c, a, x, seed, rate);
        return lock;
      end
      "slip": begin
        slip = new(c, a, x, seed);
        return slip;
      end
      "lock_lost_sync": begin
        lock_lost_sync = new(c, a, x, seed);
        return lock_lost_sync;
      end
      "timing_rms": begin
        timing_rms = new(c, a, x, seed);
        return timing_rms;
      end
      "latency": begin
        latency = new(c, a, x, seed);
        return latency;
      end
      "backpressure": begin
        backpressure = new(c, a, x, seed);
        return backpressure;
      end
      "commit": begin
        commit = new(c, a, x, seed);
        return commit;
      end
      "blank": begin
        blank = new(c, a, x, seed);
        return blank;
      end
      "asym": begin
        asym = new(c, a, x, seed);
        return asym;
      end
      "reset": begin
        reset = new(c, a, x, seed);
        return reset;
      end
      "apb_errors": begin
        apb_errors = new(c, a, x, seed);
        return apb_errors;
      end
      "apb_reset_race": begin
        apb_reset_race = new(c, a, x, seed);
        return apb_reset_race;
      end
      "regmap", "va_regmap": begin
        regmap = new(c, a, x, seed, test_name());
        return regmap;
      end
      "ber": begin
        ber = new(c, a, x, seed);
        return ber;
      end
      "adapt_asym": begin
        adapt_asym = new(c, a, x, seed);
        return adapt_asym;
      end
      "adapt_commit": begin
        adapt_commit = new(c, a, x, seed);
        return adapt_commit;
      end
      "adapt_restart": begin
        adapt_restart = new(c, a, x, seed);
        return adapt_restart;
      end
      "target_saturation": begin
        target_saturation = new(c, a, x, seed);
        return target_saturation;
      end
      "status_counters": begin
        status_counters = new(c, a, x, seed);
        return status_counters;
      end
      "status_snapshot": begin
        status_snapshot = new(c, a, x, seed);
        return status_snapshot;
      end
      "status_quality": begin
        status_quality = new(c, a, x, seed);
        return status_quality;
      end
      "status_reset": begin
        status_reset = new(c, a, x, seed);
        return status_reset;
      end
      default: return ag_test_select_cov::create(test_name(), c, a, x, seed);
    endcase
  endfunction
endclass
