// TRUE BITS FROM RANDOM START POINTS
// Lock runs from a random point of the frame, checked against the
// channel's own bits alone. A beat of word n must carry the NRZI bits of
// channel instants 4n-3 to 4n, and no channel sample may skip or repeat a
// bit while PHASE_LOCK is set. The channel bit of a sample comes from its
// DCO instant in variant S and from the model's NCO position in variant A.
class ag_test_true_bits extends ag_test;
  localparam int FrameBits = 1932;
  localparam int RunBits = 16000;
  localparam int LockBits = 8000;  // the requirement's lock time
  localparam int SettleBits = 2 * FrameBits;
  localparam int Delay = 3;  // D of the interface
  localparam int FirstDelay = -2;  // D searched to report a failure
  localparam int LastDelay = 8;
  localparam int LeastBits = 2000;  // fewest bits for a verdict on D
  localparam int ErrorPercent = 5;
  // A window of shifted bits shows about 55% errors. The first window after
  // PHASE_LOCK rises can reach 30% on a run that then holds D = 3, so the
  // bound lies between the two.
  localparam int WindowBits = 256;
  localparam int WindowPercent = 40;
  localparam int FirstEnable = 25;  // edges after channel edge 0
  localparam int LastEnable = 50;
  localparam int PollEdges = 4;
  localparam int WipeBits = 30;
  localparam int WipeLead = 6;  // wiped bits ahead of the sync
  localparam int SyncMargin = 16;  // a sync this close after word 0 may be unseen
  localparam int TopRateMbps = 1550;  // variant A
  localparam int MarkAsymPpm = 250000;  // extreme asymmetry of the channel notes
  localparam int AmpAsymPpm = 200000;

  bit want_variant_a;
  bit check_delay;  // D = 3 on every beat after lock and settle
  bit check_lock;  // lock time, slips and the bits of locked beats
  bit beat_slips;  // also count the samples carried by beats without NOLOCK
  bit exact_enable;  // ENABLE must be performed at the planned edge
  ag_rng draw;
  longint enable_lead;  // edges from the start of the ENABLE write to its edge
  longint request_edges;  // ENABLE edge less the first edge after the pclk rise of the setup phase
  longint apb_rise_fs;  // latest rise of pclk
  bit watching_rises;
  int runs;
  int failed_runs;

  // RESULTS OF THE LATEST RUN, bits counted from channel edge 0
  ag_channel_cfg cfg;
  string run_name;
  int run_offset_ppm;  // on the channel, or on NCO_INIT above the top rate
  longint target_edge;
  longint word_bit;  // first sample of word 0
  longint sample_bit[$];  // absolute channel bit of every sample of the run
  longint sample_fs[$];
  real sample_error[$];  // from the centre of its bit, in T
  longint status_bit[$];
  bit status_locked[$];
  longint first_lock_bit;  // both flags first read set
  longint lock_bit;  // both flags set from here to the end
  longint delay_bits[int];
  longint delay_errors[int];
  int best_delay;
  longint watched;
  longint slips;
  longint first_slip_bit;
  real error_sum;  // timing error of the samples under PHASE_LOCK
  real error_square;
  longint locked_bits;
  longint locked_errors;
  longint worst_window;
  longint worst_window_bit;
  bit run_failed;

  function new(string test_name, virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x,
               int unsigned s, bit variant_a);
    super.new(test_name, c, a, x, s);
    want_variant_a = variant_a;
    draw = new(64'(s) * 7 + 3);
    enable_lead = 7;
    request_edges = 4;
    env.required_covers = '{"locked_beat"};
  endfunction

  function bit on_variant();
    env.check(ag_build::variant_a() == want_variant_a, $sformatf(
              "%s needs the variant %s build", name, want_variant_a ? "A" : "S"));
    return ag_build::variant_a() == want_variant_a;
  endfunction

  // NCO step of a rate, Q2.14 ADC samples per channel bit
  static function int nco_step(int rate_mbps);
    return (16384 * 1600 + rate_mbps / 2) / rate_mbps;
  endfunction

  // CHECK IDENTIFIERS
  // One line per failed check, so that a known failure can be named alone.
  function void check_run(bit condition, string check, string message);
    env.check(condition, {run_name, ": ", message});
    if (condition) return;
    run_failed = 1'b1;
    $display("CHECK-FAIL %s check=%s", run_name, check);
  endfunction

  // SCENARIO
  // The channel starts at a point drawn uniformly over one frame. Above the
  // top rate of variant A the offset goes on NCO_INIT and the channel stays
  // nominal.
  task automatic run_case(int unsigned channel_seed, int rate_mbps, int offset_ppm, bit wipe,
                          bit asym = 1'b0);
    longint start_fs;
    int init;
    init = set_channel(channel_seed, rate_mbps, offset_ppm);
    start_fs = longint'(draw.next() >> 1) % (FrameBits * cfg.bit_fs());
    target_edge = FirstEnable + 4 + draw.below(LastEnable - FirstEnable - 7);
    exact_enable = 1'b0;
    run_from(init, start_fs, wipe, asym);
  endtask

  // A planned run gives the channel bit at edge 0, the part of a bit by
  // which the channel starts earlier, and the edge of ENABLE.
  task automatic run_planned(int unsigned channel_seed, int rate_mbps, int offset_ppm,
                             int start_bit, int start_phase_fs, int enable, bit wipe, bit asym);
    int init;
    init = set_channel(channel_seed, rate_mbps, offset_ppm);
    target_edge = enable;
    exact_enable = 1'b1;
    run_from(init, longint'(start_bit) * cfg.bit_fs() + longint'(start_phase_fs), wipe, asym);
  endtask

  function int set_channel(int unsigned channel_seed, int rate_mbps, int offset_ppm);
    int channel_ppm;
    int init;
    channel_ppm = offset_ppm;
    if (want_variant_a) begin
      init = nco_step(rate_mbps);
      if (longint'(rate_mbps) * (1_000_000 + offset_ppm) > longint'(TopRateMbps) * 1_000_000) begin
        channel_ppm = 0;
        init = int'((longint'(init) * (1_000_000 + offset_ppm) + 500_000) / 1_000_000);
      end
    end else init = dco_code(rate_mbps);
    cfg = new(channel_seed, rate_mbps, channel_ppm);
    run_offset_ppm = offset_ppm;
    return init;
  endfunction

  task automatic run_from(int init, longint start_fs, bit wipe, bit asym);
    int offset_percent;
    cfg.start_bit = int'(start_fs / cfg.bit_fs());
    cfg.start_phase_fs = int'(start_fs % cfg.bit_fs());
    cfg.nbits = cfg.start_bit + RunBits + 2 * FrameBits;
    if (asym) begin
      cfg.mark_asym_ppm = MarkAsymPpm;
      cfg.amp_asym_ppm  = AmpAsymPpm;
    end
    if (wipe) wipe_first_sync(init);
    offset_percent = run_offset_ppm / 10000;
    if (offset_percent < 0)
      run_name = $sformatf(
          "%s-seed%0d-start%0dfs-minus%0d", name, cfg.seed, start_fs, -offset_percent
      );
    else
      run_name = $sformatf(
          "%s-seed%0d-start%0dfs-plus%0d", name, cfg.seed, start_fs, offset_percent
      );
    run_failed = 1'b0;

    // START
    env.write_ok(want_variant_a ? AG_REG_NCO_INIT : AG_REG_DCO_INIT, 32'(init));
    env.wait_edges(4);
    env.channel = env.new_channel(cfg);
    check_run(env.channel.ok, "channel", $sformatf("channel not made (%s)", cfg.describe()));
    if (!env.channel.ok) begin
      failed_runs++;
      runs++;
      return;
    end
    if (exact_enable) align_channel(target_edge);
    env.frontend.attach(env.channel);
    env.scoreboard.channel = env.channel;
    env.scoreboard.start_trace();
    enable_at(target_edge);
    if (wipe) check_wipe();

    // RUN
    status_bit.delete();
    status_locked.delete();
    while (bit_now() < RunBits) begin
      logic [31:0] value;
      env.read_ok(AG_REG_STATUS, value);
      status_bit.push_back(bit_now());
      status_locked.push_back(value[AG_ST_FREQ_LOCK] && value[AG_ST_PHASE_LOCK]);
      env.wait_edges(PollEdges);
    end
    stop_run();
    env.scoreboard.flush();
    env.scoreboard.trace_on = 1'b0;

    // VERDICT
    if (collect_samples()) begin
      find_lock();
      count_delays();
      count_slips();
      count_locked_beats();
      report_run(init);
      judge();
    end
    runs++;
    if (run_failed) failed_runs++;
  endtask

  function longint bit_now();
    return env.channel.bit_at(env.frontend.channel_time_fs()) - longint'(cfg.start_bit);
  endfunction

  // EXACT ENABLE EDGE
  // The bridge latches the write at the pclk rise of its setup phase, and
  // ENABLE rises request_edges core edges after the first core edge past
  // that rise. Both clocks are periodic before the run, so the channel is
  // attached at an edge from which a pclk rise can lead to the planned
  // ENABLE edge, and the write is started at the last core edge before
  // that rise. request_edges is corrected after every planned run.
  function longint core_period_fs();
    if (env.frontend.fixed_sample_fs > 0) return 4 * env.frontend.fixed_sample_fs;
    return 4 * ag_frontend::period_fs(env.frontend.applied_code);
  endfunction

  function longint edge_fs(longint clock_edge);
    return env.frontend.edge_time_fs + (clock_edge - env.frontend.clock_edge) * core_period_fs();
  endfunction

  // first pclk rise at or after an instant
  function longint rise_from(longint time_fs);
    longint period;
    period = 2 * env.apb.half_period_fs;
    if (time_fs <= apb_rise_fs) return apb_rise_fs;
    return apb_rise_fs + (time_fs - apb_rise_fs + period - 1) / period * period;
  endfunction

  // pclk rise of the setup phase that gives ENABLE at an absolute edge, or
  // -1 if no rise can
  function longint request_rise(longint enable_edge_abs);
    longint first;
    longint rise;
    first = enable_edge_abs - request_edges;
    rise  = rise_from(edge_fs(first - 1));
    return (rise < edge_fs(first)) ? rise : -1;
  endfunction

  task automatic align_channel(longint planned_edge);
    if (!watching_rises)
      fork
        forever begin
          @(env.apb.rise);
          apb_rise_fs = $time;
        end
      join_none
    watching_rises = 1'b1;
    // the DCO code written before the channel must be in use
    env.wait_edges(16);
    while (request_rise(env.frontend.clock_edge + 1 + planned_edge) < 0) env.wait_edges(1);
  endtask

  // ENABLE at a chosen edge. A random run gets it as near as the APB
  // timing allows, with the lead of the write taken from the run before.
  task automatic enable_at(longint planned_edge);
    longint enables_before;
    longint start_edge;
    longint rise;
    longint expected;
    int idle;
    rise = -1;
    expected = env.frontend.channel_first_edge + planned_edge;
    if (exact_enable) begin
      rise = request_rise(expected);
      while (rise >= 0 && edge_fs(env.frontend.clock_edge + 1) < rise) env.wait_edges(1);
    end else begin
      while (env.frontend.clock_edge - env.frontend.channel_first_edge < planned_edge - enable_lead)
      env.wait_edges(1);
    end
    enables_before = env.in_monitor.enables;
    start_edge = env.frontend.clock_edge - env.frontend.channel_first_edge;
    idle = env.apb.max_idle;
    env.apb.max_idle = 0;
    env.enable(1'b1);
    env.apb.max_idle = idle;
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    enable_lead = enable_edge() - start_edge;
    if (exact_enable && rise >= 0) request_edges += enable_edge() - planned_edge;
    word_bit = env.channel.bit_at(word_fs(enable_edge())) - longint'(cfg.start_bit);
    check_run(
        enable_edge() >= FirstEnable && enable_edge() <= LastEnable, "enable", $sformatf(
        "ENABLE performed at edge %0d, outside %0d to %0d", enable_edge(), FirstEnable, LastEnable
        ));
    if (exact_enable)
      check_run(
          enable_edge() == planned_edge, "enable", $sformatf(
          "ENABLE performed at edge %0d, the scenario needs edge %0d", enable_edge(), planned_edge
          ));
  endtask

  // first sampling instant of word 0, which was sampled in the cycle
  // before the edge that raised adc_en
  function longint word_fs(longint enable);
    if (want_variant_a) return 4 * (enable - 1) * 625000;
    return env.scoreboard.words[env.scoreboard.run_first_edge[env.scoreboard.run]].start_fs;
  endfunction

  // A blank of WipeBits over the first sync that starts SyncMargin bits or
  // more after word 0. It is placed from the planned enable edge at the
  // nominal sample rate, and checked once the run has started.
  function void wipe_first_sync(int init);
    longint period;
    longint first;
    longint sync;
    period = want_variant_a ? 625000 : ag_frontend::period_fs(init);
    first = (4 * (target_edge - 1) * period + cfg.start_fs()) / cfg.bit_fs();
    sync = (first + SyncMargin + FrameBits - 1) / FrameBits * FrameBits;
    cfg.blank_start = int'(sync - WipeLead);
    cfg.blank_length = WipeBits;
  endfunction

  function void check_wipe();
    longint first;
    longint sync;
    first = word_bit + longint'(cfg.start_bit);
    sync  = longint'(cfg.blank_start) + WipeLead;
    check_run(first <= sync && sync - FrameBits < first + SyncMargin, "wipe", $sformatf(
              "word 0 at channel bit %0d, the wiped sync at bit %0d is not the first after it",
              first,
              sync
              ));
    $display("INFO %s: word 0 at channel bit %0d, sync at bit %0d wiped", run_name, first, sync);
  endfunction

  // CHANNEL SAMPLES
  function bit collect_samples();
    ag_scoreboard board;
    board = env.scoreboard;
    sample_bit.delete();
    sample_fs.delete();
    sample_error.delete();
    if (want_variant_a) return model_samples();
    foreach (board.trace_sample_fs[k]) begin
      longint time_fs;
      time_fs = board.trace_sample_fs[k];
      sample_fs.push_back(time_fs);
      if (time_fs < 0) begin
        sample_bit.push_back(-1);
        sample_error.push_back(0.0);
        continue;
      end
      sample_bit.push_back(env.channel.bit_at(time_fs));
      sample_error.push_back(env.channel.position_bits(real'(time_fs)) - sample_bit[$] - 0.5);
    end
    check_run(sample_bit.size() > 0, "samples", "no sampling instant recorded");
    return sample_bit.size() > 0;
  endfunction

  // Positions (Q.14 ADC samples from ADC sample 0 of the run) of the
  // model's NCO, which the scoreboard holds to the design's beats.
  function bit model_samples();
    ag_vec_t result;
    longint count;
    bit ok;
    count = 0;
    foreach (env.scoreboard.trace_word[i])
    if (4 * env.scoreboard.trace_word[i] + 4 > count) count = 4 * env.scoreboard.trace_word[i] + 4;
    result = ag_py::call("ag_tb_va.model_positions",
                         '{env.scoreboard.model_handle, env.scoreboard.run, 0, count}, ok);
    check_run(ok && count > 0 && result.size() == count + 1, "samples", $sformatf(
              "model positions of %0d channel samples not available", count));
    if (!ok || count == 0 || result.size() != count + 1) return 1'b0;
    for (int i = 1; i < result.size(); i++) begin
      real time_fs;
      time_fs = (4.0 * real'(enable_edge() - 1) + real'(result[i]) / 16384.0) * 625000.0;
      sample_fs.push_back(longint'(time_fs));
      sample_bit.push_back(longint'($floor(env.channel.position_bits(time_fs))));
      sample_error.push_back(env.channel.position_bits(time_fs) - sample_bit[$] - 0.5);
    end
    return 1'b1;
  endfunction

  // LOCK
  // Both flags from the STATUS reads, and PHASE_LOCK also from NOLOCK of
  // the presented beats, which a short fall between two reads cannot pass.
  function void find_lock();
    ag_scoreboard board;
    int last;
    board = env.scoreboard;
    first_lock_bit = -1;
    foreach (status_locked[i])
    if (status_locked[i]) begin
      first_lock_bit = status_bit[i];
      break;
    end
    lock_bit = -1;
    last = status_locked.size() - 1;
    if (last < 0 || !status_locked[last]) return;
    while (last > 0 && status_locked[last-1]) last--;
    lock_bit = status_bit[last];
    if (board.trace_locked.size() == 0 || !board.trace_locked[$]) begin
      lock_bit = -1;
      return;
    end
    if (env.channel.bit_at(board.trace_lock_fs[$]) - longint'(cfg.start_bit) > lock_bit)
      lock_bit = env.channel.bit_at(board.trace_lock_fs[$]) - longint'(cfg.start_bit);
  endfunction

  // D = 3 AND ITS NEIGHBOURS
  // Every beat from two frames after the first read of both flags.
  function void count_delays();
    ag_scoreboard board;
    longint from_bit;
    board = env.scoreboard;
    delay_bits.delete();
    delay_errors.delete();
    for (int d = FirstDelay; d <= LastDelay; d++) begin
      delay_bits[d]   = 0;
      delay_errors[d] = 0;
    end
    best_delay = Delay;
    if (first_lock_bit < 0) return;
    from_bit = first_lock_bit + SettleBits + longint'(cfg.start_bit);
    foreach (board.trace_word[i]) begin
      longint first;
      first = 4 * board.trace_word[i];
      if (first >= sample_bit.size() || sample_bit[first] < from_bit) continue;
      for (int d = FirstDelay; d <= LastDelay; d++) begin
        for (int lane = 0; lane < 4; lane++) begin
          longint k;
          k = first + lane - d;
          if (k < 0 || k >= sample_bit.size() || sample_bit[k] < 0) continue;
          delay_bits[d]++;
          if (board.trace_bits[i][lane] != env.channel.nrzi(sample_bit[k])) delay_errors[d]++;
        end
      end
    end
    for (int d = FirstDelay; d <= LastDelay; d++)
    if (delay_bits[d] > 0 && delay_errors[d] * delay_bits[best_delay] <
        delay_errors[best_delay] * delay_bits[d])
      best_delay = d;
  endfunction

  // SLIPS WHILE PHASE_LOCK IS SET
  // A sample counts when PHASE_LOCK, as the presented beats show it, is set
  // at its instant and at the instant of the sample before. A beat leaves
  // the device well after its samples were taken, so with beat_slips a
  // sample also counts when the beat that carries it has NOLOCK clear,
  // which finds a slip in the words that raise the flag.
  function void count_slips();
    ag_scoreboard board;
    int change;
    int changes;
    bit phase_lock;
    bit locked;
    bit previous_locked;
    bit beat_clear[longint];
    longint word;
    board = env.scoreboard;
    if (beat_slips)
      foreach (board.trace_word[i]) beat_clear[board.trace_word[i]] = !board.trace_nolock[i];
    watched = 0;
    slips = 0;
    first_slip_bit = -1;
    error_sum = 0.0;
    error_square = 0.0;
    change = 0;
    changes = board.trace_lock_fs.size();
    phase_lock = 1'b0;
    previous_locked = 1'b0;
    foreach (sample_bit[k]) begin
      while (change < changes && board.trace_lock_fs[change] <= sample_fs[k]) begin
        phase_lock = board.trace_locked[change];
        change++;
      end
      word   = (k + Delay) / 4;
      locked = phase_lock || (beat_clear.exists(word) && beat_clear[word]);
      locked &= sample_bit[k] >= 0;
      if (k > 0 && locked && previous_locked) begin
        watched++;
        error_sum += sample_error[k];
        error_square += sample_error[k] * sample_error[k];
        if (sample_bit[k] != sample_bit[k-1] + 1) begin
          slips++;
          if (first_slip_bit < 0) first_slip_bit = sample_bit[k] - longint'(cfg.start_bit);
        end
      end
      previous_locked = locked;
    end
  endfunction

  // BITS OF LOCKED BEATS at D = 3, whole and per window
  function void count_locked_beats();
    ag_scoreboard board;
    longint window_bits;
    longint window_errors;
    longint window_start;
    board = env.scoreboard;
    locked_bits = 0;
    locked_errors = 0;
    worst_window = 0;
    worst_window_bit = -1;
    window_bits = 0;
    window_errors = 0;
    foreach (board.trace_word[i]) begin
      if (board.trace_nolock[i]) continue;
      for (int lane = 0; lane < 4; lane++) begin
        longint k;
        k = 4 * board.trace_word[i] + lane - Delay;
        if (k < 0 || k >= sample_bit.size() || sample_bit[k] < 0) continue;
        if (window_bits == 0) window_start = sample_bit[k] - longint'(cfg.start_bit);
        locked_bits++;
        window_bits++;
        if (board.trace_bits[i][lane] != env.channel.nrzi(sample_bit[k])) begin
          locked_errors++;
          window_errors++;
        end
        if (window_bits == WindowBits) begin
          if (window_errors > worst_window) begin
            worst_window = window_errors;
            worst_window_bit = window_start;
          end
          window_bits   = 0;
          window_errors = 0;
        end
      end
    end
  endfunction

  function string percent(longint errors, longint total);
    if (total == 0) return "n/a";
    return $sformatf("%0.2f%%", 100.0 * real'(errors) / real'(total));
  endfunction

  function void report_run(int init);
    string rate;
    string best_rate;
    real   rms;
    rms = (watched > 0) ? $sqrt(error_square / watched) : 0.0;
    rate = percent(delay_errors[Delay], delay_bits[Delay]);
    best_rate = percent(delay_errors[best_delay], delay_bits[best_delay]);
    $display("INFO %s: %s, %s %0d, enable at edge %0d (planned %0d), word 0 at bit %0d", run_name,
             cfg.describe(), want_variant_a ? "NCO_INIT" : "DCO_INIT", init, enable_edge(),
             target_edge, word_bit);
    $display("INFO %s: both flags first read set at bit %0d, set for good from bit %0d", run_name,
             first_lock_bit, lock_bit);
    $display("INFO %s: %0d errors in %0d bits at D = 3 (%s), best D %0d with %0d (%s)", run_name,
             delay_errors[Delay], delay_bits[Delay], rate, best_delay, delay_errors[best_delay],
             best_rate);
    $display("INFO %s: %0d slips in %0d samples under PHASE_LOCK, the first at bit %0d", run_name,
             slips, watched, first_slip_bit);
    if (watched > 0)
      $display(
          "INFO %s: timing error under PHASE_LOCK, mean %0.4f T, RMS %0.4f T",
          run_name,
          error_sum / watched,
          rms
      );
    $display("INFO %s: %0d errors in %0d bits without NOLOCK (%s), worst window %0d at bit %0d",
             run_name, locked_errors, locked_bits, percent(locked_errors, locked_bits),
             worst_window, worst_window_bit);
  endfunction

  // CHECKS
  function void judge();
    bit locked_good;
    if (check_delay) begin
      check_run(first_lock_bit >= 0, "d3", "both lock flags never read set, D not checked");
      if (first_lock_bit >= 0)
        check_run(
            delay_bits[Delay] >= LeastBits, "d3", $sformatf(
            "only %0d bits after lock at bit %0d and two frames", delay_bits[Delay], first_lock_bit
            ));
      if (delay_bits[Delay] >= LeastBits)
        check_run(delay_errors[Delay] * 100 <= delay_bits[Delay] * ErrorPercent, "d3", $sformatf(
                  "%0d errors in %0d bits at D = %0d from bit %0d, best D %0d with %0d errors",
                  delay_errors[Delay],
                  delay_bits[Delay],
                  Delay,
                  first_lock_bit + SettleBits,
                  best_delay,
                  delay_errors[best_delay]
                  ));
    end
    if (!check_lock) return;
    check_run(lock_bit >= 0 && lock_bit <= LockBits, "lock-time", $sformatf(
              "both lock flags set for good from bit %0d, first read set at bit %0d, bound %0d",
              lock_bit,
              first_lock_bit,
              LockBits
              ));
    check_run(watched > 0, "slips", "no channel sample taken under PHASE_LOCK");
    if (watched > 0)
      check_run(slips == 0, "slips", $sformatf(
                "%0d slips in %0d samples under PHASE_LOCK, the first at bit %0d",
                slips,
                watched,
                first_slip_bit
                ));
    locked_good = locked_errors * 100 <= locked_bits * ErrorPercent &&
        worst_window * 100 <= WindowBits * WindowPercent;
    if (locked_bits > 0)
      check_run(locked_good, "d3-locked", $sformatf(
                "%0d errors in %0d bits without NOLOCK at D = 3, %0d in the %0d bits from bit %0d",
                locked_errors,
                locked_bits,
                worst_window,
                WindowBits,
                worst_window_bit
                ));
  endfunction

  function void summary();
    $display("INFO %s: %0d of %0d runs failed a check", name, failed_runs, runs);
  endfunction

  virtual task body();
  endtask
endclass

// D = 3 AFTER LOCK
// The top rate of the variant from -4% and +4%, reset coefficients, both
// loops adapting.
class ag_test_lock_d3 extends ag_test_true_bits;
  localparam int RateMbps = 1600;
  localparam int Starts = 4;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "lock_d3", bit variant_a = 1'b0);
    super.new(test_name, c, a, x, s, variant_a);
    check_delay = 1'b1;
  endfunction

  virtual task body();
    int rate_mbps;
    if (!on_variant()) return;
    rate_mbps = want_variant_a ? TopRateMbps : RateMbps;
    env.time_limit_fs = 64'd2_000_000_000_000;
    for (int i = 0; i < Starts; i++)
      for (int sign = -1; sign <= 1; sign += 2)
        run_case(seed * 100 + i, rate_mbps, sign * 40000, 1'b0);
    summary();
  endtask
endclass

// SLIPS UNDER PHASE LOCK, VARIANT S
// 0.8 Gbit/s -4% and 1.6 Gbit/s from -4% and +4%.
class ag_test_lock_slip_random extends ag_test_true_bits;
  localparam int Starts = 4;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("lock_slip_random", c, a, x, s, 1'b0);
    check_lock = 1'b1;
  endfunction

  virtual task body();
    if (!on_variant()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    for (int i = 0; i < Starts; i++) run_case(seed * 100 + i, 800, -40000, 1'b0);
    for (int i = 0; i < Starts / 2; i++)
      for (int sign = -1; sign <= 1; sign += 2)
        run_case(seed * 100 + Starts + i, 1600, sign * 40000, 1'b0);
    summary();
  endtask
endclass

// SLIPS UNDER PHASE LOCK, VARIANT A
// 0.8 Gbit/s -4% with the first sync after word 0 wiped out, and 1.55
// Gbit/s -4%.
class ag_test_va_lock_slip_wiped extends ag_test_true_bits;
  localparam int Starts = 4;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_lock_slip_wiped", c, a, x, s, 1'b1);
    check_lock = 1'b1;
  endfunction

  virtual task body();
    if (!on_variant()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    for (int i = 0; i < Starts; i++) run_case(seed * 100 + i, 800, -40000, 1'b1);
    for (int i = 0; i < Starts / 2; i++)
      run_case(seed * 100 + Starts + i, TopRateMbps, -40000, 1'b0);
    summary();
  endtask
endclass

// LOCK FLAGS OVER SLIPPING DATA, BOTH VARIANTS
// Planned runs in which a phase lock reported from the score alone stands
// over slipping bits in the bit-exact model, then random runs with the
// first sync after word 0 wiped out or with the extreme asymmetry of the
// channel notes. Each run checks lock time and slips under PHASE_LOCK.
class ag_test_lock_guard extends ag_test_true_bits;
  localparam int RandomWiped = 2;
  localparam int RandomAsym = 1;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "lock_guard", bit variant_a = 1'b0);
    super.new(test_name, c, a, x, s, variant_a);
    check_lock = 1'b1;
  endfunction

  virtual task body();
    if (!on_variant()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    if (want_variant_a) begin
      run_planned(111070, 1200, 40000, 1302, 0, 35, 1'b0, 1'b0);
      run_planned(37116, 1550, -40000, 1435, 0, 46, 1'b1, 1'b0);
    end else begin
      run_planned(1, 800, 40000, 509, 0, 34, 1'b0, 1'b0);
      run_planned(127013, 1200, -40000, 1650, 0, 30, 1'b1, 1'b0);
      run_planned(516, 800, -40000, 0, 0, 29, 1'b0, 1'b0);
      run_planned(539, 800, -40000, 0, 0, 42, 1'b0, 1'b0);
      // start of lock_slip_random at this seed, 966,081,842 fs before edge 0
      run_planned(12704, 1600, 40000, 1607, 335908, 38, 1'b0, 1'b0);
    end
    for (int i = 0; i < RandomWiped + RandomAsym; i++) run_random(i, i >= RandomWiped);
    summary();
  endtask

  task automatic run_random(int index, bit asym);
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
    run_case(seed * 100 + index, rate_mbps, offset_ppm, !asym, asym);
  endtask
endclass
