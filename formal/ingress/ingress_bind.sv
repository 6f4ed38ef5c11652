bind bcr_ingress bcr_ingress_sva #(
    .DELAY(DELAY)
) u_ingress_sva (
    .i_clk           (i_clk),
    .i_rst_n         (i_rst_n),
    .i_s_tvalid      (i_s_tvalid),
    .i_s_tdata       (i_s_tdata),
    .i_s_tuser       (i_s_tuser),
    .i_s_tlast       (i_s_tlast),
    .o_dl_valid      (o_dl_valid),
    .o_dl_data       (o_dl_data),
    .o_dl_side       (o_dl_side),
    .o_ev_burst_in   (o_ev_burst_in),
    .o_ev_framing_err(o_ev_framing_err),
    .o_ev_truncated  (o_ev_truncated)
);

bind bcr_delay_line bcr_delay_line_sva #(
    .WIDTH(WIDTH),
    .DELAY(DELAY)
) u_delay_line_sva (
    .i_clk  (i_clk),
    .i_rst_n(i_rst_n),
    .i_valid(i_valid),
    .i_data (i_data),
    .o_valid(o_valid),
    .o_data (o_data)
);
