module ram_1r1w_bench #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int ROW_COPIES = 1
) (
    input  logic        i_clk,
    input  logic        i_start,
    input  int unsigned i_seed,
    input  int          i_cycles,
    output logic        o_done,
    output int          o_checks,
    output int          o_same,
    output int          o_errors
);

  `include "ram_bench.svh"

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  bcr_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .ROW_COPIES(ROW_COPIES)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  bit                collide;
  logic [ADDR_W-1:0] raddr_last;

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    raddr_last = '0;
    clear_reference();

    @(posedge i_start);
    seed_random(32'h9e37_79b9);

    for (int cycle = 0; cycle < i_cycles; cycle++) begin
      @(negedge i_clk);

      check_read(cycle, rdata);

      // stimulus
      we = (next_random() % 4) != 0;
      re = (next_random() % 4) != 0;
      collide = (next_random() % 4) == 0;
      waddr = random_addr();
      wdata = random_word();
      raddr = random_addr();
      if (collide) raddr = waddr;

      // expected read data, from the array before this edge's write, held while re is low
      if (re) begin
        expect_same  = we && (raddr == waddr);
        expect_valid = expect_same || ref_written[raddr];
        expect_data  = expect_same ? wdata : ref_mem[raddr];
        $sformat(expect_note, "read %0d, write %0d (we %0b) in the cycle before", raddr, waddr, we);
        raddr_last = raddr;
      end else begin
        expect_same = 1'b0;
        $sformat(expect_note,
                 "hold with re low after a read of %0d, write %0d (we %0b) in the cycle before",
                 raddr_last, waddr, we);
      end

      if (we) begin
        ref_mem[waddr] = wdata;
        ref_written[waddr] = 1'b1;
      end
    end

    @(negedge i_clk);
    we = 1'b0;
    re = 1'b0;
    o_done = 1'b1;
  end

endmodule
