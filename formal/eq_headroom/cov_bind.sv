// a correlation adds LANES products a beat over one sweep, the energy 2 LANES over two
bind bcr_eq_cov_dot bcr_eq_acc_sva #(
    .W       (W),
    .BEAT_MAX(longint'(PRODUCTS) << (2 * bcr_pkg::SYM_W - 2)),
    .BEATS   (bcr_eq_pkg::TB_MAX * PRODUCTS / bcr_pkg::LANES)
) u_acc_sva (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (b_add_r),
    .i_clear   (b_first_r && b_add_r),
    .i_sum     (tree_c[0]),
    .i_carry   (tree_c[1]),
    .i_acc     (acc_held),
    .i_acc_next(o_acc_next)
);
