// Binds the level checker into every ag_lvl.
bind ag_lvl ag_lvl_chk #(
    .NLANE   (AG_NLANE),
    .NLVL    (AG_NLVL),
    .LW      (AG_LW),
    .ACC_W   (AG_LVL_ACC_W),
    .TARGET_W(AG_LVL_ACC_W + 1),
    .FRAC_W  (AG_LVL_ACC_W),
    .GAIN_W  (AG_LVL_GAIN_W)
) u_lvl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_enable  (regs_enable),
    .cond_valid_s3(cond_valid_s3),
    .regs_level   (regs_level),
    .lvl_levels   (lvl_levels),
    .lvl_pair_s1  (u_adapt.lvl_pair_s1),
    .lvl_hot_s1   (u_adapt.lvl_hot_s1),
    .lvl_valid_s3 (u_adapt.lvl_valid_q[3]),
    .lvl_load_s3  (u_adapt.lvl_load_s3),
    .lvl_step_s3  (u_adapt.lvl_step_s3),
    .lvl_reload_s3(u_adapt.lvl_reload_s3),
    .lvl_lock_s3  (u_adapt.lvl_lock_s3),
    .lvl_start    (u_adapt.lvl_start_q),
    .lvl_defect_s3(u_adapt.lvl_defect_s3),
    .lvl_hot_s3   (u_adapt.lvl_hot_s3),
    .lvl_high_s3  (u_adapt.lvl_high_s3),
    .lvl_low_s3   (u_adapt.lvl_low_s3),
    .lvl_gain_s3  (u_adapt.lvl_gain_s3),
    .lvl_acc_q    (u_adapt.lvl_acc_q),
    .lvl_acc_next (u_adapt.lvl_acc_next)
);
