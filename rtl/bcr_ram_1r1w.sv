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

  localparam int FLOP_BITS_MAX = 4096;
  localparam bit USE_FLOPS = (WIDTH * DEPTH) <= FLOP_BITS_MAX;

  // tile shape
  localparam int TILE_DEPTH = (DEPTH > 64) ? 128 : ((DEPTH > 32) ? 64 : 32);
  localparam int TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam int ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int PAD_WIDTH = COLS * TILE_WIDTH;
  localparam int ADDR_PAD_W = ((ADDR_W > TILE_ADDR_W) ? ADDR_W : TILE_ADDR_W) + 1;
  localparam int ROW_GROUP_W = (WIDTH + ROW_COPIES - 1) / ROW_COPIES;

  logic [WIDTH-1:0] array_rdata;

  // write-through bypass, left out where a read never meets the write
  if (BYPASS) begin : g_bypass
    logic             bypass_r;
    logic [WIDTH-1:0] bypass_data_r;

    // the output holds until the next read, bypass included
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        bypass_r <= i_we && (i_raddr == i_waddr);
        bypass_data_r <= i_wdata;
      end
    end

    assign o_rdata = bypass_r ? bypass_data_r : array_rdata;
  end else begin : g_direct
    assign o_rdata = array_rdata;
  end

  if (USE_FLOPS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign array_rdata = rdata_r;
  end else begin : g_tiles
    logic [ PAD_WIDTH-1:0] row_rdata [ROWS];
    logic [ PAD_WIDTH-1:0] wdata_pad;
    logic [ADDR_PAD_W-1:0] raddr_pad;
    logic [ADDR_PAD_W-1:0] waddr_pad;

    assign wdata_pad = PAD_WIDTH'(i_wdata);
    assign raddr_pad = ADDR_PAD_W'(i_raddr);
    assign waddr_pad = ADDR_PAD_W'(i_waddr);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_we;
      logic row_re;

      assign row_we = i_we && ((waddr_pad >> TILE_ADDR_W) == ADDR_PAD_W'(row));
      assign row_re = i_re && ((raddr_pad >> TILE_ADDR_W) == ADDR_PAD_W'(row));

      for (genvar col = 0; col < COLS; col++) begin : g_col
        if (TILE_DEPTH == 128) begin : g_t128
          fakeregfile_128x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_pad[TILE_ADDR_W-1:0]),
              .waddr_in (waddr_pad[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_t64
          fakeregfile_64x64 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_pad[TILE_ADDR_W-1:0]),
              .waddr_in (waddr_pad[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_t32
          fakeregfile_32x46 u_tile (
              .rclk     (i_clk),
              .wclk     (i_clk),
              .ren_in   (row_re),
              .wen_in   (row_we),
              .raddr_in (raddr_pad[TILE_ADDR_W-1:0]),
              .waddr_in (waddr_pad[TILE_ADDR_W-1:0]),
              .wdata_in (wdata_pad[col*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ({TILE_WIDTH{1'b1}}),
              .rdata_out(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    if (ROWS == 1) begin : g_one_row
      assign array_rdata = row_rdata[0][WIDTH-1:0];
    end else if (ROW_COPIES == 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rd_row_r <= ROW_W'(raddr_pad >> TILE_ADDR_W);
        end
      end

      assign array_rdata = row_rdata[rd_row_r][WIDTH-1:0];
    end else begin : g_row_copies
      // The row select reaches every bit of the read data. Each group of
      // ROW_GROUP_W bits has its own copy of the register, kept apart in
      // synthesis so that the copy is placed among its loads.
      (* keep *)
      logic [ROW_COPIES-1:0][ROW_W-1:0] rd_row_r;

      always_ff @(posedge i_clk) begin
        if (i_re) begin
          rd_row_r <= {ROW_COPIES{ROW_W'(raddr_pad >> TILE_ADDR_W)}};
        end
      end

      for (genvar bit_index = 0; bit_index < WIDTH; bit_index++) begin : g_bit
        assign array_rdata[bit_index] = row_rdata[rd_row_r[bit_index/ROW_GROUP_W]][bit_index];
      end
    end
  end

  // checks
  initial begin
    assert (WIDTH > 0 && DEPTH > 1)
    else $error("bcr_ram_1r1w: bad shape %0d x %0d", DEPTH, WIDTH);
    assert (ROW_COPIES > 0 && (ROW_COPIES - 1) * ROW_GROUP_W < WIDTH)
    else $error("bcr_ram_1r1w: %0d row copies for %0d bits", ROW_COPIES, WIDTH);
  end

`ifdef FORMAL
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      assert (int'(i_waddr) < DEPTH);
    end
    if (i_re) begin
      assert (int'(i_raddr) < DEPTH);
    end
    if (!BYPASS && i_we && i_re) begin
      assert (i_raddr != i_waddr);
    end
  end
`else
  property p_waddr_range;
    @(posedge i_clk) i_we |-> (int'(i_waddr) < DEPTH);
  endproperty

  property p_raddr_range;
    @(posedge i_clk) i_re |-> (int'(i_raddr) < DEPTH);
  endproperty

  a_waddr_range :
  assert property (p_waddr_range);
  a_raddr_range :
  assert property (p_raddr_range);

  if (!BYPASS) begin : g_no_bypass
    property p_no_bypass;
      @(posedge i_clk) (i_we && i_re) |-> (i_raddr != i_waddr);
    endproperty

    a_no_bypass :
    assert property (p_no_bypass);
  end
`endif

endmodule
