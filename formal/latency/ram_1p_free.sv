module bcr_ram_1p #(
    parameter int WIDTH  = 32,
    parameter int DEPTH  = 256,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // the read data is cut to a free value in the proof script, so no cell is modelled
  assign o_rdata = '0;

  a_addr_range :
  assert property (@(posedge i_clk) !i_en || (int'(i_addr) < DEPTH));

endmodule
