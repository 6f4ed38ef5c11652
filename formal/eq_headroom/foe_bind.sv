// the four lag sums and C(0), each over one sweep of TB_MAX beats at most
bind bcr_eq_foe bcr_eq_acc_sva #(
    .W       (bcr_eq_pkg::FOE_ACC_W),
    .BEAT_MAX(longint'(bcr_pkg::LANES) * 8 * (bcr_pkg::SYM_MAX + 1) * (bcr_pkg::SYM_MAX + 1)),
    .BEATS   (bcr_eq_pkg::TB_MAX)
) u_acc_sva_a_i (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (valid_r[3]),
    .i_clear   (valid_r[3] && first_r[3]),
    .i_sum     (part_s3[0][0]),
    .i_carry   (part_s3[0][1]),
    .i_acc     (acc[0]),
    .i_acc_next(acc_next[0])
);

bind bcr_eq_foe bcr_eq_acc_sva #(
    .W       (bcr_eq_pkg::FOE_ACC_W),
    .BEAT_MAX(longint'(bcr_pkg::LANES) * 8 * (bcr_pkg::SYM_MAX + 1) * (bcr_pkg::SYM_MAX + 1)),
    .BEATS   (bcr_eq_pkg::TB_MAX)
) u_acc_sva_a_q (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (valid_r[3]),
    .i_clear   (valid_r[3] && first_r[3]),
    .i_sum     (part_s3[1][0]),
    .i_carry   (part_s3[1][1]),
    .i_acc     (acc[1]),
    .i_acc_next(acc_next[1])
);

bind bcr_eq_foe bcr_eq_acc_sva #(
    .W       (bcr_eq_pkg::FOE_ACC_W),
    .BEAT_MAX(longint'(bcr_pkg::LANES) * 8 * (bcr_pkg::SYM_MAX + 1) * (bcr_pkg::SYM_MAX + 1)),
    .BEATS   (bcr_eq_pkg::TB_MAX)
) u_acc_sva_b_i (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (valid_r[3]),
    .i_clear   (valid_r[3] && first_r[3]),
    .i_sum     (part_s3[2][0]),
    .i_carry   (part_s3[2][1]),
    .i_acc     (acc[2]),
    .i_acc_next(acc_next[2])
);

bind bcr_eq_foe bcr_eq_acc_sva #(
    .W       (bcr_eq_pkg::FOE_ACC_W),
    .BEAT_MAX(longint'(bcr_pkg::LANES) * 8 * (bcr_pkg::SYM_MAX + 1) * (bcr_pkg::SYM_MAX + 1)),
    .BEATS   (bcr_eq_pkg::TB_MAX)
) u_acc_sva_b_q (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (valid_r[3]),
    .i_clear   (valid_r[3] && first_r[3]),
    .i_sum     (part_s3[3][0]),
    .i_carry   (part_s3[3][1]),
    .i_acc     (acc[3]),
    .i_acc_next(acc_next[3])
);

bind bcr_eq_foe bcr_eq_acc_sva #(
    .W       (bcr_eq_pkg::FOE_C0_W),
    .BEAT_MAX(longint'(bcr_pkg::LANES) * 8 * (bcr_pkg::SYM_MAX + 1) * (bcr_pkg::SYM_MAX + 1)),
    .BEATS   (bcr_eq_pkg::TB_MAX),
    .UNSIGNED(1'b1)
) u_acc_sva_c0 (
    .i_clk     (i_clk),
    .i_rst_n   (i_rst_n),
    .i_add     (c0_add),
    .i_clear   (c0_add && first_r[3]),
    .i_sum     (c0_part_s3[0]),
    .i_carry   (c0_part_s3[1]),
    .i_acc     (c0_acc),
    .i_acc_next(c0_next)
);
