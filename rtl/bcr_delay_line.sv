module bcr_delay_line #(
    parameter int WIDTH = 8,
    parameter int DELAY = 8,
    parameter int BANK_DEPTH = 128,
    parameter int ROW_COPY_W = 0,
    parameter bit OUTPUT_REG = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_valid,
    input logic [WIDTH-1:0] i_data,

    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  // The delay is split over banks in series, so each bit runs from one ram to
  // the next rather than fanning out to a column of tiles and coming back
  // through a read multiplexer. Bank depths differ by one word at most.
  localparam int BANKS = (DELAY + BANK_DEPTH - 1) / BANK_DEPTH;
  localparam int SHORT_DEPTH = (BANKS > 0) ? DELAY / BANKS : 0;
  localparam int LONG_BANKS = (BANKS > 0) ? DELAY % BANKS : 0;
  localparam int WORD_W = WIDTH + 1;

  // With OUTPUT_REG the output leaves a register behind the last ram, and
  // that bank holds one word less, so the delay is the same.
  localparam int LAST_CUT = OUTPUT_REG ? 1 : 0;

  // A bank of more than one row of tiles selects the row of every read bit
  // with one register. ROW_COPY_W above zero gives each group of that many
  // bits its own copy of it, 0 keeps the single register.
  localparam int ROW_COPIES = (ROW_COPY_W > 0) ? (WORD_W + ROW_COPY_W - 1) / ROW_COPY_W : 1;

  if (DELAY < 2) begin : g_bad_delay
    $error("bcr_delay_line: DELAY %0d is under 2", DELAY);
  end

  if (SHORT_DEPTH - LAST_CUT < 2) begin : g_bad_bank
    $error("bcr_delay_line: BANK_DEPTH %0d leaves a bank under 2 words", BANK_DEPTH);
  end

  typedef struct packed {
    logic             valid;
    logic [WIDTH-1:0] data;
  } word_t;

  // bank inputs, the last entry is the output
  logic             line_valid[BANKS+1];
  logic [WIDTH-1:0] line_data [BANKS+1];

  assign line_valid[0] = i_valid;
  assign line_data[0]  = i_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    // one word per cycle of delay, the last in the ram's read register
    localparam int DEPTH = SHORT_DEPTH + ((bank < LONG_BANKS) ? 1 : 0)
                         - ((bank == BANKS - 1) ? LAST_CUT : 0);
    localparam int ADDR_W = $clog2(DEPTH);

    word_t write_word;

    assign write_word.valid = line_valid[bank];
    assign write_word.data  = line_data[bank];

    // pointers and fill flag
    logic [ADDR_W-1:0] write_addr_r;
    logic [ADDR_W-1:0] read_addr;
    logic              write_wrap;
    logic              filled_r;
    logic              read_en;
    logic              read_ok_r;

    assign write_wrap = (write_addr_r == ADDR_W'(DEPTH - 1));
    assign read_addr  = write_wrap ? '0 : write_addr_r + 1'b1;

    // The word at read_addr was written DEPTH - 1 cycles ago, except in the
    // first pass after reset, so reads wait until the pointer has wrapped once.
    assign read_en    = i_rst_n && (filled_r || write_wrap);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        write_addr_r <= '0;
        filled_r     <= 1'b0;
        read_ok_r    <= 1'b0;
      end else begin
        write_addr_r <= write_wrap ? '0 : write_addr_r + 1'b1;
        filled_r     <= filled_r || write_wrap;
        read_ok_r    <= read_en;
      end
    end

    // storage
    word_t read_word;

    // Writes wait for the end of reset because the pointer is unknown before
    // the first reset edge. A read never meets the write, so the ram needs no
    // bypass register.
    bcr_ram_1r1w #(
        .WIDTH     (WORD_W),
        .DEPTH     (DEPTH),
        .BYPASS    (1'b0),
        .ROW_COPIES(ROW_COPIES)
    ) u_ram (
        .i_clk  (i_clk),
        .i_we   (i_rst_n),
        .i_waddr(write_addr_r),
        .i_wdata(write_word),
        .i_re   (read_en),
        .i_raddr(read_addr),
        .o_rdata(read_word)
    );

    // A word read before the bank has filled goes on as not valid, so a later
    // bank never passes on what an earlier one held before reset.
    assign line_valid[bank+1] = read_ok_r && read_word.valid;
    assign line_data[bank+1]  = read_word.data;

    // checks
`ifdef FORMAL
    a_read_apart :
    assert property (@(posedge i_clk) !read_en || (read_addr != write_addr_r));
`else
    property p_read_apart;
      @(posedge i_clk) read_en |-> (read_addr != write_addr_r);
    endproperty

    a_read_apart :
    assert property (p_read_apart);
`endif
  end

  // output
  if (OUTPUT_REG) begin : g_out_reg
    logic             out_valid_r;
    logic [WIDTH-1:0] out_data_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_valid_r <= 1'b0;
      end else begin
        out_valid_r <= line_valid[BANKS];
      end
      out_data_r <= line_data[BANKS];
    end

    assign o_valid = out_valid_r;
    assign o_data  = out_data_r;
  end else begin : g_out_ram
    assign o_valid = line_valid[BANKS];
    assign o_data  = line_data[BANKS];
  end

endmodule
