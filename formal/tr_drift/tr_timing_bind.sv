bind bcr_tr_timing bcr_tr_timing_sva u_tr_timing_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .o_phase_valid(o_phase_valid),
    .o_phase      (o_phase)
);
