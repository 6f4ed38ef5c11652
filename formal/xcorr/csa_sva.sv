module bcr_xcorr_csa_sva #(
    parameter int W        = 36,
    parameter int ROWS_IN  = 9,
    parameter int ROWS_OUT = 2
) (
    input logic                       i_clk,
    input logic [ ROWS_IN-1:0][W-1:0] i_rows,
    input logic [ROWS_OUT-1:0][W-1:0] o_rows
);

  logic [W-1:0] total_in;
  logic [W-1:0] total_out;

  always_comb begin
    total_in = '0;
    for (int row = 0; row < ROWS_IN; row++) begin
      total_in += i_rows[row];
    end
    total_out = '0;
    for (int row = 0; row < ROWS_OUT; row++) begin
      total_out += o_rows[row];
    end
  end

  // A reduction keeps the sum of its rows. Rows that still hold x before the first beat are
  // skipped, because the four-state simulator cannot sum them.
  a_sum_kept :
  assert property (@(posedge i_clk) $isunknown(i_rows) || (total_out == total_in));

endmodule
