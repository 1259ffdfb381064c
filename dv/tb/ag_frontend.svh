// CHANNEL SCENARIO
class ag_channel_cfg;
  rand int unsigned seed;
  rand int unsigned rate_mbps;  // nominal channel rate
  rand int          ppm;  // channel frequency offset, positive is faster
  rand int          snr_mdb;  // SNR in millidecibels
  rand int          mark_asym_ppm;  // mark-length asymmetry in ppm of T
  rand int          amp_asym_ppm;  // amplitude asymmetry in ppm
  rand int unsigned blank_start;  // first blank bit
  rand int unsigned blank_length;  // 0 for no blank burst
  int unsigned      nbits;
  int unsigned      step_bit;  // first bit at the stepped frequency
  int               step_ppm;  // frequency step from step_bit on, 0 for none
  int unsigned      start_bit;  // channel bit that starts at edge 0
  int unsigned      start_phase_fs;  // further start before edge 0, below one bit
  ag_vec_t          pairs;  // 8T-8T pairs, +f after the sync of frame f, -f before it

  constraint rate_c {rate_mbps inside {800, 1200, 1600};}
  constraint ppm_c {ppm inside {[-40000 : 40000]};}
  constraint snr_c {snr_mdb inside {[18000 : 30000]};}
  constraint asym_c {
    mark_asym_ppm inside {[-100000 : 100000]};
    amp_asym_ppm inside {[-100000 : 100000]};
  }
  constraint blank_c {
    blank_start == 0;
    blank_length == 0;
  }

  // Defaults are those of the channel notes: 20 dB, +0.05 and +0.05.
  function new(int unsigned seed_value = 1, int unsigned rate = 1600, int offset_ppm = 0);
    seed = seed_value;
    rate_mbps = rate;
    ppm = offset_ppm;
    snr_mdb = 20000;
    mark_asym_ppm = 50000;
    amp_asym_ppm = 50000;
    blank_start = 0;
    blank_length = 0;
    nbits = 20000;
    step_bit = 0;
    step_ppm = 0;
    start_bit = 0;
    start_phase_fs = 0;
  endfunction

  // bit period of the channel notes, in femtoseconds
  function longint bit_fs();
    return period_fs(ppm);
  endfunction

  // channel start ahead of edge 0
  function longint start_fs();
    return longint'(start_bit) * bit_fs() + longint'(start_phase_fs);
  endfunction

  // bit period from step_bit on
  function longint step_fs();
    return period_fs(ppm + step_ppm);
  endfunction

  local function longint period_fs(int offset_ppm);
    longint product;
    // rate in Mbit/s, so the numerator of the notes shrinks by 10^6 and fits
    product = longint'(rate_mbps) * (1_000_000 + offset_ppm);
    return (64'd2_000_000_000_000_000 + product) / (2 * product);
  endfunction

  function string describe();
    string text;
    text = $sformatf(
        "seed %0d rate %0d Mbit/s %0d ppm snr %0d mdB asym %0d/%0d ppm blank %0d+%0d",
        seed,
        rate_mbps,
        ppm,
        snr_mdb,
        mark_asym_ppm,
        amp_asym_ppm,
        blank_start,
        blank_length
    );
    if (step_ppm != 0) text = {text, $sformatf(" step %0d ppm at bit %0d", step_ppm, step_bit)};
    if (start_phase_fs != 0) text = {text, $sformatf(" start at %0d fs", start_fs())};
    else if (start_bit != 0) text = {text, $sformatf(" start at bit %0d", start_bit)};
    if (pairs.size() != 0) begin
      text = {text, " 8T-8T pairs"};
      foreach (pairs[i]) text = {text, $sformatf(" %0d", pairs[i])};
    end
    return text;
  endfunction
endclass

// CHANNEL
// The Python channel writes the waveform table, the noise sequence and the
// recorded bits to files, which are read here once.
class ag_channel;
  localparam longint InterpOffset = 64'd1 << 24;
  localparam int FrameBits = 1932;

  ag_channel_cfg cfg;
  longint        handle;  // the Python channel object, for the front end and the twin
  string         base;
  longint        bit_fs;
  longint        grid;
  longint        start_fs;
  longint        nbits;
  longint        step_bit;
  longint        step_period_fs;
  longint        step_start_fs;  // start of bit step_bit, from edge 0
  bit            stepped;
  int            wave                                                                 [];
  int            noise                                                                [];
  byte           nrz                                                                  [];
  bit            ok;
  int            range_errors;

  function new(ag_channel_cfg channel_cfg, string folder, string name);
    ag_vec_t args;
    ag_vec_t result;
    bit call_ok;
    cfg = channel_cfg;
    base = {folder, "/", name};
    args = '{
        cfg.seed,
        cfg.rate_mbps,
        cfg.ppm,
        (cfg.nbits + FrameBits - 1) / FrameBits,
        cfg.snr_mdb,
        cfg.mark_asym_ppm,
        cfg.amp_asym_ppm,
        cfg.blank_start,
        cfg.blank_length,
        cfg.step_bit,
        cfg.step_ppm,
        cfg.start_fs()
    };
    foreach (cfg.pairs[i]) args.push_back(cfg.pairs[i]);
    result = ag_py::call("chan_write", args, call_ok, base);
    if (call_ok && result.size() > 0) handle = result[0];
    ok = call_ok && result.size() > 0 && read_files();
  endfunction

  // FILES
  local function bit read_files();
    int file;
    string key;
    longint value;
    longint settings[string];
    int count;
    file = $fopen({base, ".cfg"}, "r");
    if (file == 0) return 1'b0;
    while ($fscanf(file, "%s %d\n", key, value) == 2) settings[key] = value;
    $fclose(file);
    if (!settings.exists(
            "bit_period_fs"
        ) || !settings.exists(
            "wave_points"
        ) || !settings.exists(
            "noise_points"
        ) || !settings.exists(
            "bits"
        )) begin
      $display("ERROR %0t: ", $time, "channel settings %s.cfg incomplete", base);
      return 1'b0;
    end
    bit_fs = settings["bit_period_fs"];
    grid = settings["grid"];
    start_fs = settings["start_fs"];
    nbits = settings["bits"];
    step_bit = settings.exists("step_bit") ? settings["step_bit"] : 0;
    step_period_fs = settings.exists("step_period_fs") ? settings["step_period_fs"] : bit_fs;
    step_start_fs = step_bit * bit_fs - start_fs;
    stepped = (step_period_fs != bit_fs);
    if (bit_fs != cfg.bit_fs())
      $display(
          "ERROR %0t: ", $time, "channel period %0d fs, expected %0d fs", bit_fs, cfg.bit_fs()
      );
    if (step_period_fs != cfg.step_fs() || (cfg.step_ppm != 0 && step_bit != cfg.step_bit))
      $display(
          "ERROR %0t: ",
          $time,
          "channel step of %0d fs at bit %0d, expected %0d fs at bit %0d",
          step_period_fs,
          step_bit,
          cfg.step_fs(),
          cfg.step_bit
      );
    if (start_fs != cfg.start_fs()) begin
      $display("ERROR %0t: ", $time, "channel starts %0d fs before edge 0, expected %0d fs",
               start_fs, cfg.start_fs());
      return 1'b0;
    end
    if (!read_values({base, ".wave"}, settings["wave_points"], wave)) return 1'b0;
    if (!read_values({base, ".noise"}, settings["noise_points"], noise)) return 1'b0;

    file = $fopen({base, ".bits"}, "r");
    if (file == 0) return 1'b0;
    nrz   = new[nbits];
    count = 0;
    while (count < nbits) begin
      string line;
      if ($fgets(line, file) == 0) break;
      for (int i = 0; i < line.len() && count < nbits; i++) begin
        if (line[i] == "0" || line[i] == "1") begin
          nrz[count] = (line[i] == "1");
          count++;
        end
      end
    end
    $fclose(file);
    if (count != nbits) begin
      $display("ERROR %0t: ", $time, "channel bits file %s.bits holds %0d of %0d bits", base,
               count, nbits);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  local function bit read_values(string name, longint points, ref int values[]);
    int file;
    int value;
    file = $fopen(name, "r");
    if (file == 0) begin
      $display("ERROR %0t: ", $time, "cannot open %s", name);
      return 1'b0;
    end
    values = new[points];
    for (longint i = 0; i < points; i++) begin
      if ($fscanf(file, "%d\n", value) != 1) begin
        $display("ERROR %0t: ", $time, "%s ends after %0d of %0d values", name, i, points);
        $fclose(file);
        return 1'b0;
      end
      values[i] = value;
    end
    $fclose(file);
    return 1'b1;
  endfunction

  // ADC SAMPLE j at time_fs from edge 0 of the channel
  // From the step on, positions count from the start of bit step_bit in
  // the new period, so the grid stays continuous across it.
  function int sample (longint time_fs, longint index);
    longint scaled;
    longint grid_index;
    longint remainder;
    longint period;
    longint low;
    longint high;
    longint value;
    longint code;
    if (time_fs < step_start_fs) begin
      scaled = (time_fs + start_fs) * grid;
      period = bit_fs;
      grid_index = scaled / period;
    end else begin
      scaled = (time_fs - step_start_fs) * grid;
      period = step_period_fs;
      grid_index = step_bit * grid + scaled / period;
    end
    remainder = scaled % period;
    if (time_fs < 0 || grid_index + 1 >= wave.size() || index >= noise.size()) begin
      range_errors++;
      if (range_errors <= 3)
        $display(
            "ERROR %0t: ",
            $time,
            "ADC sample %0d at %0d fs lies outside the channel %s",
            index,
            time_fs,
            base
        );
      return 0;
    end
    low = longint'(wave[grid_index]) + InterpOffset;
    high = longint'(wave[grid_index+1]) + InterpOffset;
    value = (2 * (low * (period - remainder) + high * remainder) + period) / (2 * period) -
        InterpOffset;
    code = (value + longint'(noise[index]) + 512) >>> 10;
    if (code > 63) code = 63;
    if (code < -64) code = -64;
    return int'(code);
  endfunction

  // TRUE DATA
  function bit nrzi(longint index);
    if (index < 0 || index >= nbits) return 1'b0;
    if (index == 0) return nrz[0][0];
    return nrz[index][0] ^ nrz[index-1][0];
  endfunction

  static function longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0)))
      quotient = quotient - 1;
    return quotient;
  endfunction

  // BIT INSTANTS from edge 0
  function longint bit_start_fs(longint index);
    if (index < step_bit) return index * bit_fs - start_fs;
    return step_start_fs + (index - step_bit) * step_period_fs;
  endfunction

  function longint period_of(longint index);
    return (index < step_bit) ? bit_fs : step_period_fs;
  endfunction

  function longint centre_fs(longint index);
    return bit_start_fs(index) + period_of(index) / 2;
  endfunction

  // bit that holds an instant
  function longint bit_at(longint time_fs);
    if (!stepped || time_fs < step_start_fs) return floor_div(time_fs + start_fs, bit_fs);
    return step_bit + floor_div(time_fs - step_start_fs, step_period_fs);
  endfunction

  // channel position of an instant in bits, 0.5 at the centre of bit 0
  function real position_bits(real time_fs);
    if (!stepped || time_fs < real'(step_start_fs))
      return (time_fs + real'(start_fs)) / real'(bit_fs);
    return real'(step_bit) + (time_fs - real'(step_start_fs)) / real'(step_period_fs);
  endfunction
endclass

// EDGE SAMPLE
// Every port value as it was just before a rising edge of clk, with the
// timing of the word that this edge captures.
typedef struct {
  longint       clock_edge;
  longint       time_fs;
  bit           rst_n;
  bit           adc_en;
  logic [27:0]  adc_data;
  logic [13:0]  dco_word;
  bit           irq;
  bit           tvalid;
  bit           tready;
  logic [7:0]   tdata;
  logic [11:0]  tuser;
  longint       word_start_fs;   // first sample instant, from channel edge 0
  longint       word_period_fs;
  bit           word_channel;
  longint       word_cycle;      // cycle of the word from channel edge 0
  logic [109:0] coef_live;       // probe of ag_eq
  logic [127:0] levels_live;     // probe of ag_lvl
} ag_edge_t;

// Variant of the device, set by the top before the test is built
class ag_build;
  static int variant = AG_VARIANT_S;

  static function bit variant_a();
    return variant == AG_VARIANT_A;
  endfunction
endclass

// Internal state of the device that the testbench may read
class ag_probe;
  static virtual ag_probe_if vif;
endclass

virtual class ag_edge_listener;
  pure virtual function void on_edge(ag_edge_t sample);
endclass

typedef struct {
  longint start_fs;
  longint period_fs;
  int     code;
  bit     channel;
  longint cycle;      // cycle index from channel edge 0
} ag_cycle_t;

// DCO AND ADC
// Cycle m of a channel starts at its edge m, uses the DCO word of edge
// m - 2, and its word is driven after edge m + 1 for capture at m + 2.
class ag_frontend;
  localparam int DcoBase = 10000;
  localparam longint DcoNumerator = 64'd15_625_000_000;
  localparam int FixedCode = 15000;  // 625,000 fs per sample, 1.6 GS/s

  virtual ag_core_if vif;
  virtual ag_axis_if axis_vif;
  ag_channel channel;
  longint channel_first_edge;
  longint channel_origin_fs;
  ag_edge_listener listeners[$];
  longint clock_edge;
  longint edge_time_fs;
  int applied_code;
  int seen_code;
  bit override_en;  // DCO word from the testbench
  int override_code;
  bit fixed_rate;  // variant A, the ADC ignores dco_word
  longint fixed_sample_fs;  // sample period in place of the DCO's, 0 when off
  longint first_edge_fs;  // time of the first rising edge, 0 for the default
  bit log_en;
  int log_codes[$];
  logic [27:0] log_words[$];
  ag_cycle_t cycles[$];  // the last three cycles

  function new(virtual ag_core_if core_vif, virtual ag_axis_if stream_vif);
    vif = core_vif;
    axis_vif = stream_vif;
    applied_code = 15000;
    seen_code = 15000;
    clock_edge = -1;
  endfunction

  static function longint period_fs(int code);
    longint denominator;
    denominator = DcoBase + code;
    return (DcoNumerator + denominator / 2) / denominator;
  endfunction

  // The next rising edge becomes edge 0 of the channel.
  function void attach(ag_channel new_channel);
    channel = new_channel;
    channel_first_edge = clock_edge + 1;
    // The word of the cycle before is still to be driven, and it must not
    // be read from the new channel at the old channel's position.
    foreach (cycles[i]) cycles[i].channel = 1'b0;
  endfunction


  // time from channel edge 0
  function longint channel_time_fs();
    return edge_time_fs - channel_origin_fs;
  endfunction

  local function logic [27:0] sample_word(ag_cycle_t cycle);
    logic [27:0] word;
    word = '0;
    if (!cycle.channel || channel == null) return word;
    for (int lane = 0; lane < 4; lane++) begin
      int value;
      value = channel.sample(cycle.start_fs + lane * cycle.period_fs, 4 * cycle.cycle + lane);
      word[lane*7+:7] = value[6:0];
    end
    return word;
  endfunction

  task run();
    ag_edge_t sample;
    ag_cycle_t cycle;
    ag_cycle_t captured;
    logic [27:0] word;
    // first edge one period after time zero, behind the reset
    vif.clk = 1'b0;
    #(first_edge_fs > 0 ? first_edge_fs : period_fs(applied_code) * 4);
    forever begin
      // SAMPLE BEFORE THE EDGE
      sample.clock_edge = clock_edge + 1;
      sample.time_fs = $time;
      sample.rst_n = vif.rst_n;
      sample.adc_en = vif.adc_en;
      sample.adc_data = vif.adc_data;
      sample.dco_word = vif.dco_word;
      sample.irq = vif.irq;
      sample.tvalid = axis_vif.tvalid;
      sample.tready = axis_vif.tready;
      sample.tdata = axis_vif.tdata;
      sample.tuser = axis_vif.tuser;
      if (ag_probe::vif != null) begin
        sample.coef_live   = ag_probe::vif.coef_live;
        sample.levels_live = ag_probe::vif.levels_live;
      end
      captured = (cycles.size() >= 2) ? cycles[cycles.size()-2] : '{0, 0, 0, 1'b0, 0};
      sample.word_start_fs = captured.start_fs;
      sample.word_period_fs = captured.period_fs;
      sample.word_channel = captured.channel;
      sample.word_cycle = captured.cycle;

      // DCO WORD REGISTER
      // The word seen before edge k is W(k-1). It sets the code of the
      // cycle that starts at edge k + 1.
      applied_code = seen_code;
      if (override_en) seen_code = override_code;
      else if (fixed_rate) seen_code = FixedCode;
      else seen_code = int'(vif.dco_word);

      clock_edge++;
      edge_time_fs = $time;
      if (channel != null && clock_edge == channel_first_edge) channel_origin_fs = edge_time_fs;
      vif.clk = 1'b1;
      foreach (listeners[i]) listeners[i].on_edge(sample);

      // CYCLE THAT STARTS HERE
      cycle.code = applied_code;
      cycle.period_fs = fixed_sample_fs > 0 ? fixed_sample_fs : period_fs(applied_code);
      cycle.channel = (channel != null) && (clock_edge >= channel_first_edge);
      cycle.start_fs = cycle.channel ? edge_time_fs - channel_origin_fs : 0;
      cycle.cycle = clock_edge - channel_first_edge;
      cycles.push_back(cycle);
      if (cycles.size() > 3) void'(cycles.pop_front());
      #(2 * cycle.period_fs);
      vif.clk = 1'b0;

      // WORD OF THE PREVIOUS CYCLE, held until after the next edge
      word = (cycles.size() >= 2) ? sample_word(cycles[cycles.size()-2]) : '0;
      vif.adc_data = word;
      if (log_en && cycles.size() >= 2 && cycles[cycles.size()-2].channel) begin
        log_codes.push_back(cycles[cycles.size()-2].code);
        log_words.push_back(word);
      end
      #(2 * cycle.period_fs);
    end
  endtask
endclass
