// Binds the timing recovery checker into every ag_tr.
bind ag_tr ag_tr_chk #(
    .DCO_W    (AG_DCO_W),
    .INT_W    (30),
    .FRAC_BITS(16)
) u_tr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .regs_enable  (regs_enable),
    .regs_dco_init(regs_dco_init),
    .regs_dco_min (regs_dco_min),
    .regs_dco_max (regs_dco_max),
    .tr_dco_word  (tr_dco_word),
    .tr_freq_lock (tr_freq_lock),
    .tr_phase_lock(tr_phase_lock),
    .tr_clamp_min (tr_clamp_min),
    .tr_clamp_max (tr_clamp_max),
    .tr_valid_s3  (tr_valid_s3),
    .tr_valid_s4  (u_loop.tr_valid_s4),
    .tr_defect_s4 (u_loop.tr_defect_s4),
    .tr_intg_q    (u_loop.tr_intg_q),
    .tr_sync_miss (tr_sync_miss)
);
