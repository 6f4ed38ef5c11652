module fv_csa #(
    parameter int W    = bcr_pkg::ACC_W,
    parameter int ROWS = 5
) (
    input logic [ROWS-1:0][W-1:0] i_rows
);

  localparam int LEVELS = bcr_xcorr_pkg::csa_levels(ROWS);

  logic [1:0][W-1:0] pair;
  logic [  W-1:0]    total;

  bcr_xcorr_csa #(
      .W      (W),
      .ROWS_IN(ROWS),
      .LEVELS (LEVELS)
  ) u_csa (
      .i_rows(i_rows),
      .o_rows(pair)
  );

  always_comb begin
    total = '0;
    for (int row = 0; row < ROWS; row++) begin
      total += i_rows[row];
    end
    assert (pair[0] + pair[1] == total);
  end

endmodule
