module bcr_pow4
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // window tap
    input logic      i_tap_valid,
    input beat_t     i_tap_data,
    input tap_side_t i_tap_side,

    // fourth powers
    output logic                 o_z_valid,
    output zbeat_t               o_z_data,
    output tap_side_t            o_z_side,
    output logic      [C0_W-1:0] o_c0,

    // window store read
    input  logic                    i_rd_en,
    input  logic   [    SLOT_W-1:0] i_rd_slot,
    input  logic   [WIN_BEAT_W-1:0] i_rd_beat,
    output zbeat_t                  o_rd_data
);

endmodule
