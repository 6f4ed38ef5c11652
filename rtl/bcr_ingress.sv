module bcr_ingress
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic      i_s_tvalid,
    input beat_t     i_s_tdata,
    input tuser_in_t i_s_tuser,
    input logic      i_s_tlast,

    // settings
    input est_cfg_t i_est_cfg,

    // time base
    output logic [TS_W-1:0] o_now,

    // admission
    input  logic [ SLOTS-1:0] i_slot_free,
    output logic              o_alloc_valid,
    output logic [SLOT_W-1:0] o_alloc_slot,

    // window tap
    output logic      o_tap_valid,
    output beat_t     o_tap_data,
    output tap_side_t o_tap_side,

    // descriptors
    output logic  o_desc_valid,
    output desc_t o_desc,

    // delay line output
    output logic  o_dl_valid,
    output beat_t o_dl_data,
    output side_t o_dl_side,

    // events
    output logic o_ev_burst_in,
    output logic o_ev_framing_err,
    output logic o_ev_truncated
);

endmodule
