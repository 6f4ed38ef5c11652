bind bcr_tr_egress bcr_tr_egress_sva u_tr_egress_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_valid     (i_valid),
    .i_beat      (i_beat),
    .i_side      (i_side),
    .o_m_tvalid  (o_m_tvalid),
    .o_m_tdata   (o_m_tdata),
    .o_m_tuser   (o_m_tuser),
    .o_m_tlast   (o_m_tlast),
    .o_srec_valid(o_srec_valid),
    .o_srec      (o_srec),
    .o_erec_valid(o_erec_valid),
    .o_erec      (o_erec),
    .o_events    (o_events)
);
