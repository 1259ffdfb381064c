// LIVE COEFFICIENTS AND LEVELS
// Every word's live set, read from the probes, is compared with the model.
// Where no update can have reached a word since its set was loaded, the
// committed values as written are expected too.
typedef struct {
  int           run;
  longint       word;
  logic [127:0] value;
} ag_live_seen_t;

// A probe sample of variant A, by run edge until the model names its word
typedef struct {
  int           run;
  longint       at_edge;
  logic [127:0] value;
} ag_live_raw_t;

class ag_live_load;
  int            run;
  longint        word;
  logic    [3:0] mask;
  ag_vec_t       bank;  // committed bank as ag_regs_mirror::bank_list gives it
endclass

// One adapted set, the coefficients of ag_eq or the levels of ag_lvl
class ag_live_unit;
  string name;
  int count;
  int width;
  int first;  // position in the bank list and in a model row
  int group;  // commit mask bit that loads the set
  int enable_bit;  // ADAPT bit of the loop
  int delay;  // words from a source word to the update it makes
  int offset;  // edges from the capture edge to the probe sample
  int lag;  // variant A, edges from the equalizer input to the probe sample
  ag_live_seen_t seen[$];
  ag_live_raw_t raw[$];

  // updates since the last load, in the run being compared
  int run;
  longint next_word;
  longint load_word;
  ag_vec_t load_bank;
  bit updated;
  bit frozen_by_defect;

  longint compared;
  longint written_checks;
  longint mismatches;
  longint moved;  // words whose model set differs from the loaded set

  // window sums of the observed set, for averages over a stretch of a run
  int sum_run;
  longint sum_from;
  longint sum_words;
  longint sums[AG_NLVL];

  function new(string unit_name, int values, int bits, int position, int mask_bit, int adapt_bit,
               int words, int edges);
    name = unit_name;
    count = values;
    width = bits;
    first = position;
    group = mask_bit;
    enable_bit = adapt_bit;
    delay = words;
    offset = edges;
    run = -1;
    sum_run = -1;
  endfunction

  function longint observed(logic [127:0] value, int index);
    return ag_regs_mirror::signed_field(32'(value >> (index * width)), width);
  endfunction

  function void start_sums(int from_run, longint from_word);
    sum_run   = from_run;
    sum_from  = from_word;
    sum_words = 0;
    foreach (sums[i]) sums[i] = 0;
  endfunction

  function real average(int index);
    return (sum_words == 0) ? 0.0 : real'(sums[index]) / real'(sum_words);
  endfunction
endclass

class ag_live_checker extends ag_edge_listener;
  localparam int RowWidth = AG_NTAP + AG_NLVL + 1;  // coefficients, levels, defect
  localparam int AdaptIndex = AG_NTAP + AG_NLVL + 1;  // ADAPT in the bank list
  // D_LMS and D_LVL of the adaptation notes
  localparam int DelayLms = 28;
  localparam int DelayLevel = 22;

  ag_scoreboard scoreboard;
  ag_regs_mirror regs;
  ag_live_unit coef;
  ag_live_unit levels;
  ag_live_load loads[$];
  byte defect_of[longint];  // def(n) of the run being compared

  // model rows of one run from row_first on
  int row_run;
  longint row_first;
  ag_vec_t rows;

  function new(ag_scoreboard board, ag_regs_mirror mirror);
    scoreboard = board;
    regs = mirror;
    coef = new("coefficients", AG_NTAP, AG_COEF_W, 0, AG_GRP_COEF, AG_AD_LMS_EN, DelayLms,
               AG_LAT_COND + 1);
    coef.lag = 1;
    levels = new(
        "levels",
        AG_NLVL,
        AG_LW,
        AG_NTAP,
        AG_GRP_LEVEL,
        AG_AD_LVL_EN,
        DelayLevel,
        AG_LAT_COND + AG_LAT_EQ + 1
    );
    levels.lag = AG_LAT_EQ + 1;
    row_run = -1;
  endfunction

  function bit active();
    return scoreboard.model_enabled && scoreboard.model_ok && ag_probe::vif != null;
  endfunction

  // PROBE SAMPLES
  // Runs after the input monitor, so the word of this edge is recorded.
  virtual function void on_edge(ag_edge_t sample);
    longint clock_edge;
    clock_edge = sample.clock_edge;
    if (!active() || !sample.rst_n || !sample.adc_en) return;
    if (ag_build::variant_a()) begin
      hold(sample);
      return;
    end
    if (!scoreboard.words.exists(clock_edge)) return;
    if (scoreboard.words[clock_edge].word == 0)
      note_load(scoreboard.words[clock_edge].run, 0, 4'hF, regs.bank_list(1'b0));
    record(coef, clock_edge, 128'(sample.coef_live));
    record(levels, clock_edge, sample.levels_live);
  endfunction

  // VARIANT A. The channel word at a probe depends on the interpolator, so a
  // sample waits by run edge until the model has placed the words.
  local function void hold(ag_edge_t sample);
    ag_live_raw_t item;
    int run;
    run = scoreboard.run;
    if (!scoreboard.run_first_edge.exists(run)) return;
    item.run = run;
    item.at_edge = sample.clock_edge - scoreboard.run_first_edge[run];
    if (item.at_edge == 0) note_load(run, 0, 4'hF, regs.bank_list(1'b0));
    item.value = 128'(sample.coef_live);
    coef.raw.push_back(item);
    item.value = sample.levels_live;
    levels.raw.push_back(item);
  endfunction

  local function void place(ag_live_unit unit);
    ag_vec_t result;
    bit ok;
    int run;
    longint first;
    int count;
    while (unit.raw.size() > 0) begin
      run   = unit.raw[0].run;
      first = unit.raw[0].at_edge;
      count = 0;
      while (count < unit.raw.size() && unit.raw[count].run == run) count++;
      result = ag_py::call("ag_tb_va.input_words",
                           '{scoreboard.model_handle, run, first, count, unit.lag}, ok);
      if (!ok || result.size() < 1 || result.size() != 1 + result[0]) begin
        scoreboard.model_ok = 1'b0;
        scoreboard.error("variant A probe words could not be read from the model");
        return;
      end
      if (result[0] == 0 && run == scoreboard.run) return;
      if (result[0] == 0) begin
        scoreboard.error($sformatf(
                         "%0d %s probe samples of run %0d have no word", count, unit.name, run));
        for (int i = 0; i < count; i++) void'(unit.raw.pop_front());
        continue;
      end
      for (int i = 1; i <= result[0]; i++) begin
        ag_live_raw_t  item;
        ag_live_seen_t seen;
        item = unit.raw.pop_front();
        if (result[i] < 0) continue;
        seen.run   = item.run;
        seen.word  = result[i];
        seen.value = item.value;
        unit.seen.push_back(seen);
        sum(unit, seen);
      end
      if (result[0] < count) return;
    end
  endfunction

  local function void sum(ag_live_unit unit, ag_live_seen_t item);
    if (item.run == unit.sum_run && item.word >= unit.sum_from) begin
      unit.sum_words++;
      for (int i = 0; i < unit.count; i++) unit.sums[i] += unit.observed(item.value, i);
    end
  endfunction

  local function void record(ag_live_unit unit, longint clock_edge, logic [127:0] value);
    longint capture;
    ag_live_seen_t item;
    capture = clock_edge - unit.offset;
    if (!scoreboard.words.exists(capture)) return;
    if (scoreboard.words[capture].run != scoreboard.words[clock_edge].run) return;
    item.run   = scoreboard.words[capture].run;
    item.word  = scoreboard.words[capture].word;
    item.value = value;
    unit.seen.push_back(item);
    sum(unit, item);
  endfunction

  // LOADS, at a run start and at a marked word
  function void note_load(int run, longint word, logic [3:0] mask, ag_vec_t bank);
    ag_live_load load;
    load = new();
    load.run = run;
    load.word = word;
    load.mask = mask;
    load.bank = bank;
    loads.push_back(load);
  endfunction

  local function longint adapt_at(int run, longint word);
    longint value;
    value = -1;
    foreach (loads[i])
    if (loads[i].run == run && loads[i].word <= word && loads[i].mask[AG_GRP_ADAPT])
      value = loads[i].bank[AdaptIndex];
    return value;
  endfunction

  local function ag_live_load load_at(int run, longint word, int group);
    ag_live_load found;
    foreach (loads[i])
    if (loads[i].run == run && loads[i].word == word && loads[i].mask[group]) found = loads[i];
    return found;
  endfunction

  // Walks the words up to the given one and notes whether an update can
  // have reached it since its set was loaded.
  local function void advance(ag_live_unit unit, int run, longint word);
    if (unit.run != run) begin
      unit.run = run;
      unit.next_word = 0;
      unit.load_word = -1;
      unit.updated = 1'b1;
    end
    for (longint k = unit.next_word; k <= word; k++) begin
      ag_live_load load;
      longint adapt;
      longint source;
      load = load_at(run, k, unit.group);
      if (load != null) begin
        unit.load_word = k;
        unit.load_bank = load.bank;
        unit.updated = 1'b0;
        unit.frozen_by_defect = 1'b0;
        continue;
      end
      adapt  = adapt_at(run, k);
      source = k - unit.delay;
      if (unit.load_word < 0 || source < unit.load_word || adapt < 0 || !adapt[unit.enable_bit])
        continue;
      if (defect_of.exists(source) && defect_of[source] == 1) unit.frozen_by_defect = 1'b1;
      else unit.updated = 1'b1;
    end
    unit.next_word = word + 1;
  endfunction

  // COMPARISON, for every recorded word the model has reached
  function void compare();
    if (!active()) return;
    if (ag_build::variant_a()) begin
      place(coef);
      place(levels);
    end
    prune();
    forever begin
      int run;
      longint word;
      longint last;
      int done;
      if (coef.seen.size() == 0 && levels.seen.size() == 0) return;
      run = (coef.seen.size() == 0) ? levels.seen[0].run
          : (levels.seen.size() == 0) ? coef.seen[0].run
          : (coef.seen[0].run < levels.seen[0].run) ? coef.seen[0].run : levels.seen[0].run;
      word = 64'h7FFF_FFFF_FFFF_FFFF;
      last = -1;
      foreach (coef.seen[i])
      if (coef.seen[i].run == run) begin
        if (coef.seen[i].word < word) word = coef.seen[i].word;
        if (coef.seen[i].word > last) last = coef.seen[i].word;
      end
      foreach (levels.seen[i])
      if (levels.seen[i].run == run) begin
        if (levels.seen[i].word < word) word = levels.seen[i].word;
        if (levels.seen[i].word > last) last = levels.seen[i].word;
      end
      if (!fetch(run, word, last - word + 1)) return;
      done = take(coef, run) + take(levels, run);
      if (done == 0) return;
    end
  endfunction

  local function bit fetch(int run, longint word, longint words);
    ag_vec_t result;
    bit ok;
    result = ag_py::call("model_live", '{scoreboard.model_handle, run, word, words}, ok);
    if (!ok || result.size() < 1 || result.size() != 1 + result[0] * RowWidth) begin
      scoreboard.model_ok = 1'b0;
      scoreboard.error("live sets could not be read from the model");
      return 1'b0;
    end
    if (run != row_run) defect_of.delete();
    row_run = run;
    row_first = word;
    rows = result[1:$];
    for (longint i = 0; i < result[0]; i++)
    defect_of[word+i] = byte'(rows[i*RowWidth+AG_NTAP+AG_NLVL]);
    begin
      longint oldest;
      while (defect_of.first(oldest) && oldest < word - 64) defect_of.delete(oldest);
    end
    return 1'b1;
  endfunction

  local function int take(ag_live_unit unit, int run);
    int done;
    done = 0;
    while (unit.seen.size() > 0 && unit.seen[0].run == run &&
           unit.seen[0].word - row_first < rows.size() / RowWidth) begin
      check_word(unit, unit.seen.pop_front());
      done++;
    end
    return done;
  endfunction

  local function void check_word(ag_live_unit unit, ag_live_seen_t item);
    longint base;
    bit model_differs;
    bit written_differs;
    bit moved;
    base = (item.word - row_first) * RowWidth + unit.first;
    advance(unit, item.run, item.word);
    model_differs = 1'b0;
    written_differs = 1'b0;
    moved = 1'b0;
    for (int i = 0; i < unit.count; i++) begin
      longint value;
      value = unit.observed(item.value, i);
      if (value != rows[base+i]) model_differs = 1'b1;
      if (unit.load_word >= 0 && rows[base+i] != unit.load_bank[unit.first+i]) moved = 1'b1;
      if (unit.load_word >= 0 && !unit.updated && value != unit.load_bank[unit.first+i])
        written_differs = 1'b1;
    end
    unit.compared++;
    if (moved) begin
      unit.moved++;
      ag_cover::hit($sformatf("live_%s_adapted", unit.name));
    end
    if (model_differs) begin
      unit.mismatches++;
      scoreboard.error($sformatf(
                       "live %s of run %0d word %0d:%s, model%s",
                       unit.name,
                       item.run,
                       item.word,
                       seen_text(
                           unit, item.value
                       ),
                       list_text(
                           rows, base, unit.count
                       )
                       ));
    end

    if (unit.load_word < 0 || unit.updated) return;
    unit.written_checks++;
    if (item.word == 0) ag_cover::hit("live_run_start");
    else if (item.word == unit.load_word) ag_cover::hit("live_commit_word");
    if (unit.frozen_by_defect) ag_cover::hit($sformatf("live_%s_frozen_by_defect", unit.name));
    if (written_differs)
      scoreboard.error($sformatf(
                       "live %s of run %0d word %0d:%s, loaded at word %0d with%s",
                       unit.name,
                       item.run,
                       item.word,
                       seen_text(
                           unit, item.value
                       ),
                       unit.load_word,
                       list_text(
                           unit.load_bank, unit.first, unit.count
                       )
                       ));
  endfunction

  local function string seen_text(ag_live_unit unit, logic [127:0] value);
    string text;
    text = "";
    for (int i = 0; i < unit.count; i++) text = {text, $sformatf(" %0d", unit.observed(value, i))};
    return text;
  endfunction

  local function string list_text(ag_vec_t values, longint first, int count);
    string text;
    text = "";
    for (int i = 0; i < count; i++) text = {text, $sformatf(" %0d", values[first+i])};
    return text;
  endfunction

  // Loads of runs that no recorded word can reach any more
  function void prune();
    int oldest;
    oldest = scoreboard.run;
    if (coef.seen.size() > 0 && coef.seen[0].run < oldest) oldest = coef.seen[0].run;
    if (levels.seen.size() > 0 && levels.seen[0].run < oldest) oldest = levels.seen[0].run;
    while (loads.size() > 0 && loads[0].run < oldest) void'(loads.pop_front());
  endfunction

  function void finish();
    if (!scoreboard.model_enabled) return;
    compare();
    prune();
    if (coef.seen.size() + levels.seen.size() + coef.raw.size() + levels.raw.size() > 0)
      scoreboard.error($sformatf(
                       "%0d live coefficient and %0d live level sets never got a model answer",
                       coef.seen.size() + coef.raw.size(),
                       levels.seen.size() + levels.raw.size()
                       ));
    if (scoreboard.checked_beats > 0 && (coef.compared == 0 || levels.compared == 0))
      scoreboard.error("no live coefficient or level set was compared with the model");
    $display("INFO live sets: %0d coefficient and %0d level words compared, %0d and %0d %s",
             coef.compared, levels.compared, coef.written_checks, levels.written_checks,
             "against the written values");
  endfunction
endclass
