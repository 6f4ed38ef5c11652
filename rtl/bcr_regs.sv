module bcr_regs
  import bcr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

    // configuration
    output cfg_t o_cfg,

    // source table access
    output logic                o_tbl_req,
    output tbl_req_t            o_tbl,
    input  logic                i_tbl_ack,
    input  logic     [    31:0] i_tbl_rdata,
    output logic                o_tbl_clear,
    input  logic     [SRCS-1:0] i_tbl_valid,

    // statistics
    input  events_t i_events,
    output logic    o_irq
);

endmodule
