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

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_BITS_MAX;

  // tile shape
  localparam int TILE_DEPTH = 256;
  localparam int TILE_WIDTH = 32;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;
  localparam int ADDR_PAD_W = ((ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W) + 1;

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;
  end else begin : g_tiles
    logic [ADDR_PAD_W-1:0] addr_pad;
    logic [ PAD_WIDTH-1:0] row_rdata [ROWS];
    logic [ PAD_WIDTH-1:0] wdata_pad;

    assign addr_pad  = ADDR_PAD_W'(i_addr);
    assign wdata_pad = PAD_WIDTH'(i_wdata);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_en;

      assign row_en = i_en && ((addr_pad >> TILE_ADDR_W) == ADDR_PAD_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_tile (
            .clk    (i_clk),
            .ce_in  (row_en),
            .we_in  (i_we),
            .addr_in(addr_pad[TILE_ADDR_W-1:0]),
            .wd_in  (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out (row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    if (ROWS == 1) begin : g_one_row
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end else begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) begin
          rd_row_r <= ROW_W'(addr_pad >> TILE_ADDR_W);
        end
      end

      assign o_rdata = row_rdata[rd_row_r][WIDTH-1:0];
    end
  end

  // checks
  initial begin
    assert (WIDTH > 0 && DEPTH > 1)
    else $error("bcr_ram_1p: bad shape %0d x %0d", DEPTH, WIDTH);
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      assert (int'(i_addr) < DEPTH);
    end
  end
`else
  property p_addr_range;
    @(posedge i_clk) i_en |-> (int'(i_addr) < DEPTH);
  endproperty

  a_addr_range :
  assert property (p_addr_range);
`endif

endmodule
