module bcr_cpe
  import bcr_pkg::*;
(
    input logic           i_clk,
    input logic           i_rst_n,
    input logic [L_W-1:0] i_cpe_l,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // events
    output logic              o_ev_slips_valid,
    output logic [SLIP_W-1:0] o_ev_slips
);

endmodule
