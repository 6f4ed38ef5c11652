// included in the body of the testbenches that drive the solver, after job_nets.svh

logic                   desc_valid;
desc_t                  desc;
logic                   res_valid;
res_entry_t             res;
logic                   res_pop;
logic                   res_push;
logic       [SEQ_W-1:0] res_push_seq;
logic                   tbl_req;
tbl_req_t               tbl;
logic                   tbl_ack;
logic       [     31:0] tbl_rdata;
logic                   tbl_clear;
logic       [ SRCS-1:0] tbl_valid;
logic                   ev_estimated;
logic                   ev_fb_quality;
logic                   ev_fb_short;
logic                   ev_fb_busy;
logic                   ev_no_stored;

bcr_solve u_solve (
    .i_clk          (clk),
    .i_rst_n        (rst_n),
    .i_desc_valid   (desc_valid),
    .i_desc         (desc),
    .o_ctx_free     (ctx_free),
    .i_job_valid    (job_valid),
    .i_job          (job),
    .i_lag_valid    (lag_valid),
    .i_lag          (lag),
    .i_end_valid    (end_valid),
    .i_end          (job_end),
    .o_res_valid    (res_valid),
    .o_res          (res),
    .i_res_pop      (res_pop),
    .o_res_push     (res_push),
    .o_res_push_seq (res_push_seq),
    .i_tbl_req      (tbl_req),
    .i_tbl          (tbl),
    .o_tbl_ack      (tbl_ack),
    .o_tbl_rdata    (tbl_rdata),
    .i_tbl_clear    (tbl_clear),
    .o_tbl_valid    (tbl_valid),
    .o_ev_estimated (ev_estimated),
    .o_ev_fb_quality(ev_fb_quality),
    .o_ev_fb_short  (ev_fb_short),
    .o_ev_fb_busy   (ev_fb_busy),
    .o_ev_no_stored (ev_no_stored)
);
