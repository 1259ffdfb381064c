`timescale 1fs / 1fs

module ag_tb_top #(
    parameter int VARIANT = 0
);
  import ag_tb_pkg::*;

  ag_core_if core_if ();
  ag_apb_if apb_if ();
  ag_axis_if axis_if ();
  ag_probe_if probe_if ();

  // DEVICE UNDER TEST
`ifndef AG_TB_NO_DUT
  ag_prml_top #(
      .VARIANT(VARIANT)
  ) dut (
      .clk          (core_if.clk),
      .rst_n        (core_if.rst_n),
      .pclk         (apb_if.pclk),
      .presetn      (apb_if.presetn),
      .paddr        (apb_if.paddr),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .adc_data     (core_if.adc_data),
      .adc_en       (core_if.adc_en),
      .dco_word     (core_if.dco_word),
      .m_axis_tvalid(axis_if.tvalid),
      .m_axis_tready(axis_if.tready),
      .m_axis_tdata (axis_if.tdata),
      .m_axis_tuser (axis_if.tuser),
      .irq          (core_if.irq)
  );

  // Synthesis keeps every unit as a module, so these ports also exist in the netlist.
  assign probe_if.coef_live = dut.u_eq.eq_coef_live;
  assign probe_if.levels_live = dut.u_lvl.lvl_levels;
  assign probe_if.apb_req = dut.u_apb_bridge.apb_req;
  assign probe_if.regs_ack = dut.u_apb_bridge.regs_ack;
  assign probe_if.regs_core_ready = dut.u_apb_bridge.regs_core_ready;

  // Sync timing of ag_tr, read in RTL runs only
  assign probe_if.tr_word = dut.u_tr.regs_enable && dut.u_tr.tr_valid_s3;
  assign probe_if.tr_settle_lock = probe_if.tr_word && dut.u_tr.u_sync.tr_confirm &&
      dut.u_tr.u_sync.tr_settle_q && dut.u_tr.u_sync.tr_plock_block && !dut.u_tr.tr_score_lock;
`else
  // Front-end build: no device, the DCO word comes from the testbench.
  assign core_if.adc_en = 1'b0;
  assign core_if.dco_word = 14'd15000;
  assign core_if.irq = 1'b0;
  assign apb_if.prdata = '0;
  assign apb_if.pready = 1'b1;
  assign apb_if.pslverr = 1'b1;
  assign axis_if.tvalid = 1'b0;
  assign axis_if.tdata = '0;
  assign axis_if.tuser = '0;
  assign probe_if.coef_live = '0;
  assign probe_if.levels_live = '0;
  assign probe_if.apb_req = 1'b0;
  assign probe_if.regs_ack = 1'b0;
  assign probe_if.regs_core_ready = 1'b0;
  assign probe_if.tr_word = 1'b0;
  assign probe_if.tr_settle_lock = 1'b0;
`endif

  // TEST
  initial begin
    ag_test test;
    int status;
    ag_probe::vif = probe_if;
    ag_build::variant = VARIANT;
    test = ag_test_select::create(core_if, apb_if, axis_if);
    if (test == null) begin
      $display("FAIL %s: unknown test name", ag_test_select::test_name());
      $fatal(1);
    end
    status = 0;
    test.execute(status);
    if (status != 0) $fatal(1, "test failed");
    $finish;
  end
endmodule
