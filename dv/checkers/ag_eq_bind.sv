// Binds the equalizer checker into every ag_eq.
bind ag_eq ag_eq_chk #(
    .LAT       (AG_LAT_EQ),
    .COEF_BUS_W(AG_COEF_BUS_W),
    .GRP_COEF  (AG_GRP_COEF)
) u_eq_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .regs_enable     (regs_enable),
    .cond_valid_s3   (cond_valid_s3),
    .cond_defect_s3  (cond_defect_s3),
    .cond_marker_s3  (cond_marker_s3),
    .regs_coef       (regs_coef),
    .regs_commit_mask(regs_commit_mask),
    .eq_coef_q       (eq_coef_q),
    .eq_valid_s4     (eq_valid_s4),
    .eq_defect_s4    (eq_defect_s4),
    .eq_marker_s4    (eq_marker_s4)
);
