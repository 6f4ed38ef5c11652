module bcr_nco
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delayed beats
    input logic  i_valid,
    input beat_t i_data,
    input side_t i_side,

    // result queue
    input  logic       i_res_valid,
    input  res_entry_t i_res,
    output logic       o_res_pop,

    // derotated beats
    output logic       o_valid,
    output beat_t      o_data,
    output pipe_side_t o_side,

    // events
    output logic o_ev_seq_err
);

endmodule
