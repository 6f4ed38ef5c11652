bind bcr_eq_ingress bcr_eq_ingress_sva #(
    .DELAY(DELAY)
) u_eq_ingress_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_s_tvalid   (i_s_tvalid),
    .i_s_tdata    (i_s_tdata),
    .i_s_tuser    (i_s_tuser),
    .i_s_tlast    (i_s_tlast),
    .i_cfg        (i_cfg),
    .i_slot_free  (i_slot_free),
    .o_desc_valid (o_desc_valid),
    .o_desc       (o_desc),
    .o_train_valid(o_train_valid),
    .o_train      (o_train),
    .o_dl_valid   (o_dl_valid),
    .o_dl_data    (o_dl_data),
    .o_dl_side    (o_dl_side)
);
