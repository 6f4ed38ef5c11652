module bcr_cpe_delay #(
    parameter int WIDTH = 64,
    parameter int DELAY = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,

    // read enable of the entry written DELAY - 1 cycles ago
    input  logic             i_read,
    output logic [WIDTH-1:0] o_data
);

  // the macro tiles of the wrapper take no fewer than 32 words
  localparam int DEPTH = (DELAY > 32) ? (1 << $clog2(DELAY)) : 32;
  localparam int ADDR_W = $clog2(DEPTH);

  logic [ADDR_W-1:0] wr_addr_r;
  logic [ADDR_W-1:0] rd_addr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_addr_r <= '0;
    end else begin
      wr_addr_r <= wr_addr_r + 1'b1;
    end
  end

  assign rd_addr = wr_addr_r - ADDR_W'(DELAY - 1);

  bcr_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .BYPASS(1'b0)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_valid),
      .i_waddr(wr_addr_r),
      .i_wdata(i_data),
      .i_re   (i_read),
      .i_raddr(rd_addr),
      .o_rdata(o_data)
  );

  // checks
  initial begin
    assert (DELAY >= 2)
    else $error("bcr_cpe_delay: DELAY must be at least 2");
  end

`ifndef SYNTHESIS
  logic [DEPTH-1:0] chk_written_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      chk_written_r <= '0;
    end else begin
      if (i_valid) begin
        chk_written_r[wr_addr_r] <= 1'b1;
      end
      if (i_read) begin
        chk_written_r[rd_addr] <= 1'b0;
      end
    end
  end

  property p_read_written;
    @(posedge i_clk) disable iff (!i_rst_n) i_read |-> chk_written_r[rd_addr];
  endproperty

  a_read_written :
  assert property (p_read_written);
`endif

endmodule
