// Assertions on the fixed latency, sideband and coefficient loading of ag_eq.
module ag_eq_chk #(
    parameter int LAT = 4,
    parameter int COEF_BUS_W = 110,
    parameter int GRP_COEF = 0
) (
    input logic clk,
    input logic rst_n,
    input logic regs_enable,
    input logic cond_valid_s3,
    input logic cond_defect_s3,
    input logic cond_marker_s3,
    input logic [COEF_BUS_W-1:0] regs_coef,
    input logic [3:0] regs_commit_mask,
    input logic [COEF_BUS_W-1:0] eq_coef_q,
    input logic eq_valid_s4,
    input logic eq_defect_s4,
    input logic eq_marker_s4
);

  // The state before the first reset is random, so checking starts after it.
  bit   reset_seen = 1'b0;
  logic active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  assign active = rst_n && reset_seen;

  logic [LAT-1:0] enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else begin
      enable_q <= {enable_q[LAT-2:0], regs_enable};
    end
  end

  // FIXED LATENCY
  ap_valid_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_valid_s4 == $past(
      cond_valid_s3, LAT
  ));

  ap_defect_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_defect_s4 == $past(
      cond_valid_s3 && cond_defect_s3, LAT
  ));

  ap_marker_latency :
  assert property (@(posedge clk) disable iff (!active) &enable_q |-> eq_marker_s4 == $past(
      cond_valid_s3 && cond_marker_s3, LAT
  ));

  ap_flushed_after_disable :
  assert property (@(posedge clk) disable iff (!active)
      !enable_q[0] |-> !eq_valid_s4 && !eq_marker_s4 && !eq_defect_s4);

  // COEFFICIENT LOADING
  ap_coef_follow_disabled :
  assert property (@(posedge clk) disable iff (!active) !regs_enable |=> eq_coef_q == $past(
      regs_coef
  ));

  ap_coef_load_marked :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && cond_valid_s3 && cond_marker_s3 && regs_commit_mask[GRP_COEF]
      |=> eq_coef_q == $past(
      regs_coef
  ));

  ap_coef_hold :
  assert property (@(posedge clk) disable iff (!active)
      regs_enable && !(cond_valid_s3 && cond_marker_s3 && regs_commit_mask[GRP_COEF])
      |=> $stable(
      eq_coef_q
  ));

endmodule
