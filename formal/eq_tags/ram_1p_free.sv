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

  // The tap table is not modelled. A stored set reads as a free value, which the tags do not
  // depend on.
  (* anyseq *) logic [WIDTH-1:0] free_rdata;

`ifdef EQ_FREE_TOP_W
  assign o_rdata = WIDTH'({WIDTH{free_rdata[WIDTH-1-:`EQ_FREE_TOP_W]}});
`else
  assign o_rdata = free_rdata;
`endif

  logic unused_ok;
  assign unused_ok = &{1'b0, i_clk, i_en, i_we, i_addr, i_wdata};

endmodule
