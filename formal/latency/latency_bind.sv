bind bcr_top bcr_latency_sva u_latency_sva (
    .i_clk         (i_clk),
    .i_rst_n       (i_rst_n),
    .i_z_valid     (z_valid),
    .i_z_side      (z_side),
    .i_job_valid   (job_valid),
    .i_job         (job),
    .i_res_push    (res_push),
    .i_res_push_seq(res_push_seq)
);
