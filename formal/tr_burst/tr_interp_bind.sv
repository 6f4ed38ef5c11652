bind bcr_tr_interp bcr_tr_interp_sva u_tr_interp_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_dl_valid  (i_dl_valid),
    .i_dl_idx    (i_dl_idx),
    .i_desc_valid(i_desc_valid),
    .i_desc      (i_desc),
    .i_phase     (i_phase),
    .o_desc_pop  (o_desc_pop),
    .o_phase_pop (o_phase_pop),
    .o_valid     (o_valid),
    .o_side      (o_side)
);
