bind bcr_eq_sched bcr_eq_sched_sva u_eq_sched_sva (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_now        (i_now),
    .o_slot_free  (o_slot_free),
    .i_desc_valid (i_desc_valid),
    .i_desc       (i_desc),
    .i_train_valid(i_train_valid),
    .i_train      (i_train),
    .o_job_valid  (o_job_valid),
    .o_job        (o_job),
    .o_job_end    (o_job_end),
    .slot_waiting (pending_r & eligible_r)
);
