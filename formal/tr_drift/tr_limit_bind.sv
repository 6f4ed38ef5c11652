bind bcr_tr_timing_engine bcr_tr_limit_sva u_tr_limit_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .i_rule_valid(ctl_20.valid),
    .i_rule_first(ctl_20.first),
    .i_rule_found(ctl_20.found),
    .i_strong    (strong_20_r),
    .i_weak      (weak_20_r),
    .i_pt        (pt_20_r),
    .i_p1        (p1_20_r),
    .i_pref      (pref_20_r),
    .i_phi       (phi_r),
    .i_base      (base_r),
    .i_limit     (lim_r),
    .i_tail_valid(ctl_21.valid),
    .i_push      (o_phase_push),
    .i_entry     (o_phase)
);
