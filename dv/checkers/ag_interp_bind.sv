bind ag_interp ag_interp_chk #(
    .FRAC_W (AG_NCO_FRAC),
    .COUNT_W(AG_INTERP_COUNT_W),
    .HELD_W (3),
    .WORD_W (AG_WORD_W)
) u_interp_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .regs_enable    (regs_enable),
    .interp_step    (interp_captured_q),
    .interp_phase   (u_nco.interp_phase_q),
    .interp_spacing (u_nco.interp_spacing),
    .interp_count   (u_nco.interp_count),
    .interp_valid_s0(interp_valid_s0),
    .interp_count_s0(interp_count_s0),
    .interp_valid_s1(interp_valid_s1),
    .interp_count_s1(interp_count_s1),
    .interp_valid_s2(interp_valid_s2),
    .interp_count_s2(interp_count_s2),
    .interp_held    (u_regroup.interp_held_q),
    .interp_valid   (interp_valid),
    .interp_word    (interp_word)
);
