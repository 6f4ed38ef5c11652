// included in the body of the testbenches that drive the fourth power and the correlator, after job_nets.svh

logic      [      TS_W-1:0] now;
logic                       tap_valid;
beat_t                      tap_data;
tap_side_t                  tap_side;
logic                       z_valid;
zbeat_t                     z_data;
tap_side_t                  z_side;
logic      [      C0_W-1:0] c0;
logic                       rd_en;
logic      [    SLOT_W-1:0] rd_slot;
logic      [WIN_BEAT_W-1:0] rd_beat;
zbeat_t                     rd_data;
logic                       alloc_valid;
logic      [    SLOT_W-1:0] alloc_slot;
logic      [     SLOTS-1:0] slot_free;

bcr_pow4 u_pow4 (
    .i_clk      (clk),
    .i_rst_n    (rst_n),
    .i_tap_valid(tap_valid),
    .i_tap_data (tap_data),
    .i_tap_side (tap_side),
    .o_z_valid  (z_valid),
    .o_z_data   (z_data),
    .o_z_side   (z_side),
    .o_c0       (c0),
    .i_rd_en    (rd_en),
    .i_rd_slot  (rd_slot),
    .i_rd_beat  (rd_beat),
    .o_rd_data  (rd_data)
);

bcr_xcorr u_xcorr (
    .i_clk        (clk),
    .i_rst_n      (rst_n),
    .i_now        (now),
    .i_alloc_valid(alloc_valid),
    .i_alloc_slot (alloc_slot),
    .o_slot_free  (slot_free),
    .i_z_valid    (z_valid),
    .i_z_data     (z_data),
    .i_z_side     (z_side),
    .i_c0         (c0),
    .o_rd_en      (rd_en),
    .o_rd_slot    (rd_slot),
    .o_rd_beat    (rd_beat),
    .i_rd_data    (rd_data),
    .i_ctx_free   (ctx_free),
    .o_job_valid  (job_valid),
    .o_job        (job),
    .o_lag_valid  (lag_valid),
    .o_lag        (lag),
    .o_end_valid  (end_valid),
    .o_end        (job_end)
);
