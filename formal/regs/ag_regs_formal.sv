module ag_regs_formal #(
    parameter int NcoW = 16,
    parameter int IntegW = 32,
    parameter int CoefBusW = 110,
    parameter int ErrSqW = 18,
    parameter int LevelBusW = 128
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 apb_req,
    input logic [         11:0] apb_addr,
    input logic                 apb_write,
    input logic [         31:0] apb_wdata,
    input logic [          3:0] apb_strb,
    input logic                 cond_take,
    input logic                 cond_marker_take,
    input logic                 cond_defect,
    input logic                 cond_valid_s3,
    input logic                 tr_freq_lock,
    input logic                 tr_phase_lock,
    input logic                 tr_clamp_min,
    input logic                 tr_clamp_max,
    input logic                 tr_sync_miss,
    input logic [     NcoW-1:0] tr_rate,
    input logic [   IntegW-1:0] tr_integ,
    input logic                 eq_valid_s4,
    input logic [ CoefBusW-1:0] eq_coef_live,
    input logic                 eq_err_valid,
    input logic                 eq_err_defect,
    input logic [   ErrSqW-1:0] eq_err_sumsq,
    input logic [LevelBusW-1:0] lvl_levels,
    input logic                 out_drop,
    input logic                 out_marker_done,
    input logic                 vit_repair
);

  `include "ag_defs.vh"
  `include "ag_regmap.vh"

  localparam int CopyW = 541;  // bits of the readable snapshot copy
  localparam int GapW = 4;
  localparam int AbandonHold = 5;  // clk edges that presetn stays low
  localparam int MinSpacing = 7;  // clk edges between two performed accesses

  // START
  // The first cycle is in reset, so the base case starts from the reset
  // state. Every input stays free after it, reset included.
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // DEVICE
  logic regs_ack;
  logic [31:0] regs_rdata;
  logic regs_err;
  logic regs_core_ready;

  ag_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .regs_enable      (),
      .regs_marker_req  (),
      .regs_target      (),
      .regs_dco_init    (),
      .regs_dco_min     (),
      .regs_dco_max     (),
      .regs_defect_level(),
      .regs_defect_time (),
      .regs_lock_cfg    (),
      .regs_lock_time   (),
      .regs_nco_init    (),
      .regs_nco_max     (),
      .regs_prefilter   (),
      .regs_coef        (),
      .regs_level       (),
      .regs_loop_gain   (),
      .regs_adapt       (),
      .regs_commit_mask (),
      .irq              ()
  );

  // INTERNAL STATE UNDER TEST
  logic snap_ctrl_access;
  logic take_in_busy;
  logic abandon;
  logic [CopyW-1:0] copy;

  assign snap_ctrl_access = u_regs.regs_access & u_regs.regs_write_q & u_regs.hit_snap_ctrl;
  assign take_in_busy = rst_n & snap_ctrl_access & u_regs.snap_busy;
  assign abandon = rst_n & u_regs.snap_busy & u_regs.regs_enable_fall;
  assign copy = {
    u_regs.u_snap.copy_word_q,
    u_regs.u_snap.copy_coef_q,
    u_regs.u_snap.copy_level_q,
    u_regs.u_snap.copy_dco_q,
    u_regs.u_snap.copy_integ_q,
    u_regs.u_snap.copy_lock_q,
    u_regs.u_snap.copy_lock_words_q,
    u_regs.u_snap.copy_cnt_drop_q,
    u_regs.u_snap.copy_cnt_defect_q,
    u_regs.u_snap.copy_cnt_repair_q,
    u_regs.u_snap.copy_cnt_sync_miss_q,
    u_regs.u_snap.copy_cnt_lock_loss_q,
    u_regs.u_snap.copy_qual_sum_q
  };

  // HISTORY
  logic take_in_busy_q = 1'b0;
  logic abandon_q = 1'b0;
  logic [CopyW-1:0] copy_q;
  logic valid_q;
  logic [7:0] seq_q;
  logic snap_irq_q;

  always_ff @(posedge clk) begin
    take_in_busy_q <= take_in_busy;
    abandon_q <= abandon;
    copy_q <= copy;
    valid_q <= u_regs.snap_valid;
    seq_q <= u_regs.snap_seq;
    snap_irq_q <= u_regs.status_int[AG_IRQ_SNAP];
  end

  // BRIDGE SIDE OF THE HANDSHAKE
  // The bridge holds a request until it has seen an answer high and raises
  // the next one once it has seen both answers low and the core ready, all
  // sampled at one edge. A presetn drops a request at any time, and the
  // bridge then raises none for AbandonHold edges.
  logic req_q = 1'b0;
  logic ack_q = 1'b0;
  logic err_q = 1'b0;
  logic ready_q = 1'b0;
  logic [GapW-1:0] low_edges_q = '0;
  logic abandoned_q = 1'b0;

  always_ff @(posedge clk) begin
    req_q   <= apb_req;
    ack_q   <= regs_ack;
    err_q   <= regs_err;
    ready_q <= regs_core_ready;
    if (apb_req) low_edges_q <= '0;
    else if (low_edges_q != '1) low_edges_q <= low_edges_q + 1'b1;
    if (req_q && !apb_req) abandoned_q <= !ack_q && !err_q;
    else if (apb_req) abandoned_q <= 1'b0;
  end

  always_comb begin
    if (started && !req_q && apb_req) begin
      assume (!ack_q && !err_q && ready_q);
      assume (!abandoned_q || low_edges_q >= AbandonHold);
    end
  end

  // Read data of the latest performed answer, until the next request rises
  logic held_q = 1'b0;
  logic [31:0] answer_q = '0;
  logic idle_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!req_q && apb_req) held_q <= 1'b0;
    else if (regs_ack) held_q <= 1'b1;
    if (regs_ack) answer_q <= regs_rdata;
    idle_q <= !regs_ack && !regs_err && !(|u_regs.u_access.regs_go_q);
  end

  // Edges since the core last performed an access
  logic [GapW-1:0] since_access_q = '1;

  always_ff @(posedge clk) begin
    if (!rst_n) since_access_q <= '1;
    else if (u_regs.regs_access) since_access_q <= '0;
    else if (since_access_q != '1) since_access_q <= since_access_q + 1'b1;
  end

  // PROPERTIES
  // TAKE while BUSY is refused with pslverr and starts nothing
  ap_take_in_busy_refused :
  assert property (@(posedge clk) !take_in_busy || (u_regs.regs_error && !u_regs.snap_take));

  ap_take_in_busy_error :
  assert property (@(posedge clk) !(rst_n && take_in_busy_q) || regs_err);

  // Disable while BUSY abandons the snapshot
  ap_abandon_clears_busy :
  assert property (@(posedge clk) !(rst_n && abandon_q) || !u_regs.snap_busy);

  ap_abandon_keeps_copy :
  assert property (@(posedge clk) !(rst_n && abandon_q) || copy == copy_q);

  ap_abandon_keeps_status :
  assert property (@(posedge clk)
      !(rst_n && abandon_q) || (u_regs.snap_valid == valid_q && u_regs.snap_seq == seq_q));

  ap_abandon_no_interrupt :
  assert property (@(posedge clk)
      !(rst_n && abandon_q) || u_regs.status_int[AG_IRQ_SNAP] == snap_irq_q);

  // Accesses through the bridge are performed at least MinSpacing edges apart
  ap_access_spacing :
  assert property (@(posedge clk) !(rst_n && u_regs.regs_access) || since_access_q >= MinSpacing - 1);

  // The bridge takes the read data without a synchronizer, so it holds from
  // a performed answer until the next request, across any core reset.
  ap_rdata_held :
  assert property (@(posedge clk) !held_q || regs_rdata == answer_q);

  ap_one_answer :
  assert property (@(posedge clk) !(regs_ack && regs_err));

  ap_no_answer_while_busy :
  assert property (@(posedge clk) !((|u_regs.u_access.regs_go_q) && (regs_ack || regs_err)));

  ap_one_stage_busy :
  assert property (@(posedge clk) !(&u_regs.u_access.regs_go_q));

  ap_perform_needs_ready :
  assert property (@(posedge clk)
      !((|u_regs.u_access.regs_go_q) && !u_regs.u_access.regs_stale_q) || regs_core_ready);

  ap_ready_when_idle :
  assert property (@(posedge clk) !(rst_n && regs_core_ready && !ready_q) || idle_q);

  // COVER
  cp_take_in_busy :
  cover property (@(posedge clk) take_in_busy);

  cp_abandon :
  cover property (@(posedge clk) abandon);

  cp_answer_held_over_reset :
  cover property (@(posedge clk) held_q && !rst_n);

  cp_access_at_spacing :
  cover property (@(posedge clk) rst_n && u_regs.regs_access && since_access_q == MinSpacing - 1);

endmodule
