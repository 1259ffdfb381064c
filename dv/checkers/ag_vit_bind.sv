bind ag_vit ag_vit_chk #(
    .NSTATE       (AG_NSTATE),
    .NPATH        (AG_NPATH),
    .NWINDOW      (NPAIR_METRIC / 2),
    .PAIR_METRIC_W(PAIR_METRIC_W),
    .METRIC_W     (METRIC_W)
) u_vit_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .vit_enable        (vit_enable),
    .vit_valid_s2      (vit_valid_s2),
    .vit_pair_metric_s2(vit_pair_metric_s2),
    .vit_select_s2     (u_acs.vit_select_s2),
    .vit_metric_s3     (vit_metric_s3),
    .vit_valid         (vit_valid),
    .vit_bits          (vit_bits)
);
