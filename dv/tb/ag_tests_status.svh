// FIRST RISE OF irq after arming
class ag_irq_watch extends ag_edge_listener;
  bit armed;
  bit sampled;
  bit high_at_arm;
  longint rise_edge;  // clock edge at which irq rose, -1 before

  function void arm();
    armed = 1'b1;
    sampled = 1'b0;
    high_at_arm = 1'b0;
    rise_edge = -1;
  endfunction

  // A sample shows irq as it was after the edge before its own.
  virtual function void on_edge(ag_edge_t sample);
    if (!armed) return;
    if (!sampled && sample.irq) high_at_arm = 1'b1;
    sampled = 1'b1;
    if (sample.irq && rise_edge < 0) rise_edge = sample.clock_edge - 1;
  endfunction
endclass

// STATUS TEST BASE
// Counters, lock state, quality and snapshot against the model's register
// trace. The model numbers the edges of a run from the edge that captures
// word 0, and its trace gives the registers as read after each edge.
virtual class ag_test_status extends ag_test;
  localparam int TraceWidth = 12;  // columns of a trace row
  localparam int ColLockWords = 5;
  localparam int ColQualSum = 6;
  localparam int ColQualCount = 7;
  localparam int ColEvents = 11;
  localparam int SnapValues = AG_NTAP + AG_NLVL + 11;
  localparam int SnapWord = AG_NTAP + AG_NLVL;
  localparam int SnapLockWords = SnapWord + 4;
  localparam int SnapCounter = SnapWord + 5;
  localparam int SnapQualSum = SnapWord + 10;
  localparam logic [31:0] MaxCount = 32'hFFFF_FFFF;
  localparam logic [31:0] AllIrqs = (32'h1 << AG_NIRQ) - 1;
  localparam logic [31:0] ModelIrqs = (32'h1 << AG_IRQ_LOCK_GAIN) | (32'h1 << AG_IRQ_DEFECT_START) |
      (32'h1 << AG_IRQ_DEFECT_END) | (32'h1 << AG_IRQ_LOCK_LOSS) | (32'h1 << AG_IRQ_QUAL);
  // Variant A has no stated edge for the quality load, so there a quality
  // result is accepted within this many edges of the model's.
  localparam int QualSlack = 6;

  // Counter presets. A preset written at an unknown edge of the window
  // counts the increments from that edge on, so it keeps the model count
  // at both ends of the window.
  logic [31:0] preset[AG_NCNT];
  longint base_early[AG_NCNT];
  longint base_late[AG_NCNT];
  logic [31:0] last_copy[SnapValues];
  int rate_mbps;  // channel rate of the runs, the top rate of the variant
  ag_irq_watch watch;

  function new(string test_name, virtual ag_core_if core, virtual ag_apb_if apb_port,
               virtual ag_axis_if axis, int unsigned seed_value);
    super.new(test_name, core, apb_port, axis, seed_value);
    rate_mbps = ag_build::variant_a() ? 1550 : 1600;
    watch = new();
    env.frontend.listeners.push_back(watch);
    if (env.live == null) begin
      env.live = new(env.scoreboard, env.regs);
      env.scoreboard.live = env.live;
      env.frontend.listeners.push_back(env.live);
    end
  endfunction

  // RUNS
  // In variant A the NCO starts at the nominal step of the channel rate.
  task start_traffic(ag_channel_cfg cfg);
    if (ag_build::variant_a())
      env.write_ok(AG_REG_NCO_INIT, 32'((16384 * 1600 + rate_mbps / 2) / rate_mbps));
    env.start_run(cfg, 15000);
  endtask

  function ag_channel_cfg status_channel(int unsigned channel_seed, int offset_ppm);
    ag_channel_cfg cfg;
    cfg = new(channel_seed, rate_mbps, offset_ppm);
    return cfg;
  endfunction

  static function logic [11:0] snap_address(int index);
    if (index < AG_NTAP) return AG_REG_SNAP_COEF0 + 12'(4 * index);
    return AG_REG_SNAP_LEVEL0 + 12'(4 * (index - AG_NTAP));
  endfunction

  static function string snap_name(int index);
    string names[11] = '{
        "SNAP_WORD",
        "SNAP_DCO",
        "SNAP_INTEG",
        "SNAP_LOCK",
        "SNAP_LOCK_WORDS",
        "SNAP_CNT_DROP",
        "SNAP_CNT_DEFECT",
        "SNAP_CNT_REPAIR",
        "SNAP_CNT_SYNC_MISS",
        "SNAP_CNT_LOCK_LOSS",
        "SNAP_QUAL_SUM"
    };
    if (index < AG_NTAP) return $sformatf("SNAP_COEF%0d", index);
    if (index < SnapWord) return $sformatf("SNAP_LEVEL%0d", index - AG_NTAP);
    return names[index-SnapWord];
  endfunction

  // EDGES OF THE CURRENT RUN
  function int quality_slack();
    return ag_build::variant_a() ? QualSlack : 0;
  endfunction

  function longint run_edge();
    return env.frontend.clock_edge - env.scoreboard.run_first_edge[env.scoreboard.run];
  endfunction

  // An access performed at an edge inside [first, last] of the run
  task read_timed(logic [11:0] address, output logic [31:0] value, output longint first,
                  output longint last);
    first = run_edge();
    env.read_ok(address, value);
    last = run_edge();
  endtask

  task write_timed(logic [11:0] address, logic [31:0] value, output longint first,
                   output longint last);
    first = run_edge();
    env.write_ok(address, value);
    last = run_edge();
  endtask

  // MODEL QUERIES
  task model_call(ag_vec_t args, string kind, output ag_vec_t result, output bit found);
    bit ok;
    ag_vec_t call_args;
    env.scoreboard.flush();
    call_args = '{env.scoreboard.model_handle, env.scoreboard.run};
    foreach (args[i]) call_args.push_back(args[i]);
    result = ag_py::call("model_status", call_args, ok, kind);
    env.check(ok, {"model status query failed: ", kind});
    found = ok && result.size() > 0 && result[0] > 0;
  endtask

  // One value of a variant A edge and word query, -1 if the model has none
  task model_query(string kind, longint argument, output longint value);
    ag_vec_t result;
    bit found;
    model_call('{argument}, kind, result, found);
    value = (found && result.size() > 1) ? result[1] : -1;
    env.check(found, $sformatf("model has no %s for %0d", kind, argument));
  endtask

  // Trace rows of run edges first to last, TraceWidth values each. The
  // model answers once the word of the last edge has been captured.
  task model_trace(longint first, longint last, output ag_vec_t rows, output bit found);
    ag_vec_t result;
    int hold;
    hold = 0;
    rows = {};
    if (first < 0) first = 0;
    if (last < first) last = first;
    // The variant A scoreboard holds the latest edges back from the model.
    if (ag_build::variant_a()) hold = ag_scoreboard_va::HoldEdges + 1;
    while (env.scoreboard.model_ok && env.in_monitor.previous_enable && run_edge() <= last + hold)
      env.wait_edges(1);
    model_call('{first, last}, "trace", result, found);
    if (!found) begin
      env.check(1'b0, $sformatf("model has no trace for edges %0d to %0d", first, last));
      return;
    end
    for (int i = 1; i < result.size(); i++) rows.push_back(result[i]);
    found = rows.size() == TraceWidth * (last - first + 1);
    env.check(found, $sformatf(
              "model trace covers %0d of edges %0d to %0d", rows.size() / TraceWidth, first, last));
  endtask

  task model_at(longint run_index, int column, output longint value);
    ag_vec_t rows;
    bit found;
    model_trace(run_index, run_index, rows, found);
    value = found ? rows[column] : -1;
  endtask

  task model_counters(output longint values[AG_NCNT]);
    ag_vec_t result;
    bit found;
    foreach (values[i]) values[i] = 0;
    model_call('{}, "counters", result, found);
    if (!found || result.size() < AG_NCNT + 1) begin
      env.check(1'b0, "model counters not available");
      return;
    end
    foreach (values[i]) values[i] = result[i+1];
  endtask

  // COUNTER PRESETS
  // Written while disabled, where the model count cannot move.
  task preset_counters_idle(logic [31:0] values[AG_NCNT]);
    longint model[AG_NCNT];
    foreach (values[i]) env.write_ok(ag_regs_mirror::counter_address(i), values[i]);
    model_counters(model);
    foreach (values[i]) begin
      preset[i] = values[i];
      base_early[i] = model[i];
      base_late[i] = model[i];
    end
  endtask

  task clear_counters_idle();
    logic [31:0] zeros[AG_NCNT];
    foreach (zeros[i]) zeros[i] = 0;
    env.write_ok(AG_REG_CNT_CLEAR, (32'h1 << AG_NCNT) - 1);
    preset_counters_idle(zeros);
    foreach (zeros[i])
      env.read_check(ag_regs_mirror::counter_address(i), 0, "counter after CNT_CLEAR");
  endtask

  // Written under traffic inside the run edges [first, last]
  task preset_counter_live(int index, logic [31:0] value);
    longint first;
    longint last;
    write_timed(ag_regs_mirror::counter_address(index), value, first, last);
    preset[index] = value;
    model_at(first, index, base_early[index]);
    model_at(last - 1, index, base_late[index]);
  endtask

  static function logic [31:0] saturate(longint value);
    return (value >= longint'(MaxCount)) ? MaxCount : 32'(value);
  endfunction

  // Range of a counter whose model count lies in [low, high]
  function void counter_range(int index, longint model_low, longint model_high,
                              output logic [31:0] low, output logic [31:0] high);
    low  = saturate(longint'(preset[index]) + model_low - base_late[index]);
    high = saturate(longint'(preset[index]) + model_high - base_early[index]);
  endfunction

  // Counter read under traffic against the model trace of its read window
  task check_counter_live(int index, string what);
    logic [31:0] value;
    logic [31:0] low;
    logic [31:0] high;
    longint first;
    longint last;
    ag_vec_t rows;
    bit found;
    read_timed(ag_regs_mirror::counter_address(index), value, first, last);
    model_trace(first, last, rows, found);
    if (!found) return;
    counter_range(index, rows[index], rows[rows.size()-TraceWidth+index], low, high);
    env.check(value >= low && value <= high, $sformatf(
              "%s: counter %h reads %0d, model gives %0d to %0d (run edges %0d to %0d)",
              what,
              ag_regs_mirror::counter_address(
                  index
              ),
              value,
              low,
              high,
              first,
              last
              ));
  endtask

  // Counters while disabled, once the model has every event of the run
  task check_counters_idle(string what, int first_index = AG_CC_DEFECT);
    longint model[AG_NCNT];
    model_counters(model);
    for (int i = first_index; i < AG_NCNT; i++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] value;
      counter_range(i, model[i], model[i], low, high);
      env.read_ok(ag_regs_mirror::counter_address(i), value);
      env.check(value >= low && value <= high, $sformatf(
                "%s: counter %h reads %0d, model gives %0d to %0d",
                what,
                ag_regs_mirror::counter_address(
                    i
                ),
                value,
                low,
                high
                ));
    end
  endtask

  // INTERRUPTS
  // Bits cleared by a W1C write in [clear_first, clear_last] and read in
  // [read_first, read_last]. An event at the edge of the clear wins.
  task check_interrupts(longint clear_first, longint clear_last, string what,
                        logic [31:0] mask = ModelIrqs);
    logic [31:0] value;
    logic [31:0] must;
    logic [31:0] may;
    longint read_first;
    longint read_last;
    ag_vec_t rows;
    bit found;
    int slack;
    slack = quality_slack();
    read_timed(AG_REG_INT_STATUS, value, read_first, read_last);
    model_trace(clear_first, read_last + slack, rows, found);
    if (!found) return;
    must = '0;
    may  = '0;
    for (longint index = clear_first; index <= read_last + slack; index++) begin
      logic [31:0] events;
      events = 32'(rows[(index-clear_first)*TraceWidth+ColEvents]);
      if (index > clear_first && index <= read_last) may |= events & ~(32'h1 << AG_IRQ_QUAL);
      if (index > clear_first - slack && index <= read_last + slack)
        may |= events & (32'h1 << AG_IRQ_QUAL);
      if (index >= clear_last && index <= read_first) must |= events & ~(32'h1 << AG_IRQ_QUAL);
      if (index >= clear_last + slack && index <= read_first - slack)
        must |= events & (32'h1 << AG_IRQ_QUAL);
    end
    env.check((value & mask & ~may) == 0 && (must & mask & ~value) == 0, $sformatf(
              "%s: INT_STATUS %h, model sets %h and may set %h (mask %h)",
              what,
              value,
              must & mask,
              may & mask,
              mask
              ));
    for (int bit_index = 0; bit_index < AG_NIRQ; bit_index++)
      if (value[bit_index]) ag_cover::hit($sformatf("irq_bit_%0d", bit_index));
  endtask

  task clear_interrupts(output longint first, output longint last);
    write_timed(AG_REG_INT_STATUS, AllIrqs, first, last);
  endtask

  // irq against its definition, at a point where nothing can change it
  task check_irq_quiet(string what);
    logic [31:0] status;
    logic [31:0] enable;
    env.read_ok(AG_REG_INT_STATUS, status);
    env.read_ok(AG_REG_INT_ENABLE, enable);
    env.wait_edges(2);
    env.check(
        env.core_vif.irq == |(status & enable), $sformatf(
        "%s: irq %0d with INT_STATUS %h and INT_ENABLE %h", what, env.core_vif.irq, status, enable
        ));
  endtask

  // LOCK
  task wait_phase_lock(longint limit_bits, ag_channel_cfg cfg, output bit locked);
    logic [31:0] value;
    locked = 1'b0;
    while (!locked && env.frontend.channel_time_fs() < limit_bits * cfg.bit_fs()) begin
      env.wait_edges(64);
      env.read_ok(AG_REG_STATUS, value);
      locked = value[AG_ST_PHASE_LOCK];
    end
  endtask

  task wait_bits(longint bits, ag_channel_cfg cfg);
    while (env.frontend.channel_time_fs() < bits * cfg.bit_fs()) env.wait_edges(32);
  endtask

  // LOCK_WORDS is held from the first phase lock of the run
  task check_lock_words(string what);
    logic [31:0] value;
    longint first;
    longint last;
    ag_vec_t rows;
    bit found;
    read_timed(AG_REG_LOCK_WORDS, value, first, last);
    model_trace(first, last, rows, found);
    if (!found) return;
    env.check(
        value == 32'(rows[ColLockWords]) || value == 32'(rows[rows.size()-TraceWidth+ColLockWords]),
        $sformatf(
        "%s: LOCK_WORDS %0d, model %0d to %0d",
        what,
        value,
        rows[ColLockWords],
        rows[rows.size()-TraceWidth+ColLockWords]
        ));
    if (value != 0) ag_cover::hit("lock_words_set");
  endtask

  // SNAPSHOT
  task read_copy(output logic [31:0] copy[SnapValues], output logic [7:0] sequence_number);
    logic [31:0] status_before;
    logic [31:0] after;
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    for (int i = 0; i < SnapValues; i++) env.read_ok(snap_address(i), copy[i]);
    env.read_ok(AG_REG_SNAP_STATUS, after);
    env.check(status_before == after, $sformatf(
              "SNAP_STATUS moved from %h to %h while the copy was read", status_before, after));
    sequence_number = status_before[AG_SS_SEQ+:8];
  endtask

  task wait_not_busy(output logic [31:0] status);
    for (int i = 0; i < 40; i++) begin
      env.read_ok(AG_REG_SNAP_STATUS, status);
      if (!status[AG_SS_BUSY]) return;
    end
    env.check(1'b0, "SNAP_STATUS.BUSY never cleared");
  endtask

  // One snapshot under traffic, from the TAKE write to the comparison of
  // every copied field with the model's state at SNAP_WORD.
  task take_and_check(string what);
    logic [31:0] status;
    logic [31:0] status_before;
    logic [31:0] copy[SnapValues];
    logic [7:0] sequence_number;
    longint first;
    longint last;
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    write_timed(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, first, last);
    wait_not_busy(status);
    env.check(status[AG_SS_VALID] && status[AG_SS_SEQ+:8] == status_before[AG_SS_SEQ+:8] + 8'd1,
              $sformatf("%s: SNAP_STATUS %h after a TAKE from %h", what, status, status_before));
    read_copy(copy, sequence_number);
    check_copy(copy, first, last, what);
  endtask

  // The word of a TAKE performed at run edge w is w - 3, the word that
  // reaches the equalizer input at w, three edges after its capture.
  // In variant A the model maps edges to the channel words at the
  // equalizer input.
  task check_copy(logic [31:0] copy[SnapValues], longint take_first, longint take_last,
                  string what);
    ag_vec_t result;
    ag_vec_t rows;
    longint word;
    longint low_word;
    longint high_word;
    longint input_edge;
    int mismatches;
    int slack;
    bit found;
    slack = quality_slack();
    word = longint'(copy[SnapWord]);
    low_word = take_first - 2;
    high_word = take_last - 3;
    input_edge = word + 3;
    if (ag_build::variant_a()) begin
      model_trace(take_last, take_last + QualSlack, rows, found);
      if (!found) return;
      model_query("input_word", take_first + 1, low_word);
      model_query("input_word", take_last, high_word);
      model_query("input_edge", word, input_edge);
    end
    env.check(word >= low_word && word <= high_word, $sformatf(
              "%s: SNAP_WORD %0d outside %0d to %0d for a TAKE at run edges %0d to %0d",
              what,
              word,
              low_word,
              high_word,
              take_first,
              take_last
              ));
    last_copy = copy;
    model_trace(input_edge - slack, input_edge + slack, rows, found);
    if (!found) return;
    model_call('{word}, "snapshot", result, found);
    if (!found || result.size() < SnapValues + 1) begin
      env.check(1'b0, $sformatf("%s: model has no snapshot of word %0d", what, word));
      return;
    end
    mismatches = 0;
    for (int i = 0; i < SnapValues; i++) begin
      logic [31:0] low;
      logic [31:0] high;
      logic [31:0] expected;
      bit good;
      expected = 32'(result[i+1]);
      low = expected;
      high = expected;
      if (i >= SnapCounter && i < SnapCounter + AG_NCNT) begin
        counter_range(i - SnapCounter, result[i+1], result[i+1], low, high);
        good = copy[i] >= low && copy[i] <= high;
      end else if (i == SnapQualSum) begin
        good = 1'b0;
        for (int row = 0; row <= 2 * slack; row++)
        if (copy[i] == 32'(rows[row*TraceWidth+ColQualSum])) good = 1'b1;
      end else begin
        good = copy[i] == expected;
      end
      if (!good) begin
        mismatches++;
        env.check(
            1'b0, $sformatf(
            "%s: word %0d %s reads %h, model %h to %h", what, word, snap_name(i), copy[i], low, high
            ));
      end
    end
    env.check(mismatches == 0, $sformatf(
              "%s: %0d copied fields differ from the model", what, mismatches));
    ag_cover::hit("snapshot_compared");
    if (copy[SnapWord+3][AG_ST_PHASE_LOCK]) ag_cover::hit("snapshot_locked");
    if (copy[SnapWord+3][AG_ST_DEFECT]) ag_cover::hit("snapshot_in_defect");
    if (copy[SnapLockWords] != 0) ag_cover::hit("snapshot_lock_words");
  endtask

  // FAST ACCESS for requests that must meet inside a few clk edges
  task fast_apb(bit on);
    env.apb.max_idle = on ? 0 : 3;
    env.apb.set_frequency_mhz(on ? 1000 : 200);
  endtask

  // Commits ADAPT with both loops off, so the live sets change at commits only
  task adaptation(bit on);
    ag_apb_status_e status;
    logic [31:0] value;
    value = 32'(AG_ADAPT_RESET);
    if (!on) value &= ~((32'h1 << AG_AD_LMS_EN) | (32'h1 << AG_AD_LVL_EN));
    env.write_ok(AG_REG_ADAPT, value);
    env.commit(4'b1000, status);
    env.check(status == AG_APB_OK, "COMMIT of ADAPT while disabled failed");
  endtask
endclass

// COUNTERS AND INTERRUPTS
class ag_test_status_counters extends ag_test_status;
  ag_apb_status_e status_unused;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "status_counters");
    super.new(test_name, c, a, x, s);
    env.required_covers = '{
        "irq_bit_0",
        "irq_bit_1",
        "irq_bit_2",
        "irq_bit_3",
        "irq_bit_4",
        "irq_bit_5",
        "irq_bit_6",
        "lock_words_set",
        "sync_miss_counted",
        "lock_loss_counted",
        "no_lock_loss_at_disable",
        "defect_end_at_disable",
        "count_at_maximum",
        "clear_during_increments",
        "write_during_increments"
    };
    // Variant A drops only when its output FIFO is full, so the drop run,
    // which needs a drop at every edge, is left to variant S.
    if (ag_build::variant_a())
      env.required_covers = '{
          "irq_bit_0",
          "irq_bit_1",
          "irq_bit_2",
          "irq_bit_4",
          "irq_bit_5",
          "lock_words_set",
          "sync_miss_counted",
          "lock_loss_counted",
          "no_lock_loss_at_disable",
          "defect_end_at_disable",
          "count_at_maximum"
      };
  endfunction

  // Run with a blank burst long enough to lose frequency lock
  task blank_run(int unsigned channel_seed, int blank_bits, output ag_channel_cfg cfg);
    cfg = status_channel(channel_seed, 0);
    cfg.snr_mdb = 22000;
    cfg.blank_start = 12000;
    cfg.blank_length = blank_bits;
    cfg.nbits = 12000 + blank_bits + 24000;
    start_traffic(cfg);
  endtask

  // EVENTS OF THE LOCK, DEFECT AND SYNC TRACKER
  task lock_loss_run();
    ag_channel_cfg cfg;
    bit locked;
    longint clear_first;
    longint clear_last;
    longint model_before[AG_NCNT];
    longint model_after[AG_NCNT];
    logic [31:0] value;
    clear_counters_idle();
    env.write_ok(AG_REG_INT_ENABLE, AllIrqs);
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    blank_run(seed * 10 + 1, 7000, cfg);
    clear_interrupts(clear_first, clear_last);
    wait_phase_lock(11000, cfg, locked);
    env.check(locked, "no phase lock before the blank burst");
    check_lock_words("first lock");
    check_interrupts(clear_first, clear_last, "first lock");
    clear_interrupts(clear_first, clear_last);

    // into the burst until the lock is lost, before any relock, so that
    // a LOCK_GAIN here would come from a fall
    wait_bits(12000 + 3000, cfg);
    for (int i = AG_CC_DEFECT; i < AG_NCNT; i++) check_counter_live(i, "in the blank burst");
    value = 0;
    while (!value[AG_IRQ_LOCK_LOSS] && env.frontend.channel_time_fs() < 19000 * cfg.bit_fs()) begin
      env.wait_edges(32);
      env.read_ok(AG_REG_INT_STATUS, value);
    end
    check_interrupts(clear_first, clear_last, "loss of lock in the blank burst");
    env.check(value[AG_IRQ_LOCK_LOSS] && !value[AG_IRQ_LOCK_GAIN], $sformatf(
              "INT_STATUS %h in the blank burst, expected LOCK_LOSS without LOCK_GAIN", value));
    clear_interrupts(clear_first, clear_last);

    // relock
    wait_bits(12000 + 7000 + 10000, cfg);
    for (int i = AG_CC_DEFECT; i < AG_NCNT; i++) check_counter_live(i, "after the relock");
    check_lock_words("after the relock");
    check_interrupts(clear_first, clear_last, "end of the burst and relock");

    // A fall of PHASE_LOCK by the disable is no LOCK_LOSS
    env.read_ok(AG_REG_STATUS, value);
    env.check(value[AG_ST_PHASE_LOCK], $sformatf("STATUS %h before the disable", value));
    model_counters(model_before);
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    stop_run();
    model_counters(model_after);
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(!value[AG_IRQ_LOCK_LOSS], $sformatf("INT_STATUS %h after a disable in lock", value));
    if (!value[AG_IRQ_LOCK_LOSS] && model_after[AG_CC_LOCK_LOSS] == model_before[AG_CC_LOCK_LOSS])
      ag_cover::hit("no_lock_loss_at_disable");
    check_counters_idle("after the blank run");
    if (model_after[AG_CC_SYNC_MISS] > base_early[AG_CC_SYNC_MISS])
      ag_cover::hit("sync_miss_counted");
    if (model_after[AG_CC_LOCK_LOSS] > base_early[AG_CC_LOCK_LOSS])
      ag_cover::hit("lock_loss_counted");
    check_irq_quiet("after the blank run");
  endtask

  // SATURATION. CNT_DEFECT steps to the top at the first defect entry and
  // sets CNT_SAT. Counters already at the top stay there without it.
  task saturation_run();
    ag_channel_cfg cfg;
    logic [31:0] values[AG_NCNT];
    logic [31:0] value;
    bit seen;
    values = '{0, MaxCount - 1, MaxCount, MaxCount, MaxCount};
    preset_counters_idle(values);
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    env.write_ok(AG_REG_INT_ENABLE, 32'h1 << AG_IRQ_CNT_SAT);
    blank_run(seed * 10 + 2, 7000, cfg);
    seen = 1'b0;
    while (!seen && env.frontend.channel_time_fs() < (12000 + 3000) * cfg.bit_fs()) begin
      env.wait_edges(32);
      env.read_ok(AG_REG_INT_STATUS, value);
      seen = value[AG_IRQ_CNT_SAT];
    end
    env.check(seen, "CNT_SAT not set by the defect entry that takes CNT_DEFECT to the top");
    env.read_check(AG_REG_CNT_DEFECT, MaxCount, "CNT_DEFECT at the top");
    env.wait_edges(2);
    env.check(env.core_vif.irq, "irq low with CNT_SAT set and enabled");
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_CNT_SAT);
    env.wait_edges(2);
    env.check(!env.core_vif.irq, "irq high after CNT_SAT was cleared");
    wait_bits(12000 + 7000 + 10000, cfg);
    stop_run();
    check_counters_idle("saturated counters");
    for (int i = AG_CC_DEFECT; i < AG_NCNT; i++)
      env.read_check(ag_regs_mirror::counter_address(i), MaxCount, "counter held at the top");
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(!value[AG_IRQ_CNT_SAT], $sformatf(
              "INT_STATUS %h: CNT_SAT set again by counters already at the top", value));
    ag_cover::hit("count_at_maximum");
    env.write_ok(AG_REG_INT_ENABLE, AllIrqs);
  endtask

  // DROPS. While tready is low every beat that arrives is dropped, so
  // CNT_DROP steps at every edge and a clear or a write meets an increment.
  function longint drops();
    return env.scoreboard.delivered - env.scoreboard.presented;
  endfunction

  task drop_write(bit clear, logic [31:0] value, output longint drops_first,
                  output longint drops_last);
    drops_first = drops();
    if (clear) env.write_ok(AG_REG_CNT_CLEAR, 32'h1 << AG_CC_DROP);
    else env.write_ok(AG_REG_CNT_DROP, value);
    drops_last = drops();
  endtask

  task check_drops(logic [31:0] written, longint drops_first, longint drops_last, string what);
    logic [31:0] value;
    longint low;
    longint high;
    env.read_ok(AG_REG_CNT_DROP, value);
    low  = longint'(written) + drops() - drops_last;
    high = longint'(written) + drops() - drops_first;
    env.check(value >= saturate(low) && value <= saturate(high), $sformatf(
              "%s: CNT_DROP %0d, expected %0d to %0d", what, value, saturate(low), saturate(high)));
  endtask

  task drop_run();
    ag_channel_cfg cfg;
    longint drops_first;
    longint drops_last;
    logic [31:0] value;
    cfg = status_channel(seed * 10 + 3, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 40000;
    env.write_ok(AG_REG_CNT_CLEAR, 32'h1 << AG_CC_DROP);
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    start_traffic(cfg);
    env.wait_edges(600);

    // clear while the counter steps
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(60);
    drop_write(1'b1, 0, drops_first, drops_last);
    env.wait_edges(60);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(20);
    check_drops(0, drops_first, drops_last, "clear during drops");
    ag_cover::hit("clear_during_increments");

    // write while the counter steps
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(60);
    drop_write(1'b0, 32'd100000, drops_first, drops_last);
    env.wait_edges(60);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(20);
    check_drops(100000, drops_first, drops_last, "write during drops");
    ag_cover::hit("write_during_increments");

    // write near the top, the drops take it there
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(30);
    drop_write(1'b0, MaxCount - 10, drops_first, drops_last);
    env.wait_edges(80);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(20);
    check_drops(MaxCount - 10, drops_first, drops_last, "drops at the top");
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_CNT_SAT] && value[AG_IRQ_DROP], $sformatf(
              "INT_STATUS %h after drops took CNT_DROP to the top", value));
    for (int bit_index = 0; bit_index < AG_NIRQ; bit_index++)
      if (value[bit_index]) ag_cover::hit($sformatf("irq_bit_%0d", bit_index));

    // One below the top, written while a drop steps the counter at every
    // edge. The step at the write edge itself must set CNT_SAT.
    env.sink.mode = AG_READY_HOLD_LOW;
    env.wait_edges(30);
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_CNT_SAT);
    drop_write(1'b0, MaxCount - 1, drops_first, drops_last);
    env.wait_edges(30);
    env.sink.mode = AG_READY_ALWAYS;
    env.wait_edges(20);
    env.read_check(AG_REG_CNT_DROP, MaxCount, "CNT_DROP written one below the top during drops");
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_CNT_SAT], $sformatf(
              "INT_STATUS %h: no CNT_SAT after a write of 0xFFFFFFFE during drops", value));
    stop_run();
  endtask

  // A disable in a defect ends it, which sets DEFECT_END. The fall of
  // PHASE_LOCK that the disable causes sets no LOCK_LOSS.
  task disable_in_defect();
    ag_channel_cfg cfg;
    logic [31:0] value;
    longint clear_first;
    longint clear_last;
    longint last_word;
    logic [31:0] may;
    ag_vec_t rows;
    bit found;
    blank_run(seed * 10 + 4, 3000, cfg);
    value = 0;
    while (!value[AG_ST_DEFECT] && env.frontend.channel_time_fs() < 15000 * cfg.bit_fs()) begin
      env.wait_edges(32);
      env.read_ok(AG_REG_STATUS, value);
    end
    env.check(value[AG_ST_DEFECT], "STATUS.DEFECT never set in the blank burst");
    clear_interrupts(clear_first, clear_last);
    env.enable(1'b0);
    last_word = env.scoreboard.run_word - 1;
    env.drain();
    env.read_ok(AG_REG_INT_STATUS, value);
    model_trace(clear_first, last_word, rows, found);
    if (!found) return;
    may = 0;
    for (int i = TraceWidth; i < rows.size(); i += TraceWidth) may |= 32'(rows[i+ColEvents]);
    env.check(value[AG_IRQ_DEFECT_END] && (!value[AG_IRQ_LOCK_LOSS] || may[AG_IRQ_LOCK_LOSS]),
              $sformatf("INT_STATUS %h after a disable in a defect, model events %h", value, may));
    if (value[AG_IRQ_DEFECT_END]) ag_cover::hit("defect_end_at_disable");
  endtask

  // CNT_CLEAR clears the selected counters only
  task clear_selected();
    logic [31:0] values[AG_NCNT];
    values = '{32'd11, 32'd22, 32'd33, 32'd44, 32'd55};
    preset_counters_idle(values);
    env.write_ok(AG_REG_CNT_CLEAR, (32'h1 << AG_CC_REPAIR) | (32'h1 << AG_CC_LOCK_LOSS));
    env.read_check(AG_REG_CNT_DROP, 11, "CNT_DROP kept by CNT_CLEAR");
    env.read_check(AG_REG_CNT_DEFECT, 22, "CNT_DEFECT kept by CNT_CLEAR");
    env.read_check(AG_REG_CNT_REPAIR, 0, "CNT_REPAIR cleared");
    env.read_check(AG_REG_CNT_SYNC_MISS, 44, "CNT_SYNC_MISS kept by CNT_CLEAR");
    env.read_check(AG_REG_CNT_LOCK_LOSS, 0, "CNT_LOCK_LOSS cleared");
    env.write(AG_REG_CNT_SYNC_MISS, 32'hAABB_CCDD, status_unused, 4'b0010);
    env.read_check(AG_REG_CNT_SYNC_MISS, 32'h0000_CC2C, "CNT_SYNC_MISS after a strobed write");
  endtask

  // COMMIT completes while disabled, bit 4
  task commit_interrupt();
    ag_apb_status_e status;
    logic [31:0] value;
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    env.commit(4'b0000, status);
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value == (32'h1 << AG_IRQ_COMMIT), $sformatf(
              "INT_STATUS %h after a COMMIT while disabled", value));
    if (value[AG_IRQ_COMMIT]) ag_cover::hit("irq_bit_4");
  endtask

  virtual task body();
    env.time_limit_fs = 64'd400_000_000_000;
    env.apb.set_frequency_mhz(200);
    load_mmse(rate_mbps);
    adaptation(1'b0);
    clear_selected();
    commit_interrupt();
    lock_loss_run();
    saturation_run();
    disable_in_defect();
    if (!ag_build::variant_a()) drop_run();
  endtask
endclass

// SNAPSHOT
class ag_test_status_snapshot extends ag_test_status;
  localparam int SnapEdges = 5;  // from the TAKE edge to the completion edge, variant S

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "status_snapshot");
    super.new(test_name, c, a, x, s);
    env.required_covers = '{
        "snapshot_compared",
        "snapshot_locked",
        "snapshot_lock_words",
        "snapshot_idle",
        "snapshot_in_defect",
        "snapshot_after_counter_write",
        "snapshot_after_commit_word",
        "take_after_busy",
        "snapshot_done_before_disable",
        "irq_bit_8"
    };
    if (!ag_build::variant_a()) env.required_covers.push_back("snapshot_edge_timed");
  endfunction

  // TAKE while disabled copies the committed sets and the current values
  task idle_snapshot();
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] copy[SnapValues];
    logic [31:0] expected[SnapValues];
    logic [31:0] value;
    logic [7:0] sequence_number;
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_SNAP);
    env.write_ok(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE);
    env.read_ok(AG_REG_SNAP_STATUS, status);
    env.check(
        !status[AG_SS_BUSY] && status[AG_SS_VALID] &&
                  status[AG_SS_SEQ+:8] == status_before[AG_SS_SEQ+:8] + 8'd1,
        $sformatf("SNAP_STATUS %h after a TAKE while disabled, %h before", status, status_before));
    read_copy(copy, sequence_number);
    for (int i = 0; i < AG_NTAP; i++) expected[i] = env.regs.committed[AG_REG_COEF0+4*i] & 32'h3FF;
    for (int i = 0; i < AG_NLVL; i++)
      expected[AG_NTAP+i] = env.regs.committed[AG_REG_LEVEL0+4*i] & 32'hFF;
    env.read_ok(AG_REG_WORD_COUNT, expected[SnapWord]);
    expected[SnapWord+1] = env.regs.static_value[AG_REG_DCO_INIT] & 32'h3FFF;
    if (ag_build::variant_a())
      expected[SnapWord+1] = env.regs.static_value[AG_REG_NCO_INIT] & 32'hFFFF;
    expected[SnapWord+2] = expected[SnapWord+1] << 16;
    expected[SnapWord+3] = 0;
    env.read_ok(AG_REG_LOCK_WORDS, expected[SnapLockWords]);
    for (int i = 0; i < AG_NCNT; i++)
      env.read_ok(ag_regs_mirror::counter_address(i), expected[SnapCounter+i]);
    env.read_ok(AG_REG_QUAL_SUM, expected[SnapQualSum]);
    for (int i = 0; i < SnapValues; i++)
      env.check(copy[i] == expected[i], $sformatf(
                "idle snapshot: %s reads %h, expected %h", snap_name(i), copy[i], expected[i]));
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(value[AG_IRQ_SNAP], $sformatf("INT_STATUS %h after a snapshot", value));
    if (value[AG_IRQ_SNAP]) ag_cover::hit("irq_bit_8");
    ag_cover::hit("snapshot_idle");
  endtask

  // A snapshot under traffic with irq carrying INT_STATUS.SNAP alone. In
  // variant S the TAKE is performed at the edge that brings SNAP_WORD to the
  // equalizer input, and irq must rise exactly SnapEdges edges later.
  // Variant A has no stated completion edge and checks the copy only.
  task take_and_time(string what);
    longint take_edge;
    longint done_edge;
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_SNAP);
    watch.arm();
    take_and_check(what);
    env.wait_edges(2);
    watch.armed = 1'b0;
    if (ag_build::variant_a()) return;
    model_query("input_edge", longint'(last_copy[SnapWord]), take_edge);
    done_edge = watch.rise_edge - env.scoreboard.run_first_edge[env.scoreboard.run];
    env.check(!watch.high_at_arm && watch.rise_edge >= 0 && done_edge == take_edge + SnapEdges,
              $sformatf(
              "%s: irq rose at run edge %0d for a TAKE at edge %0d (word %0d), expected edge %0d",
              what,
              watch.rise_edge < 0 ? -1 : done_edge,
              take_edge,
              last_copy[SnapWord],
              take_edge + SnapEdges
              ));
    ag_cover::hit("snapshot_edge_timed");
  endtask

  // A counter written just before the TAKE: the copy shows the write
  task snapshot_after_counter_write(int index);
    longint first;
    longint last;
    logic [31:0] status;
    logic [31:0] copy[SnapValues];
    logic [7:0] sequence_number;
    fast_apb(1'b1);
    preset_counter_live(index, 32'h1000_0000 + 32'(index));
    write_timed(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, first, last);
    fast_apb(1'b0);
    wait_not_busy(status);
    read_copy(copy, sequence_number);
    check_copy(copy, first, last, "snapshot after a counter write");
    ag_cover::hit("snapshot_after_counter_write");
  endtask

  // COMMIT and TAKE back to back. The TAKE is performed at least seven
  // edges after the COMMIT, so its word follows the marked word and the
  // copy holds the committed coefficients.
  task snapshot_after_commit();
    ag_apb_status_e status;
    logic [31:0] snap_status;
    logic [31:0] copy[SnapValues];
    logic [7:0] sequence_number;
    longint first;
    longint last;
    longint word;
    for (int i = 0; i < AG_NTAP; i++) begin
      longint value;
      value = ag_regs_mirror::signed_field(env.regs.committed[AG_REG_COEF0+4*i], AG_COEF_W);
      env.write_ok(AG_REG_COEF0 + 12'(4 * i), 32'((value * 9) / 10) & 32'h3FF);
    end
    fast_apb(1'b1);
    env.commit(4'b0001, status, 1'b0);
    write_timed(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, first, last);
    fast_apb(1'b0);
    env.check(status == AG_APB_OK, "COMMIT before a TAKE failed");
    env.resolve_commit();
    wait_not_busy(snap_status);
    read_copy(copy, sequence_number);
    check_copy(copy, first, last, "snapshot after a commit");
    word = longint'(copy[SnapWord]);
    env.check(word > env.commit_word, $sformatf(
              "snapshot of word %0d, not after the marked word %0d", word, env.commit_word));
    if (word > env.commit_word) ag_cover::hit("snapshot_after_commit_word");
    if (word >= env.commit_word)
      for (int i = 0; i < AG_NTAP; i++)
        env.check(copy[i] == (env.regs.committed[AG_REG_COEF0+4*i] & 32'h3FF), $sformatf(
                  "snapshot of word %0d after the commit of word %0d: SNAP_COEF%0d %h, not %h",
                  word,
                  env.commit_word,
                  i,
                  copy[i],
                  env.regs.committed[AG_REG_COEF0+4*i]
                  ));
  endtask

  // Two TAKEs back to back. BUSY clears before the second is performed, so
  // it completes and the copy is its own.
  task take_twice();
    ag_apb_status_e second;
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] unused;
    logic [31:0] copy[SnapValues];
    logic [7:0] sequence_number;
    longint first[2];
    longint last[2];
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    fast_apb(1'b1);
    write_timed(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, first[0], last[0]);
    first[1] = run_edge();
    env.apb.access(1'b1, AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, 4'hF, unused, second);
    last[1] = run_edge();
    fast_apb(1'b0);
    wait_not_busy(status);
    env.check(second == AG_APB_OK, $sformatf("second TAKE ended %s", second.name()));
    env.check(status[AG_SS_SEQ+:8] == status_before[AG_SS_SEQ+:8] + 8'd2, $sformatf(
              "SNAP_STATUS %h after two TAKEs from %h", status, status_before));
    read_copy(copy, sequence_number);
    check_copy(copy, first[1], last[1], "second of two TAKEs");
    if (second == AG_APB_OK) ag_cover::hit("take_after_busy");
  endtask

  // TAKE and disable back to back. The snapshot completes before the
  // disable is performed, so SEQ steps once, SNAP is set and the copy is
  // that of the TAKE.
  task take_then_disable();
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] copy[SnapValues];
    logic [7:0] sequence_number;
    longint first;
    longint last;
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_SNAP);
    fast_apb(1'b1);
    write_timed(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE, first, last);
    env.enable(1'b0);
    fast_apb(1'b0);
    env.read_ok(AG_REG_SNAP_STATUS, status);
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(
        !status[AG_SS_BUSY] && status[AG_SS_VALID] &&
                  status[AG_SS_SEQ+:8] == status_before[AG_SS_SEQ+:8] + 8'd1 && value[AG_IRQ_SNAP],
        $sformatf(
        "snapshot before a disable: SNAP_STATUS %h from %h, INT_STATUS %h",
        status,
        status_before,
        value
        ));
    read_copy(copy, sequence_number);
    check_copy(copy, first, last, "snapshot before a disable");
    if (status[AG_SS_SEQ+:8] == status_before[AG_SS_SEQ+:8] + 8'd1)
      ag_cover::hit("snapshot_done_before_disable");
    env.drain();
  endtask

  virtual task body();
    ag_channel_cfg cfg;
    ag_rng rng;
    logic [31:0] values[AG_NCNT];
    rng = new(seed);
    env.time_limit_fs = 64'd400_000_000_000;
    env.apb.set_frequency_mhz(200);
    load_mmse(rate_mbps);
    adaptation(1'b0);
    foreach (values[i]) values[i] = 32'(rng.below(1 << 20));
    preset_counters_idle(values);
    idle_snapshot();

    // UNDER TRAFFIC, sets fixed between commits
    env.write_ok(AG_REG_INT_ENABLE, 32'h1 << AG_IRQ_SNAP);
    cfg = status_channel(seed * 10 + 1, 20000);
    cfg.snr_mdb = 22000;
    cfg.nbits = 100000;
    start_traffic(cfg);
    for (int i = 0; i < 8; i++) begin
      env.wait_edges(200 + rng.below(1200));
      take_and_time($sformatf("snapshot %0d of the fixed run", i));
    end
    snapshot_after_counter_write(AG_CC_SYNC_MISS);
    snapshot_after_commit();
    take_twice();
    take_and_check("snapshot after two TAKEs");
    stop_run();
    idle_snapshot();

    // UNDER TRAFFIC, both loops adapting
    adaptation(1'b1);
    cfg = status_channel(seed * 10 + 2, -20000);
    cfg.snr_mdb = 22000;
    cfg.blank_start = 9000;
    cfg.blank_length = 3000;
    cfg.nbits = 80000;
    start_traffic(cfg);
    wait_bits(9000 + 1000, cfg);
    take_and_time("snapshot in the blank burst");
    for (int i = 0; i < 6; i++) begin
      env.wait_edges(300 + rng.below(1500));
      take_and_time($sformatf("snapshot %0d of the adapting run", i));
    end
    snapshot_after_counter_write(AG_CC_DEFECT);
    stop_run();
    adaptation(1'b0);

    // SLOW CORE CLOCK, so that BUSY spans more APB cycles. Variant A runs
    // at its lowest rate instead, where words come on half of the cycles.
    cfg = new(seed * 10 + 3, 800, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 80000;
    if (ag_build::variant_a()) begin
      env.write_ok(AG_REG_NCO_INIT, 32'((16384 * 1600 + 400) / 800));
      env.start_run(cfg, 15000);
    end else begin
      env.write_ok(AG_REG_DCO_MIN, 0);
      env.write_ok(AG_REG_DCO_MAX, 0);
      env.start_run(cfg, 0);
    end
    for (int i = 0; i < 6; i++) begin
      env.wait_edges(300 + rng.below(300));
      take_twice();
      take_then_disable();
      env.enable(1'b1);
    end
    env.wait_edges(400);
    take_and_time("snapshot at the slow clock");
    stop_run();
    env.write_ok(AG_REG_DCO_INIT, 32'(AG_DCO_INIT_RESET));
    env.write_ok(AG_REG_DCO_MIN, 32'(AG_DCO_MIN_RESET));
    env.write_ok(AG_REG_DCO_MAX, 32'(AG_DCO_MAX_RESET));
  endtask
endclass

// QUALITY MEASURE AND LOCK STATE
class ag_test_status_quality extends ag_test_status;
  localparam int QualWaitEdges = 1200;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "status_quality");
    super.new(test_name, c, a, x, s);
    env.required_covers = '{
        "quality_sum_compared",
        "quality_over_defect",
        "quality_edge_timed",
        "irq_bit_7",
        "lock_words_set"
    };
  endfunction

  // irq carries INT_STATUS.QUAL alone. Once seen low after a clear, it must
  // rise at the model's next load of QUAL_SUM, at that edge in variant S and
  // within QualSlack edges in variant A.
  task time_quality(string what);
    longint armed_edge;
    longint seen_last;
    longint rise;
    longint first;
    longint expected;
    ag_vec_t rows;
    bit found;
    bit good;
    int slack;
    slack = quality_slack();
    for (int attempt = 0; attempt < 4; attempt++) begin
      env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_QUAL);
      armed_edge = run_edge();
      watch.arm();
      env.wait_edges(1);
      if (!watch.high_at_arm) break;
    end
    if (watch.high_at_arm) begin
      watch.armed = 1'b0;
      env.check(1'b0, $sformatf("%s: irq high after every clear of INT_STATUS.QUAL", what));
      return;
    end
    while (watch.rise_edge < 0 && run_edge() < armed_edge + QualWaitEdges) env.wait_edges(1);
    watch.armed = 1'b0;
    seen_last = run_edge() - 1;
    rise = -1;
    if (watch.rise_edge >= 0) begin
      rise = watch.rise_edge - env.scoreboard.run_first_edge[env.scoreboard.run];
      seen_last = rise;
    end

    // model loads after the edge at which irq was seen low
    first = armed_edge + 1 - slack;
    model_trace(first, seen_last + slack, rows, found);
    if (!found) return;
    expected = -1;
    good = rise < 0;
    for (int i = 0; i < rows.size() / TraceWidth; i++) begin
      longint load_edge;
      load_edge = first + i;
      if (!rows[i*TraceWidth+ColEvents][AG_IRQ_QUAL]) continue;
      if (rise >= 0 && load_edge >= rise - slack && load_edge <= rise + slack) good = 1'b1;
      if (rise < 0 && load_edge > armed_edge + slack && load_edge <= seen_last - slack) good = 1'b0;
      if (expected < 0 && load_edge > armed_edge) expected = load_edge;
    end
    if (slack == 0 && rise >= 0) good = rise == expected;
    env.check(good, $sformatf(
              "%s: irq rose at run edge %0d after run edge %0d, model loads QUAL_SUM at %0d",
              what,
              rise,
              armed_edge,
              expected
              ));
    if (rise >= 0) ag_cover::hit("quality_edge_timed");
  endtask

  // QUAL_COUNT and QUAL_SUM read between two reads of QUAL_COUNT. When the
  // count did not move, the sum is the one of that window.
  task check_quality(string what);
    logic [31:0] count_before;
    logic [31:0] count_after;
    logic [31:0] sum;
    longint first;
    longint last;
    longint unused;
    ag_vec_t rows;
    bit count_good;
    bit sum_good;
    bit found;
    read_timed(AG_REG_QUAL_COUNT, count_before, first, unused);
    env.read_ok(AG_REG_QUAL_SUM, sum);
    read_timed(AG_REG_QUAL_COUNT, count_after, unused, last);
    model_trace(first - quality_slack(), last + quality_slack(), rows, found);
    if (!found) return;
    count_good = 1'b0;
    sum_good   = 1'b0;
    for (int i = 0; i < rows.size(); i += TraceWidth) begin
      if (32'(rows[i+ColQualCount]) == count_before) count_good = 1'b1;
      if (32'(rows[i+ColQualCount]) == count_before && 32'(rows[i+ColQualSum]) == sum)
        sum_good = 1'b1;
    end
    env.check(count_good, $sformatf(
              "%s: QUAL_COUNT %0d, model %0d to %0d",
              what,
              count_before,
              rows[ColQualCount],
              rows[rows.size()-TraceWidth+ColQualCount]
              ));
    if (count_before == count_after && count_before != 0) begin
      env.check(sum_good, $sformatf(
                "%s: QUAL_SUM %0d of window %0d is not the model's", what, sum, count_before));
      ag_cover::hit("quality_sum_compared");
    end
  endtask

  // After the run the partial window is dropped. In variant S the registers
  // hold the model's values after the edge that follows the clearing edge,
  // the last one at which a window can complete. In variant A the last
  // window may complete up to QualSlack edges after the model's, so one
  // more is allowed there.
  task check_quality_after_run(int log2);
    logic [31:0] count;
    logic [31:0] sum;
    longint last;
    ag_vec_t rows;
    bit found;
    bit good;
    last = env.scoreboard.run_word - 1;
    env.read_ok(AG_REG_QUAL_COUNT, count);
    env.read_ok(AG_REG_QUAL_SUM, sum);
    if (ag_build::variant_a()) model_trace(last - QualSlack, last, rows, found);
    else model_trace(last + 1, last + 1, rows, found);
    if (!found) return;
    good = ag_build::variant_a() && count == 32'(rows[rows.size()-TraceWidth+ColQualCount]) + 1;
    for (int i = 0; i < rows.size(); i += TraceWidth)
      if (count == 32'(rows[i+ColQualCount]) && sum == 32'(rows[i+ColQualSum])) good = 1'b1;
    env.check(good, $sformatf(
              "LOG2 %0d after the run: QUAL_COUNT %0d QUAL_SUM %0d, model %0d and %0d at the end",
              log2,
              count,
              sum,
              rows[rows.size()-TraceWidth+ColQualCount],
              rows[rows.size()-TraceWidth+ColQualSum]
              ));
  endtask

  task quality_run(int log2, int blank_bits, longint run_bits);
    ag_channel_cfg cfg;
    logic [31:0] value;
    longint clear_first;
    longint clear_last;
    bit locked;
    env.write_ok(AG_REG_QUAL_WINDOW, 32'(log2));
    cfg = status_channel(seed * 10 + log2, 10000);
    cfg.snr_mdb = 20000;
    cfg.blank_start = 14000;
    cfg.blank_length = blank_bits;
    cfg.nbits = int'(run_bits) + 16000;
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    start_traffic(cfg);
    env.read_check(AG_REG_QUAL_COUNT, 0, "QUAL_COUNT at the start of a run");
    env.read_check(AG_REG_LOCK_WORDS, 0, "LOCK_WORDS at the start of a run");
    clear_interrupts(clear_first, clear_last);
    wait_phase_lock(11000, cfg, locked);
    env.check(locked, $sformatf("no phase lock in the quality run with LOG2 %0d", log2));
    check_lock_words("quality run");
    while (env.frontend.channel_time_fs() < run_bits * cfg.bit_fs()) begin
      env.wait_edges(100 + (1 << log2) / 2);
      check_quality($sformatf("LOG2 %0d", log2));
    end
    check_interrupts(clear_first, clear_last, $sformatf("quality run with LOG2 %0d", log2));
    check_lock_words("end of the quality run");
    for (int i = 0; i < 3; i++) time_quality($sformatf("LOG2 %0d quality load %0d", log2, i));
    stop_run();
    check_quality_after_run(log2);
    env.read_ok(AG_REG_INT_STATUS, value);
    if (value[AG_IRQ_QUAL]) ag_cover::hit("irq_bit_7");
    if (blank_bits > 0) ag_cover::hit("quality_over_defect");
  endtask

  // QUAL_SUM is kept, QUAL_COUNT and LOCK_WORDS clear at the next run
  task restart_keeps_sum();
    logic [31:0] sum;
    ag_channel_cfg cfg;
    env.read_ok(AG_REG_QUAL_SUM, sum);
    env.check(sum != 0, "QUAL_SUM zero after a quality run");
    cfg = status_channel(seed * 10 + 7, 0);
    cfg.snr_mdb = 20000;
    cfg.nbits = 20000;
    start_traffic(cfg);
    env.read_check(AG_REG_QUAL_SUM, sum, "QUAL_SUM at the start of the next run");
    env.read_check(AG_REG_QUAL_COUNT, 0, "QUAL_COUNT at the start of the next run");
    env.read_check(AG_REG_LOCK_WORDS, 0, "LOCK_WORDS at the start of the next run");
    stop_run();
  endtask

  virtual task body();
    env.time_limit_fs = 64'd400_000_000_000;
    env.apb.set_frequency_mhz(300);
    env.write_ok(AG_REG_INT_ENABLE, 32'h1 << AG_IRQ_QUAL);
    load_mmse(rate_mbps);
    adaptation(1'b0);
    quality_run(4, 2000, 30000);
    restart_keeps_sum();
    adaptation(1'b1);
    quality_run(8, 0, 24000);
    env.write_ok(AG_REG_QUAL_WINDOW, 32'(AG_QUAL_WINDOW_RESET));
  endtask
endclass

// RESET OF EACH DOMAIN ALONE
class ag_test_status_reset extends ag_test_status;
  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s,
               string test_name = "status_reset");
    super.new(test_name, c, a, x, s);
    env.required_covers = '{
        "status_after_presetn",
        "status_after_rst_n",
        "first_access_after_presetn_ok",
        "first_status_access_after_rst_n_ok|first_status_access_after_rst_n_error",
        "apb_abandoned_by_presetn"
    };
  endfunction

  // Every register of the periphery at its reset value
  task check_reset_values(string what);
    env.read_check(AG_REG_LOCK_WORDS, 0, what);
    env.read_check(AG_REG_QUAL_SUM, 0, what);
    env.read_check(AG_REG_QUAL_COUNT, 0, what);
    env.read_check(AG_REG_QUAL_WINDOW, 32'(AG_QUAL_WINDOW_RESET), what);
    env.read_check(AG_REG_SNAP_STATUS, 0, what);
    env.read_check(AG_REG_INT_STATUS, 0, what);
    env.read_check(AG_REG_INT_ENABLE, 0, what);
    for (int i = 0; i < AG_NCNT; i++) env.read_check(ag_regs_mirror::counter_address(i), 0, what);
    for (int i = 0; i < SnapValues; i++) env.read_check(snap_address(i), 0, what);
  endtask

  task wait_ready();
    logic [31:0] value;
    ag_apb_status_e status;
    for (int i = 0; i < 50; i++) begin
      env.read(AG_REG_ID, value, status);
      if (status == AG_APB_OK) return;
    end
    env.check(1'b0, "bridge never answered after the core reset");
  endtask

  // Registers of the periphery set away from their reset values, with a
  // snapshot taken under traffic
  task set_up_run(int unsigned channel_seed, logic [31:0] values[AG_NCNT],
                  output ag_channel_cfg cfg);
    bit locked;
    env.write_ok(AG_REG_QUAL_WINDOW, 32'd6);
    preset_counters_idle(values);
    env.write_ok(AG_REG_INT_ENABLE, 32'h1 << AG_IRQ_QUAL);
    cfg = status_channel(channel_seed, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 60000;
    env.sink.mode = AG_READY_ALWAYS;
    start_traffic(cfg);
    wait_phase_lock(11000, cfg, locked);
    env.check(locked, "no phase lock before the reset case");
    take_and_check("snapshot before the reset");
  endtask

  // presetn alone: the core keeps every register and the stream runs on
  task apb_reset_case();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] values[AG_NCNT];
    logic [31:0] value;
    logic [31:0] copy[SnapValues];
    logic [31:0] before_status;
    logic [31:0] unused;
    logic [7:0] sequence_number;
    longint resets_before;
    longint first;
    longint last;
    values = '{32'd0, 32'd1000, 32'd2000, 32'd3000, 32'd4000};
    set_up_run(seed * 10 + 1, values, cfg);
    env.read_ok(AG_REG_SNAP_STATUS, before_status);
    env.wait_edges(300);
    resets_before = env.in_monitor.resets;

    // a counter write in flight is abandoned
    fork
      env.apb.access(1'b1, AG_REG_CNT_REPAIR, 32'd777, 4'hF, unused, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        @(env.apb.fall);
        env.apb_reset(30_000_000);
      end
    join
    env.check(status == AG_APB_ABANDONED, $sformatf("access across presetn ended %s", status.name()
              ));

    // first pclk cycle after the reset
    env.apb.max_idle = 0;
    @(env.apb.fall);
    first = run_edge();
    env.read(AG_REG_SNAP_STATUS, value, status);
    last = run_edge();
    env.apb.max_idle = 3;
    env.check(status == AG_APB_OK && value == before_status, $sformatf(
              "first access after presetn ended %s with SNAP_STATUS %h, %h before",
              status.name(),
              value,
              before_status
              ));
    if (status == AG_APB_OK) ag_cover::hit("first_access_after_presetn_ok");

    // nothing of the periphery moved
    env.read_check(AG_REG_CTRL, 1, "CTRL after presetn");
    env.read_check(AG_REG_QUAL_WINDOW, 6, "QUAL_WINDOW after presetn");
    env.read_check(AG_REG_INT_ENABLE, 32'h1 << AG_IRQ_QUAL, "INT_ENABLE after presetn");
    read_copy(copy, sequence_number);
    foreach (copy[i])
      env.check(copy[i] == last_copy[i], $sformatf(
                "presetn changed %s from %h to %h", snap_name(i), last_copy[i], copy[i]));
    // The abandoned write may have been performed, never twice
    env.read_ok(AG_REG_CNT_REPAIR, value);
    if (value < values[AG_CC_REPAIR]) begin
      preset[AG_CC_REPAIR] = 777;
      model_at(run_edge(), AG_CC_REPAIR, base_late[AG_CC_REPAIR]);
    end
    for (int i = AG_CC_DEFECT; i < AG_NCNT; i++) check_counter_live(i, "after presetn");
    check_lock_words("after presetn");
    env.read_ok(AG_REG_QUAL_COUNT, value);
    env.check(value != 0, "QUAL_COUNT cleared by presetn");
    env.wait_edges(600);
    env.check(env.in_monitor.resets == resets_before, "the core saw a reset in presetn");
    ag_cover::hit("status_after_presetn");
    stop_run();
  endtask

  // rst_n alone in mid-traffic with a counter write in flight
  task core_reset_case();
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    ag_apb_status_e first_status;
    logic [31:0] values[AG_NCNT];
    logic [31:0] value;
    logic [31:0] unused;
    values = '{32'd5, 32'd6, 32'd7, 32'd8, 32'd9};
    set_up_run(seed * 10 + 2, values, cfg);
    env.write_ok(AG_REG_INT_STATUS, AllIrqs);
    env.wait_edges(300);
    fork
      env.apb.access(1'b1, AG_REG_CNT_DEFECT, 32'd4321, 4'hF, unused, status);
      begin
        wait (env.apb_vif.psel && env.apb_vif.penable);
        @(env.apb.fall);
        env.core_reset(20_000_000);
      end
    join
    env.check(status == AG_APB_SLVERR || status == AG_APB_OK, $sformatf(
              "counter write across rst_n ended %s", status.name()));

    // first pclk cycle after the reset: refused, or the reset value
    env.apb.max_idle = 0;
    @(env.apb.fall);
    env.read(AG_REG_CNT_DEFECT, value, first_status);
    env.apb.max_idle = 3;
    if (first_status == AG_APB_OK) begin
      env.check(value == 0, $sformatf("CNT_DEFECT %0d in the first access after rst_n", value));
      ag_cover::hit("first_status_access_after_rst_n_ok");
    end else begin
      env.check(first_status == AG_APB_SLVERR, $sformatf(
                "first access after rst_n ended %s", first_status.name()));
      ag_cover::hit("first_status_access_after_rst_n_error");
    end
    wait_ready();
    check_reset_values("after rst_n");
    env.check(!env.core_vif.irq, "irq high after rst_n");
    ag_cover::hit("status_after_rst_n");
    env.wait_edges(AG_LAT_S + 8);
  endtask

  virtual task body();
    env.time_limit_fs = 64'd300_000_000_000;
    env.apb.set_frequency_mhz(200);
    check_reset_values("after the first reset");
    load_mmse(rate_mbps);
    adaptation(1'b0);
    apb_reset_case();
    core_reset_case();
    load_mmse(rate_mbps);
    adaptation(1'b0);
    apb_reset_case();

    // pclk faster than clk
    env.apb.set_frequency_mhz(600);
    core_reset_case();
    load_mmse(rate_mbps);
    adaptation(1'b0);
    apb_reset_case();
  endtask
endclass
