module tb_tr_port_log
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                 i_clk,
    input logic                 i_rst_n,
    input logic                 i_s_tvalid,
    input logic                 i_g_tvalid,
    input logic                 i_g_tready,
    input logic                 i_m_tvalid,
    input logic [   BEAT_W-1:0] i_m_tdata,
    input logic [TUSER_IN_W-1:0] i_m_tuser,
    input logic                 i_m_tlast,
    input logic                 i_srec_valid,
    input logic [TR_SREC_W-1:0] i_srec,
    input logic                 i_erec_valid,
    input logic [TR_EREC_W-1:0] i_erec
);

  string path;
  int fd = 0;
  int edges = 0;

  initial begin
    string build;
    if ($value$plusargs("build=%s", build)) begin
      path = {build, "/ports.txt"};
      fd = $fopen(path, "w");
    end
    if (fd == 0) begin
      $display("FAIL port log cannot be opened");
      $fatal(1, "port log");
    end
  end

  // the testbench checks the outputs of cycle c at edge c + 2, before this edge's updates, and
  // drives the inputs of cycle c after edge c + 1, so both are logged here with the same count
  always @(posedge i_clk) begin
    edges <= edges + 1;
    if (edges >= 1 && fd != 0) begin
      if (i_m_tvalid === 1'b1) begin
        $fdisplay(fd, "o %0d %0d %h %h", edges - 1, i_m_tlast, i_m_tuser, i_m_tdata);
      end else if (i_m_tvalid !== 1'b0) begin
        $fdisplay(fd, "x %0d m_tvalid", edges - 1);
      end
      if (i_srec_valid !== 1'b0) $fdisplay(fd, "s %0d %b %h", edges - 1, i_srec_valid, i_srec);
      if (i_erec_valid !== 1'b0) $fdisplay(fd, "e %0d %b %h", edges - 1, i_erec_valid, i_erec);
      if (i_rst_n === 1'b1 && i_g_tvalid === 1'b1 && i_g_tready === 1'b1) $fdisplay(fd, "g %0d", edges - 1);
      if (i_rst_n === 1'b1 && i_s_tvalid !== 1'b1) $fdisplay(fd, "v %0d", edges - 1);
    end
  end

  final if (fd != 0) $fclose(fd);

endmodule

bind tb tb_tr_port_log u_port_log (
    .i_clk       (clk),
    .i_rst_n     (rst_n),
    .i_s_tvalid  (s_tvalid),
    .i_g_tvalid  (g_tvalid),
    .i_g_tready  (g_tready),
    .i_m_tvalid  (m_tvalid),
    .i_m_tdata   (m_tdata),
    .i_m_tuser   (m_tuser),
    .i_m_tlast   (m_tlast),
    .i_srec_valid(srec_valid),
    .i_srec      (srec),
    .i_erec_valid(erec_valid),
    .i_erec      (erec)
);
