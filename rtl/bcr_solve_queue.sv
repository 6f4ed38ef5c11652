module bcr_solve_queue #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64,
    parameter int PTR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,

    // oldest entry and the one after it, once read ahead
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data,
    output logic             o_next_valid,
    output logic [WIDTH-1:0] o_next,
    output logic [  PTR_W:0] o_count
);

  // entries wait in the RAM and are read ahead into a two-entry output stage
  logic [PTR_W:0] wr_r;
  logic [PTR_W:0] rd_r;
  logic [PTR_W:0] count_r;
  logic read_pending_r;
  logic [1:0] out_count_r;
  logic [WIDTH-1:0] out_r[2];
  logic [WIDTH-1:0] ram_rdata;

  logic ram_unread;
  logic [1:0] out_kept;
  logic room;
  logic bypass;
  logic read;

  assign ram_unread = wr_r != rd_r;
  assign out_kept = out_count_r - 2'(i_pop);
  assign room = (out_kept + 2'(read_pending_r)) < 2'd2;

  // A push into an empty queue goes straight to the output stage. The RAM never reads the
  // word it writes in the same cycle, because its read-through data does not hold.
  assign bypass = i_push && !ram_unread && !read_pending_r && room;
  assign read = ram_unread && room;

  bcr_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (i_push && !bypass),
      .i_waddr(wr_r[PTR_W-1:0]),
      .i_wdata(i_data),
      .i_re   (read),
      .i_raddr(rd_r[PTR_W-1:0]),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
      count_r <= '0;
      read_pending_r <= 1'b0;
      out_count_r <= '0;
    end else begin
      if (i_push) begin
        wr_r <= wr_r + 1'b1;
      end
      if (read || bypass) begin
        rd_r <= rd_r + 1'b1;
      end
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
      read_pending_r <= read;
      out_count_r <= out_kept + 2'(read_pending_r) + 2'(bypass);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pop) begin
      out_r[0] <= out_r[1];
    end
    if (read_pending_r) begin
      out_r[out_kept[0]] <= ram_rdata;
    end
    if (bypass) begin
      out_r[out_kept[0]] <= i_data;
    end
  end

  assign o_valid = out_count_r != '0;
  assign o_data = out_r[0];
  assign o_next_valid = out_count_r == 2'd2;
  assign o_next = out_r[1];
  assign o_count = count_r;

  // checks
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("bcr_solve_queue: depth %0d is not a power of two", DEPTH);
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < DEPTH) || i_pop;
  endproperty

  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty

  property p_out_stage;
    @(posedge i_clk) disable iff (!i_rst_n)
    (int'(out_count_r) + int'(read_pending_r) <= 2) && (int'(out_count_r) <= int'(count_r));
  endproperty

  a_no_overflow :
  assert property (p_no_overflow);
  a_pop_valid :
  assert property (p_pop_valid);
  a_out_stage :
  assert property (p_out_stage);

endmodule
