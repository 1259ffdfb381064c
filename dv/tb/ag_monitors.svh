// INPUT MONITOR
// Every edge with adc_en high before it captures a word, the clearing edge
// included.
class ag_in_monitor extends ag_edge_listener;
  virtual ag_core_if        vif;
  ag_scoreboard             scoreboard;
  bit                       previous_enable;
  bit                       reset_seen;
  longint                   enables;
  longint                   disables;
  longint                   resets;
  longint                   captured;
  bit                       verbose;
  bit                       previous_reset;
  bit                       held_at_disable;  // set by the output monitor
  bit                       dco_init_writing;  // a DCO_INIT write is in flight
  logic              [13:0] dco_init_next;

  function new(virtual ag_core_if core_vif, ag_scoreboard board);
    vif = core_vif;
    scoreboard = board;
    if (!$value$plusargs("VERBOSE=%d", verbose)) verbose = 1'b0;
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

    if (in_reset) begin
      if (!previous_reset) begin
        scoreboard.on_stop(sample.clock_edge, 1'b1);
        resets++;
        if (previous_enable) ag_cover::hit("core_reset_in_run");
      end
      previous_reset = 1'b1;
      if (!sample.rst_n && sample.adc_en)
        scoreboard.error($sformatf("adc_en high in reset at edge %0d", sample.clock_edge));
      previous_enable = 1'b0;
      scoreboard.on_delivered(sample.clock_edge - ag_scoreboard::BeatLatency);
      if (ag_build::variant_a()) scoreboard.on_dco(sample.clock_edge, sample.dco_word);
      return;
    end

    previous_reset = 1'b0;

    // CLEARING EDGE, whose own word was the last of the run
    if (previous_enable && !sample.adc_en) begin
      scoreboard.on_stop(sample.clock_edge - 1, 1'b0);
      disables++;
      ag_cover::hit("disable");
      if (held_at_disable) ag_cover::hit("disable_with_held_beat");
      if (verbose)
        $display(
            "INFO %0t: run %0d cleared at edge %0d", $time, scoreboard.run, sample.clock_edge - 1
        );
    end

    // RUN START AND CAPTURE
    if (sample.adc_en && !previous_enable) begin
      enables++;
      scoreboard.on_enable(sample.clock_edge);
      if (verbose)
        $display(
            "INFO %0t: run %0d starts, word 0 at edge %0d", $time, scoreboard.run, sample.clock_edge
        );
    end
    if (sample.adc_en) begin
      scoreboard.on_word(sample.clock_edge, sample.adc_data, sample);
      captured++;
    end
    previous_enable = sample.adc_en;
    scoreboard.on_delivered(sample.clock_edge - ag_scoreboard::BeatLatency);
    scoreboard.on_dco(sample.clock_edge, sample.dco_word);
    if (!ag_build::variant_a()) check_idle_dco(sample);
  endfunction


  // DCO_INIT from the second edge after the clearing edge
  int idle_edges;
  local function void check_idle_dco(ag_edge_t sample);
    if (sample.adc_en) begin
      idle_edges = 0;
      return;
    end
    idle_edges++;
    if (dco_init_writing && sample.dco_word == dco_init_next) return;
    if (idle_edges >= AG_LAT_DCO &&
        sample.dco_word != scoreboard.regs.static_value[AG_REG_DCO_INIT][13:0])
      scoreboard.error($sformatf(
                       "dco_word %0d while disabled at edge %0d, DCO_INIT %0d",
                       sample.dco_word,
                       sample.clock_edge,
                       scoreboard.regs.static_value[AG_REG_DCO_INIT][13:0]
                       ));
  endfunction
endclass

// OUTPUT MONITOR
class ag_out_monitor extends ag_edge_listener;
  virtual ag_core_if        vif;
  ag_scoreboard             scoreboard;
  bit                       previous_valid;
  bit                       previous_ready;
  logic              [ 7:0] previous_data;
  logic              [11:0] previous_user;
  bit                       reset_seen;
  longint                   accepted;
  longint                   stalls;
  longint                   gaps;
  ag_in_monitor             input_monitor;

  function new(virtual ag_core_if core_vif, ag_scoreboard board);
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
    bit new_beat;
    in_reset   = !sample.rst_n || reset_seen;
    reset_seen = 1'b0;
    if (in_reset) begin
      if (!sample.rst_n && sample.tvalid)
        scoreboard.error($sformatf("m_axis_tvalid high in reset at edge %0d", sample.clock_edge));
      previous_valid = 1'b0;
      previous_ready = 1'b0;
      return;
    end

    // HANDSHAKE RULES
    if (previous_valid && !previous_ready) begin
      if (!sample.tvalid || sample.tdata != previous_data || sample.tuser != previous_user)
        scoreboard.error($sformatf(
                         "held beat changed before handshake at %0d (%0d %h %h, then %0d %h %h)",
                         sample.clock_edge,
                         previous_valid,
                         previous_data,
                         previous_user,
                         sample.tvalid,
                         sample.tdata,
                         sample.tuser
                         ));
    end
    new_beat = sample.tvalid && (!previous_valid || previous_ready);

    // A free output must present every beat on its schedule.
    if (!new_beat && (!previous_valid || previous_ready) && scoreboard.due_at(sample.clock_edge))
      scoreboard.error($sformatf(
                       "no beat presented at edge %0d for the word captured at %0d",
                       sample.clock_edge,
                       sample.clock_edge - ag_scoreboard::BeatLatency
                       ));
    if (new_beat) begin
      if (sample.tuser[AG_TU_GAP]) gaps++;
      if (!sample.tuser[AG_TU_GAP] && sample.tuser[AG_TU_COUNT+:AG_GAP_COUNT_W] != 0)
        scoreboard.error($sformatf("COUNT set without GAP at edge %0d", sample.clock_edge));
      scoreboard.on_beat(sample.clock_edge, sample.tdata, sample.tuser);
    end
    if (sample.tvalid && sample.tready) accepted++;
    if (sample.tvalid && !sample.tready) begin
      stalls++;
      ag_cover::hit("stall_cycle");
    end
    if (input_monitor != null) input_monitor.held_at_disable = sample.tvalid && !sample.tready;
    previous_valid = sample.tvalid;
    previous_ready = sample.tready;
    previous_data  = sample.tdata;
    previous_user  = sample.tuser;
  endfunction
endclass
