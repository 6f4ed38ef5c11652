bind bcr_tr_timing_engine bcr_tr_window_shadow u_tr_window_shadow (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_tone_valid(i_tone_valid),
    .i_tone_idx  (i_tone_idx),
    .i_tone      (i_tone),
    .i_rd_valid  (rd_valid_r),
    .i_rd_hi     (rd_hi_r),
    .i_rd_lo     (rd_lo_r),
    .i_win       (win_2_r),
    .i_power     (a_3_r)
);
