module bcr_top
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [TUSER_IN_W-1:0] i_s_tuser,
    input logic                  i_s_tlast,

    // output stream
    output logic                   o_m_tvalid,
    input  logic                   i_m_tready,
    output logic [     BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_OUT_W-1:0] o_m_tuser,
    output logic                   o_m_tlast,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq
);

endmodule
