// ENVIRONMENT
class ag_env;
  virtual ag_core_if       core_vif;
  virtual ag_apb_if        apb_vif;
  virtual ag_axis_if       axis_vif;
  ag_frontend              frontend;
  ag_apb_agent             apb;
  ag_axis_sink             sink;
  ag_regs_mirror           regs;
  ag_scoreboard            scoreboard;
  ag_scoreboard_va         scoreboard_va;  // variant A only
  ag_va_output_edges       output_edges;
  ag_in_monitor            in_monitor;
  ag_out_monitor           out_monitor;
  ag_live_checker          live;
  int unsigned             seed;
  string                   test_name;
  longint                  time_limit_fs;
  longint                  checks;
  longint                  failures;
  logic              [3:0] pending_mask;
  ag_channel               channel;
  int                      channels_made;
  longint                  commit_word;  // last COMMIT_WORD read
  ag_names_t               required_covers;  // "a|b" accepts either
  ag_names_t               forbidden_covers;

  function new(virtual ag_core_if core, virtual ag_apb_if apb_port, virtual ag_axis_if axis,
               int unsigned seed_value);
    core_vif = core;
    apb_vif = apb_port;
    axis_vif = axis;
    seed = seed_value;
    test_name = "test";
    regs = new();
    frontend = new(core_vif, axis_vif);
    frontend.fixed_rate = ag_build::variant_a();
    apb = new(apb_vif, 64'(seed) * 3 + 1);
    sink = new(axis_vif, core_vif, 64'(seed) * 5 + 2);
    if (ag_build::variant_a()) begin
      scoreboard_va = new(regs, frontend);
      scoreboard = scoreboard_va;
      output_edges = new(core_vif, scoreboard_va);
    end else scoreboard = new(regs, frontend);
    in_monitor = new(core_vif, scoreboard);
    out_monitor = new(core_vif, scoreboard);
    out_monitor.input_monitor = in_monitor;
    frontend.listeners.push_back(in_monitor);
    frontend.listeners.push_back(out_monitor);
    // The probes follow the word timing of variant S.
    if (output_edges != null) frontend.listeners.push_back(output_edges);
    else begin
      live = new(scoreboard, regs);
      scoreboard.live = live;
      frontend.listeners.push_back(live);
    end
    time_limit_fs = 64'd2_000_000_000;  // 2 us of simulated time unless a test says more
  endfunction

  task start();
    fork
      frontend.run();
      apb.run_clock();
      apb.watch_reset();
      sink.run();
      in_monitor.watch_reset();
      out_monitor.watch_reset();
      if (output_edges != null) output_edges.watch_reset();
      watchdog();
    join_none

    // Both resets fall before the first clock edge, so every flop of the
    // design leaves its random start value through the asynchronous reset.
    #1;
    core_vif.rst_n  = 1'b0;
    apb_vif.presetn = 1'b0;
    scoreboard.open_model();
    #(20_000_000);
    core_vif.rst_n  = 1'b1;
    apb_vif.presetn = 1'b1;
    wait_edges(8);
  endtask

  // CYCLE WATCHDOG
  task watchdog();
    forever begin
      #(time_limit_fs / 8);
      if ($time > time_limit_fs) begin
        $display("FAIL watchdog: simulated time %0t passed the limit of %0d fs", $time,
                 time_limit_fs);
        $fatal(1);
      end
    end
  endtask

  // CHECKS
  function void check(bit condition, string message);
    checks++;
    if (!condition) begin
      failures++;
      scoreboard.error(message);
    end
  endfunction

  // TIME
  task wait_edges(longint count);
    repeat (count) @(posedge core_vif.clk);
  endtask


  // RESETS
  task core_reset(longint low_fs);
    if (in_monitor.verbose) $display("INFO %0t: rst_n low for %0d fs", $time, low_fs);
    core_vif.rst_n = 1'b0;
    #(low_fs);
    core_vif.rst_n = 1'b1;
    regs.reset();
  endtask

  task apb_reset(longint low_fs);
    apb_vif.presetn = 1'b0;
    #(low_fs);
    apb_vif.presetn = 1'b1;
  endtask

  // REGISTER ACCESS
  task write(logic [11:0] address, logic [31:0] data, output ag_apb_status_e status,
             input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    // The core takes a DCO_INIT write before the APB transfer ends.
    if (address == AG_REG_DCO_INIT) begin
      in_monitor.dco_init_next =
          ag_regs_mirror::merge(regs.static_value[AG_REG_DCO_INIT], data, strobe, 32'h3FFF);
      in_monitor.dco_init_writing = 1'b1;
    end
    apb.access(1'b1, address, data, strobe, unused, status);
    if (status == AG_APB_OK) update_mirror(address, data, strobe);
    in_monitor.dco_init_writing = 1'b0;
  endtask

  task read(logic [11:0] address, output logic [31:0] data, output ag_apb_status_e status);
    apb.access(1'b0, address, '0, 4'h0, data, status);
  endtask

  task write_ok(logic [11:0] address, logic [31:0] data);
    ag_apb_status_e status;
    write(address, data, status);
    check(status == AG_APB_OK, $sformatf("write %h to %h ended %s", data, address, status.name()));
  endtask

  task read_ok(logic [11:0] address, output logic [31:0] data);
    ag_apb_status_e status;
    read(address, data, status);
    check(status == AG_APB_OK, $sformatf("read of %h ended %s", address, status.name()));
  endtask

  task read_check(logic [11:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    read_ok(address, data);
    check(data == expected, $sformatf("%s: %h reads %h, expected %h", what, address, data, expected
          ));
  endtask

  function void update_mirror(logic [11:0] address, logic [31:0] data, logic [3:0] strobe);
    if (ag_regs_mirror::is_shadow(address))
      regs.shadow[address] = ag_regs_mirror::merge(
          regs.shadow[address], data, strobe, ag_regs_mirror::field_mask(address)
      );
    else if (ag_regs_mirror::is_static(address))
      regs.static_value[address] = ag_regs_mirror::merge(
          regs.static_value[address], data, strobe, ag_regs_mirror::field_mask(address)
      );
    else if (address == AG_REG_CTRL && strobe[0]) begin
      regs.enabled = data[AG_CTRL_ENABLE];
      if (!data[AG_CTRL_ENABLE]) regs.pending = 1'b0;
    end
  endfunction

  task enable(bit on);
    write_ok(AG_REG_CTRL, 32'(on));
  endtask

  // COMMIT. While enabled the scoreboard holds back the words from this
  // write on until COMMIT_WORD tells it which word carries the marker.
  task commit(logic [3:0] mask, output ag_apb_status_e status, input bit read_word = 1'b1);
    bit was_enabled;
    logic [31:0] unused;
    was_enabled = regs.enabled;
    if (was_enabled) scoreboard.commit_issued(frontend.clock_edge);
    apb.access(1'b1, AG_REG_COMMIT, 32'(mask), 4'hF, unused, status);
    if (status != AG_APB_OK) begin
      if (was_enabled) scoreboard.commit_cancelled();
      return;
    end
    regs.commit(mask);
    if (was_enabled) begin
      regs.pending = 1'b1;
      pending_mask = mask;
      if (read_word) resolve_commit();
    end
  endtask

  task resolve_commit();
    logic [31:0] word;
    read_ok(AG_REG_COMMIT_WORD, word);
    commit_word = longint'(word);
    scoreboard.commit_marked(commit_word, pending_mask);
  endtask

  // STREAM SET-UP
  // Loads a channel and starts a run at the given DCO start code.
  // Channel files of this test go to +CHANNEL_DIR, one set per scenario.
  function ag_channel new_channel(ag_channel_cfg cfg);
    string folder;
    ag_channel result;
    if (!$value$plusargs("CHANNEL_DIR=%s", folder)) folder = "build/tb/channels";
    channels_made++;
    result = new(cfg, folder, $sformatf("%s_%0d_%0d", test_name, seed, channels_made));
    return result;
  endfunction

  task start_run(ag_channel_cfg cfg, int dco_init);
    channel = new_channel(cfg);
    check(channel.ok, $sformatf("channel could not be opened (%s)", cfg.describe()));
    if (!channel.ok) return;
    frontend.attach(channel);
    scoreboard.channel = channel;
    write_ok(AG_REG_DCO_INIT, 32'(dco_init));
    wait_edges(4);
    enable(1'b1);
  endtask

  // Waits until the stream is quiet after a disable.
  task drain();
    sink.mode = AG_READY_ALWAYS;
    // Variant A words arrive on as few as half of the cycles.
    wait_edges(ag_build::variant_a() ? 2 * AG_LAT_S + 32 : AG_LAT_S + 8);
  endtask

  // CNT_DROP against the beats that reached ag_out and were not presented
  task check_drop_counter(string what);
    logic [31:0] value;
    read_ok(AG_REG_CNT_DROP, value);
    check(longint'(value) == scoreboard.delivered - scoreboard.presented, $sformatf(
          "%s: CNT_DROP %0d, testbench counted %0d delivered and %0d presented",
          what,
          value,
          scoreboard.delivered,
          scoreboard.presented
          ));
  endtask

  task clear_drop_counter();
    write_ok(AG_REG_CNT_CLEAR, 32'h1 << AG_CC_DROP);
    scoreboard.clear_drop_totals();
  endtask

  // COVER POINTS that the test plan claims for the test
  function void check_covers(string name);
    foreach (required_covers[i])
    if (!ag_cover::reached(required_covers[i]))
      scoreboard.error($sformatf("%s never reached cover point %s", name, required_covers[i]));
    foreach (forbidden_covers[i]) begin
      longint hits;
      hits = ag_cover::count(forbidden_covers[i]);
      if (hits > 0)
        scoreboard.error($sformatf(
                         "%s reached cover point %s %0d times", name, forbidden_covers[i], hits));
    end
  endfunction

  // RESULT
  function bit report(string name);
    scoreboard.finish();
    check_covers(name);
    if (apb.protocol_errors > 0) scoreboard.errors += apb.protocol_errors;
    $display("INFO %s: %0d beats and %0d DCO words compared, %0d checks, %0d accepted, %0d gaps",
             name, scoreboard.checked_beats, scoreboard.checked_dco, checks, out_monitor.accepted,
             out_monitor.gaps);
    ag_cover::report();
    scoreboard.report_kinds();
    if (scoreboard.errors == 0) begin
      $display("PASS %s", name);
      return 1'b1;
    end
    // The test runner waives a failure only if every error of the run is
    // a named check, so the total goes on a line of its own.
    $display("FAILURES %0d", scoreboard.errors);
    $display("FAIL %s: %0d errors, first: %s", name, scoreboard.errors, scoreboard.first_error);
    return 1'b0;
  endfunction
endclass
