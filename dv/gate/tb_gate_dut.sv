`timescale 1ns / 1ps

module tb_gate_dut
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

  // The cells' flip-flops change in the same time step as the clock edge at which the testbench
  // reads the ports. Every output is delayed by a tenth of a clock phase, so that the testbench
  // reads the values from before the edge, as it does with the RTL.
  localparam realtime OUT_DELAY = 0.1ns;

  logic                   m_tvalid;
  logic [     BEAT_W-1:0] m_tdata;
  logic [TUSER_OUT_W-1:0] m_tuser;
  logic                   m_tlast;
  logic                   pready;
  logic [           31:0] prdata;
  logic                   pslverr;
  logic                   irq;

  bcr_top_gl u_netlist (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_s_tvalid(i_s_tvalid),
      .i_s_tdata (i_s_tdata),
      .i_s_tuser (i_s_tuser),
      .i_s_tlast (i_s_tlast),
      .o_m_tvalid(m_tvalid),
      .i_m_tready(i_m_tready),
      .o_m_tdata (m_tdata),
      .o_m_tuser (m_tuser),
      .o_m_tlast (m_tlast),
      .i_psel    (i_psel),
      .i_penable (i_penable),
      .i_pwrite  (i_pwrite),
      .i_paddr   (i_paddr),
      .i_pwdata  (i_pwdata),
      .i_pstrb   (i_pstrb),
      .i_pprot   (i_pprot),
      .o_pready  (pready),
      .o_prdata  (prdata),
      .o_pslverr (pslverr),
      .o_irq     (irq)
  );

  assign #OUT_DELAY o_m_tvalid = m_tvalid;
  assign #OUT_DELAY o_m_tdata = m_tdata;
  assign #OUT_DELAY o_m_tuser = m_tuser;
  assign #OUT_DELAY o_m_tlast = m_tlast;
  assign #OUT_DELAY o_pready = pready;
  assign #OUT_DELAY o_prdata = prdata;
  assign #OUT_DELAY o_pslverr = pslverr;
  assign #OUT_DELAY o_irq = irq;

endmodule
