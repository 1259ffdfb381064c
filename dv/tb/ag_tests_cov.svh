// SLIP ON PASSING SEEDS
// The first two slip scenarios, so that the slip detection stays covered
// when the full slip test fails and its coverage data is left out.
class ag_test_cov_slip extends ag_test_slip;
  localparam int Scenarios = 2;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new(c, a, x, s);
    name = "cov_slip";
    env.test_name = name;
  endfunction

  virtual task body();
    int failed;
    load_mmse(RateMbps);
    env.time_limit_fs = 64'd500_000_000_000;
    failed = 0;
    for (int i = 0; i < Scenarios; i++) begin
      bit passed;
      scenario(seed * 100 + i, StepBit + i * StepSpread, (i == 0 ? 1 : -1) * StepPpm, passed);
      if (!passed) failed++;
    end
    env.check(failed == 0, $sformatf("%0d of %0d slip scenarios failed", failed, Scenarios));
  endtask
endclass

// STATIC CONFIGURATION
// Every static register reads back its write, then runs use the prefilter,
// zero lock counts and zero tracking gains, every beat against the model.
class ag_test_cov_config extends ag_test;
  localparam int RateMbps = 1600;
  localparam int RunWords = 5000;
  localparam logic [31:0] ZeroCounts = 32'h0FFF_0FFF;  // LOCK_TIME fields that act as one at zero

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("cov_config", c, a, x, s);
  endfunction

  virtual task body();
    logic [11:0] statics[$];
    logic [31:0] reset_value;
    logic [31:0] written;
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    env.time_limit_fs = 64'd80_000_000_000;

    // READ BACK
    statics = '{
        AG_REG_TARGET,
        AG_REG_DEFECT_LEVEL,
        AG_REG_LOCK_CFG,
        AG_REG_LOCK_TIME,
        AG_REG_NCO_INIT,
        AG_REG_NCO_MAX,
        AG_REG_PREFILTER
    };
    foreach (statics[i]) begin
      reset_value = env.regs.static_value[statics[i]];
      written = ~reset_value;
      env.write_ok(statics[i], written);
      env.read_check(statics[i], env.regs.static_value[statics[i]],
                     "static register after a write");
      env.write_ok(statics[i], reset_value);
      env.read_check(statics[i], reset_value, "static register after its reset value");
    end

    // PREFILTER AND ZERO LOCK COUNTS
    load_mmse(RateMbps);
    env.write_ok(AG_REG_PREFILTER, 32'h1);
    env.write_ok(AG_REG_LOCK_TIME, env.regs.static_value[AG_REG_LOCK_TIME] & ~ZeroCounts);
    cfg = new(seed, RateMbps, 20000);
    cfg.snr_mdb = 24000;
    cfg.nbits = RunWords * 4 + 4000;
    env.start_run(cfg, dco_code(RateMbps));
    env.wait_edges(RunWords);
    stop_run();

    // ZERO TRACKING GAINS
    env.write_ok(AG_REG_PREFILTER, 32'h0);
    env.write_ok(AG_REG_LOOP_GAIN, 32'(AG_LOOP_GAIN_RESET) & ~(32'hFF << AG_LG_KP_TRK));
    env.commit(4'(1 << AG_GRP_LOOP), status);
    env.check(status == AG_APB_OK, "COMMIT of the loop gains while disabled failed");
    cfg = new(seed + 1, RateMbps, -20000);
    cfg.snr_mdb = 24000;
    cfg.nbits = RunWords * 4 + 4000;
    env.start_run(cfg, dco_code(RateMbps));
    env.wait_edges(RunWords);
    stop_run();
    env.check(env.scoreboard.checked_beats > RunWords, "too few beats compared");
  endtask
endclass

// CONDITIONING LOOPS AT FULL GAIN
// DC and asymmetry gains of zero make each lane loop follow the signal
// within a word and overshoot it, which drives the conditioning adders and
// accumulators into their limits.
class ag_test_cov_loop_gains extends ag_test;
  localparam int RateMbps = 1600;
  localparam int RunWords = 3000;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("cov_loop_gains", c, a, x, s);
  endfunction

  virtual task body();
    ag_channel_cfg  cfg;
    ag_apb_status_e status;
    env.time_limit_fs = 64'd60_000_000_000;
    load_mmse(RateMbps);
    env.write_ok(AG_REG_LOOP_GAIN, 32'(AG_LOOP_GAIN_RESET) & ~(32'hFF << AG_LG_DC));
    env.commit(4'(1 << AG_GRP_LOOP), status);
    env.check(status == AG_APB_OK, "COMMIT of the loop gains while disabled failed");
    cfg = new(seed, RateMbps, 0);
    cfg.snr_mdb = 20000;
    cfg.amp_asym_ppm = 150000;
    cfg.nbits = RunWords * 4 + 4000;
    env.start_run(cfg, dco_code(RateMbps));
    env.wait_edges(RunWords);
    stop_run();
    env.check(env.scoreboard.checked_beats > RunWords / 2, "too few beats compared");
  endtask
endclass

// ONE GROUP PER COMMIT
// Commits of a single group under traffic, the adaptation fields alone
// while the LMS window is open among them.
class ag_test_cov_commit_groups extends ag_test;
  localparam int RateMbps = 1600;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("cov_commit_groups", c, a, x, s);
    env.required_covers = '{"commit_under_traffic", "commit_beat"};
  endfunction

  virtual task body();
    int groups[$];
    ag_channel_cfg cfg;
    ag_apb_status_e status;
    logic [31:0] value;
    env.time_limit_fs = 64'd80_000_000_000;
    load_mmse(RateMbps);
    cfg = new(seed, RateMbps, 0);
    cfg.snr_mdb = 22000;
    cfg.nbits = 40000;
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 200;
    env.start_run(cfg, dco_code(RateMbps));
    env.wait_edges(800);

    groups = '{AG_GRP_ADAPT, AG_GRP_LOOP, AG_GRP_LEVEL, AG_GRP_COEF};
    foreach (groups[i]) begin
      case (groups[i])
        AG_GRP_ADAPT:
        env.write_ok(AG_REG_ADAPT,
                     (32'(AG_ADAPT_RESET) & ~(32'hF << AG_AD_MU)) | (32'd3 << AG_AD_MU));
        AG_GRP_LOOP:
        env.write_ok(AG_REG_LOOP_GAIN,
                     (32'(AG_LOOP_GAIN_RESET) & ~(32'hF << AG_LG_DC)) | (32'd9 << AG_LG_DC));
        AG_GRP_LEVEL:
        env.write_ok(AG_REG_LEVEL0, (env.regs.shadow[AG_REG_LEVEL0] + 32'd1) & 32'hFF);
        default: env.write_ok(AG_REG_COEF0, (env.regs.shadow[AG_REG_COEF0] + 32'd1) & 32'h3FF);
      endcase
      env.commit(4'(1 << groups[i]), status);
      env.check(status == AG_APB_OK, $sformatf("COMMIT of group %0d under traffic failed", groups[i]
                ));
      env.wait_edges(600);
      env.read_ok(AG_REG_COMMIT_STATUS, value);
      env.check(!value[AG_CS_PENDING] && value[AG_CS_MASK+:4] == 4'(1 << groups[i]), $sformatf(
                "COMMIT_STATUS %h after the commit of group %0d", value, groups[i]));
    end
    stop_run();
    env.check(env.scoreboard.checked_beats > 2000, "too few beats compared");
  endtask
endclass

// VARIANT A BELOW THE NOMINAL STEP
// At 0.8 Gbit/s -3% with the NCO started on the channel's own step, some
// clocks yield one channel sample, so two cycles without a word meet the
// frozen loops of a blank burst. Then a run against a clamp at the nominal
// step, and TAKE and a disable back to back, where the sparse words stretch
// the snapshot window.
class ag_test_cov_va_slow extends ag_test_va;
  localparam int RateMbps = 800;
  localparam int OffsetPpm = -30000;
  localparam int BlankStart = 6000;
  localparam int BlankLength = 2000;
  localparam int Tries = 4;

  function new(virtual ag_core_if c, virtual ag_apb_if a, virtual ag_axis_if x, int unsigned s);
    super.new("cov_va_slow", c, a, x, s);
    env.required_covers = '{"defect_beat", "stall_cycle"};
  endfunction

  virtual task body();
    ag_channel_cfg cfg;
    logic [31:0] value;
    longint blank_end;
    int nco_init;
    bit defect_seen;
    if (!on_variant_a()) return;
    env.time_limit_fs = 64'd100_000_000_000;
    load_mmse(RateMbps);
    nco_init = int'((longint'(nco_step(RateMbps)) * 1_000_000 + (1_000_000 + OffsetPpm) / 2) /
                    (1_000_000 + OffsetPpm));
    blank_end = BlankStart + BlankLength;

    // BLANK BURST
    cfg = new(seed, RateMbps, OffsetPpm);
    cfg.snr_mdb = 22000;
    cfg.blank_start = BlankStart;
    cfg.blank_length = BlankLength;
    cfg.nbits = int'(blank_end + 5000);
    env.sink.mode = AG_READY_RANDOM;
    env.sink.low_permille = 200;
    start_run_va(cfg, nco_init);
    while (env.frontend.channel_time_fs() < (BlankStart + 600) * cfg.bit_fs()) env.wait_edges(16);
    defect_seen = 1'b0;
    for (int i = 0; i < 8 && !defect_seen; i++) begin
      env.read_ok(AG_REG_STATUS, value);
      defect_seen = value[AG_ST_DEFECT];
    end
    env.check(defect_seen, "STATUS.DEFECT never set in the blank burst");
    while (env.frontend.channel_time_fs() < (blank_end + 3000) * cfg.bit_fs()) env.wait_edges(16);
    stop_run_va();
    env.check(env.scoreboard.defect_beats > 0, "no beat carried DEFECT in the blank burst");

    // NCO AT ITS CLAMP
    // NCO_MAX at the nominal step leaves the slow channel no room, so the
    // integrator must stop at the clamp.
    env.write_ok(AG_REG_NCO_MAX, 32'(nco_step(RateMbps)));
    cfg = new(seed + 1, RateMbps, OffsetPpm);
    cfg.snr_mdb = 22000;
    cfg.nbits = 12000;
    start_run_va(cfg, nco_step(RateMbps));
    env.wait_edges(4000);
    stop_run_va();
    env.write_ok(AG_REG_NCO_MAX, 32'(AG_NCO_MAX_RESET));

    // TAKE THEN DISABLE
    for (int i = 0; i < Tries; i++) take_then_disable(i, nco_init);
  endtask

  // Either order is legal. An abandoned snapshot keeps VALID and SEQ and
  // sets no SNAP, a completed one steps SEQ and sets SNAP.
  task take_then_disable(int try_index, int nco_init);
    ag_channel_cfg cfg;
    logic [31:0] status_before;
    logic [31:0] status;
    logic [31:0] value;
    cfg = new(seed * 16 + try_index + 1, RateMbps, OffsetPpm);
    cfg.snr_mdb = 22000;
    cfg.nbits = 6000;
    env.sink.mode = AG_READY_ALWAYS;
    start_run_va(cfg, nco_init);
    env.wait_edges(600 + 7 * try_index);
    env.read_ok(AG_REG_SNAP_STATUS, status_before);
    env.write_ok(AG_REG_INT_STATUS, 32'h1 << AG_IRQ_SNAP);
    env.apb.max_idle = 0;
    env.apb.set_frequency_mhz(1000);
    env.write_ok(AG_REG_SNAP_CTRL, 32'h1 << AG_SNAP_TAKE);
    env.enable(1'b0);
    env.apb.max_idle = 3;
    env.apb.set_frequency_mhz(200);
    env.drain();
    env.read_ok(AG_REG_SNAP_STATUS, status);
    env.read_ok(AG_REG_INT_STATUS, value);
    env.check(!status[AG_SS_BUSY], $sformatf("SNAP_STATUS %h after the disable", status));
    if (status[AG_SS_SEQ+:AG_SS_SEQ_W] == status_before[AG_SS_SEQ+:AG_SS_SEQ_W]) begin
      env.check(
          status[AG_SS_VALID] == status_before[AG_SS_VALID] && !value[AG_IRQ_SNAP], $sformatf(
          "abandoned snapshot: SNAP_STATUS %h from %h, INT_STATUS %h", status, status_before, value
          ));
      ag_cover::hit("snapshot_abandoned");
    end else begin
      env.check(
          status[AG_SS_SEQ+:AG_SS_SEQ_W] == status_before[AG_SS_SEQ+:AG_SS_SEQ_W] + 1 &&
                    status[AG_SS_VALID] && value[AG_IRQ_SNAP],
          $sformatf(
          "snapshot before a disable: SNAP_STATUS %h from %h, INT_STATUS %h",
          status,
          status_before,
          value
          ));
      ag_cover::hit("snapshot_done_before_disable");
    end
  endtask
endclass

// TEST SELECTION
class ag_test_select_cov;
  static function ag_test create(string name, virtual ag_core_if c, virtual ag_apb_if a,
                                 virtual ag_axis_if x, int unsigned seed);
    ag_test_cov_slip slip;
    ag_test_cov_config configuration;
    ag_test_cov_commit_groups commit_groups;
    ag_test_cov_va_slow va_slow;
    ag_test_cov_loop_gains loop_gains;
    case (name)
      "cov_slip": begin
        slip = new(c, a, x, seed);
        return slip;
      end
      "cov_config": begin
        configuration = new(c, a, x, seed);
        return configuration;
      end
      "cov_commit_groups": begin
        commit_groups = new(c, a, x, seed);
        return commit_groups;
      end
      "cov_va_slow": begin
        va_slow = new(c, a, x, seed);
        return va_slow;
      end
      "cov_loop_gains": begin
        loop_gains = new(c, a, x, seed);
        return loop_gains;
      end
      default: return ag_test_select_va::create(name, c, a, x, seed);
    endcase
  endfunction
endclass
