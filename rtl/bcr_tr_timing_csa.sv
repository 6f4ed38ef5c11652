module bcr_tr_timing_csa #(
    parameter int W    = 32,
    parameter int ROWS = 8
) (
    input  logic [ROWS-1:0][W-1:0] i_rows,
    output logic [   W-1:0]        o_sum,
    output logic [   W-1:0]        o_carry
);

  // rows left after a number of 3:2 levels
  function automatic int rows_after(input int levels);
    int rows;
    rows = ROWS;
    for (int level = 0; level < levels; level++) begin
      rows = rows - rows / 3;
    end
    return rows;
  endfunction

  function automatic int levels_needed();
    int levels;
    levels = 0;
    while (rows_after(
        levels
    ) > 2) begin
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = levels_needed();

  // Every level turns each group of three rows into a sum row and a carry row. The
  // carry out of the top bit is dropped, since every caller's total fits in W bits.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int N = rows_after(level);
    logic [N-1:0][W-1:0] rows;

    if (level == 0) begin : g_in
      assign rows = i_rows;
    end else begin : g_reduce
      localparam int M = rows_after(level - 1);
      localparam int GROUPS = M / 3;

      always_comb begin
        for (int group = 0; group < GROUPS; group++) begin
          rows[2*group] = g_level[level-1].rows[3*group] ^ g_level[level-1].rows[3*group+1]
              ^ g_level[level-1].rows[3*group+2];
          rows[2*group+1] = {
            (g_level[level-1].rows[3*group][W-2:0] & g_level[level-1].rows[3*group+1][W-2:0])
                | (g_level[level-1].rows[3*group][W-2:0] & g_level[level-1].rows[3*group+2][W-2:0])
                | (g_level[level-1].rows[3*group+1][W-2:0] & g_level[level-1].rows[3*group+2][W-2:0]),
            1'b0
          };
        end
        for (int rest = 3 * GROUPS; rest < M; rest++) begin
          rows[rest-GROUPS] = g_level[level-1].rows[rest];
        end
      end
    end
  end

  if (ROWS == 1) begin : g_one
    assign o_sum   = i_rows[0];
    assign o_carry = '0;
  end else begin : g_two
    assign o_sum   = g_level[LEVELS].rows[0];
    assign o_carry = g_level[LEVELS].rows[1];
  end

endmodule
