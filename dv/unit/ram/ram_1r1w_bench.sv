module ram_1r1w_bench #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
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

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int ERRORS_SHOWN = 8;

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;

  bcr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (i_clk),
      .i_we   (we),
      .i_waddr(waddr),
      .i_wdata(wdata),
      .i_re   (re),
      .i_raddr(raddr),
      .o_rdata(rdata)
  );

  // reference
  logic        [ WIDTH-1:0] ref_mem      [DEPTH];
  bit                       ref_written  [DEPTH];
  logic        [ WIDTH-1:0] expect_data;
  bit                       expect_valid;
  bit                       expect_same;
  bit                       collide;
  logic        [ADDR_W-1:0] raddr_last;
  string                    expect_note;
  int unsigned              state;

  function automatic int unsigned next_random();
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH+31:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word[bit_index+:32] = next_random();
    end
    return word[WIDTH-1:0];
  endfunction

  function automatic logic [ADDR_W-1:0] random_addr();
    return ADDR_W'(next_random() % DEPTH);
  endfunction

  initial begin
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    o_done = 1'b0;
    o_checks = 0;
    o_same = 0;
    o_errors = 0;
    expect_valid = 1'b0;
    expect_same = 1'b0;
    raddr_last = '0;
    for (int addr = 0; addr < DEPTH; addr++) begin
      ref_written[addr] = 1'b0;
    end

    @(posedge i_start);
    state = i_seed ^ 32'h9e37_79b9;
    if (state == 0) state = 1;

    for (int cycle = 0; cycle < i_cycles; cycle++) begin
      @(negedge i_clk);

      // compare the read launched last cycle
      if (expect_valid) begin
        o_checks++;
        if (expect_same) o_same++;
        if (rdata !== expect_data) begin
          o_errors++;
          if (o_errors <= ERRORS_SHOWN) begin
            $display("mismatch %0dx%0d cycle %0d %s: expected %h, seen %h", DEPTH, WIDTH, cycle,
                     expect_note, expect_data, rdata);
          end
        end
      end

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
