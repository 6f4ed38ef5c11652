module bcr_egress
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    // decisions
    input logic      i_dec_valid,
    input sync_dec_t i_dec,

    // output stream
    output logic                    o_m_tvalid,
    input  logic                    i_m_tready,
    output beat_t                   o_m_tdata,
    output logic  [TUSER_OUT_W-1:0] o_m_tuser,
    output logic                    o_m_tlast,

    // events
    output logic o_ev_dropped_beat,
    output logic o_ev_overrun_burst,
    output logic o_ev_lost_burst
);

endmodule
