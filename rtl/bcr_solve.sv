module bcr_solve
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // descriptors
    input logic  i_desc_valid,
    input desc_t i_desc,

    // jobs from bcr_xcorr
    output logic      o_ctx_free,
    input  logic      i_job_valid,
    input  job_t      i_job,
    input  logic      i_lag_valid,
    input  lag_pair_t i_lag,
    input  logic      i_end_valid,
    input  job_end_t  i_end,

    // result queue
    output logic                   o_res_valid,
    output res_entry_t             o_res,
    input  logic                   i_res_pop,
    output logic                   o_res_push,
    output logic       [SEQ_W-1:0] o_res_push_seq,

    // source table access
    input  logic                i_tbl_req,
    input  tbl_req_t            i_tbl,
    output logic                o_tbl_ack,
    output logic     [    31:0] o_tbl_rdata,
    input  logic                i_tbl_clear,
    output logic     [SRCS-1:0] o_tbl_valid,

    // events
    output logic o_ev_estimated,
    output logic o_ev_fb_quality,
    output logic o_ev_fb_short,
    output logic o_ev_fb_busy,
    output logic o_ev_no_stored
);

endmodule
