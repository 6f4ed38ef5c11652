module bcr_ram_1r1w #(
    parameter int WIDTH  = 64,
    parameter int DEPTH  = 64,
    parameter int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    parameter bit BYPASS = 1'b1,
    parameter int ROW_COPIES = 1
) (
    input  logic              i_clk,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  // registered read with write-through, as the wrapper in flops
  logic [WIDTH-1:0] mem_r         [DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic             bypass_r;
  logic [WIDTH-1:0] bypass_data_r;

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
    bypass_r <= i_re && i_we && (i_raddr == i_waddr);
    if (i_re && i_we && (i_raddr == i_waddr)) begin
      bypass_data_r <= i_wdata;
    end
  end

  assign o_rdata = (BYPASS && bypass_r) ? bypass_data_r : rdata_r;

  // checks
  a_waddr_range :
  assert property (@(posedge i_clk) !i_we || (int'(i_waddr) < DEPTH));
  a_raddr_range :
  assert property (@(posedge i_clk) !i_re || (int'(i_raddr) < DEPTH));
  a_no_bypass :
  assert property (@(posedge i_clk) BYPASS || !(i_we && i_re) || (i_raddr != i_waddr));

endmodule
