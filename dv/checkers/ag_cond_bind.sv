// Binds the conditioning checker into every ag_cond.
bind ag_cond ag_cond_chk #(
    .LAT     (AG_LAT_COND),
    .NLANE   (AG_NLANE),
    .GAIN_W  (AG_GAIN_W),
    .GRP_LOOP(AG_GRP_LOOP)
) u_cond_chk (
    .clk(clk),
    .rst_n(rst_n),
    .regs_enable(regs_enable),
    .cond_in_valid(cond_in_valid),
    .regs_marker_req(regs_marker_req),
    .regs_dc_gain(regs_loop_gain[AG_LG_DC+:AG_GAIN_W]),
    .regs_asym_gain(regs_loop_gain[AG_LG_ASYM+:AG_GAIN_W]),
    .regs_commit_mask(regs_commit_mask),
    .regs_defect_level(regs_defect_level),
    .regs_defect_time(regs_defect_time),
    .cond_take(cond_take),
    .cond_marker_take(cond_marker_take),
    .cond_valid_s3(cond_valid_s3),
    .cond_defect_s3(cond_defect_s3),
    .cond_marker_s3(cond_marker_s3),
    .cond_defect(cond_defect),
    .cond_valid_s0(cond_valid_s0),
    .cond_marker_s0(cond_marker_s0),
    .cond_valid_s1(cond_valid_q[1]),
    .cond_valid_s2(cond_valid_q[2]),
    .cond_dc_freeze_s0(cond_dc_freeze_s0),
    .cond_asym_freeze_s1(cond_asym_freeze_s1),
    .cond_dc_gain_q(cond_dc_gain_q),
    .cond_asym_gain_q(cond_asym_gain_q),
    .cond_dc_acc({
      g_lane[3].u_dc.cond_acc_q,
      g_lane[2].u_dc.cond_acc_q,
      g_lane[1].u_dc.cond_acc_q,
      g_lane[0].u_dc.cond_acc_q
    }),
    .cond_asym_acc({
      g_lane[3].u_asym.cond_acc_q,
      g_lane[2].u_asym.cond_acc_q,
      g_lane[1].u_asym.cond_acc_q,
      g_lane[0].u_asym.cond_acc_q
    }),
    .cond_peak_q(u_defect.cond_peak_q),
    .cond_bottom_q(u_defect.cond_bottom_q),
    .cond_below_q(u_defect.cond_below_q),
    .cond_above_q(u_defect.cond_above_q)
);
