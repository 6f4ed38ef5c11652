module bcr_sync
  import bcr_pkg::*;
(
    input logic                   i_clk,
    input logic                   i_rst_n,
    input logic [SYNC_WORD_W-1:0] i_sync_word,
    input logic [        S_W-1:0] i_sync_off,
    input logic [ SYNC_THR_W-1:0] i_sync_thr,

    input logic       i_valid,
    input beat_t      i_data,
    input pipe_side_t i_side,

    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // decisions
    output logic      o_dec_valid,
    output sync_dec_t o_dec,

    // events
    output logic [1:0] o_ev_sync_absent
);

endmodule
