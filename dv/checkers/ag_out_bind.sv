// Binds the output checker into every ag_out.
bind ag_out ag_out_chk #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_out_chk (
    .clk            (clk),
    .rst_n          (rst_n),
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
    .out_marker_done(out_marker_done),
    .out_fifo_count (out_fifo_count),
    .out_user       (out_user)
);
