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

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int ERRORS_SHOWN = 8;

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

  // reference
  logic        [ WIDTH-1:0] ref_mem         [DEPTH];
  bit                       ref_written     [DEPTH];
  logic        [ WIDTH-1:0] expect_data;
  bit                       expect_valid;
  bit                       expect_same;
  bit                       reread;
  string                    expect_note;
  logic        [ADDR_W-1:0] last_write_addr;
  bit                       last_was_write;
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

  initial begin
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    o_done = 1'b0;
    o_checks = 0;
    o_same = 0;
    o_errors = 0;
    expect_valid = 1'b0;
    expect_same = 1'b0;
    last_was_write = 1'b0;
    last_write_addr = '0;
    for (int index = 0; index < DEPTH; index++) begin
      ref_written[index] = 1'b0;
    end

    @(posedge i_start);
    state = i_seed ^ 32'h85eb_ca6b;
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

      // stimulus, with a read of the word just written a quarter of the time
      en = (next_random() % 8) != 0;
      we = (next_random() % 2) != 0;
      reread = (next_random() % 4) == 0;
      addr = ADDR_W'(next_random() % DEPTH);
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
