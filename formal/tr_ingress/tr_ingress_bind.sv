// each beat is followed as soon as the one before has left the line
bind bcr_tr_ingress bcr_tr_ingress_sva u_tr_ingress_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_s_tvalid  (i_s_tvalid),
    .i_s_tdata   (i_s_tdata),
    .i_g_tvalid  (i_g_tvalid),
    .i_g_tdata   (i_g_tdata),
    .i_pick      (1'b1),
    .o_g_tready  (o_g_tready),
    .o_now       (o_now),
    .o_beat_valid(o_beat_valid),
    .o_beat      (o_beat),
    .o_beat_idx  (o_beat_idx),
    .o_win_start (o_win_start),
    .o_win       (o_win),
    .o_dl_valid  (o_dl_valid),
    .o_dl_beat   (o_dl_beat),
    .o_dl_idx    (o_dl_idx),
    .o_events    (o_events)
);
