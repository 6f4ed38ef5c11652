module bcr_solve_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4,
    parameter int PTR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic             i_push,
    input logic [WIDTH-1:0] i_data,
    input logic             i_pop,

    output logic [WIDTH-1:0] o_head,
    output logic [  PTR_W:0] o_count
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [  PTR_W:0] wr_r;
  logic [  PTR_W:0] rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_r <= '0;
      rd_r <= '0;
    end else begin
      if (i_push) begin
        wr_r <= wr_r + 1'b1;
      end
      if (i_pop) begin
        rd_r <= rd_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_r[PTR_W-1:0]] <= i_data;
    end
  end

  assign o_head  = mem_r[rd_r[PTR_W-1:0]];
  assign o_count = wr_r - rd_r;

  // checks
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("bcr_solve_fifo: depth %0d is not a power of two", DEPTH);
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(o_count) < DEPTH) || i_pop;
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_count != '0;
  endproperty

  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);

endmodule
