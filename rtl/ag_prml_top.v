// Four-lane PRML read channel back end with APB4 control and AXI4-Stream output.
module ag_prml_top (
    clk,
    rst_n,
    pclk,
    presetn,
    paddr,
    psel,
    penable,
    pwrite,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    adc_data,
    adc_en,
    dco_word,
    m_axis_tvalid,
    m_axis_tready,
    m_axis_tdata,
    m_axis_tuser,
    irq
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  parameter integer VARIANT = AG_VARIANT_S;

  localparam integer ADDR_W = 12;
  localparam integer DATA_W = 32;
  localparam integer STRB_W = 4;
  localparam integer PROT_W = 3;
  localparam integer NCO_W = 16;
  localparam integer DEFECT_LEVEL_W = 16;

  // CORE CLOCK AND RESET
  input wire clk;
  input wire rst_n;

  // APB4
  input wire pclk;
  input wire presetn;
  input wire [ADDR_W-1:0] paddr;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [DATA_W-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  input wire [PROT_W-1:0] pprot;
  output wire [DATA_W-1:0] prdata;
  output wire pready;
  output wire pslverr;

  // ADC AND DCO
  input wire [AG_WORD_W-1:0] adc_data;
  output wire adc_en;
  output wire [AG_DCO_W-1:0] dco_word;

  // AXI4-STREAM
  output wire m_axis_tvalid;
  input wire m_axis_tready;
  output wire [AG_TDATA_W-1:0] m_axis_tdata;
  output wire [AG_TUSER_W-1:0] m_axis_tuser;

  output wire irq;

  // RESETS
  wire                      core_rst_n;
  wire                      apb_rst_n;

  // APB CROSSING
  wire                      apb_req;
  wire [        ADDR_W-1:0] apb_addr;
  wire                      apb_write;
  wire [        DATA_W-1:0] apb_wdata;
  wire [        STRB_W-1:0] apb_strb;
  wire                      regs_ack;
  wire [        DATA_W-1:0] regs_rdata;
  wire                      regs_err;
  wire                      regs_core_ready;

  // CONFIGURATION
  wire                      regs_enable;
  wire                      regs_marker_req;
  wire [   AG_TARGET_W-1:0] regs_target;
  wire [      AG_DCO_W-1:0] regs_dco_init;
  wire [      AG_DCO_W-1:0] regs_dco_min;
  wire [      AG_DCO_W-1:0] regs_dco_max;
  wire [DEFECT_LEVEL_W-1:0] regs_defect_level;
  wire [        DATA_W-1:0] regs_defect_time;
  wire [        DATA_W-1:0] regs_lock_cfg;
  wire [        DATA_W-1:0] regs_lock_time;
  wire [         NCO_W-1:0] regs_nco_init;
  wire [         NCO_W-1:0] regs_nco_max;
  wire                      regs_prefilter;
  wire [ AG_COEF_BUS_W-1:0] regs_coef;
  wire [  AG_LVL_BUS_W-1:0] regs_level;
  wire [AG_LOOP_GAIN_W-1:0] regs_loop_gain;
  wire [       AG_NGRP-1:0] regs_commit_mask;

  wire [    AG_ADAPT_W-1:0] regs_adapt;
  wire [  AG_LVL_BUS_W-1:0] lvl_ideal;

  // SAMPLE SOURCE
  wire                      cond_in_valid;
  wire [     AG_WORD_W-1:0] cond_in_data;

  // CONDITIONING
  wire                      cond_take;
  wire                      cond_marker_take;
  wire                      cond_valid_s3;
  wire [    AG_CWORD_W-1:0] cond_word_s3;
  wire                      cond_defect_s3;
  wire                      cond_marker_s3;
  wire                      cond_defect;

  // TIMING RECOVERY
  wire [      AG_DCO_W-1:0] tr_dco_word;
  wire [         NCO_W-1:0] tr_nco_step;
  wire [         NCO_W-1:0] tr_rate;  // DCO word (S) or NCO step (A), for the snapshot
  wire [         NCO_W-1:0] tr_nco_corr;
  wire                      tr_freq_lock;
  wire                      tr_phase_lock;
  wire                      tr_clamp_min;
  wire                      tr_clamp_max;
  wire [    AG_INTEG_W-1:0] tr_integ;
  wire                      tr_sync_miss;

  // EQUALIZER AND LEVELS
  wire                      eq_valid_s4;
  wire [    AG_YWORD_W-1:0] eq_word_s4;
  wire                      eq_defect_s4;
  wire                      eq_marker_s4;
  wire [  AG_LVL_BUS_W-1:0] lvl_levels;
  wire [ AG_COEF_BUS_W-1:0] eq_coef_live;
  wire                      eq_err_valid;
  wire                      eq_err_defect;
  wire [    AG_ERRSQ_W-1:0] eq_err_sumsq;
  wire [    AG_YWORD_W-1:0] eq_lvl_word;
  wire                      eq_lvl_lock;
  wire [   AG_BUNDLE_W-1:0] eq_lvl_bundle;
  wire                      lvl_pair_s1;

  // DETECTOR AND OUTPUT
  wire                      vit_valid;
  wire [      AG_NLANE-1:0] vit_bits;
  wire                      vit_defect;
  wire                      vit_marker;
  wire                      vit_repair;
  wire                      out_drop;
  wire                      out_marker_done;

  // RESET SYNCHRONIZERS
  ag_rst_sync u_core_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(core_rst_n)
  );

  ag_rst_sync u_apb_rst_sync (
      .clk       (pclk),
      .rst_n     (presetn),
      .sync_rst_n(apb_rst_n)
  );

  // REGISTERS
  // The bridge takes the raw rst_n, which clears only its capture flop, so
  // that a core reset shorter than a pclk period is still seen.
  ag_apb_bridge u_apb_bridge (
      .pclk           (pclk),
      .presetn        (apb_rst_n),
      .rst_n          (rst_n),
      .paddr          (paddr),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .apb_req        (apb_req),
      .apb_addr       (apb_addr),
      .apb_write      (apb_write),
      .apb_wdata      (apb_wdata),
      .apb_strb       (apb_strb),
      .regs_ack       (regs_ack),
      .regs_rdata     (regs_rdata),
      .regs_err       (regs_err),
      .regs_core_ready(regs_core_ready)
  );

  ag_regs #(
      .VARIANT(VARIANT)
  ) u_regs (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .apb_req          (apb_req),
      .apb_addr         (apb_addr),
      .apb_write        (apb_write),
      .apb_wdata        (apb_wdata),
      .apb_strb         (apb_strb),
      .regs_ack         (regs_ack),
      .regs_rdata       (regs_rdata),
      .regs_err         (regs_err),
      .regs_core_ready  (regs_core_ready),
      .cond_take        (cond_take),
      .cond_marker_take (cond_marker_take),
      .cond_defect      (cond_defect),
      .cond_valid_s3    (cond_valid_s3),
      .tr_freq_lock     (tr_freq_lock),
      .tr_phase_lock    (tr_phase_lock),
      .tr_clamp_min     (tr_clamp_min),
      .tr_clamp_max     (tr_clamp_max),
      .tr_sync_miss     (tr_sync_miss),
      .tr_rate          (tr_rate),
      .tr_integ         (tr_integ),
      .eq_valid_s4      (eq_valid_s4),
      .eq_coef_live     (eq_coef_live),
      .eq_err_valid     (eq_err_valid),
      .eq_err_defect    (eq_err_defect),
      .eq_err_sumsq     (eq_err_sumsq),
      .lvl_levels       (lvl_levels),
      .out_drop         (out_drop),
      .out_marker_done  (out_marker_done),
      .vit_repair       (vit_repair),
      .regs_enable      (regs_enable),
      .regs_marker_req  (regs_marker_req),
      .regs_target      (regs_target),
      .regs_dco_init    (regs_dco_init),
      .regs_dco_min     (regs_dco_min),
      .regs_dco_max     (regs_dco_max),
      .regs_defect_level(regs_defect_level),
      .regs_defect_time (regs_defect_time),
      .regs_lock_cfg    (regs_lock_cfg),
      .regs_lock_time   (regs_lock_time),
      .regs_nco_init    (regs_nco_init),
      .regs_nco_max     (regs_nco_max),
      .regs_prefilter   (regs_prefilter),
      .regs_coef        (regs_coef),
      .regs_level       (regs_level),
      .regs_loop_gain   (regs_loop_gain),
      .regs_adapt       (regs_adapt),
      .regs_commit_mask (regs_commit_mask),
      .irq              (irq)
  );

  assign adc_en = regs_enable;

  // VARIANT SPECIFIC FRONT END
  generate
    if (VARIANT == AG_VARIANT_A) begin : g_variant_a
      ag_interp u_interp (
          .clk         (clk),
          .rst_n       (core_rst_n),
          .regs_enable (regs_enable),
          .adc_data    (adc_data),
          .regs_nco_max(regs_nco_max),
          .tr_nco_step (tr_nco_step),
          .tr_nco_corr (tr_nco_corr),
          .interp_valid(cond_in_valid),
          .interp_word (cond_in_data)
      );

      // Unused in variant A
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AG_DCO_W-1:0] unused_dco = tr_dco_word;
      /* verilator lint_on UNUSEDSIGNAL */

      assign dco_word = AG_DCO_INIT_RESET;
      assign tr_rate  = tr_nco_step;
    end else begin : g_variant_s
      // Unused in variant S
      /* verilator lint_off UNUSEDSIGNAL */
      wire [2*NCO_W-1:0] unused_nco = {tr_nco_step, tr_nco_corr};
      /* verilator lint_on UNUSEDSIGNAL */

      assign cond_in_valid = 1'b1;
      assign cond_in_data  = adc_data;
      assign dco_word      = tr_dco_word;
      assign tr_rate       = {{(NCO_W - AG_DCO_W) {1'b0}}, tr_dco_word};
    end
  endgenerate

  // DATA PATH
  ag_cond u_cond (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .regs_enable      (regs_enable),
      .cond_in_valid    (cond_in_valid),
      .adc_data         (cond_in_data),
      .regs_marker_req  (regs_marker_req),
      .regs_loop_gain   (regs_loop_gain),
      .regs_commit_mask (regs_commit_mask),
      .regs_defect_level(regs_defect_level),
      .regs_defect_time (regs_defect_time),
      .cond_take        (cond_take),
      .cond_marker_take (cond_marker_take),
      .cond_valid_s3    (cond_valid_s3),
      .cond_word_s3     (cond_word_s3),
      .cond_defect_s3   (cond_defect_s3),
      .cond_marker_s3   (cond_marker_s3),
      .cond_defect      (cond_defect)
  );

  ag_tr #(
      .VARIANT(VARIANT)
  ) u_tr (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs_enable     (regs_enable),
      .cond_valid_s3   (cond_valid_s3),
      .cond_word_s3    (cond_word_s3),
      .cond_defect_s3  (cond_defect_s3),
      .cond_marker_s3  (cond_marker_s3),
      .regs_loop_gain  (regs_loop_gain),
      .regs_commit_mask(regs_commit_mask),
      .regs_dco_init   (regs_dco_init),
      .regs_dco_min    (regs_dco_min),
      .regs_dco_max    (regs_dco_max),
      .regs_nco_init   (regs_nco_init),
      .regs_nco_max    (regs_nco_max),
      .regs_lock_cfg   (regs_lock_cfg),
      .regs_lock_time  (regs_lock_time),
      .regs_prefilter  (regs_prefilter),
      .tr_dco_word     (tr_dco_word),
      .tr_nco_step     (tr_nco_step),
      .tr_nco_corr     (tr_nco_corr),
      .tr_freq_lock    (tr_freq_lock),
      .tr_phase_lock   (tr_phase_lock),
      .tr_clamp_min    (tr_clamp_min),
      .tr_clamp_max    (tr_clamp_max),
      .tr_integ        (tr_integ),
      .tr_sync_miss    (tr_sync_miss)
  );

  ag_eq u_eq (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs_enable     (regs_enable),
      .cond_valid_s3   (cond_valid_s3),
      .cond_word_s3    (cond_word_s3),
      .cond_defect_s3  (cond_defect_s3),
      .cond_marker_s3  (cond_marker_s3),
      .tr_phase_lock   (tr_phase_lock),
      .regs_coef       (regs_coef),
      .regs_adapt      (regs_adapt),
      .regs_commit_mask(regs_commit_mask),
      .lvl_ideal       (lvl_ideal),
      .vit_valid       (vit_valid),
      .vit_bits        (vit_bits),
      .vit_defect      (vit_defect),
      .lvl_pair_s1     (lvl_pair_s1),
      .eq_valid_s4     (eq_valid_s4),
      .eq_word_s4      (eq_word_s4),
      .eq_defect_s4    (eq_defect_s4),
      .eq_marker_s4    (eq_marker_s4),
      .eq_coef_live    (eq_coef_live),
      .eq_err_valid    (eq_err_valid),
      .eq_err_defect   (eq_err_defect),
      .eq_err_sumsq    (eq_err_sumsq),
      .eq_lvl_word     (eq_lvl_word),
      .eq_lvl_lock     (eq_lvl_lock),
      .eq_lvl_bundle   (eq_lvl_bundle)
  );

  ag_lvl u_lvl (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .regs_enable     (regs_enable),
      .cond_valid_s3   (cond_valid_s3),
      .cond_marker_s3  (cond_marker_s3),
      .eq_lvl_word     (eq_lvl_word),
      .eq_lvl_lock     (eq_lvl_lock),
      .eq_lvl_bundle   (eq_lvl_bundle),
      .regs_level      (regs_level),
      .regs_target     (regs_target),
      .regs_adapt      (regs_adapt),
      .regs_commit_mask(regs_commit_mask),
      .lvl_pair_s1     (lvl_pair_s1),
      .lvl_levels      (lvl_levels),
      .lvl_ideal       (lvl_ideal)
  );

  ag_vit u_vit (
      .clk         (clk),
      .rst_n       (core_rst_n),
      .vit_enable  (regs_enable),
      .eq_valid_s4 (eq_valid_s4),
      .eq_word_s4  (eq_word_s4),
      .eq_defect_s4(eq_defect_s4),
      .eq_marker_s4(eq_marker_s4),
      .lvl_levels  (lvl_levels),
      .vit_valid   (vit_valid),
      .vit_bits    (vit_bits),
      .vit_defect  (vit_defect),
      .vit_marker  (vit_marker),
      .vit_repair  (vit_repair)
  );

  ag_out #(
      .VARIANT(VARIANT)
  ) u_out (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .regs_enable    (regs_enable),
      .vit_valid      (vit_valid),
      .vit_bits       (vit_bits),
      .vit_defect     (vit_defect),
      .vit_marker     (vit_marker),
      .tr_phase_lock  (tr_phase_lock),
      .m_axis_tvalid  (m_axis_tvalid),
      .m_axis_tready  (m_axis_tready),
      .m_axis_tdata   (m_axis_tdata),
      .m_axis_tuser   (m_axis_tuser),
      .out_drop       (out_drop),
      .out_marker_done(out_marker_done)
  );

endmodule
