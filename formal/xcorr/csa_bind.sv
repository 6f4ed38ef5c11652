bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (LAG_ROWS),
    .ROWS_OUT(ROWS_A)
) u_csa_a0_sva (
    .i_clk (i_clk),
    .i_rows(rows[0]),
    .o_rows(g_part[0].tree_a)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_A),
    .ROWS_OUT(ROWS_B)
) u_csa_b0_sva (
    .i_clk (i_clk),
    .i_rows(g_part[0].tree_a_r),
    .o_rows(g_part[0].tree_b)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_B),
    .ROWS_OUT(2)
) u_csa_c0_sva (
    .i_clk (i_clk),
    .i_rows(g_part[0].tree_b_r),
    .o_rows(g_part[0].tree_c)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (LAG_ROWS),
    .ROWS_OUT(ROWS_A)
) u_csa_a1_sva (
    .i_clk (i_clk),
    .i_rows(rows[1]),
    .o_rows(g_part[1].tree_a)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_A),
    .ROWS_OUT(ROWS_B)
) u_csa_b1_sva (
    .i_clk (i_clk),
    .i_rows(g_part[1].tree_a_r),
    .o_rows(g_part[1].tree_b)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_B),
    .ROWS_OUT(2)
) u_csa_c1_sva (
    .i_clk (i_clk),
    .i_rows(g_part[1].tree_b_r),
    .o_rows(g_part[1].tree_c)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (LAG_ROWS),
    .ROWS_OUT(ROWS_A)
) u_csa_a2_sva (
    .i_clk (i_clk),
    .i_rows(rows[2]),
    .o_rows(g_part[2].tree_a)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_A),
    .ROWS_OUT(ROWS_B)
) u_csa_b2_sva (
    .i_clk (i_clk),
    .i_rows(g_part[2].tree_a_r),
    .o_rows(g_part[2].tree_b)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_B),
    .ROWS_OUT(2)
) u_csa_c2_sva (
    .i_clk (i_clk),
    .i_rows(g_part[2].tree_b_r),
    .o_rows(g_part[2].tree_c)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (LAG_ROWS),
    .ROWS_OUT(ROWS_A)
) u_csa_a3_sva (
    .i_clk (i_clk),
    .i_rows(rows[3]),
    .o_rows(g_part[3].tree_a)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_A),
    .ROWS_OUT(ROWS_B)
) u_csa_b3_sva (
    .i_clk (i_clk),
    .i_rows(g_part[3].tree_a_r),
    .o_rows(g_part[3].tree_b)
);

bind bcr_xcorr_mac bcr_xcorr_csa_sva #(
    .W       (ACC_W),
    .ROWS_IN (ROWS_B),
    .ROWS_OUT(2)
) u_csa_c3_sva (
    .i_clk (i_clk),
    .i_rows(g_part[3].tree_b_r),
    .o_rows(g_part[3].tree_c)
);
