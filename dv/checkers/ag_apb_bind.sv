// Binds the APB checker into every ag_apb_bridge.
bind ag_apb_bridge ag_apb_chk u_apb_chk (
    .pclk       (pclk),
    .presetn    (presetn),
    .paddr      (paddr),
    .psel       (psel),
    .penable    (penable),
    .pwrite     (pwrite),
    .pwdata     (pwdata),
    .pstrb      (pstrb),
    .prdata     (prdata),
    .pready     (pready),
    .pslverr    (pslverr),
    .apb_req    (apb_req),
    .apb_addr   (apb_addr),
    .apb_write  (apb_write),
    .apb_wdata  (apb_wdata),
    .apb_strb   (apb_strb),
    .apb_ack_s  (apb_ack_s),
    .apb_ready_s(apb_ready_s),
    .apb_abort  (apb_abort),
    .apb_settled(apb_settled)
);
