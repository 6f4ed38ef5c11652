module bcr_tr_timing_queue #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 4
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_push,
    input  logic [WIDTH-1:0] i_data,
    input  logic             i_pop,
    output logic             o_valid,
    output logic [WIDTH-1:0] o_data
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] mem_r;
  logic [PTR_W-1:0]            wr_ptr_r;
  logic [PTR_W-1:0]            rd_ptr_r;
  logic [  PTR_W:0]            count_r;

  // pointers and occupancy
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (i_push) begin
        wr_ptr_r <= wr_ptr_r + PTR_W'(1);
      end
      if (i_pop) begin
        rd_ptr_r <= rd_ptr_r + PTR_W'(1);
      end
      count_r <= count_r + (PTR_W + 1)'(i_push) - (PTR_W + 1)'(i_pop);
    end
  end

  // storage
  always_ff @(posedge i_clk) begin
    if (i_push) begin
      mem_r[wr_ptr_r] <= i_data;
    end
  end

  // The head is registered, because a read of the storage behind the port
  // left too little of the cycle for a unit output. head_r holds in every
  // cycle what mem_r[rd_ptr_r] holds, an entry pushed into an empty queue
  // included.
  logic [PTR_W-1:0] rd_next;
  logic [WIDTH-1:0] head_r;

  assign rd_next = rd_ptr_r + PTR_W'(1);

  always_ff @(posedge i_clk) begin
    if (i_push && wr_ptr_r == (i_pop ? rd_next : rd_ptr_r)) begin
      head_r <= i_data;
    end else if (i_pop) begin
      head_r <= mem_r[rd_next];
    end else begin
      head_r <= mem_r[rd_ptr_r];
    end
  end

  assign o_valid = count_r != '0;
  assign o_data  = head_r;

  // checks
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("bcr_tr_timing_queue: depth %0d is not a power of two", DEPTH);
  end

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (int'(count_r) < DEPTH) || i_pop;
  endproperty

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DEPTH;
  endproperty

  property p_head;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> o_data == mem_r[rd_ptr_r];
  endproperty

  a_no_overflow :
  assert property (p_no_overflow);
  a_no_underflow :
  assert property (p_no_underflow);
  a_count_range :
  assert property (p_count_range);
  a_head :
  assert property (p_head);

endmodule
