// VARIANT A TEST BASE
virtual class ag_test_va extends ag_test;
  localparam int FrameBits = 1932;

  function new(string test_name, virtual ag_core_if core, virtual ag_apb_if apb_port,
               virtual ag_axis_if axis, int unsigned seed_value);
    super.new(test_name, core, apb_port, axis, seed_value);
  endfunction

  localparam int TopRateMbps = 1550;  // top channel rate of variant A

  // NCO step of the nominal rate, Q2.14 ADC samples per channel bit

  static function int nco_step(int rate_mbps);
    return (16384 * 1600 + rate_mbps / 2) / rate_mbps;
  endfunction

  // channel bits for a number of core cycles at a nominal rate, with room
  static function int bits_for(longint edges, int rate_mbps);
    return int'(edges * 4 * rate_mbps / 1600) + 4000;
  endfunction

  function bit on_variant_a();
    env.check(ag_build::variant_a(), {name, " needs the variant A build"});
    return ag_build::variant_a();
  endfunction

  task start_run_va(ag_channel_cfg cfg, int nco_init);
    env.channel = env.new_channel(cfg);
    env.check(env.channel.ok, $sformatf("channel could not be opened (%s)", cfg.describe()));
    if (!env.channel.ok) return;
    env.frontend.attach(env.channel);
    env.scoreboard.channel = env.channel;
    env.write_ok(AG_REG_NCO_INIT, 32'(nco_init));
    env.wait_edges(4);
    env.enable(1'b1);
  endtask

  // CNT_DROP against the COUNT fields, after a stretch with tready high
  task check_drops(string what);
    logic [31:0] value;
    env.read_ok(AG_REG_CNT_DROP, value);
    env.check(!env.scoreboard_va.count_saturated, {what, ": a saturated COUNT hides the drops"});
    env.check(longint'(value) == env.scoreboard_va.reported_drops, $sformatf(
              "%s: CNT_DROP %0d, COUNT fields add up to %0d",
              what,
              value,
              env.scoreboard_va.reported_drops
              ));
  endtask

  // MODEL NCO
  // Positions (Q.14 ADC samples from ADC sample 0 of the latest run) of
  // channel samples first to first + count - 1.
  function bit model_positions(longint first, longint count, ref longint positions[$]);
    ag_vec_t result;
    bit ok;
    positions.delete();
    result = ag_py::call(
        "ag_tb_va.model_positions",
        '{env.scoreboard.model_handle, env.scoreboard.run, first, count},
        ok
    );
    if (!ok || result.size() < 1) return 1'b0;
    for (int i = 1; i < result.size(); i++) positions.push_back(result[i]);
    return positions.size() == count;
  endfunction

  // Channel position in bits of an NCO position of the latest run. ADC
  // word 0 was sampled in the cycle before the edge that raised adc_en.
  function real position_bits(longint position);
    real time_fs;
    time_fs = (4.0 * real'(enable_edge() - 1) + real'(position) / 16384.0) * 625000.0;
    return env.channel.position_bits(time_fs);
  endfunction

  // Timing error of one position against the nearest bit centre, in T
  function real timing_error(longint position);
    real phase;
    phase = position_bits(position) - 0.5;
    return phase - $floor(phase + 0.5);
  endfunction

  // TRUE DATA
  // The observed beats of the run, by channel word, against the recorded
  // NRZI bits. Once the loop is locked channel sample k sits on channel
  // bit k + offset. The offset starts from the bit under the model's NCO
  // position of the first counted sample, is searched near it and then
  // followed in blocks of 256 bits, and a change of it is a slip.
  longint true_bits;
  longint true_errors;
  longint true_slips;
  longint true_nolock;
  longint true_offset;

  function void count_true_data(longint from_bit);
    ag_scoreboard_va board;
    longint samples[$];
    bit values[$];
    bit nolock[$];
    longint positions[$];
    longint offset;
    longint start;
    board = env.scoreboard_va;
    true_bits = 0;
    true_errors = 0;
    true_slips = 0;
    true_nolock = 0;
    foreach (board.analysed_words[i]) begin
      for (int lane = 0; lane < 4; lane++) begin
        samples.push_back(4 * board.analysed_words[i] + lane);
        values.push_back(board.analysed_bits[i][lane]);
        nolock.push_back(board.analysed_nolock[i]);
      end
    end
    if (samples.size() < 512) return;
    if (!model_positions(0, samples[samples.size()-1] + 1, positions)) begin
      env.check(1'b0, "model positions not available for the true-data count");
      return;
    end

    // first sample on or after the first counted bit
    start = -1;
    foreach (samples[i]) begin
      if (position_bits(positions[samples[i]]) >= real'(from_bit)) begin
        start = i;
        break;
      end
    end
    if (start < 0) return;
    offset = longint'($floor(position_bits(positions[samples[start]]))) - samples[start];
    offset = best_offset(samples, values, start, offset, 8);
    true_offset = offset;
    for (longint first = start; first + 256 <= samples.size(); first += 256) begin
      longint found;
      found = best_offset(samples, values, first, offset, 4);
      if (found != offset) true_slips++;
      offset = found;
      for (longint i = first; i < first + 256; i++) begin
        true_bits++;
        if (values[i] != env.channel.nrzi(samples[i] + offset - 3)) true_errors++;
        if (nolock[i]) true_nolock++;
      end
    end
  endfunction

  function longint best_offset(longint samples[$], bit values[$], longint first, longint centre,
                               int reach);
    longint best;
    longint best_errors;
    best = centre;
    best_errors = 64'h7FFF_FFFF;
    for (longint shift = centre - reach; shift <= centre + reach; shift++) begin
      longint errors;
      errors = 0;
      for (longint i = first; i < first + 256 && i < samples.size(); i++)
      if (values[i] != env.channel.nrzi(samples[i] + shift - 3)) errors++;
      if (errors < best_errors) begin
        best_errors = errors;
        best = shift;
      end
    end
    return best;
  endfunction

  // Channel samples between two bits that skip or repeat a bit, found on
  // the model's NCO positions.
  function longint position_slips(longint from_bit, longint to_bit, output longint first_slip);
    ag_vec_t result;
    bit ok;
    longint previous;
    longint slips;
    env.scoreboard.flush();
    result = ag_py::call(
        "ag_tb_va.model_positions",
        '{env.scoreboard.model_handle, env.scoreboard.run, 0, 2 * to_bit + 4096},
        ok
    );
    env.check(ok && result.size() > 1, "model positions not available for the slip count");
    previous = -1;
    slips = 0;
    first_slip = -1;
    for (int i = 1; i < result.size(); i++) begin
      longint index;
      index = longint'($floor(position_bits(result[i])));
      if (index > to_bit) break;
      if (index < from_bit) continue;
      if (previous >= 0 && index != previous + 1) begin
        slips++;
        if (first_slip < 0) first_slip = index;
      end
      previous = index;
    end
    env.check(previous >= to_bit - 64, $sformatf(
              "model positions end at bit %0d, before bit %0d", previous, to_bit));
    return slips;
  endfunction

  // No slip on the model's positions from the first locked beat up to a bit
  function void check_position_lock_slips(string what, longint least_bits, longint to_bit,
                                          ag_channel_cfg cfg = null);
    longint lock_bit;
    longint slips;
    longint first_slip;
    ag_scoreboard board;
    board = env.scoreboard;
    lock_bit = board.lock_seen_edge < 0 ? -1 : env.channel.bit_at(board.lock_seen_fs);
    slips = 0;
    first_slip = -1;
    if (lock_bit >= 0 && to_bit > lock_bit) slips = position_slips(lock_bit, to_bit, first_slip);
    check_lock_slips(what, least_bits,
                     lock_bit < 0 ? -1 : lock_bit - longint'(env.channel.cfg.start_bit),
                     to_bit - lock_bit, slips,
                     first_slip < 0 ? -1 : first_slip - longint'(env.channel.cfg.start_bit), cfg);
    $display("INFO %s: enable at edge %0d, first locked beat at bit %0d, %0d slips after it", what,
             enable_edge(), lock_bit < 0 ? -1 : lock_bit - longint'(env.channel.cfg.start_bit),
             slips);
  endfunction

  task stop_run_va();
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(64);
    stop_run();
  endtask
endclass

// FIXED-RATE ADC AGAINST THE PYTHON FRONT END
// The ADC runs at 625,000 fs per sample whatever dco_word does, and every
// word must equal the one the Python front end takes at the same instants.
class ag_test_va_fe_equal extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_fe_equal", c, a, x, s);
  endfunction

  virtual function void configure();
    env.scoreboard.model_enabled = 1'b0;
  endfunction

  task compare_channel(int rate_mbps, int offset_ppm, int words_count, int step_bit = 0,
                       int step_ppm = 0);
    ag_channel_cfg cfg;
    ag_channel channel;
    ag_vec_t args;
    ag_vec_t words;
    bit ok;
    int mismatches;
    cfg = new(seed + rate_mbps, rate_mbps, offset_ppm);
    cfg.nbits = bits_for(words_count, rate_mbps);
    cfg.step_bit = step_bit;
    cfg.step_ppm = step_ppm;
    channel = env.new_channel(cfg);
    env.check(channel.ok, "channel could not be opened");
    if (!channel.ok) return;
    env.frontend.log_codes.delete();
    env.frontend.log_words.delete();
    env.frontend.attach(channel);
    env.frontend.log_en = 1'b1;
    env.wait_edges(words_count + 2);
    env.frontend.log_en = 1'b0;
    env.check(env.frontend.log_words.size() >= words_count, "front-end log too short");
    foreach (env.frontend.log_codes[i])
      if (env.frontend.log_codes[i] != 15000) begin
        env.check(1'b0, $sformatf(
                  "cycle %0d of the fixed-rate ADC ran at code %0d", i, env.frontend.log_codes[i]));
        break;
      end

    args  = '{channel.handle, env.frontend.log_words.size()};
    words = ag_py::call("fe_sample_fixed", args, ok);
    env.check(
        ok && words.size() == env.frontend.log_words.size(), $sformatf(
        "Python front end returned %0d words for %0d", words.size(), env.frontend.log_words.size()
        ));
    if (!ok) return;
    mismatches = 0;
    foreach (env.frontend.log_words[i]) begin
      if (i >= words.size()) break;
      if (env.frontend.log_words[i] != words[i][27:0]) begin
        mismatches++;
        if (mismatches <= 5)
          $display(
              "ERROR %0d Mbit/s word %0d: testbench %h, Python %h",
              rate_mbps,
              i,
              env.frontend.log_words[i],
              words[i][27:0]
          );
      end
    end
    env.check(mismatches == 0, $sformatf(
              "%0d Mbit/s: %0d of %0d words differ from the Python front end",
              rate_mbps,
              mismatches,
              env.frontend.log_words.size()
              ));
  endtask

  virtual task body();
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd60_000_000_000;

    // The device is enabled so that dco_word is seen to hold while it runs.
    compare_channel(1550, 0, 3000);
    env.enable(1'b1);
    compare_channel(1200, -40000, 3000, 4000, 10000);
    compare_channel(800, 40000, 3000);
    env.enable(1'b0);
    env.wait_edges(16);
    env.check(env.scoreboard.checked_dco > 9000, "dco_word was not watched");
  endtask
endclass

// DCO WORD HELD
// dco_word keeps its reset value in variant A whatever the DCO registers
// hold, enabled or not.
class ag_test_va_dco_hold extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_dco_hold", c, a, x, s);
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    longint checked;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd40_000_000_000;
    env.write_ok(AG_REG_DCO_INIT, 32'd9000);
    env.write_ok(AG_REG_DCO_MIN, 32'd8000);
    env.write_ok(AG_REG_DCO_MAX, 32'd10000);
    env.wait_edges(16);
    checked = env.scoreboard.checked_dco;
    cfg = new(seed, 1200, 0);
    cfg.nbits = bits_for(2000, 1200);
    start_run_va(cfg, nco_step(1200));
    env.wait_edges(1500);
    stop_run_va();
    env.check(env.scoreboard.checked_dco - checked > 1500, "dco_word was not watched");
  endtask
endclass

// END TO END AGAINST THE MODEL
class ag_test_va_e2e extends ag_test_va;
  int rate_mbps;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               int rate);
    super.new($sformatf("va_e2e_%0d", rate), c, a, x, s);
    rate_mbps = rate;
    env.required_covers = '{"stall_cycle", "gap_beat", "locked_beat"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    longint edges;
    longint expected_words;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd80_000_000_000;
    load_mmse(rate_mbps);
    edges = 9000;
    cfg = new(seed, rate_mbps, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(edges + 400, rate_mbps);

    // random, then bursts that fill the FIFO, then a drained tail
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 300;
    start_run_va(cfg, nco_step(rate_mbps));
    env.wait_edges(edges / 3);
    env.sink.mode = AG_READY_BURSTS;
    env.sink.low_permille = 400;
    env.sink.burst_max = 40;
    env.wait_edges(edges / 3);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 600;
    env.wait_edges(edges / 3);
    stop_run_va();
    check_drops("after the run");

    expected_words = edges * rate_mbps / 1600;
    env.check(env.scoreboard.checked_beats > expected_words / 2, $sformatf(
              "only %0d beats compared, about %0d channel words made",
              env.scoreboard.checked_beats,
              expected_words
              ));
    $display("INFO %s: %0d beats compared, %0d dropped", name, env.scoreboard.checked_beats,
             env.scoreboard_va.reported_drops);
  endtask
endclass

// SKIP AND INSERT AT EVERY REGROUPER FILL LEVEL
// A change of the sample count per clock meets the regrouper holding 0
// (a lane boundary) to 3 samples. The cases are found on the model's NCO
// positions, and every beat of the runs is compared with the model.
class ag_test_va_lane extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_lane", c, a, x, s);
    env.required_covers = '{
        "va_count_down_fill_0",
        "va_count_down_fill_1",
        "va_count_down_fill_2",
        "va_count_down_fill_3",
        "va_count_up_fill_0",
        "va_count_up_fill_1",
        "va_count_up_fill_2",
        "va_count_up_fill_3",
        "va_four_after_fewer"
    };
  endfunction

  // Counts per ADC word and the regrouper fill they meet, from the model
  function void cover_counts(longint samples, string what);
    longint positions[$];
    int previous;
    int count;
    int fill;
    longint word;
    longint total;
    longint changes;
    string direction;
    if (!model_positions(0, samples, positions)) begin
      env.check(1'b0, {what, ": model positions not available"});
      return;
    end
    previous = -1;
    count = 0;
    fill = 0;
    total = 0;
    changes = 0;
    word = 0;
    foreach (positions[i]) begin
      longint index;
      index = positions[i] >>> 16;  // ADC word of the position
      while (word < index) begin
        if (previous >= 0 && count != previous) begin
          changes++;
          direction = (count < previous) ? "down" : "up";
          ag_cover::hit($sformatf("va_count_%s_fill_%0d", direction, fill));
          if (count == 4) ag_cover::hit("va_four_after_fewer");
        end
        if (count > 0) previous = count;
        total += count;
        fill  = int'(total % 4);
        count = 0;
        word++;
      end
      count++;
    end
    $display("INFO %s: %0d count changes in %0d channel samples", what, changes, samples);
  endfunction

  task lane_case(int rate_mbps, int offset_ppm, int nco_init, longint edges);
    ag_channel_cfg cfg;
    string what;
    what = $sformatf("%0d Mbit/s %0d ppm, NCO_INIT %0d", rate_mbps, offset_ppm, nco_init);
    cfg = new(seed * 8 + env.channels_made, rate_mbps, offset_ppm);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(edges + 400, rate_mbps);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 100;
    start_run_va(cfg, nco_init);
    env.wait_edges(edges);
    stop_run_va();
    env.scoreboard.flush();
    cover_counts(edges * rate_mbps * 4 / 1600 - 64, what);
  endtask

  virtual task body();
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd80_000_000_000;
    // Step 1.25 returns to a word boundary every five clocks and passes
    // fill levels 0, 3, 2 and 1. The loop moves it by a few codes.
    load_mmse(1200);
    lane_case(1280, 0, nco_step(1280), 3000);
    // Near step 1.0 the count is four with a skip to three, at every fill.
    load_mmse(1600);
    lane_case(1550, 0, nco_step(1550), 3000);
    // Acquisition from an offset walks the counts through each pattern.
    load_mmse(1200);
    lane_case(1200, 30000, nco_step(1200), 3000);
    load_mmse(800);
    lane_case(800, -20000, nco_step(800), 3000);
  endtask
endclass

// LOCK FROM A FREQUENCY OFFSET
class ag_test_va_lock extends ag_test_va;
  int rate_mbps;
  int seeds;
  int lock_bits;
  int check_bits;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               int rate, string test_name = "");
    super.new(test_name == "" ? $sformatf("va_lock_%0d", rate) : test_name, c, a, x, s);
    rate_mbps = rate;
    env.required_covers = '{"locked_beat"};
    seeds = 10;
    lock_bits = 8000;
    check_bits = 2000;
  endfunction

  task automatic scenario(int unsigned channel_seed, int offset_ppm, output bit passed);
    ag_channel_cfg cfg;
    int nco_init;
    longint rate_ppm;
    // A channel above the top rate needs a spacing below the 1.0 clamp, so
    // there the offset goes on the NCO start and the channel stays nominal.
    rate_ppm = longint'(rate_mbps) * (1_000_000 + offset_ppm);
    if (rate_ppm > longint'(TopRateMbps) * 1_000_000) begin
      cfg = new(channel_seed, rate_mbps, 0);
      nco_init =
          int'((longint'(nco_step(rate_mbps)) * (1_000_000 + offset_ppm) + 500_000) / 1_000_000);
    end else begin
      cfg = new(channel_seed, rate_mbps, offset_ppm);
      nco_init = nco_step(rate_mbps);
    end
    cfg.nbits = lock_bits + check_bits + 4000;
    scenario_core(cfg, nco_init, passed);
  endtask

  // checks on the run just started, none here
  virtual task run_started(ag_channel_cfg cfg);
  endtask

  // NCO_INIT of a run. An offset that takes the channel above the top rate
  // moves to the NCO start, as in the lock tests, and the channel stays
  // nominal.
  function int offset_on_nco(ag_channel_cfg cfg);
    if (longint'(cfg.rate_mbps) * (1_000_000 + cfg.ppm) <= longint'(TopRateMbps) * 1_000_000)
      return nco_step(cfg.rate_mbps);
    offset_on_nco =
        int'((longint'(nco_step(cfg.rate_mbps)) * (1_000_000 + cfg.ppm) + 500_000) / 1_000_000);
    cfg.ppm = 0;
  endfunction

  // One run: lock by lock_bits from the start, then check_bits of data.
  task automatic scenario_core(ag_channel_cfg cfg, int nco_init, output bit passed);
    logic [31:0] status_value;
    longint errors_before;
    longint deadline_fs;
    longint end_fs;
    longint last_bit;
    errors_before = env.scoreboard.errors;
    deadline_fs = longint'(lock_bits) * cfg.bit_fs();
    end_fs = deadline_fs + longint'(check_bits) * cfg.bit_fs();
    env.scoreboard.analysis_on = 1'b1;
    env.scoreboard.watch_lock(64'h7FFF_FFFF_FFFF_FFFF);
    start_run_va(cfg, nco_init);
    run_started(cfg);
    while (env.frontend.channel_time_fs() < deadline_fs) env.wait_edges(16);
    env.read_ok(AG_REG_STATUS, status_value);
    check_run(status_value[AG_ST_FREQ_LOCK] && status_value[AG_ST_PHASE_LOCK], cfg, "lock_time",
              $sformatf(
              "%s: STATUS %h, not locked after %0d bits", cfg.describe(), status_value, lock_bits));
    while (env.frontend.channel_time_fs() < end_fs) env.wait_edges(16);
    env.wait_edges(2 * AG_LAT_S + 16);

    // The model places the last samples of a run some words behind the
    // channel, so the slip watch ends 256 bits short of it.
    last_bit = env.channel.bit_at(env.frontend.channel_time_fs()) - 256;
    stop_run_va();
    env.scoreboard.analysis_on = 1'b0;
    count_true_data(longint'(cfg.start_bit) + lock_bits);
    check_run(true_bits >= check_bits * 8 / 10, cfg, "compared_bits", $sformatf(
              "%s: only %0d bits compared with the true data", cfg.describe(), true_bits));
    check_run(true_nolock == 0, cfg, "nolock_beats", $sformatf(
              "%s: %0d bits with NOLOCK after %0d bits", cfg.describe(), true_nolock, lock_bits));
    check_run(true_slips == 0, cfg, "true_slips", $sformatf(
              "%s: %0d bit slips after lock", cfg.describe(), true_slips));
    check_position_lock_slips(cfg.describe(), check_bits * 8 / 10, last_bit, cfg);
    check_run(true_errors * 20 <= true_bits, cfg, "true_errors", $sformatf(
              "%s: %0d bit errors in %0d bits after lock", cfg.describe(), true_errors, true_bits));
    $display("INFO %s: %0d errors in %0d bits after %0d bits, %0d slips, STATUS %h, NCO_INIT %0d",
             cfg.describe(), true_errors, true_bits, lock_bits, true_slips, status_value, nco_init);
    passed = (env.scoreboard.errors == errors_before);
  endtask

  virtual task body();
    int failed;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd2_000_000_000_000;
    load_mmse(rate_mbps);
    failed = 0;
    for (int i = 0; i < seeds; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        bit passed;
        scenario(seed * 100 + i, sign * 40000, passed);
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d lock scenarios failed", failed, 2 * seeds);
  endtask
endclass

// LOCK WITH THE SECOND SYNC LOST, variant A at 1.2 Gbit/s
class ag_test_va_lock_lost_sync extends ag_test_va_lock;
  longint enables_before;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s, 1200, "va_lock_lost_sync");
  endfunction

  virtual task body();
    int failed;
    int runs;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd1_000_000_000_000;
    load_mmse(rate_mbps);
    failed = 0;
    runs   = 0;
    for (int i = 0; i < ag_lost_sync_plan::Starts; i++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        ag_channel_cfg cfg;
        bit passed;
        cfg = ag_lost_sync_plan::channel(seed * 100 + i, rate_mbps, sign * 40000, i,
                                         lock_bits + check_bits + 4000);
        enables_before = env.in_monitor.enables;
        scenario_core(cfg, nco_step(rate_mbps), passed);
        runs++;
        if (!passed) failed++;
      end
    end
    $display("INFO %0d of %0d lost-sync scenarios failed", failed, runs);
  endtask

  // ADC word 0 of the run was sampled in the cycle before the edge that
  // raised adc_en.
  virtual task run_started(ag_channel_cfg cfg);
    while (env.in_monitor.enables == enables_before) env.wait_edges(1);
    ag_lost_sync_plan::check(env, cfg, env.channel.bit_at(4 * (enable_edge() - 1) * 625000));
  endtask
endclass

// STEADY-STATE TIMING ERROR on the model's NCO positions
class ag_test_va_timing_rms extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_timing_rms", c, a, x, s);
    env.required_covers = '{"locked_beat"};
  endfunction

  task measure(int rate_mbps);
    ag_channel_cfg cfg;
    longint settle_bits;
    longint measure_bits;
    longint positions[$];
    real sum;
    real square;
    real rms;
    settle_bits  = 20000;
    measure_bits = 40000;
    load_mmse(rate_mbps);
    cfg = new(seed + rate_mbps, rate_mbps, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = int'(settle_bits + measure_bits + 4000);
    start_run_va(cfg, nco_step(rate_mbps));
    while (env.frontend.channel_time_fs() < (settle_bits + measure_bits + 200) * cfg.bit_fs())
      env.wait_edges(64);
    stop_run_va();
    env.scoreboard.flush();
    if (!model_positions(settle_bits, measure_bits, positions)) begin
      env.check(1'b0, $sformatf("%0d Mbit/s: model positions not available", rate_mbps));
      return;
    end
    sum = 0.0;
    square = 0.0;
    foreach (positions[i]) begin
      real error_t;
      error_t = timing_error(positions[i]);
      sum += error_t;
      square += error_t * error_t;
    end
    rms = $sqrt(square / positions.size());
    $display("INFO %0d Mbit/s: RMS timing error %f T, mean %f T over %0d channel samples",
             rate_mbps, rms, sum / positions.size(), positions.size());
    env.check(rms <= 0.03, $sformatf(
              "%0d Mbit/s: RMS timing error %f T above 0.03 T", rate_mbps, rms));
  endtask

  virtual task body();
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd600_000_000_000;
    measure(1550);
    measure(1200);
    measure(800);
  endtask
endclass

// BLANK BURST AND RELOCK
class ag_test_va_blank extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_blank", c, a, x, s);
    env.required_covers = '{"commit_under_traffic", "commit_beat", "defect_beat", "locked_beat"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    longint blank_start;
    longint blank_end;
    bit defect_seen;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd100_000_000_000;
    load_mmse(1200);
    blank_start = 12000;
    blank_end = blank_start + 2000;
    cfg = new(seed, 1200, 20000);
    cfg.snr_mdb = 20000;
    cfg.blank_start = int'(blank_start);
    cfg.blank_length = 2000;
    cfg.nbits = int'(blank_end + 12000);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 200;
    env.scoreboard.analysis_on = 1'b1;
    start_run_va(cfg, nco_step(1200));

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
    env.wait_edges(2 * AG_LAT_S + 16);
    stop_run_va();
    env.scoreboard.analysis_on = 1'b0;
    count_true_data(blank_end + 8000);
    env.check(env.scoreboard.defect_beats > 0, "no beat carried DEFECT in the blank burst");
    env.check(true_nolock == 0, $sformatf("%0d bits with NOLOCK after the relock time", true_nolock
              ));
    env.check(true_slips == 0 && true_errors * 20 <= true_bits && true_bits > 1500, $sformatf(
              "after relock: %0d errors in %0d bits, %0d slips", true_errors, true_bits, true_slips
              ));
    $display("INFO after relock: %0d errors in %0d bits, %0d slips", true_errors, true_bits,
             true_slips);
  endtask
endclass

// SHADOW SWAP UNDER TRAFFIC
class ag_test_va_commit extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_commit", c, a, x, s);
    env.required_covers = '{
        "commit_under_traffic",
        "commit_beat",
        "commit_refused_while_pending",
        "stall_cycle"
    };
  endfunction

  task write_coefficients(int scale_percent);
    ag_vec_t coefficients;
    bit ok;
    coefficients = ag_py::call("mmse_coefficients", '{1200}, ok);
    env.check(ok && coefficients.size() == AG_NTAP, "model MMSE coefficients not available");
    if (!ok || coefficients.size() != AG_NTAP) return;
    for (int i = 0; i < AG_NTAP; i++) begin
      int value;
      value = ag_regs_mirror::signed_field(32'(coefficients[i]), AG_COEF_W) * scale_percent / 100;
      env.write_ok(AG_REG_COEF0 + 12'(4 * i), 32'(value) & 32'h3FF);
    end
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    ag_apb_status_e second;
    logic [31:0] value;
    logic [31:0] unused;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd80_000_000_000;
    load_mmse(1200);

    // fast APB, so that a commit stays pending for several accesses
    env.apb.set_frequency_mhz(500);
    env.apb.max_idle = 0;
    cfg = new(seed, 1200, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(8000, 1200);
    env.sink.mode = AG_READY_BURSTS;
    env.sink.low_permille = 300;
    env.sink.burst_max = 20;
    start_run_va(cfg, nco_step(1200));
    env.wait_edges(1500);

    // coefficients, levels and gains swapped under traffic
    for (int i = 0; i < 4; i++) begin
      write_coefficients(80 + 10 * i);
      env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_COMMIT);
      env.commit(4'b0111, status);
      env.check(status == AG_APB_OK, "COMMIT under traffic failed");
      env.wait_edges(600);
      env.read_ok(AG_REG_COMMIT_STATUS, value);
      env.check(!value[AG_CS_PENDING] && value[AG_CS_MASK+:4] == 4'b0111, $sformatf(
                "COMMIT_STATUS %h after a swap", value));
      env.read_ok(AG_REG_INT_STATUS, value);
      env.check(value[AG_IRQ_COMMIT], "INT_STATUS.COMMIT not set after a commit");
    end

    // a second COMMIT and a shadow write while the first is pending
    write_coefficients(100);
    env.commit(4'b0001, status, 1'b0);
    env.check(status == AG_APB_OK, "first of two COMMITs failed");
    env.apb.access(1'b1, AG_REG_COMMIT, 32'h1, 4'hF, unused, second);
    env.check(second == AG_APB_SLVERR, $sformatf(
              "second COMMIT while pending ended %s", second.name()));
    if (second == AG_APB_SLVERR) ag_cover::hit("commit_refused_while_pending");
    env.apb.access(1'b1, AG_REG_COEF0, 32'h5, 4'hF, unused, second);
    env.check(second == AG_APB_SLVERR, $sformatf(
              "shadow write while pending ended %s", second.name()));
    env.resolve_commit();
    env.wait_edges(400);
    env.read_ok(AG_REG_COMMIT_STATUS, value);
    env.check(!value[AG_CS_PENDING], $sformatf("COMMIT_STATUS %h still pending", value));
    env.wait_edges(1500);
    stop_run_va();
    check_drops("after the swaps");
  endtask
endclass

// RESETS IN VARIANT A
class ag_test_va_reset extends ag_test_va;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_reset", c, a, x, s);
    env.required_covers = '{
        "core_reset_in_run",
        "first_access_after_core_reset_ok|first_access_after_core_reset_error",
        "first_access_after_presetn_ok",
        "apb_abandoned_by_presetn",
        "stall_cycle"
    };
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

  task core_reset_case(int pclk_mhz);
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    ag_apb_status_e first;
    logic [31:0] value;
    logic [31:0] unused;
    env.apb.set_frequency_mhz(pclk_mhz);
    load_mmse(1200);
    cfg = new(seed + pclk_mhz, 1200, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(3000, 1200);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 300;
    start_run_va(cfg, nco_step(1200));
    env.wait_edges(1200);
    fork
      env.apb.access(1'b1, AG_REG_INT_ENABLE, 32'h3, 4'hF, unused, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        @(env.apb.fall);
        env.core_reset(20_000_000);
      end
    join
    env.check(status == AG_APB_SLVERR || status == AG_APB_OK, $sformatf(
              "write in flight across rst_n ended %s at %0d MHz", status.name(), pclk_mhz));
    env.check(!env.core_vif.adc_en && !env.axis_vif.tvalid && !env.core_vif.irq,
              "adc_en, tvalid or irq high after rst_n");
    env.check(env.core_vif.dco_word == 15000, "dco_word not 15000 after rst_n");

    // first pclk cycle after the reset, either outcome and consistent
    env.apb.max_idle = 0;
    @(env.apb.fall);
    env.write(AG_REG_NCO_INIT, 32'h5000, first);
    env.apb.max_idle = 3;
    ag_cover::hit(
        first == AG_APB_OK ? "first_access_after_core_reset_ok"
                                     : "first_access_after_core_reset_error");
    wait_ready();
    env.read_ok(AG_REG_NCO_INIT, value);
    if (first == AG_APB_OK)
      env.check(value == 32'h5000, $sformatf("write after rst_n ended OK, NCO_INIT reads %h", value
                ));
    else
      env.check(value == 32'h4000, $sformatf("write after rst_n refused, NCO_INIT reads %h", value
                ));
    env.read_check(AG_REG_INT_ENABLE, 0, "INT_ENABLE after rst_n");
    env.read_check(AG_REG_WORD_COUNT, 0, "WORD_COUNT after rst_n");
    env.read_check(AG_REG_NCO_MAX, 32'h8800, "NCO_MAX after rst_n");
    env.read_check(AG_REG_HWCFG + 0, 32'h0100_B401, "HWCFG of variant A");
  endtask

  task apb_reset_case(int pclk_mhz);
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    logic [31:0] unused;
    longint resets_before;
    env.apb.set_frequency_mhz(pclk_mhz);
    cfg = new(seed + 5, 1550, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(3000, 1550);
    load_mmse(1600);
    env.sink.mode = AG_READY_BURSTS;
    start_run_va(cfg, nco_step(1550));
    env.wait_edges(800);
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
    if (status == AG_APB_OK) ag_cover::hit("first_access_after_presetn_ok");
    env.read_ok(AG_REG_COEF0 + 4, value);
    env.check(value == 32'h22 || value == env.regs.shadow[AG_REG_COEF0+4], $sformatf(
              "abandoned shadow write left %h", value));
    env.regs.shadow[AG_REG_COEF0+4] = value;
    env.read_ok(AG_REG_CTRL, value);
    env.check(value == 1, "CTRL lost by presetn");
    env.wait_edges(1200);
    env.check(env.in_monitor.resets == resets_before, "the core saw a reset");
    stop_run_va();
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd100_000_000_000;
    core_reset_case(100);
    core_reset_case(600);
    apb_reset_case(100);
    apb_reset_case(600);

    // a clean run after the resets
    env.apb.set_frequency_mhz(100);
    load_mmse(800);
    cfg = new(seed + 9, 800, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = bits_for(3000, 800);
    start_run_va(cfg, nco_step(800));
    env.wait_edges(2500);
    stop_run_va();
  endtask
endclass

// BER JOB, variant A
// One channel from the reset coefficients with both loops adapting, every
// beat against the model, then the detected bits in channel-sample order
// to the model's BER counter and the variant A floating-point twin.
class ag_test_va_ber extends ag_test_va;
  localparam int PreambleFrames = 32;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("va_ber_job", c, a, x, s);
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    ag_vec_t args;
    ag_vec_t report;
    ag_scoreboard_va board;
    ag_apb_status_e status;
    bit ok;
    int bits;
    int rate_mbps;
    int counted_frames;
    int file;
    string out_name;
    logic [31:0] adapt;
    longint stop_fs;
    longint expected;
    longint breaks;
    if (!on_variant_a()) return;
    board = env.scoreboard_va;
    if (!$value$plusargs("BER_BITS=%d", bits)) bits = 250000;
    if (!$value$plusargs("BER_RATE=%d", rate_mbps)) rate_mbps = 1550;
    if (!$value$plusargs("BER_OUT=%s", out_name)) out_name = "ber_result.txt";
    if (!$value$plusargs("BER_ADAPT=%h", adapt)) adapt = 32'(AG_ADAPT_RESET);
    counted_frames = (bits + FrameBits - 1) / FrameBits;
    env.time_limit_fs = longint'(PreambleFrames + counted_frames + 4) * FrameBits * 64'd1_400_000;
    env.write_ok(AG_REG_ADAPT, adapt);
    env.commit(4'b1000, status);
    env.check(status == AG_APB_OK, "COMMIT of ADAPT while disabled failed");
    cfg = new(seed, rate_mbps, 0);
    cfg.nbits = (PreambleFrames + counted_frames + 2) * FrameBits;
    board.analysis_on = 1'b1;
    start_run_va(cfg, nco_step(rate_mbps));
    if (!env.channel.ok) return;
    stop_fs = longint'(PreambleFrames + counted_frames + 1) * FrameBits * cfg.bit_fs();
    while (env.frontend.channel_time_fs() < stop_fs) env.wait_edges(256);
    env.wait_edges(2 * AG_LAT_S + 16);
    stop_run_va();

    // every channel word from word 0 on, with no drop
    expected = 0;
    breaks   = 0;
    foreach (board.analysed_words[i]) begin
      if (board.analysed_words[i] != expected) breaks++;
      expected = board.analysed_words[i] + 1;
    end
    env.check(breaks == 0, $sformatf("%0d breaks in the detected bit stream", breaks));
    args = '{
        env.channel.handle,
        board.model_handle,
        board.run,
        enable_edge(),
        PreambleFrames,
        counted_frames,
        adapt,
        board.analysed_words.size() * 4
    };
    foreach (board.analysed_bits[i])
      for (int lane = 0; lane < 4; lane++) args.push_back(board.analysed_bits[i][lane]);
    report = ag_py::call("ag_tb_va.ber_count_a", args, ok, "reset");
    env.check(ok && report.size() >= 8, "BER counting or the floating-point twin failed");
    file = $fopen(out_name, "w");
    if (ok && report.size() >= 8) begin
      $fdisplay(file, "seed %0d rate %0d bits %0d errors %0d slips %0d unaligned %0d", seed,
                rate_mbps, report[0], report[1], report[2], report[3]);
      $fdisplay(file, "twin_bits %0d twin_errors %0d twin_slips %0d twin_unaligned %0d", report[4],
                report[5], report[6], report[7]);
      $display(
          "INFO BER job: %0d errors in %0d bits, %0d slips, %0d frames unaligned; twin %0d in %0d",
          report[1], report[0], report[2], report[3], report[5], report[4]);
    end else $fdisplay(file, "seed %0d failed", seed);
    $fclose(file);
  endtask
endclass

// SLIP AFTER A FREQUENCY STEP, variant A at 1.2 and 1.55 Gbit/s
// At the top rate a step of +1% gives 1.5655 Gbit/s, a spacing of 1.022,
// and -1% gives 1.5345 Gbit/s, a spacing of 1.043. Both stay below 1.597
// Gbit/s, the 3% of loop room that the top rate leaves above the 1.0
// clamp, so the loop can still relock.
class ag_test_va_slip extends ag_test_va;
  localparam int RateMbps = 1200;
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
    super.new("va_slip", c, a, x, s);
    env.required_covers = '{"locked_beat"};
  endfunction

  virtual task body();
    int failed;
    if (!on_variant_a()) return;
    load_mmse(RateMbps);
    env.time_limit_fs = 64'd1_000_000_000_000;
    failed = 0;
    for (int i = 0; i < Seeds; i++) begin
      for (int sign = 1; sign >= -1; sign -= 2) begin
        bit passed;
        scenario(RateMbps, seed * 100 + i, StepBit + i * StepSpread, sign * StepPpm, passed);
        if (!passed) failed++;
      end
    end

    // TOP RATE
    load_mmse(TopRateMbps);
    for (int sign = 1; sign >= -1; sign -= 2) begin
      bit passed;
      scenario(TopRateMbps, seed * 100 + Seeds, StepBit, sign * StepPpm, passed);
      if (!passed) failed++;
    end
    env.check(failed == 0, $sformatf("%0d of %0d slip scenarios failed", failed, 2 * Seeds + 2));
  endtask

  function longint nolock_words();
    longint count;
    count = 0;
    foreach (env.scoreboard_va.analysed_nolock[i])
    if (env.scoreboard_va.analysed_nolock[i]) count++;
    return count;
  endfunction

  task automatic scenario(int rate_mbps, int unsigned channel_seed, int step_bit, int step_ppm,
                          output bit passed);
    ag_channel_cfg cfg;
    ag_lock_watch watch;
    bit locked;
    longint errors_before;
    longint nolock_at_fall;
    longint slip_end;
    longint slips;
    longint first_slip;
    errors_before = env.scoreboard.errors;
    cfg = new(channel_seed, rate_mbps, 0);
    cfg.step_bit = step_bit;
    cfg.step_ppm = step_ppm;
    cfg.nbits = ChannelBits;
    env.scoreboard.analysis_on = 1'b1;
    env.scoreboard.watch_lock(64'h7FFF_FFFF_FFFF_FFFF);
    start_run_va(cfg, nco_step(rate_mbps));
    if (!env.channel.ok) begin
      passed = 1'b0;
      return;
    end
    watch = new(env, cfg.describe());
    watch.check_locked_at(LockBits, step_bit - SettleBits, locked);
    if (!locked) begin
      stop_run_va();
      env.scoreboard.analysis_on = 1'b0;
      passed = 1'b0;
      return;
    end

    // SLIP
    watch.arm();
    watch.wait_fall(step_bit + SlipBound + LateReach);
    nolock_at_fall = nolock_words();
    watch.check_fall(step_bit, SlipBound);
    if (watch.fall_bit >= 0) watch.wait_relock(RelockBits, watch.fall_bit + RelockBits + LateReach);
    watch.check_relock(RelockBits);
    if (watch.fall_bit >= 0)
      env.check(nolock_words() > nolock_at_fall, $sformatf(
                "%s: no beat presented after the fall of PHASE_LOCK carried NOLOCK", cfg.describe()
                ));
    slip_end = watch.bit_now() - 256;
    slips = position_slips(step_bit, slip_end, first_slip);
    check_position_lock_slips({cfg.describe(), ", before the step"}, SettleBits, step_bit - 1);
    env.check(slips > 0, $sformatf(
              "%s: no model NCO position skipped or repeated a bit between the step and bit %0d",
              cfg.describe(),
              slip_end
              ));
    $display("INFO %s: PHASE_LOCK low at bit %0d, both flags at bit %0d, %0d slips from the step",
             cfg.describe(), watch.fall_bit, watch.relock_bit, slips);

    // AFTER THE RELOCK
    if (watch.relock_bit >= 0) watch.hold(watch.relock_bit + HoldBits);
    env.wait_edges(2 * AG_LAT_S + 16);
    stop_run_va();
    env.scoreboard.analysis_on = 1'b0;
    if (watch.relock_bit >= 0) begin
      count_true_data(watch.relock_bit);
      env.check(true_bits >= HoldBits * 8 / 10, $sformatf(
                "%s: only %0d bits after the relock compared with the true data",
                cfg.describe(),
                true_bits
                ));
      env.check(true_nolock == 0, $sformatf(
                "%s: %0d bits with NOLOCK after the relock", cfg.describe(), true_nolock));
      env.check(true_slips == 0, $sformatf(
                "%s: %0d bit slips after the relock", cfg.describe(), true_slips));
      env.check(
          true_errors * 20 <= true_bits, $sformatf(
          "%s: %0d bit errors in %0d bits after the relock", cfg.describe(), true_errors, true_bits
          ));
      $display("INFO %s: %0d errors in %0d bits after the relock, %0d slips", cfg.describe(),
               true_errors, true_bits, true_slips);
    end
    passed = (env.scoreboard.errors == errors_before);
  endtask
endclass


// TEST SELECTION, variant A
class ag_test_select_va;
  static function ag_test create(string name, virtual ag_core_if c, virtual ag_apb_if a,
                                 virtual ag_axis_if x, int unsigned seed);
    ag_test_va_fe_equal fe_equal;
    ag_test_va_e2e e2e;
    ag_test_va_lane lane;
    ag_test_va_lock lock;
    ag_test_va_lock_lost_sync lock_lost_sync;
    ag_test_va_timing_rms timing_rms;
    ag_test_va_blank blank;
    ag_test_va_commit commit;
    ag_test_va_reset reset;
    ag_test_va_ber ber;
    ag_test_va_dco_hold dco_hold;
    ag_test_va_slip slip;
    ag_test_status_counters status_counters;
    ag_test_status_snapshot status_snapshot;
    ag_test_status_quality status_quality;
    ag_test_status_reset status_reset;
    case (name)
      "va_dco_hold": begin
        dco_hold = new(c, a, x, seed);
        return dco_hold;
      end
      "va_fe_equal": begin
        fe_equal = new(c, a, x, seed);
        return fe_equal;
      end
      "va_e2e_800", "va_e2e_1200", "va_e2e_1550": begin
        e2e = new(c, a, x, seed, name.substr(7, name.len() - 1).atoi());
        return e2e;
      end
      "va_lane": begin
        lane = new(c, a, x, seed);
        return lane;
      end
      "va_lock_800", "va_lock_1200", "va_lock_1550": begin
        lock = new(c, a, x, seed, name.substr(8, name.len() - 1).atoi());
        return lock;
      end
      "va_lock_lost_sync": begin
        lock_lost_sync = new(c, a, x, seed);
        return lock_lost_sync;
      end
      "va_timing_rms": begin
        timing_rms = new(c, a, x, seed);
        return timing_rms;
      end
      "va_blank": begin
        blank = new(c, a, x, seed);
        return blank;
      end
      "va_commit": begin
        commit = new(c, a, x, seed);
        return commit;
      end
      "va_reset": begin
        reset = new(c, a, x, seed);
        return reset;
      end
      "va_ber": begin
        ber = new(c, a, x, seed);
        return ber;
      end
      "va_slip": begin
        slip = new(c, a, x, seed);
        return slip;
      end
      "va_status_counters": begin
        status_counters = new(c, a, x, seed, name);
        return status_counters;
      end
      "va_status_snapshot": begin
        status_snapshot = new(c, a, x, seed, name);
        return status_snapshot;
      end
      "va_status_quality": begin
        status_quality = new(c, a, x, seed, name);
        return status_quality;
      end
      "va_status_reset": begin
        status_reset = new(c, a, x, seed, name);
        return status_reset;
      end
      default: return ag_test_select_lock::create(name, c, a, x, seed);
    endcase
  endfunction
endclass
