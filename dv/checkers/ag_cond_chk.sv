// Assertions on capture, fixed latency, loop freezing and defect hysteresis of ag_cond.
module ag_cond_chk #(
    parameter int LAT = 3,
    parameter int NLANE = 4,
    parameter int ACC_W = 24,
    parameter int GAIN_W = 4,
    parameter int GRP_LOOP = 2
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic cond_in_valid,
    input logic regs_marker_req,
    input logic [GAIN_W-1:0] regs_dc_gain,
    input logic [GAIN_W-1:0] regs_asym_gain,
    input logic [3:0] regs_commit_mask,
    input logic [15:0] regs_defect_level,
    input logic [31:0] regs_defect_time,
    input logic cond_take,
    input logic cond_marker_take,
    input logic cond_valid_s3,
    input logic cond_defect_s3,
    input logic cond_marker_s3,
    input logic cond_defect,
    input logic cond_valid_s0,
    input logic cond_marker_s0,
    input logic cond_valid_s2,
    input logic cond_dc_freeze_s0,
    input logic cond_asym_freeze_s1,
    input logic cond_valid_s1,
    input logic [GAIN_W-1:0] cond_dc_gain_q,
    input logic [GAIN_W-1:0] cond_asym_gain_q,
    input logic [NLANE*ACC_W-1:0] cond_dc_acc,
    input logic [NLANE*ACC_W-1:0] cond_asym_acc,
    input logic signed [7:0] cond_peak_q,
    input logic signed [7:0] cond_bottom_q,
    input logic cond_below_q,
    input logic cond_above_q
);

  logic [LAT:0] enable_q;
  logic [ 16:0] below_run;
  logic [ 16:0] above_run;
  logic [ 16:0] enter_time;
  logic [ 16:0] holdoff_time;
  logic [  7:0] enter_level;
  logic [  7:0] leave_level;
  logic         marker_gain_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      enable_q <= {enable_q[LAT-1:0], regs_enable};
    end
  end

  // CAPTURE
  ap_take :
  assert property (@(posedge clk) disable iff (!rst_n) cond_take == (regs_enable && cond_in_valid));

  ap_marker_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_marker_take == (cond_take && regs_marker_req));

  // A request left high after its marker was taken would mark a second word.
  ap_marker_once :
  assert property (@(posedge clk) disable iff (!rst_n) cond_marker_take |=> !regs_marker_req);

  // FIXED LATENCY
  ap_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && (&enable_q) |-> cond_valid_s3 == $past(
      cond_take, LAT + 1
  ));

  ap_marker_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && (&enable_q) |-> cond_marker_s3 == $past(
      cond_marker_take, LAT + 1
  ));

  ap_quiet_while_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_enable |-> !cond_valid_s3 && !cond_marker_s3 && !cond_defect);

  ap_marker_has_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cond_marker_s3 |-> cond_valid_s3);

  ap_defect_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_defect == (cond_defect_s3 && regs_enable));

  ap_run_starts_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !regs_enable |=> !cond_defect_s3 && !cond_valid_s1 && !cond_valid_s2);

  // LOOP GAINS
  assign marker_gain_load = cond_marker_take && regs_commit_mask[GRP_LOOP];

  ap_gain_follow_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !regs_enable |=> cond_dc_gain_q == $past(
      regs_dc_gain
  ) && cond_asym_gain_q == $past(
      regs_asym_gain
  ));

  ap_dc_gain_load_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && marker_gain_load |=> cond_dc_gain_q == $past(
      regs_dc_gain
  ));

  ap_dc_gain_hold :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable && !marker_gain_load |=> $stable(
      cond_dc_gain_q
  ));

  ap_asym_gain_one_word_later :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && !(cond_valid_s0 && cond_marker_s0 && regs_commit_mask[GRP_LOOP]) |=> $stable(
      cond_asym_gain_q
  ));

  // FROZEN LOOPS
  ap_dc_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && (cond_dc_freeze_s0 || !cond_valid_s0) |=> $stable(
      cond_dc_acc
  ));

  ap_asym_frozen :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && (cond_asym_freeze_s1 || !cond_valid_s1) |=> $stable(
      cond_asym_acc
  ));

  // In variant S every word sees the flag on cond_defect_s3 in both loops.
  ap_freeze_from_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      cond_valid_s0 && cond_valid_s1 && cond_valid_s2 |-> cond_dc_freeze_s0 == cond_defect_s3 &&
      cond_asym_freeze_s1 == cond_defect_s3);

  // ENVELOPE AND HYSTERESIS
  assign enter_level = regs_defect_level[7:0];
  assign leave_level = regs_defect_level[15:8];
  assign enter_time = (regs_defect_time[15:0] == 16'd0) ? 17'd1 : {1'b0, regs_defect_time[15:0]};
  assign holdoff_time = (regs_defect_time[31:16] == 16'd0) ? 17'd1 :
      {1'b0, regs_defect_time[31:16]};

  // Consecutive envelope decisions seen by the state update, saturating.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      below_run <= '0;
      above_run <= '0;
    end else if (!regs_enable) begin
      below_run <= '0;
      above_run <= '0;
    end else if (cond_valid_s2) begin
      below_run <= cond_below_q ? ((&below_run) ? below_run : below_run + 1'b1) : '0;
      above_run <= cond_above_q ? ((&above_run) ? above_run : above_run + 1'b1) : '0;
    end
  end

  ap_hold_order :
  assert property (@(posedge clk) disable iff (!rst_n) cond_peak_q >= cond_bottom_q);

  ap_peak_decay :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable && cond_valid_s2 && $past(
      regs_enable
  ) |=> (cond_peak_q >= $past(
      cond_peak_q
  ) - 1) && (cond_bottom_q <= $past(
      cond_bottom_q
  ) + 1));

  ap_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter_level <= leave_level |-> !(cond_below_q && cond_above_q));

  ap_enter_after_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && cond_valid_s2 && !cond_defect_s3 ##1 cond_defect_s3 |-> $past(
      below_run
  ) + 1 >= enter_time);

  ap_leave_after_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_enable && cond_valid_s2 && cond_defect_s3 ##1 regs_enable && !cond_defect_s3 |-> $past(
      above_run
  ) + 1 >= holdoff_time);

  ap_defect_moves_with_words :
  assert property (@(posedge clk) disable iff (!rst_n) regs_enable && !cond_valid_s2 |=> $stable(
      cond_defect_s3
  ));

  // COVERAGE
  cp_defect_enter :
  cover property (@(posedge clk) disable iff (!rst_n) regs_enable && $rose(cond_defect));

  cp_defect_leave :
  cover property (@(posedge clk) disable iff (!rst_n) regs_enable && $fell(cond_defect_s3));

  cp_marker_gain_load :
  cover property (@(posedge clk) disable iff (!rst_n) regs_enable && marker_gain_load);

  cp_gap_freeze :
  cover property (@(posedge clk) disable iff (!rst_n)
      cond_valid_s0 && !cond_valid_s1 && !cond_valid_s2 && cond_dc_freeze_s0);

endmodule
