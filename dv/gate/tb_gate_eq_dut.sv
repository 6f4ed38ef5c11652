`timescale 1ns / 1ps

module tb_gate_eq_dut
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream
    input logic                  i_s_tvalid,
    input logic [    BEAT_W-1:0] i_s_tdata,
    input logic [TUSER_IN_W-1:0] i_s_tuser,
    input logic                  i_s_tlast,

    // output stream
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast,

    // burst record
    output logic                o_rec_valid,
    output logic [EQ_REC_W-1:0] o_rec,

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

  // Outputs are delayed by a tenth of a clock phase, as in tb_gate_dut, so that the testbench
  // reads the values from before the edge.
  localparam realtime OUT_DELAY = 0.1ns;

  logic                  m_tvalid;
  logic [    BEAT_W-1:0] m_tdata;
  logic [TUSER_IN_W-1:0] m_tuser;
  logic                  m_tlast;
  logic                  rec_valid;
  logic [  EQ_REC_W-1:0] rec;
  logic                  pready;
  logic [          31:0] prdata;
  logic                  pslverr;
  logic                  irq;

  bcr_eq_top_gl u_netlist (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_s_tvalid (i_s_tvalid),
      .i_s_tdata  (i_s_tdata),
      .i_s_tuser  (i_s_tuser),
      .i_s_tlast  (i_s_tlast),
      .o_m_tvalid (m_tvalid),
      .o_m_tdata  (m_tdata),
      .o_m_tuser  (m_tuser),
      .o_m_tlast  (m_tlast),
      .o_rec_valid(rec_valid),
      .o_rec      (rec),
      .i_psel     (i_psel),
      .i_penable  (i_penable),
      .i_pwrite   (i_pwrite),
      .i_paddr    (i_paddr),
      .i_pwdata   (i_pwdata),
      .i_pstrb    (i_pstrb),
      .i_pprot    (i_pprot),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr),
      .o_irq      (irq)
  );

  assign #OUT_DELAY o_m_tvalid = m_tvalid;
  assign #OUT_DELAY o_m_tdata = m_tdata;
  assign #OUT_DELAY o_m_tuser = m_tuser;
  assign #OUT_DELAY o_m_tlast = m_tlast;
  assign #OUT_DELAY o_rec_valid = rec_valid;
  assign #OUT_DELAY o_rec = rec;
  assign #OUT_DELAY o_pready = pready;
  assign #OUT_DELAY o_prdata = prdata;
  assign #OUT_DELAY o_pslverr = pslverr;
  assign #OUT_DELAY o_irq = irq;

  // The testbench compares the job starts at bcr_eq_top's own nets. bcr_eq_solve is kept as a
  // unit in synthesis, so its job port is still there in the netlist.
  logic    job_valid;
  eq_job_t job;

  assign #OUT_DELAY job_valid = u_netlist.u_solve.o_job_valid;
  assign #OUT_DELAY job = u_netlist.u_solve.o_job;

  // Once the first reset has ended, every control output and the stream's sideband must be known
  // in every cycle. A netlist that starts from X shows here the registers that its reset leaves
  // unknown.
  localparam int REPORTS = 10;

  bit x_checks;
  bit reset_seen = 0;
  bit reset_done = 0;
  int known_cycles = 0;
  int unknown_cycles = 0;

  initial begin
    x_checks = $test$plusargs("x_checks");
  end

  always @(posedge i_clk) begin
    if (i_rst_n !== 1'b1) begin
      reset_seen = 1;
    end else if (reset_seen) begin
      reset_done = 1;
    end
    if (x_checks && reset_done) begin
      if ($isunknown(
              {o_m_tvalid, o_m_tlast, o_m_tuser, o_rec_valid, o_pready, o_pslverr, o_irq, job_valid}
          )) begin
        unknown_cycles++;
        if (unknown_cycles <= REPORTS) begin
          $error(
              "gate: %0t: unknown control output: tvalid %b tlast %b tuser %h rec_valid %b pready %b pslverr %b irq %b job_valid %b",
              $realtime, o_m_tvalid, o_m_tlast, o_m_tuser, o_rec_valid, o_pready, o_pslverr, o_irq,
              job_valid);
        end
      end else begin
        known_cycles++;
      end
    end
  end

  final begin
    if (x_checks) begin
      $display("gate: control outputs known in %0d cycles after reset, unknown in %0d",
               known_cycles, unknown_cycles);
    end
  end

endmodule
