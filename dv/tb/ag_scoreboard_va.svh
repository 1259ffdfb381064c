// VARIANT A SCOREBOARD
// The model takes every captured ADC word and answers with the beats of
// the channel words. Latency is not fixed in A, so presented beats are
// matched in order, each beat standing COUNT words behind the previous
// one of its run.
typedef struct {
  int          run;
  longint      clock_edge;
  logic [7:0]  tdata;
  logic [11:0] tuser;
} ag_va_beat_t;

class ag_scoreboard_va extends ag_scoreboard;
  // A COMMIT marks a channel word that the model may already be making
  // from ADC words captured up to five edges before the write, so the
  // last words of a run stay with the testbench until COMMIT_WORD is known.
  localparam int HoldEdges = 8;
  localparam int FifoWords = AG_OUT_FIFO_DEPTH + 1;  // presented beat and queue
  localparam longint RunShift = 64'd1 << 40;

  longint run_start_edge[int];
  longint run_stop_edge[int];
  bit run_open;
  longint last_capture_edge;
  longint model_beats[longint];  // run and channel word to packed beat
  longint beat_values[longint];  // the same, for the output FIFO
  longint model_last[int];  // highest channel word answered per run
  ag_va_beat_t waiting[$];
  longint next_word[int];
  bit run_unaligned[int];
  longint channel_words[int];  // beats of each run known to the model
  longint reported_drops;
  bit count_saturated;

  // output FIFO of the interface specification, fed with the model's
  // arrival edges and driven by the observed handshakes
  ag_edge_t fifo_samples[$];
  bit fifo_reset_marks[$];
  longint arrival_at[longint];  // absolute edge to run and channel word
  longint arrivals_fetched[int];  // next channel word to ask for, per run
  longint known_edge;  // arrivals are known up to this edge
  bit sent_in_flush;
  longint fifo_presented;  // key, -1 when idle
  logic [7:0] fifo_tdata;
  logic [11:0] fifo_tuser;
  bit fifo_fresh;
  longint fifo_queue[$];
  logic [15:0] fifo_queue_beat[$];  // tdata and tuser of each queued key
  int fifo_pending_count;
  bit fifo_pending_commit;
  longint fifo_checked;
  longint fifo_drops;

  // upper bound of the beats held in ag_out, from the handshakes alone
  int occupancy_bound;
  longint drop_cycles[int];  // cycles of each run at which a drop was possible
  longint drops_reported[int];

  // observed sequence of a run, for the true-data analysis
  int analysed_run;
  longint analysed_words[$];
  logic [3:0] analysed_bits[$];
  bit analysed_gap[$];
  bit analysed_nolock[$];

  function new(ag_regs_mirror mirror, ag_frontend front);
    super.new(mirror, front);
    analysed_run = -1;
    fifo_presented = -1;
    known_edge = -1;
  endfunction

  static function longint key(int beat_run, longint word);
    return longint'(beat_run) * RunShift + word;
  endfunction

  virtual function void open_model();
    ag_vec_t result;
    bit ok;
    if (!model_enabled) return;
    result = ag_py::call("model_open", '{AG_VARIANT_A}, ok);
    if (!ok || result.size() < 1) begin
      model_ok = 1'b0;
      error("variant A reference model could not be opened");
      return;
    end
    model_ok = 1'b1;
    model_handle = result[0];
  endfunction

  // INPUT
  virtual function void on_enable(longint clock_edge);
    super.on_enable(clock_edge);
    run_start_edge[run] = clock_edge;
    run_open = 1'b1;
    if (known_edge > clock_edge - 1) known_edge = clock_edge - 1;
    next_word[run] = 0;
    drop_cycles[run] = 0;
    drops_reported[run] = 0;
  endfunction

  virtual function void on_word(longint clock_edge, logic [27:0] data, ag_edge_t timing);
    ag_item_t item;
    if (run_word == 0) run_first_edge[run] = clock_edge;
    last_capture_edge = clock_edge;
    item.kind = ItemWord;
    item.run = run;
    item.clock_edge = clock_edge;
    item.word = run_word;
    item.payload = '{longint'(data)};
    items.push_back(item);
    run_word++;
    if (!commit_block && count_words() >= Block + HoldEdges) flush();
  endfunction

  virtual function void on_stop(longint clock_edge, bit is_reset);
    ag_item_t item;
    item.kind = is_reset ? ItemReset : ItemStop;
    item.run = run;
    item.clock_edge = clock_edge;
    items.push_back(item);
    run_end_edge = clock_edge;
    if (run_open) run_stop_edge[run] = clock_edge;
    run_open = 1'b0;
    if (is_reset) begin
      last_reset_edge = clock_edge;
      occupancy_bound = 0;
      fifo_reset();
    end
    if (!commit_block) flush();
  endfunction

  virtual function bit held_back(ag_item_t item);
    bit held;
    // The flush loop can call this on the default item of an empty queue,
    // which must not move the known edge.
    if (item.kind < ItemRunStart) return 1'b1;
    held = 1'b0;
    if (item.kind == ItemWord) begin
      if (commit_block) held = item.clock_edge >= commit_block_edge - HoldEdges;
      else if (run_open && item.run == run) held = item.clock_edge > last_capture_edge - HoldEdges;
    end
    // A run start or a reset clears the model's arrival edges, so it goes
    // first in a call of its own, after those of the run before are read.
    if (!held && sent_in_flush && (item.kind == ItemRunStart || item.kind == ItemReset))
      held = 1'b1;
    if (held) return 1'b1;
    sent_in_flush = 1'b1;

    // The model places every arrival up to the edge of the last word sent.
    // After a stop no arrival comes until the next run's words.
    if (item.kind == ItemWord) known_edge = item.clock_edge;
    else if (item.kind == ItemRunStart) known_edge = item.clock_edge - 1;
    else if (item.kind != ItemCommit && item.run < run) known_edge = run_start_edge[item.run+1] - 1;
    else if (item.kind != ItemCommit) known_edge = 64'h3FFF_FFFF_FFFF_FFFF;
    return 1'b0;
  endfunction

  // The marked word is the first channel word to enter ag_cond after the
  // write, so the commit goes ahead of every word held back since it.
  virtual function void commit_marked(longint word_index, logic [3:0] mask);
    ag_item_t item;
    ag_vec_t bank;
    int position;
    position = items.size();
    foreach (items[i]) begin
      if (items[i].run != commit_block_run) continue;
      if ((items[i].kind == ItemWord && items[i].clock_edge >= commit_block_edge - HoldEdges) ||
          items[i].kind == ItemStop || items[i].kind == ItemReset) begin
        position = i;
        break;
      end
    end
    commit_block = 1'b0;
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

  virtual function bit take_result(longint kind, int result_run, longint word, longint value);
    if (kind == ResultDco) return 1'b1;
    if (kind != ResultBeat) return 1'b0;
    model_beats[key(result_run, word)] = value;
    beat_values[key(result_run, word)] = value;
    if (!model_last.exists(result_run) || word > model_last[result_run])
      model_last[result_run] = word;
    return 1'b1;
  endfunction

  // dco_word holds its reset value in variant A
  virtual function void on_dco(longint clock_edge, logic [13:0] value);
    current_edge = clock_edge;
    checked_dco++;
    if (value != 14'd15000)
      error($sformatf("dco_word %0d at edge %0d, variant A holds 15000", value, clock_edge));
  endfunction

  virtual function bit due_at(longint clock_edge);
    return 1'b0;
  endfunction

  virtual function void on_delivered(longint clock_edge);
  endfunction

  // DROP BOUND
  // Called for every edge outside reset. A beat can be dropped at an edge
  // only if the presented beat stays and the queue behind it may be full.
  function void on_output_edge(ag_edge_t sample);
    bit accepted;
    int held;
    fifo_samples.push_back(sample);
    fifo_reset_marks.push_back(1'b0);
    accepted = sample.tvalid && sample.tready;
    held = sample.tvalid ? occupancy_bound : 0;
    if (sample.tvalid && !accepted && held >= FifoWords && drop_cycles.exists(run))
      drop_cycles[run]++;
    held = held - (accepted ? 1 : 0) + (run_open ? 1 : 0);
    if (held > FifoWords) held = FifoWords;
    if (held < 0) held = 0;
    occupancy_bound = held;
  endfunction

  // OUTPUT
  function int beat_run(longint clock_edge);
    int result;
    result = -1;
    foreach (run_start_edge[r]) if (run_start_edge[r] < clock_edge) result = r;
    return result;
  endfunction

  virtual function void on_beat(longint clock_edge, logic [7:0] tdata, logic [11:0] tuser);
    ag_va_beat_t beat;
    presented++;
    beat.run = beat_run(clock_edge);
    beat.clock_edge = clock_edge;
    beat.tdata = tdata;
    beat.tuser = tuser;
    if (beat.run < 0) begin
      error($sformatf("beat first sampled at edge %0d before any run", clock_edge));
      return;
    end
    if (run_stop_edge.exists(beat.run) && clock_edge > run_stop_edge[beat.run] + 1) begin
      error($sformatf(
            "beat first sampled at edge %0d after run %0d ended at edge %0d",
            clock_edge,
            beat.run,
            run_stop_edge[beat.run]
            ));
      return;
    end
    account_drops(beat);
    if (beat.run == run) note_locked_beat(clock_edge, tuser);
    waiting.push_back(beat);
    process_observed();
  endfunction

  // Drops are counted from the beats alone, so the totals hold even where
  // the model cannot answer.
  function void account_drops(ag_va_beat_t beat);
    int count;
    count = int'(beat.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W]);
    if (count == 0) return;
    ag_cover::hit("gap_beat");
    reported_drops += count;
    drops_reported[beat.run] += count;
    if (drops_reported[beat.run] > drop_cycles[beat.run])
      error($sformatf(
            "run %0d: %0d beats dropped by edge %0d, but ag_out was full at %0d edges at most",
            beat.run,
            drops_reported[beat.run],
            beat.clock_edge,
            drop_cycles[beat.run]
            ));
  endfunction

  virtual function void process_observed();
    sent_in_flush = 1'b0;
    fetch_arrivals();
    run_fifo();
    while (waiting.size() > 0) begin
      ag_va_beat_t beat;
      longint word;
      int count;
      beat = waiting[0];
      if (!model_enabled || !model_ok) begin
        void'(waiting.pop_front());
        continue;
      end
      count = int'(beat.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W]);
      word  = next_word[beat.run] + count;
      if (!run_unaligned.exists(
              beat.run
          ) && !model_beats.exists(
              key(beat.run, word)
          ) && !(model_last.exists(
              beat.run
          ) && model_last[beat.run] >= word))
        break;
      void'(waiting.pop_front());
      check_va_beat(beat, word, count);
    end
  endfunction

  function void check_va_beat(ag_va_beat_t beat, longint word, int count);
    longint value;
    bit dropped_marker;
    bit expect_commit;
    if (run_unaligned.exists(beat.run)) return;
    if (beat.tuser[AG_TU_GAP] != (count > 0))
      error(
          $sformatf(
          "beat of edge %0d: GAP %0d with COUNT %0d", beat.clock_edge, beat.tuser[AG_TU_GAP], count
          ));
    if (beat.tdata[7:4] != 0)
      error($sformatf("beat of edge %0d: tdata[7:4] not zero", beat.clock_edge));
    if (count >= 255) begin
      // A saturated count hides how many beats went, so the run cannot be
      // followed any further.
      ag_cover::hit("gap_count_saturated");
      count_saturated = 1'b1;
      run_unaligned[beat.run] = 1'b1;
      error($sformatf(
            "run %0d: COUNT saturated at edge %0d, beats after it not compared",
            beat.run,
            beat.clock_edge
            ));
      return;
    end
    if (!model_beats.exists(key(beat.run, word))) begin
      error($sformatf(
            "run %0d: beat of edge %0d stands for channel word %0d, which the model never made",
            beat.run,
            beat.clock_edge,
            word
            ));
      run_unaligned[beat.run] = 1'b1;
      return;
    end
    value = model_beats[key(beat.run, word)];
    dropped_marker = 1'b0;
    for (longint w = next_word[beat.run]; w < word; w++)
    if (model_beats.exists(key(beat.run, w)) && model_beats[key(beat.run, w)][6])
      dropped_marker = 1'b1;
    if (dropped_marker) begin
      ag_cover::hit("commit_moved_to_gap_beat");
      moved_commits++;
    end
    expect_commit = value[6] || dropped_marker;
    checked_beats++;
    if (beat.tuser[AG_TU_DEFECT]) begin
      defect_beats++;
      ag_cover::hit("defect_beat");
    end
    if (beat.tuser[AG_TU_COMMIT]) ag_cover::hit("commit_beat");
    if (!beat.tuser[AG_TU_NOLOCK]) ag_cover::hit("locked_beat");
    if (beat.tdata[3:0] != value[3:0] || beat.tuser[AG_TU_DEFECT] != value[4] ||
        beat.tuser[AG_TU_NOLOCK] != value[5] || beat.tuser[AG_TU_COMMIT] != expect_commit)
      error($sformatf(
            {
              "run %0d channel word %0d (edge %0d): bits %b defect %0d nolock %0d commit %0d, ",
              "model %b %0d %0d %0d"
            },
            beat.run,
            word,
            beat.clock_edge,
            beat.tdata[3:0],
            beat.tuser[AG_TU_DEFECT],
            beat.tuser[AG_TU_NOLOCK],
            beat.tuser[AG_TU_COMMIT],
            value[3:0],
            value[4],
            value[5],
            expect_commit
            ));
    trace_beat(beat.run, word, beat.tdata[3:0], beat.tuser[AG_TU_NOLOCK]);
    if (analysis_on) begin
      if (analysed_run != beat.run) begin
        analysed_run = beat.run;
        analysed_words.delete();
        analysed_bits.delete();
        analysed_gap.delete();
        analysed_nolock.delete();
      end
      analysed_words.push_back(word);
      analysed_bits.push_back(beat.tdata[3:0]);
      analysed_gap.push_back(count > 0);
      analysed_nolock.push_back(beat.tuser[AG_TU_NOLOCK]);
    end
    for (longint w = next_word[beat.run]; w <= word; w++) model_beats.delete(key(beat.run, w));
    next_word[beat.run] = word + 1;
  endfunction

  // EXACT DROP POLICY
  function void fifo_reset();
    fifo_samples.push_back('{default: 0});
    fifo_reset_marks.push_back(1'b1);
  endfunction

  function void fetch_arrivals();
    ag_vec_t result;
    bit ok;
    if (!model_enabled || !model_ok || !model_last.exists(run)) return;
    if (!arrivals_fetched.exists(run)) arrivals_fetched[run] = 0;
    if (model_last[run] < arrivals_fetched[run]) return;
    result = ag_py::call(
        "ag_tb_va.beat_arrivals",
        '{model_handle, run, arrivals_fetched[run], model_last[run] - arrivals_fetched[run] + 1},
        ok
    );
    if (!ok || result.size() < 1) begin
      error("model arrival edges not available");
      model_ok = 1'b0;
      return;
    end
    for (int i = 1; i < result.size(); i++)
    arrival_at[run_first_edge[run]+result[i]-1] = key(run, arrivals_fetched[run] + i - 1);
    arrivals_fetched[run] += result.size() - 1;
  endfunction

  // Edge k acts on the handshake sampled before it, and the sample before
  // edge k + 1 shows its result.
  function void run_fifo();
    while (fifo_samples.size() > 0 && model_enabled && model_ok &&
           (fifo_reset_marks[0] || fifo_samples[0].clock_edge <= known_edge)) begin
      ag_edge_t sample;
      bit mark;
      sample = fifo_samples.pop_front();
      mark   = fifo_reset_marks.pop_front();
      if (mark) begin
        fifo_presented = -1;
        fifo_queue.delete();
        fifo_queue_beat.delete();
        fifo_pending_count = 0;
        fifo_pending_commit = 1'b0;
        fifo_fresh = 1'b0;
        continue;
      end
      fifo_compare(sample);
      fifo_edge(sample);
    end
  endfunction

  function void fifo_compare(ag_edge_t sample);
    fifo_checked++;
    if (sample.tvalid != (fifo_presented >= 0)) begin
      error($sformatf(
            "tvalid %0d before edge %0d, the output FIFO with the model's arrivals gives %0d",
            sample.tvalid,
            sample.clock_edge,
            fifo_presented >= 0
            ));
      return;
    end
    if (fifo_fresh && (sample.tdata != fifo_tdata || sample.tuser != fifo_tuser))
      error($sformatf(
            "beat before edge %0d: tdata %h tuser %h, the output FIFO gives word %0d with %h %h",
            sample.clock_edge,
            sample.tdata,
            sample.tuser,
            fifo_presented % RunShift,
            fifo_tdata,
            fifo_tuser
            ));
  endfunction

  function void fifo_edge(ag_edge_t sample);
    longint arriving;
    logic [15:0] beat;
    fifo_fresh = 1'b0;

    // The queue and gap state clear one edge after the clearing edge.
    foreach (run_stop_edge[r])
    if (sample.clock_edge == run_stop_edge[r] + 1) begin
      fifo_queue.delete();
      fifo_queue_beat.delete();
      fifo_pending_count  = 0;
      fifo_pending_commit = 1'b0;
    end

    if (fifo_presented >= 0 && sample.tvalid && sample.tready) fifo_presented = -1;
    if (fifo_presented < 0 && fifo_queue.size() > 0) begin
      fifo_presented = fifo_queue.pop_front();
      beat = fifo_queue_beat.pop_front();
      {fifo_tuser[3:0], fifo_tdata[3:0]} = beat[7:0];
      fifo_tuser[11:4] = beat[15:8];
      fifo_tdata[7:4] = 4'h0;
      fifo_fresh = 1'b1;
    end
    if (!arrival_at.exists(sample.clock_edge)) return;
    arriving = arrival_at[sample.clock_edge];
    arrival_at.delete(sample.clock_edge);
    beat = fifo_beat(arriving);
    if (fifo_presented >= 0 && fifo_queue.size() >= AG_OUT_FIFO_DEPTH) begin
      fifo_drops++;
      fifo_pending_count++;
      if (beat[3+4]) fifo_pending_commit = 1'b1;
      return;
    end
    if (fifo_pending_count > 0)
      beat[15:8] = (fifo_pending_count > 255) ? 8'd255 : 8'(fifo_pending_count);
    if (fifo_pending_count > 0) beat[2+4] = 1'b1;
    if (fifo_pending_commit) beat[3+4] = 1'b1;
    fifo_pending_count  = 0;
    fifo_pending_commit = 1'b0;
    if (fifo_presented < 0) begin
      fifo_presented = arriving;
      {fifo_tuser[3:0], fifo_tdata[3:0]} = beat[7:0];
      fifo_tuser[11:4] = beat[15:8];
      fifo_tdata[7:4] = 4'h0;
      fifo_fresh = 1'b1;
    end else begin
      fifo_queue.push_back(arriving);
      fifo_queue_beat.push_back(beat);
    end
  endfunction

  // COUNT [15:8], tuser [3:0] as [7:4] and the bits as [3:0] of a model beat
  function logic [15:0] fifo_beat(longint beat_key);
    longint value;
    logic [15:0] beat;
    beat = '0;
    if (!beat_values.exists(beat_key)) begin
      error($sformatf(
            "the model placed an arrival for channel word %0d but gave no beat", beat_key % RunShift
            ));
      return beat;
    end
    value = beat_values[beat_key];
    beat[3:0] = value[3:0];
    beat[4+AG_TU_DEFECT] = value[4];
    beat[4+AG_TU_NOLOCK] = value[5];
    beat[4+AG_TU_COMMIT] = value[6];
    beat_values.delete(beat_key);
    return beat;
  endfunction

  virtual function void finish();
    int left;
    if (commit_block) error("a COMMIT was left without its COMMIT_WORD");
    commit_block = 1'b0;
    do begin
      left = items.size();
      flush();
    end while (items.size() > 0 && items.size() < left);
    if (model_enabled && !model_ok) error("no comparison against the reference model was possible");
    run_fifo();
    if (model_enabled && model_ok && fifo_checked == 0)
      error("the output FIFO was never compared with the model's arrivals");
    if (model_enabled && model_ok)
      $display("INFO output FIFO: %0d edges compared, %0d beats dropped", fifo_checked, fifo_drops);
    if (model_enabled && model_ok && waiting.size() > 0)
      error($sformatf(
            "%0d beats never got a model answer, first of edge %0d",
            waiting.size(),
            waiting[0].clock_edge
            ));
    if (live != null) live.finish();
  endfunction
endclass

// Hands every edge outside reset to the drop bound of the scoreboard
class ag_va_output_edges extends ag_edge_listener;
  ag_scoreboard_va scoreboard;
  bit reset_seen;
  virtual ag_core_if vif;

  function new(virtual ag_core_if core_vif, ag_scoreboard_va board);
    vif = core_vif;
    scoreboard = board;
  endfunction

  task watch_reset();
    forever begin
      @(negedge vif.rst_n);
      reset_seen = 1'b1;
    end
  endtask

  virtual function void on_edge(ag_edge_t sample);
    bit in_reset;
    in_reset   = !sample.rst_n || reset_seen;
    reset_seen = 1'b0;
    if (in_reset) scoreboard.occupancy_bound = 0;
    else scoreboard.on_output_edge(sample);
  endfunction
endclass
