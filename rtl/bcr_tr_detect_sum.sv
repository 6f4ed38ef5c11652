module bcr_tr_detect_sum #(
    parameter int W        = 21,
    parameter int ROWS     = 128,
    parameter int ROWS_MID = 8
) (
    input  logic                i_clk,
    input  logic        [W-1:0] i_rows[ROWS],
    output logic signed [W-1:0] o_sum
);

  function automatic int next_rows(input int rows);
    return (rows > 2) ? 2 * (rows / 3) + rows % 3 : rows;
  endfunction

  function automatic int rows_after(input int rows, input int levels);
    int left;
    left = rows;
    for (int level = 0; level < levels; level++) begin
      left = next_rows(left);
    end
    return left;
  endfunction

  function automatic int levels_to(input int rows, input int target);
    int left;
    int levels;
    left   = rows;
    levels = 0;
    while (left > target) begin
      left = next_rows(left);
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS_A = levels_to(ROWS, ROWS_MID);
  localparam int LEVELS = levels_to(ROWS, 2);
  localparam int MID = rows_after(ROWS, LEVELS_A);

  // Each carry-save level packs three rows into a sum row and a carry row, all modulo 2^W. The
  // register sits after LEVELS_A levels.
  logic [W-1:0] mid_r[MID];

  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int COUNT = rows_after(ROWS, level);
    logic [W-1:0] rows[COUNT];

    if (level == 0) begin : g_in
      assign rows = i_rows;
    end else begin : g_csa
      localparam int PREV = rows_after(ROWS, level - 1);
      localparam int GROUPS = PREV / 3;
      logic [W-1:0] prev[PREV];

      if (level == LEVELS_A + 1) begin : g_after_reg
        assign prev = mid_r;
      end else begin : g_comb
        assign prev = g_level[level-1].rows;
      end

      always_comb begin
        for (int group = 0; group < GROUPS; group++) begin
          rows[group] = prev[3*group] ^ prev[3*group+1] ^ prev[3*group+2];
          rows[GROUPS+group] = {
            (prev[3*group][W-2:0] & prev[3*group+1][W-2:0])
                | (prev[3*group][W-2:0] & prev[3*group+2][W-2:0])
                | (prev[3*group+1][W-2:0] & prev[3*group+2][W-2:0]),
            1'b0
          };
        end
        for (int rest = 0; rest < PREV - 3 * GROUPS; rest++) begin
          rows[2*GROUPS+rest] = prev[3*GROUPS+rest];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mid_r <= g_level[LEVELS_A].rows;
  end

  // final carry-propagate add
  always_ff @(posedge i_clk) begin
    o_sum <= g_level[LEVELS].rows[0] + g_level[LEVELS].rows[1];
  end

  if (ROWS < 3 || LEVELS_A >= LEVELS) begin : g_bad_rows
    $error("bcr_tr_detect_sum: ROWS %0d leaves no carry-save level after the register", ROWS);
  end

endmodule
