bind bcr_tr_detect_corr bcr_tr_corr_sva u_corr_sva (
    .i_clk    (i_clk),
    .i_z      (i_z),
    .i_re_keep(i_re_keep),
    .i_re_form(i_re_form),
    .i_re_neg (i_re_neg),
    .i_im_keep(i_im_keep),
    .i_im_form(i_im_form),
    .i_im_neg (i_im_neg),
    .i_re_ones(i_re_ones),
    .i_im_ones(i_im_ones),
    .o_re     (o_re),
    .o_im     (o_im)
);

bind bcr_tr_detect_energy bcr_tr_energy_sva #(
    .STAGES(STAGES)
) u_energy_sva (
    .i_clk   (i_clk),
    .i_e     (i_e),
    .o_energy(o_energy)
);
