module ram_1p_bench #(
    parameter int WIDTH = 32,
    parameter int DEPTH = 256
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

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  bcr_ram_1p #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_en   (en),
      .i_we   (we),
      .i_addr (addr),
      .i_wdata(wdata),
      .o_rdata(rdata)
  );

  bit                reread;
  logic [ADDR_W-1:0] last_write_addr;
  bit                last_was_write;

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    last_was_write = 1'b0;
    last_write_addr = '0;
    clear_reference();

    @(posedge i_start);
    seed_random(32'h85eb_ca6b);

    for (int cycle = 0; cycle < i_cycles; cycle++) begin
      @(negedge i_clk);

      check_read(cycle, rdata);

      // stimulus, with a read of the word just written a quarter of the time
      en = (next_random() % 8) != 0;
      we = (next_random() % 2) != 0;
      reread = (next_random() % 4) == 0;
      addr = random_addr();
      if (last_was_write && reread) addr = last_write_addr;
      wdata = random_word();

      // expected read data, held while idle and undefined after a write
      if (en && !we) begin
        expect_same  = last_was_write && (addr == last_write_addr);
        expect_valid = ref_written[addr];
        expect_data  = ref_mem[addr];
        $sformat(expect_note, "read %0d", addr);
      end else if (en) begin
        expect_valid = 1'b0;
      end else begin
        expect_same = 1'b0;
        expect_note = "hold with en low";
      end

      last_was_write = en && we;
      if (en && we) begin
        last_write_addr = addr;
        ref_mem[addr] = wdata;
        ref_written[addr] = 1'b1;
      end
    end

    @(negedge i_clk);
    en = 1'b0;
    o_done = 1'b1;
  end

endmodule
