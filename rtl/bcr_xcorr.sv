module bcr_xcorr
  import bcr_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [TS_W-1:0] i_now,

    // admission
    input  logic              i_alloc_valid,
    input  logic [SLOT_W-1:0] i_alloc_slot,
    output logic [ SLOTS-1:0] o_slot_free,

    // fourth powers
    input logic                 i_z_valid,
    input zbeat_t               i_z_data,
    input tap_side_t            i_z_side,
    input logic      [C0_W-1:0] i_c0,

    // window store read
    output logic                    o_rd_en,
    output logic   [    SLOT_W-1:0] o_rd_slot,
    output logic   [WIN_BEAT_W-1:0] o_rd_beat,
    input  zbeat_t                  i_rd_data,

    // jobs to bcr_solve
    input  logic      i_ctx_free,
    output logic      o_job_valid,
    output job_t      o_job,
    output logic      o_lag_valid,
    output lag_pair_t o_lag,
    output logic      o_end_valid,
    output job_end_t  o_end
);

endmodule
