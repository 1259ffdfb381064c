// WORD RECORD, keyed by the edge that captured the word
typedef struct {
  int          run;
  longint      word;
  logic [27:0] data;
  longint      start_fs;    // first DCO instant, from the channel origin
  longint      period_fs;
  bit          channel;
  longint      cycle;
  bit          discarded;   // a disable or reset cleared it before ag_out
  bit          has_expect;
  longint      expected;
  bit          presented;
} ag_word_t;

typedef struct {
  longint      clock_edge;
  longint      capture;
  logic [7:0]  tdata;
  logic [11:0] tuser;
  longint      previous;    // capture edge of the previous presented beat
} ag_beat_t;

// MODEL INPUT ITEM
typedef struct {
  int      kind;        // 1 run start, 2 commit, 3 word
  int      run;
  longint  clock_edge;
  longint  word;
  ag_vec_t payload;
} ag_item_t;

typedef class ag_live_checker;

// SCOREBOARD
// Words go to the model in blocks. Presented beats wait until the model
// has answered for their word, then every field is compared.
class ag_scoreboard;
  localparam int Block = 256;
  localparam int BeatLatency = AG_LAT_S + 1;  // capture edge to first sampling edge
  localparam int ItemRunStart = 1;
  localparam int ItemCommit = 2;
  localparam int ItemWord = 3;
  localparam int ItemStop = 4;
  localparam int ItemReset = 5;
  localparam int ResultDco = 1;
  localparam int ResultBeat = 2;

  ag_regs_mirror regs;
  ag_frontend frontend;
  ag_live_checker live;
  bit model_enabled;
  bit model_ok;
  longint model_handle;
  longint model_dco_latency;
  ag_word_t words[longint];
  ag_item_t items[$];
  ag_beat_t observed[$];
  longint dco_expect[longint];
  longint run_first_edge[int];
  int run;
  longint run_word;
  longint run_end_edge;
  bit commit_block;
  longint commit_block_edge;
  int commit_block_run;
  longint last_presented;  // capture edge, -1 after reset
  longint last_reset_edge;
  longint delivered;
  longint presented;
  longint checked_beats;
  longint checked_dco;
  longint errors;
  longint max_reported;
  string first_error;

  // true-data analysis
  bit analysis_on;
  ag_channel channel;
  longint analysis_from_fs;
  longint bit_errors;
  longint bits_counted;
  longint slips;
  longint nolock_after;
  longint timing_samples;
  real timing_sum;
  real timing_square;
  longint timing_from_fs;
  longint defect_beats;
  longint moved_commits;  // beats that took the COMMIT of a dropped beat
  ag_beat_t moved_commit_beat;
  int moved_commit_count;
  int dco_trace;  // DCO comparisons to list, +DCO_TRACE=n
  longint kind_count[string];
  string kind_first[string];
  longint dco_seen[longint];
  bit skip_dco;  // debugging against a partial design only, +DEBUG_SKIP_DCO=1
  longint current_edge;
  longint detected_time[$];
  bit detected_bit[$];
  longint alignment;
  bit ber_on;
  longint ber_first_bit;
  longint ber_start;
  longint ber_next;
  byte ber_bits[$];
  longint ber_first_sample;
  longint ber_breaks;

  // slips from the first locked beat of a run
  bit lock_watch_on;
  int lock_run;
  longint lock_seen_edge;  // -1 until a beat without NOLOCK is presented
  longint lock_seen_fs;
  longint lock_until_fs;  // instants from here on belong to a changed channel
  longint lock_previous;
  longint lock_instants;
  longint lock_slips;
  longint lock_first_slip_fs;

  // trace of one run for the true-bit checks
  bit trace_on;
  int trace_run;
  longint trace_sample_fs[$];  // variant S, every sampling instant of the run
  longint trace_word[$];  // word of every compared beat
  logic [3:0] trace_bits[$];
  bit trace_nolock[$];
  longint trace_lock_fs[$];  // presentation times at which NOLOCK changed
  bit trace_locked[$];

  function new(ag_regs_mirror mirror, ag_frontend front);
    regs = mirror;
    frontend = front;
    model_enabled = 1'b1;
    last_presented = -1;
    if (!$value$plusargs("MAX_ERRORS=%d", max_reported)) max_reported = 20;
    if (!$value$plusargs("DEBUG_SKIP_DCO=%d", skip_dco)) skip_dco = 1'b0;
    if (!$value$plusargs("DCO_TRACE=%d", dco_trace)) dco_trace = 0;
    run = 0;
    timing_from_fs = 64'h7FFF_FFFF_FFFF_FFFF;
    ber_start = -1;
    ber_first_sample = -1;
  endfunction

  function void error(string message);
    string kind;
    errors++;
    if (first_error == "") first_error = message;
    if (errors <= max_reported) $display("ERROR %0t: %s", $time, message);

    // errors of one kind share their text without the numbers
    kind = "";
    for (int i = 0; i < message.len() && kind.len() < 48; i++)
    if (!(message[i] inside {["0" : "9"]})) kind = {kind, message.substr(i, i)};
    if (kind_count.exists(kind)) kind_count[kind]++;
    else begin
      kind_count[kind] = 1;
      kind_first[kind] = message;
    end
  endfunction

  function void report_kinds();
    foreach (kind_count[kind]) $display("ERRORS %0d like: %s", kind_count[kind], kind_first[kind]);
  endfunction

  // MODEL
  virtual function void open_model();
    ag_vec_t result;
    bit ok;
    if (!model_enabled) return;
    result = ag_py::call("model_open", '{AG_VARIANT_S}, ok);
    if (!ok || result.size() < 3) begin
      model_ok = 1'b0;
      error("reference model could not be opened");
      return;
    end
    model_ok = 1'b1;
    model_handle = result[0];
    model_dco_latency = result[2];
  endfunction

  // EVENTS FROM THE INPUT MONITOR
  virtual function void on_enable(longint clock_edge);
    ag_item_t item;
    ag_vec_t  bank;
    run++;
    run_word = 0;
    run_end_edge = -1;
    item.kind = ItemRunStart;
    item.run = run;
    item.clock_edge = clock_edge;
    item.payload = '{run};
    bank = regs.static_list();
    foreach (bank[i]) item.payload.push_back(bank[i]);
    bank = regs.bank_list(1'b0);
    foreach (bank[i]) item.payload.push_back(bank[i]);
    items.push_back(item);
  endfunction

  virtual function void on_word(longint clock_edge, logic [27:0] data, ag_edge_t timing);
    ag_word_t record;
    ag_item_t item;
    record.run = run;
    record.word = run_word;
    record.data = data;
    record.start_fs = timing.word_start_fs;
    record.period_fs = timing.word_period_fs;
    record.channel = timing.word_channel;
    record.cycle = timing.word_cycle;
    if (run_word == 0) run_first_edge[run] = clock_edge;
    words[clock_edge] = record;
    measure_timing(record);
    watch_instants(clock_edge, record);
    trace_instants(record);
    item.kind = ItemWord;
    item.run = run;
    item.clock_edge = clock_edge;
    item.word = run_word;
    item.payload = '{longint'(data)};
    items.push_back(item);
    run_word++;
    if (!commit_block && count_words() >= Block) flush();
  endfunction

  // Words whose beat is not presented by the clearing or reset edge are
  // discarded.
  virtual function void on_stop(longint clock_edge, bit is_reset);
    longint   key;
    ag_item_t item;
    item.kind = is_reset ? ItemReset : ItemStop;
    item.run = run;
    item.clock_edge = clock_edge;
    items.push_back(item);
    run_end_edge = clock_edge;
    if (words.last(key)) begin
      do begin
        // A disable keeps the beat presented from the clearing edge. A reset
        // between edges also removes the beat presented from the edge before.
        if (key < clock_edge - AG_LAT_S + (is_reset ? 0 : 1)) break;
        words[key].discarded = 1'b1;
      end while (words.prev(
          key
      ));
    end
    foreach (dco_expect[key2]) if (key2 > clock_edge + (is_reset ? 0 : 1)) dco_expect.delete(key2);
    if (is_reset) begin
      last_presented  = -1;
      last_reset_edge = clock_edge;
      clear_drop_totals();
    end
    if (!commit_block) flush();
  endfunction

  // a word whose beat must be presented at the given sampling edge
  virtual function bit due_at(longint clock_edge);
    longint capture;
    capture = clock_edge - BeatLatency;
    return words.exists(capture) && !words[capture].discarded && capture >= last_reset_edge;
  endfunction

  virtual function void on_delivered(longint clock_edge);
    if (words.exists(clock_edge) && !words[clock_edge].discarded && clock_edge >= last_reset_edge)
      delivered++;
  endfunction

  // drop totals restart with CNT_DROP, at a quiet point
  function void clear_drop_totals();
    delivered = 0;
    presented = 0;
  endfunction

  // COMMITS
  function void commit_issued(longint clock_edge);
    commit_block = 1'b1;
    commit_block_edge = clock_edge;
    commit_block_run = run;
  endfunction

  function void commit_cancelled();
    commit_block = 1'b0;
    flush();
  endfunction

  virtual function void commit_marked(longint word_index, logic [3:0] mask);
    ag_item_t item;
    ag_vec_t bank;
    int position;
    position = -1;
    foreach (items[i]) begin
      if (items[i].kind == ItemWord && items[i].run == commit_block_run &&
          items[i].word == word_index) begin
        position = i;
        break;
      end
    end
    commit_block = 1'b0;
    if (position < 0) begin
      error($sformatf(
            "COMMIT_WORD %0d is not a captured word of run %0d after the COMMIT write",
            word_index,
            commit_block_run
            ));
      flush();
      return;
    end
    if (items[position].clock_edge < commit_block_edge)
      error($sformatf("COMMIT_WORD %0d was captured before the COMMIT write", word_index));
    ag_cover::hit("commit_under_traffic");
    item.kind = ItemCommit;
    item.run = commit_block_run;
    item.word = word_index;
    item.payload = '{word_index, longint'(mask)};
    bank = regs.bank_list(1'b0);
    foreach (bank[i]) item.payload.push_back(bank[i]);
    items.insert(position, item);
    if (live != null) live.note_load(commit_block_run, word_index, mask, bank);
    flush();
  endfunction

  function int count_words();
    int count;
    count = 0;
    foreach (items[i]) if (items[i].kind == ItemWord) count++;
    return count;
  endfunction

  // Sends every item that no open commit can still precede.
  function void flush();
    ag_vec_t args;
    ag_vec_t result;
    ag_item_t sent[$];
    bit ok;
    while (items.size() > 0 && !held_back(items[0])) sent.push_back(items.pop_front());
    if (sent.size() == 0) return;
    if (!model_enabled || !model_ok) return;
    args = '{model_handle, sent.size()};
    foreach (sent[i]) begin
      args.push_back(sent[i].kind);
      args.push_back(sent[i].payload.size());
      foreach (sent[i].payload[j]) args.push_back(sent[i].payload[j]);
    end
    result = ag_py::call("model_feed", args, ok);
    if (!ok) begin
      model_ok = 1'b0;
      error("reference model call failed");
      return;
    end
    // results come as kind, run, word, value
    for (int i = 0; i + 3 < result.size(); i += 4) begin
      longint word_edge;
      int result_run;
      result_run = int'(result[i+1]);
      if (!run_first_edge.exists(result_run)) begin
        error($sformatf("model answered for unknown run %0d", result_run));
        continue;
      end
      if (take_result(result[i], result_run, result[i+2], result[i+3])) continue;
      word_edge = run_first_edge[result_run] + result[i+2];
      if (result[i] == ResultDco) begin
        expect_dco(word_edge, result_run, result[i+3]);
      end else if (result[i] == ResultBeat) begin
        if (words.exists(word_edge)) begin
          words[word_edge].has_expect = 1'b1;
          words[word_edge].expected   = result[i+3];
        end
      end else begin
        error($sformatf("model answered with unknown kind %0d", result[i]));
      end
    end
    process_observed();
    if (live != null) live.compare();
  endfunction

  // a word that an open commit may still precede
  virtual function bit held_back(ag_item_t item);
    return commit_block && item.kind == ItemWord && item.clock_edge >= commit_block_edge;
  endfunction

  // true if a variant takes the result itself
  virtual function bit take_result(longint kind, int result_run, longint word, longint value);
    return 1'b0;
  endfunction

  // DCO WORD, shown from the seventh edge after the capture edge. The
  // model may answer before or after that edge has passed.

  function void expect_dco(longint clock_edge, int word_run, longint value);
    longint check_edge;
    check_edge = clock_edge + model_dco_latency + 1;
    if (word_run != run) return;
    if (run_end_edge >= 0 && check_edge > run_end_edge + 1) return;
    if (check_edge <= current_edge) compare_dco(check_edge, value & 16'h3FFF);
    else dco_expect[check_edge] = value & 16'h3FFF;
  endfunction

  function void compare_dco(longint clock_edge, longint value);
    if (skip_dco) return;
    if (!dco_seen.exists(clock_edge)) begin
      error($sformatf("dco_word of edge %0d was not recorded", clock_edge));
      return;
    end
    checked_dco++;
    if (dco_trace > 0) begin
      dco_trace--;
      $display("INFO dco_word at edge %0d is %0d, model %0d", clock_edge, dco_seen[clock_edge],
               value);
    end
    if (dco_seen[clock_edge] != value)
      error($sformatf(
            "dco_word at edge %0d is %0d, model %0d", clock_edge, dco_seen[clock_edge], value));
  endfunction

  virtual function void on_dco(longint clock_edge, logic [13:0] value);
    longint oldest;
    current_edge = clock_edge;
    dco_seen[clock_edge] = longint'(value);
    if (dco_seen.first(oldest) && oldest < clock_edge - 16384) dco_seen.delete(oldest);
    if (dco_expect.exists(clock_edge)) begin
      compare_dco(clock_edge, dco_expect[clock_edge]);
      dco_expect.delete(clock_edge);
    end
  endfunction

  // BEATS FROM THE OUTPUT MONITOR
  virtual function void on_beat(longint clock_edge, logic [7:0] tdata, logic [11:0] tuser);
    ag_beat_t beat;
    longint   capture;
    capture = clock_edge - BeatLatency;
    presented++;
    if (!words.exists(capture) || words[capture].discarded) begin
      longint nearest;
      nearest = capture;
      void'(words.prev(nearest));
      error($sformatf(
            {
              "beat first sampled at edge %0d carries no word captured %0d edges earlier ",
              "(%s, latest earlier word at edge %0d, run end %0d)"
            },
            clock_edge,
            BeatLatency,
            words.exists(
                capture
            ) ? "discarded" : "none",
            nearest,
            run_end_edge
            ));
      return;
    end
    words[capture].presented = 1'b1;
    if (words[capture].run == run) note_locked_beat(clock_edge, tuser);
    beat.clock_edge = clock_edge;
    beat.capture = capture;
    beat.tdata = tdata;
    beat.tuser = tuser;
    beat.previous = last_presented;
    last_presented = capture;
    observed.push_back(beat);
    process_observed();
  endfunction

  virtual function void process_observed();
    while (observed.size() > 0) begin
      ag_beat_t beat;
      beat = observed[0];
      if (model_enabled && model_ok && !words[beat.capture].has_expect) break;
      void'(observed.pop_front());
      check_beat(beat);
    end
  endfunction

  function int record_run(ag_beat_t beat);
    return words[beat.capture].run;
  endfunction

  function void check_beat(ag_beat_t beat);
    longint key;
    int beat_run;
    bit more;
    longint dropped;
    bit dropped_marker;
    ag_word_t record;
    logic [3:0] expect_bits;
    bit expect_defect;
    bit expect_nolock;
    bit expect_commit;
    int expect_count;

    // GAP COUNT from the words that reached ag_out and were not presented
    dropped = 0;
    dropped_marker = 1'b0;
    // The output clears its gap state at a disable, so only drops of the
    // beat's own run count.
    key = (beat.previous >= 0) ? beat.previous : last_reset_edge;
    beat_run = words[beat.capture].run;
    more = words.next(key) != 0;
    while (more && key < beat.capture) begin
      if (!words[key].discarded && !words[key].presented && words[key].run == beat_run) begin
        dropped++;
        if (words[key].has_expect && words[key].expected[6]) dropped_marker = 1'b1;
      end
      more = words.next(key) != 0;
    end
    expect_count = (dropped > 255) ? 255 : int'(dropped);
    if (dropped > 0) ag_cover::hit("gap_beat");
    if (dropped >= 255) ag_cover::hit("gap_count_saturated");
    if (dropped_marker) begin
      ag_cover::hit("commit_moved_to_gap_beat");
      moved_commits++;
      moved_commit_beat  = beat;
      moved_commit_count = expect_count;
    end
    if (beat.previous >= 0 && words.exists(
            beat.previous
        ) && words[beat.previous].run != record_run(
            beat
        ))
      ag_cover::hit("first_beat_of_run_behind_held_beat");
    if (beat.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W] != expect_count[7:0] ||
        beat.tuser[AG_TU_GAP] != (dropped > 0))
      error($sformatf(
            "beat of edge %0d: GAP %0d COUNT %0d, expected GAP %0d COUNT %0d",
            beat.clock_edge,
            beat.tuser[AG_TU_GAP],
            beat.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W],
            dropped > 0,
            expect_count
            ));
    if (beat.tdata[7:4] != 0)
      error($sformatf("beat of edge %0d: tdata[7:4] not zero", beat.clock_edge));

    record = words[beat.capture];
    checked_beats++;
    if (beat.tuser[AG_TU_DEFECT]) begin
      defect_beats++;
      ag_cover::hit("defect_beat");
    end
    if (beat.tuser[AG_TU_COMMIT]) ag_cover::hit("commit_beat");
    if (!beat.tuser[AG_TU_NOLOCK]) ag_cover::hit("locked_beat");
    if (model_enabled && model_ok) begin
      expect_bits   = record.expected[3:0];
      expect_defect = record.expected[4];
      expect_nolock = record.expected[5];
      expect_commit = record.expected[6] || dropped_marker;
      if (beat.tdata[3:0] != expect_bits || beat.tuser[AG_TU_DEFECT] != expect_defect ||
          beat.tuser[AG_TU_NOLOCK] != expect_nolock || beat.tuser[AG_TU_COMMIT] != expect_commit)
        error($sformatf(
              {
                "run %0d word %0d (edge %0d): bits %b defect %0d nolock %0d commit %0d, ",
                "model %b %0d %0d %0d"
              },
              record.run,
              record.word,
              beat.clock_edge,
              beat.tdata[3:0],
              beat.tuser[AG_TU_DEFECT],
              beat.tuser[AG_TU_NOLOCK],
              beat.tuser[AG_TU_COMMIT],
              expect_bits,
              expect_defect,
              expect_nolock,
              expect_commit
              ));
    end
    if (analysis_on) analyse(beat, record);
    trace_beat(record.run, record.word, beat.tdata[3:0], beat.tuser[AG_TU_NOLOCK]);

    // forget words that no later beat or bit offset can reach
    key = beat.capture - 64;
    while (words.first(key) && key < beat.capture - 64) words.delete(key);
  endfunction

  // TRUE DATA
  // Detected NRZI bits are kept with their sampling instants. The bit of
  // word n, lane q, belongs to instant 4n + q - D, and its true bit is the
  // one whose centre lies nearest, after one alignment shift that is
  // searched once per scenario, as a BER counter aligns on the data.

  function void analyse(ag_beat_t beat, ag_word_t record);
    if (beat.tuser[AG_TU_NOLOCK] && record.start_fs >= analysis_from_fs) nolock_after++;
    if (channel == null || !record.channel) return;
    if (ber_on) collect_ber(beat, record);
    if (record.start_fs < analysis_from_fs) return;
    for (int lane = 0; lane < 4; lane++) begin
      detected_time.push_back(record.start_fs + lane * record.period_fs);
      detected_bit.push_back(beat.tdata[lane]);
    end
  endfunction

  // BER COLLECTION
  // Every detected bit of the run by sample index, as the BER counter of
  // the model takes them, and the first sample that reaches a given bit.
  function void collect_ber(ag_beat_t beat, ag_word_t record);
    for (int lane = 0; lane < 4; lane++) begin
      longint index;
      index = 4 * record.cycle + lane;
      if (ber_start < 0) begin
        ber_start = index;
        ber_next  = index;
      end
      if (index != ber_next) ber_breaks++;
      ber_next = index + 1;
      ber_bits.push_back(byte'(beat.tdata[lane]));
      if (ber_first_sample < 0 && channel.bit_at(
              record.start_fs + lane * record.period_fs
          ) >= ber_first_bit)
        ber_first_sample = index;
    end
  endfunction

  function void clear_analysis(longint from_fs);
    analysis_from_fs = from_fs;
    detected_time.delete();
    detected_bit.delete();
    bit_errors = 0;
    bits_counted = 0;
    slips = 0;
    nolock_after = 0;
    alignment = 0;
  endfunction

  function void count_true_errors();
    longint best;
    longint best_errors;
    longint window;
    longint previous;
    bit_errors = 0;
    bits_counted = 0;
    slips = 0;
    if (channel == null || detected_bit.size() == 0) return;
    window = (detected_bit.size() < 512) ? detected_bit.size() : 512;
    best_errors = window + 1;
    best = 0;
    for (longint shift = -24; shift <= 24; shift++) begin
      longint errors_here;
      errors_here = 0;
      for (int i = 0; i < window; i++)
      if (detected_bit[i] != channel.nrzi(bit_at(detected_time[i]) + shift)) errors_here++;
      if (errors_here < best_errors) begin
        best_errors = errors_here;
        best = shift;
      end
    end
    alignment = best;
    previous  = bit_at(detected_time[0]) - 1;
    foreach (detected_bit[i]) begin
      longint index;
      index = bit_at(detected_time[i]);
      if (index != previous + 1) slips++;
      previous = index;
      bits_counted++;
      if (detected_bit[i] != channel.nrzi(index + best)) bit_errors++;
    end
  endfunction

  // bit whose centre is nearest to an instant
  function longint bit_at(longint time_fs);
    return channel.bit_at(time_fs);
  endfunction

  // Sampling instants against the nearest bit centre, taken on the input
  // side so that output drops do not thin the measurement.
  function void measure_timing(ag_word_t record);
    if (channel == null || !record.channel || record.start_fs < timing_from_fs) return;
    for (int lane = 0; lane < 4; lane++) begin
      longint time_fs;
      longint index;
      real error_t;
      time_fs = record.start_fs + lane * record.period_fs;
      index   = bit_at(time_fs);
      error_t = real'(time_fs - channel.centre_fs(index)) / real'(channel.period_of(index));
      timing_samples++;
      timing_sum += error_t;
      timing_square += error_t * error_t;
    end
  endfunction

  // SLIPS AFTER LOCK
  // Armed before a run starts. From the first beat of the run presented
  // without NOLOCK, every
  // sampling instant captured after it must fall on the bit after that of
  // the instant before, up to until_fs. The instants are taken on the input
  // side, so output drops do not break the sequence.

  function void watch_lock(longint until_fs);
    lock_watch_on = 1'b1;
    lock_run = run + 1;
    lock_seen_edge = -1;
    lock_seen_fs = -1;
    lock_until_fs = until_fs;
    lock_previous = -1;
    lock_instants = 0;
    lock_slips = 0;
    lock_first_slip_fs = -1;
  endfunction

  function void note_locked_beat(longint clock_edge, logic [11:0] tuser);
    trace_lock(tuser[AG_TU_NOLOCK]);
    if (!lock_watch_on || run != lock_run || lock_seen_edge >= 0 || tuser[AG_TU_NOLOCK]) return;
    lock_seen_edge = clock_edge;
    lock_seen_fs   = frontend.channel_time_fs();
  endfunction

  function void watch_instants(longint clock_edge, ag_word_t record);
    if (!lock_watch_on || lock_seen_edge < 0 || clock_edge <= lock_seen_edge) return;
    if (channel == null || !record.channel || record.run != lock_run) return;
    for (int lane = 0; lane < 4; lane++) begin
      longint time_fs;
      longint index;
      time_fs = record.start_fs + lane * record.period_fs;
      if (time_fs >= lock_until_fs) return;
      index = bit_at(time_fs);
      if (lock_previous >= 0 && index != lock_previous + 1) begin
        lock_slips++;
        if (lock_first_slip_fs < 0) lock_first_slip_fs = time_fs;
      end
      lock_previous = index;
      lock_instants++;
    end
  endfunction

  // RUN TRACE
  // Armed before a run starts. Keeps the sampling instants (variant S),
  // the bits and NOLOCK of every compared beat by word, and the channel
  // times at which NOLOCK changed on the presented beats.

  function void start_trace();
    trace_on  = 1'b1;
    trace_run = run + 1;
    trace_sample_fs.delete();
    trace_word.delete();
    trace_bits.delete();
    trace_nolock.delete();
    trace_lock_fs.delete();
    trace_locked.delete();
  endfunction

  function void trace_instants(ag_word_t record);
    if (!trace_on || record.run != trace_run) return;
    for (int lane = 0; lane < 4; lane++)
    trace_sample_fs.push_back(record.channel ? record.start_fs + lane * record.period_fs : -1);
  endfunction

  function void trace_beat(int beat_run, longint word, logic [3:0] bits, bit nolock);
    if (!trace_on || beat_run != trace_run) return;
    trace_word.push_back(word);
    trace_bits.push_back(bits);
    trace_nolock.push_back(nolock);
  endfunction

  function void trace_lock(bit nolock);
    if (!trace_on || run != trace_run) return;
    if (trace_locked.size() > 0 && trace_locked[$] == !nolock) return;
    trace_lock_fs.push_back(frontend.channel_time_fs());
    trace_locked.push_back(!nolock);
  endfunction

  function real timing_rms();
    if (timing_samples == 0) return 1.0;
    return $sqrt(timing_square / timing_samples);
  endfunction

  function real timing_mean();
    if (timing_samples == 0) return 0.0;
    return timing_sum / timing_samples;
  endfunction

  virtual function void finish();
    flush();
    if (commit_block) error("a COMMIT was left without its COMMIT_WORD");
    flush();
    if (model_enabled && !model_ok) error("no comparison against the reference model was possible");
    if (model_enabled && model_ok && observed.size() > 0)
      error($sformatf("%0d beats never got a model answer", observed.size()));
    if (live != null) live.finish();
  endfunction
endclass
