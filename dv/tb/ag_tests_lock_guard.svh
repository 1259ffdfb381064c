// GUARDED LOCK RUNS
// Planned runs of the model lock sweep, then random runs on a plain
// channel, with the first sync after word 0 wiped out and with the extreme
// asymmetry of the channel notes. Every run checks slips under PHASE_LOCK
// and lock time under their own check names.
virtual class ag_test_guarded_lock extends ag_test_true_bits;
  int random_plain;
  int random_wiped;
  int random_asym;

  function new(string test_name, virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x,
               int unsigned s, bit variant_a);
    super.new(test_name, c, a, x, s, variant_a);
    check_lock   = 1'b1;
    beat_slips   = 1'b1;
    random_plain = 1;
    random_wiped = 1;
    random_asym  = 1;
  endfunction

  pure virtual task run_planned_set();

  virtual task body();
    int index;
    if (!on_variant()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    run_planned_set();
    index = 0;
    repeat (random_plain) run_random(index++, 1'b0, 1'b0);
    repeat (random_wiped) run_random(index++, 1'b1, 1'b0);
    repeat (random_asym) run_random(index++, 1'b0, 1'b1);
    summary();
  endtask

  task automatic run_random(int index, bit wipe, bit asym);
    int rate_index;
    int rate_mbps;
    int offset_ppm;
    rate_index = draw.below(3);
    case (rate_index)
      0: rate_mbps = 800;
      1: rate_mbps = 1200;
      default: rate_mbps = want_variant_a ? TopRateMbps : 1600;
    endcase
    offset_ppm = draw.chance(500) ? 40000 : -40000;
    run_case(seed * 100 + index, rate_mbps, offset_ppm, wipe, asym);
  endtask
endclass

// NO SLIP UNDER PHASE_LOCK
// Sweep runs in which bits slipped while PHASE_LOCK was set, when a block
// score and a sync inside the dead zone were enough to raise it. No
// variant A run slipped so, and variant A takes random runs alone.
class ag_test_lock_slip_guard extends ag_test_guarded_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "lock_slip_guard", bit variant_a = 1'b0);
    super.new(test_name, c, a, x, s, variant_a);
    random_plain = 2;
    random_wiped = 2;
    random_asym  = 2;
  endfunction

  virtual task run_planned_set();
    if (want_variant_a) return;
    run_planned(111189, 800, 40000, 1574, 0, 44, 1'b0, 1'b0);
    run_planned(220067, 1200, -40000, 574, 0, 39, 1'b0, 1'b0);
  endtask
endclass

// BOTH FLAGS WITHIN 8,000 BITS
// Sweep runs that locked late when phase lock waited for the held sync
// after the score block, most of them with the first sync after the
// enable wiped out.
class ag_test_lock_time_guard extends ag_test_guarded_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "lock_time_guard", bit variant_a = 1'b0);
    super.new(test_name, c, a, x, s, variant_a);
  endfunction

  virtual task run_planned_set();
    if (want_variant_a) begin
      run_planned(111047, 1550, 40000, 1695, 0, 29, 1'b0, 1'b0);
      run_planned(127020, 1550, -40000, 1709, 0, 28, 1'b1, 1'b0);
      run_planned(127139, 1200, -40000, 1580, 0, 42, 1'b1, 1'b0);
      run_planned(127122, 1550, -40000, 1796, 0, 25, 1'b1, 1'b0);
    end else begin
      run_planned(111097, 1200, -40000, 1491, 0, 27, 1'b0, 1'b0);
      run_planned(127140, 1600, -40000, 769, 0, 36, 1'b1, 1'b0);
      run_planned(127020, 1600, -40000, 1709, 0, 28, 1'b1, 1'b0);
    end
  endtask
endclass

// KNOWN SLIPS AND LATE LOCKS, VARIANT S
// Model sweep runs from fractional start points that slip under
// PHASE_LOCK, or set both flags for good past the lock bound, on a plain
// channel and with the first sync after word 0 wiped out.
class ag_test_lock_slip_planned extends ag_test_guarded_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("lock_slip_planned", c, a, x, s, 1'b0);
  endfunction

  virtual task run_planned_set();
    // slips under PHASE_LOCK
    run_planned(111824, 800, -40000, 1813, 727300, 35, 1'b0, 1'b0);
    run_planned(120239, 800, -40000, 443, 123235, 32, 1'b1, 1'b0);
    // late lock
    run_planned(110093, 800, -40000, 1017, 960250, 36, 1'b0, 1'b0);
    run_planned(110050, 800, -40000, 1243, 179375, 34, 1'b1, 1'b0);
  endtask
endclass

// KNOWN SLIPS AND LATE LOCKS, VARIANT A
// As lock_slip_planned at 1.55 Gbit/s. The +4% runs start the NCO 4% slow
// on a nominal channel.
class ag_test_va_lock_slip_planned extends ag_test_guarded_lock;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_lock_slip_planned", c, a, x, s, 1'b1);
  endfunction

  virtual task run_planned_set();
    // slips under PHASE_LOCK
    run_planned(213024, 1550, 40000, 1623, 36947, 37, 1'b0, 1'b0);
    run_planned(215352, 1550, -40000, 1578, 130729, 31, 1'b0, 1'b0);
    // late lock
    run_planned(210111, 1550, 40000, 862, 565252, 29, 1'b0, 1'b0);
    run_planned(210023, 1550, -40000, 790, 7981, 42, 1'b1, 1'b0);
  endtask
endclass

// SETTLE CLOSE IN THE WORD THAT SETS PHASE LOCK
// Sweep runs with the first sync wiped out, in which the tracking window
// after a cross-window fine event confirms with settle set in the word
// whose score block sets phase lock. Each run must show that coincidence
// at the sync timing probe, in the word of the model, besides the checks
// of every guarded run.
class ag_test_lock_settle_lock extends ag_test_guarded_lock;
  longint settle_words[$];  // words from the enable at the probe

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "lock_settle_lock", bit variant_a = 1'b0);
    super.new(test_name, c, a, x, s, variant_a);
    random_plain = 0;
    random_wiped = 0;
    random_asym  = 0;
  endfunction

  virtual task run_planned_set();
    if (want_variant_a) run_settle(812950, 1550, 40000, 341, 33, 1792);
    else run_settle(736755, 1600, 40000, 314, 38, 1792);
  endtask

  // The probe is read at the falling edge, clear of the register updates.
  task automatic run_settle(int unsigned channel_seed, int rate_mbps, int offset_ppm, int start_bit,
                            int enable, longint word);
    bit watching;
    bit failed_before;
    longint words;
    string found;
    settle_words.delete();
    watching = 1'b1;
    words = 0;
    fork
      while (watching) begin
        @(negedge env.core_vif.clk);
        if (ag_probe::vif.tr_settle_lock) settle_words.push_back(words);
        if (ag_probe::vif.tr_word) words++;
      end
    join_none
    run_planned(channel_seed, rate_mbps, offset_ppm, start_bit, 0, enable, 1'b1, 1'b0);
    watching = 1'b0;

    failed_before = run_failed;
    found = "";
    foreach (settle_words[i]) found = {found, $sformatf(" %0d", settle_words[i])};
    $display("INFO %s: settle closes in a word that sets phase lock at words%s, model word %0d",
             run_name, found, word);
    check_run(
        settle_words.size() == 1 && settle_words[0] == word, "settle-lock", $sformatf(
        "settle closes that set phase lock at words%s, the model has one at word %0d", found, word
        ));
    if (run_failed && !failed_before) failed_runs++;
  endtask
endclass
