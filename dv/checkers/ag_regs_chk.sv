// Assertions on the core side of the handshake, the commit rules and the event registers.
module ag_regs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [ 11:0] apb_addr,
    input logic         apb_write,
    input logic [ 31:0] apb_wdata,
    input logic [  3:0] apb_strb,
    input logic         regs_req_s,
    input logic         regs_settled,
    input logic         regs_respond,
    input logic         regs_busy,
    input logic         regs_go,
    input logic         regs_stale,
    input logic         regs_access,
    input logic         regs_ack,
    input logic [ 31:0] regs_rdata,
    input logic         regs_err,
    input logic         regs_core_ready,
    input logic         regs_error,
    input logic         regs_commit_wr,
    input logic         regs_static_wr,
    input logic         bank_wr,
    input logic         regs_pending,
    input logic [ 31:0] regs_word_count,
    input logic [ 31:0] regs_commit_word,
    input logic         cond_take,
    input logic         cond_marker_take,
    input logic         cond_defect,
    input logic         tr_phase_lock,
    input logic         tr_clamp_min,
    input logic         tr_clamp_max,
    input logic         out_drop,
    input logic         out_marker_done,
    input logic         vit_repair,
    input logic         regs_enable,
    input logic         regs_marker_req,
    input logic [109:0] regs_coef,
    input logic [127:0] regs_level,
    input logic [ 23:0] regs_loop_gain,
    input logic [  9:0] regs_adapt,
    input logic [  3:0] regs_commit_mask,
    input logic [  1:0] status_sticky,
    input logic [  8:0] status_int,
    input logic [  8:0] status_int_enable,
    input logic [ 31:0] status_cnt_drop,
    input logic [ 31:0] status_cnt_defect,
    input logic [ 31:0] status_cnt_repair,
    input logic [ 31:0] status_cnt_sync_miss,
    input logic [ 31:0] status_cnt_lock_loss,
    input logic [  4:0] status_count_wr,
    input logic [  4:0] status_count_clear,
    input logic [  4:0] status_count_event,
    input logic         irq,
    input logic         regs_enable_rise,
    input logic         regs_enable_fall,
    input logic [ 31:0] regs_lock_words,
    input logic         qual_done,
    input logic [ 31:0] qual_sum,
    input logic [ 31:0] qual_count,
    input logic         snap_take,
    input logic         snap_ctrl_write,
    input logic         snap_busy,
    input logic         snap_valid,
    input logic [  7:0] snap_seq,
    input logic         snap_done,
    input logic         snap_replace_run,
    input logic [540:0] snap_copy,
    input logic [540:0] snap_source
);

  `include "ag_regmap.vh"

  localparam int IRQ_LOCK_GAIN = 0;
  localparam int IRQ_DEFECT_START = 1;
  localparam int IRQ_DEFECT_END = 2;
  localparam int IRQ_DROP = 3;
  localparam int IRQ_COMMIT = 4;
  localparam int IRQ_LOCK_LOSS = 5;
  localparam int IRQ_CNT_SAT = 6;
  localparam int IRQ_QUAL = 7;
  localparam int IRQ_SNAP = 8;
  localparam int NCNT = 5;
  localparam int CNT_DROP = 0;
  localparam int CNT_REPAIR = 2;

  // The state before the first reset is random, so checking starts after it.
  bit           reset_seen = 1'b0;
  logic         active;
  logic [271:0] committed;
  logic [159:0] status_cnt;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n && reset_seen;
  assign committed = {regs_coef, regs_level, regs_loop_gain, regs_adapt};
  assign status_cnt = {
    status_cnt_lock_loss,
    status_cnt_sync_miss,
    status_cnt_repair,
    status_cnt_defect,
    status_cnt_drop
  };

  // FOUR-PHASE ACKNOWLEDGE
  // regs_ack answers a performed access and regs_err a refused one.
  logic answered;

  assign answered = regs_ack || regs_err;

  ap_ack_rises_after_answer :
  assert property (@(posedge clk) disable iff (!active) $rose(answered) |-> $past(regs_go));

  ap_one_answer :
  assert property (@(posedge clk) disable iff (!active) !(regs_ack && regs_err));

  ap_ack_only_while_requested :
  assert property (@(posedge clk) disable iff (!active) answered && $past(
      answered
  ) |-> $past(
      regs_req_s
  ));

  ap_ack_held_while_requested :
  assert property (@(posedge clk) disable iff (!active) answered && regs_req_s |=> $stable(
      {regs_ack, regs_err}
  ));

  ap_answer_once :
  assert property (@(posedge clk) disable iff (!active) regs_respond |-> !answered && !regs_busy);

  ap_answer_needs_request :
  assert property (@(posedge clk) disable iff (!active) regs_respond |-> regs_req_s);

  // The bridge takes regs_rdata without a synchronizer, so it moves only
  // with a performed answer, never with a refusal or a core reset.
  ap_rdata_only_when_performed :
  assert property (@(posedge clk) disable iff (!active) $changed(
      regs_rdata
  ) |-> $past(
      regs_access && !regs_error
  ));

  ap_performed_answer :
  assert property (@(posedge clk) disable iff (!active) regs_go |=> regs_ack == $past(
      regs_access && !regs_error
  ));

  // A stale answer must be over before the bridge can see the core ready.
  ap_ready_when_idle :
  assert property (@(posedge clk) disable iff (!active) $rose(
      regs_core_ready
  ) |-> $past(
      !answered && !regs_busy
  ));

  // The synchronizer resets to one, so its output is a request only once settled.
  ap_request_payload_stable :
  assert property (@(posedge clk) disable iff (!active) regs_settled && $past(
      regs_settled
  ) && regs_req_s && $past(
      regs_req_s
  ) |-> $stable(
      {apb_addr, apb_write, apb_wdata, apb_strb}
  ));

  ap_perform_needs_ready :
  assert property (@(posedge clk) disable iff (!active) regs_access |-> regs_core_ready);

  ap_stale_request_fails :
  assert property (@(posedge clk) disable iff (!active) regs_go && regs_stale |=> regs_err);

  ap_stale_before_ready :
  assert property (@(posedge clk) disable iff (!active) regs_respond |=> regs_stale == $past(
      !regs_core_ready
  ));

  ap_ready_stays :
  assert property (@(posedge clk) disable iff (!active) regs_core_ready |=> regs_core_ready);

  // REGISTER CLASSES
  ap_no_static_write_enabled :
  assert property (@(posedge clk) disable iff (!active) regs_static_wr |-> !regs_enable);

  ap_no_shadow_write_pending :
  assert property (@(posedge clk) disable iff (!active) bank_wr |-> !regs_pending);

  ap_no_commit_pending :
  assert property (@(posedge clk) disable iff (!active) regs_commit_wr |-> !regs_pending);

  ap_write_needs_access :
  assert property (@(posedge clk) disable iff (!active)
      regs_static_wr || bank_wr || regs_commit_wr |-> regs_access && !regs_error);

  // COMMIT
  ap_pending_needs_enable :
  assert property (@(posedge clk) disable iff (!active) regs_pending |-> regs_enable);

  ap_marker_needs_pending :
  assert property (@(posedge clk) disable iff (!active) regs_marker_req |-> regs_pending);

  ap_pending_from_commit :
  assert property (@(posedge clk) disable iff (!active) $rose(
      regs_pending
  ) |-> $past(
      regs_commit_wr && regs_enable
  ));

  ap_pending_ends_with_interrupt :
  assert property (@(posedge clk) disable iff (!active) $fell(
      regs_pending
  ) |-> status_int[IRQ_COMMIT]);

  ap_pending_ends_on_done :
  assert property (@(posedge clk) disable iff (!active) $fell(
      regs_pending
  ) |-> $past(
      out_marker_done
  ) || !regs_enable);

  ap_committed_stable_pending :
  assert property (@(posedge clk) disable iff (!active) regs_pending && $past(
      regs_pending
  ) |-> $stable(
      committed
  ) && $stable(
      regs_commit_mask
  ));

  ap_committed_changes_on_commit :
  assert property (@(posedge clk) disable iff (!active) !$stable(
      committed
  ) |-> $past(
      regs_commit_wr
  ));

  ap_disabled_commit_never_pends :
  assert property (@(posedge clk) disable iff (!active)
      regs_commit_wr && !regs_enable |=> !regs_pending && status_int[IRQ_COMMIT]);

  ap_marker_take_requested :
  assert property (@(posedge clk) disable iff (!active) cond_marker_take |-> regs_marker_req);

  ap_marker_done_pending :
  assert property (@(posedge clk) disable iff (!active)
      out_marker_done |-> regs_pending && !regs_marker_req);

  ap_commit_word_latched :
  assert property (@(posedge clk) disable iff (!active)
      cond_marker_take |=> regs_commit_word == $past(
      regs_word_count
  ));

  ap_word_count_cleared_at_enable :
  assert property (@(posedge clk) disable iff (!active) $rose(
      regs_enable
  ) |-> regs_word_count == 0);

  ap_word_count_steps :
  assert property (@(posedge clk) disable iff (!active) $past(
      regs_enable
  ) && regs_enable |-> regs_word_count == $past(
      regs_word_count + 32'(cond_take)
  ));

  // EVENTS AND INTERRUPTS
  ap_irq_level :
  assert property (@(posedge clk) disable iff (!active) irq == |(status_int & status_int_enable));

  ap_drop_sets_interrupt :
  assert property (@(posedge clk) disable iff (!active) out_drop |=> status_int[IRQ_DROP]);

  ap_defect_start_sets_interrupt :
  assert property (@(posedge clk) disable iff (!active) $rose(
      cond_defect
  ) |=> status_int[IRQ_DEFECT_START]);

  ap_defect_end_sets_interrupt :
  assert property (@(posedge clk) disable iff (!active) $fell(
      cond_defect
  ) |=> status_int[IRQ_DEFECT_END]);

  ap_lock_gain_sets_interrupt :
  assert property (@(posedge clk) disable iff (!active) $rose(
      tr_phase_lock
  ) |=> status_int[IRQ_LOCK_GAIN]);

  ap_lock_loss_sets_interrupt :
  assert property (@(posedge clk) disable iff (!active) $fell(
      tr_phase_lock
  ) && regs_enable |=> status_int[IRQ_LOCK_LOSS]);

  ap_lock_loss_needs_enable :
  assert property (@(posedge clk) disable iff (!active) $rose(
      status_int[IRQ_LOCK_LOSS]
  ) |-> $past(
      regs_enable && !tr_phase_lock
  ) && $past(
      tr_phase_lock, 2
  ));

  ap_interrupt_rises_on_event :
  assert property (@(posedge clk) disable iff (!active) $rose(
      status_int[IRQ_DROP]
  ) |-> $past(
      out_drop
  ));

  ap_clamp_min_sets_sticky :
  assert property (@(posedge clk) disable iff (!active) tr_clamp_min |=> status_sticky[0]);

  ap_clamp_max_sets_sticky :
  assert property (@(posedge clk) disable iff (!active) tr_clamp_max |=> status_sticky[1]);

  ap_repair_count_needs_event :
  assert property (@(posedge clk) disable iff (!active) status_cnt_repair > $past(
      status_cnt_repair
  ) && !$past(
      status_count_wr[CNT_REPAIR]
  ) |-> $past(
      vit_repair
  ));

  ap_drop_count_needs_event :
  assert property (@(posedge clk) disable iff (!active) status_cnt_drop > $past(
      status_cnt_drop
  ) && !$past(
      status_count_wr[CNT_DROP]
  ) |-> $past(
      out_drop
  ));

  // COUNTERS
  // The history is kept in flops because $past inside a generate loop does
  // not keep one history per iteration in Verilator 5.052.
  for (genvar i = 0; i < NCNT; i++) begin : g_count
    logic [31:0] count;
    logic [31:0] count_q;
    logic        loaded_q;
    logic        cleared_q;
    logic        event_q;

    assign count = status_cnt[i*32+:32];

    always_ff @(posedge clk) begin
      count_q   <= count;
      loaded_q  <= status_count_wr[i] || status_count_clear[i];
      cleared_q <= status_count_clear[i] && !status_count_wr[i];
      event_q   <= status_count_event[i];
    end

    // Without a write or clear a counter only steps up by one and never wraps.
    ap_count_steps :
    assert property (@(posedge clk) disable iff (!active) !loaded_q && count != count_q |->
        event_q && count_q != '1 && count == count_q + 32'd1);

    ap_count_holds_at_max :
    assert property (@(posedge clk) disable iff (!active) !loaded_q && &count_q |-> &count);

    ap_count_clear_takes_event :
    assert property (@(posedge clk) disable iff (!active) cleared_q |-> count == 32'(event_q));

    ap_count_saturation_interrupt :
    assert property (@(posedge clk) disable iff (!active)
        !loaded_q && &count && !(&count_q) |-> status_int[IRQ_CNT_SAT]);
  end

  ap_cnt_sat_only_at_max :
  assert property (@(posedge clk) disable iff (!active) $rose(
      status_int[IRQ_CNT_SAT]
  ) |-> |{&status_cnt[0+:32], &status_cnt[32+:32], &status_cnt[64+:32], &status_cnt[96+:32],
          &status_cnt[128+:32]});

  // LOCK WORDS
  ap_lock_words_cleared_at_enable :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable_rise |=> regs_lock_words == 32'd0);

  ap_lock_words_at_lock :
  assert property (@(posedge clk) disable iff (!active) regs_lock_words != $past(
      regs_lock_words
  ) |-> $past(
      regs_enable_rise
  ) || ($past(
      regs_enable && tr_phase_lock
  ) && regs_lock_words == $past(
      regs_word_count
  )));

  // QUALITY MEASURE
  ap_qual_count_steps_with_interrupt :
  assert property (@(posedge clk) disable iff (!active)
      qual_done |=> status_int[IRQ_QUAL] && qual_count == $past(
      qual_count + 32'd1
  ));

  ap_qual_count_changes_on_window :
  assert property (@(posedge clk) disable iff (!active) qual_count != $past(
      qual_count
  ) |-> $past(
      qual_done || regs_enable_rise
  ));

  ap_qual_sum_changes_on_window :
  assert property (@(posedge clk) disable iff (!active) qual_sum != $past(
      qual_sum
  ) |-> $past(
      qual_done
  ));

  ap_qual_interrupt_on_window :
  assert property (@(posedge clk) disable iff (!active) $rose(
      status_int[IRQ_QUAL]
  ) |-> $past(
      qual_done
  ));

  // SNAPSHOT
  ap_snap_busy_needs_enable :
  assert property (@(posedge clk) disable iff (!active) snap_busy |-> regs_enable);

  ap_snap_take_not_busy :
  assert property (@(posedge clk) disable iff (!active) snap_take |-> !snap_busy);

  ap_snap_take_sets_busy :
  assert property (@(posedge clk) disable iff (!active) snap_take && regs_enable |=> snap_busy);

  ap_snap_take_disabled_at_once :
  assert property (@(posedge clk) disable iff (!active) snap_take && !regs_enable |-> snap_done);

  ap_snap_copy_only_at_replace :
  assert property (@(posedge clk) disable iff (!active) snap_copy != $past(
      snap_copy
  ) |-> $past(
      snap_done
  ));

  ap_snap_copy_whole :
  assert property (@(posedge clk) disable iff (!active) $past(
      snap_replace_run
  ) |-> snap_copy == $past(
      snap_source
  ));

  ap_snap_replace_clears_busy :
  assert property (@(posedge clk) disable iff (!active)
      snap_replace_run |-> snap_busy ##1 !snap_busy);

  ap_snap_seq_steps :
  assert property (@(posedge clk) disable iff (!active)
      snap_done |=> snap_valid && snap_seq == $past(
      snap_seq + 8'd1
  ) && status_int[IRQ_SNAP]);

  ap_snap_seq_only_on_snap :
  assert property (@(posedge clk) disable iff (!active) snap_seq != $past(
      snap_seq
  ) |-> $past(
      snap_done
  ));

  ap_snap_interrupt_on_snap :
  assert property (@(posedge clk) disable iff (!active) $rose(
      status_int[IRQ_SNAP]
  ) |-> $past(
      snap_done
  ));

  ap_snap_valid_stays :
  assert property (@(posedge clk) disable iff (!active) snap_valid |=> snap_valid);

  ap_snap_abandon :
  assert property (@(posedge clk) disable iff (!active)
      snap_busy && regs_enable_fall |-> !snap_done ##1 !snap_busy);

  // SNAPSHOT COLLISIONS
  // The same properties are proved on ag_regs by formal-regs.
  localparam int MinSpacing = 7;  // clk edges between two performed accesses
  logic       take_in_busy;
  logic       abandon;
  logic [3:0] since_access_q;

  assign take_in_busy = regs_access && snap_ctrl_write && snap_busy;
  assign abandon = snap_busy && regs_enable_fall;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_access_q <= '1;
    else if (regs_access) since_access_q <= '0;
    else if (since_access_q != '1) since_access_q <= since_access_q + 4'd1;
  end

  ap_take_in_busy_refused :
  assert property (@(posedge clk) disable iff (!active) take_in_busy |-> regs_error && !snap_take);

  ap_take_in_busy_error :
  assert property (@(posedge clk) disable iff (!active) take_in_busy |=> regs_err);

  ap_abandon_clears_busy :
  assert property (@(posedge clk) disable iff (!active) abandon |=> !snap_busy);

  ap_abandon_keeps_copy :
  assert property (@(posedge clk) disable iff (!active) abandon |=> snap_copy == $past(snap_copy));

  ap_abandon_keeps_status :
  assert property (@(posedge clk) disable iff (!active) abandon |=> snap_valid == $past(
      snap_valid
  ) && snap_seq == $past(
      snap_seq
  ));

  ap_abandon_no_interrupt :
  assert property (@(posedge clk) disable iff (!active) abandon |=> status_int[IRQ_SNAP] == $past(
      status_int[IRQ_SNAP]
  ));

  ap_access_spacing :
  assert property (@(posedge clk) disable iff (!active)
      regs_access |-> since_access_q >= 4'(MinSpacing - 1));

  // COVER
  cp_commit_enabled :
  cover property (@(posedge clk) disable iff (!active) $fell(regs_pending) && regs_enable);

  cp_commit_disable_pending :
  cover property (@(posedge clk) disable iff (!active) $fell(regs_pending) && !regs_enable);

  cp_stale_request :
  cover property (@(posedge clk) disable iff (!active) regs_go && regs_stale);

  cp_snap_in_run :
  cover property (@(posedge clk) disable iff (!active) snap_replace_run);

  cp_snap_abandoned :
  cover property (@(posedge clk) disable iff (!active) snap_busy && regs_enable_fall);

  cp_qual_window :
  cover property (@(posedge clk) disable iff (!active) qual_done);

  cp_lock_loss :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[IRQ_LOCK_LOSS]));

  // TEST PLAN COVER POINTS
  localparam int CNT_SYNC_MISS = 3;
  localparam int CNT_LOCK_LOSS = 4;

  logic [NCNT-1:0] count_full;

  for (genvar i = 0; i < NCNT; i++) begin : g_full
    assign count_full[i] = &status_cnt[i*32+:32];
  end

  commit_under_traffic :
  cover property (@(posedge clk) disable iff (!active) regs_commit_wr && regs_enable);

  commit_refused_while_pending :
  cover property (@(posedge clk) disable iff (!active)
      regs_access && apb_write && apb_addr == AG_REG_COMMIT && regs_error && regs_pending);

  irq_bit_0 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[0]));

  irq_bit_1 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[1]));

  irq_bit_2 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[2]));

  irq_bit_3 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[3]));

  irq_bit_4 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[4]));

  irq_bit_5 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[5]));

  irq_bit_6 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[6]));

  irq_bit_7 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[7]));

  irq_bit_8 :
  cover property (@(posedge clk) disable iff (!active) $rose(status_int[8]));

  sync_miss_counted :
  cover property (@(posedge clk) disable iff (!active) status_count_event[CNT_SYNC_MISS]);

  lock_loss_counted :
  cover property (@(posedge clk) disable iff (!active) status_count_event[CNT_LOCK_LOSS]);

  no_lock_loss_at_disable :
  cover property (@(posedge clk) disable iff (!active) regs_enable_fall && tr_phase_lock);

  defect_end_at_disable :
  cover property (@(posedge clk) disable iff (!active) regs_enable_fall && cond_defect);

  count_at_maximum :
  cover property (@(posedge clk) disable iff (!active) |(status_count_event & count_full));

  clear_during_increments :
  cover property (@(posedge clk) disable iff (!active) |(status_count_event & status_count_clear));

  write_during_increments :
  cover property (@(posedge clk) disable iff (!active) |(status_count_event & status_count_wr));

  lock_words_set :
  cover property (@(posedge clk) disable iff (!active) regs_lock_words != $past(
      regs_lock_words
  ) && regs_lock_words != 32'd0);

  snapshot_idle :
  cover property (@(posedge clk) disable iff (!active) snap_take && !regs_enable);

  snapshot_locked :
  cover property (@(posedge clk) disable iff (!active) snap_replace_run && tr_phase_lock);

  snapshot_lock_words :
  cover property (@(posedge clk) disable iff (!active)
      snap_replace_run && regs_lock_words != 32'd0);

  snapshot_in_defect :
  cover property (@(posedge clk) disable iff (!active) snap_replace_run && cond_defect);

  quality_over_defect :
  cover property (@(posedge clk) disable iff (!active) qual_done && cond_defect);

endmodule
