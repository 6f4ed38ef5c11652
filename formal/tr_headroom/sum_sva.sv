module bcr_tr_sum_sva #(
    parameter int W        = 21,
    parameter int ROWS     = 128,
    parameter int LEVELS_A = 2,
    parameter int LEVELS   = 10
) (
    input logic                i_clk,
    input logic        [W-1:0] i_rows[ROWS],
    input logic signed [W-1:0] o_sum
);

  // the level rows are read by name from the tree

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

  localparam int MID = rows_after(ROWS, LEVELS_A);
  localparam int LAST = rows_after(ROWS, LEVELS);

  if (LAST != 2 || LEVELS_A >= LEVELS) begin : g_bad_levels
    $error("bcr_tr_sum_sva: %0d levels leave %0d rows, register after %0d", LEVELS, LAST, LEVELS_A);
  end

  // past_r starts clear, so the checks of the cycle before wait a cycle; the tree's registers
  // start free.
`ifdef FORMAL
  logic past_r = 1'b0;
`else
  logic past_r;

  initial past_r = 1'b0;
`endif
  logic [W-1:0] mid_past_r [MID];
  logic [W-1:0] last_sum_r;

  always_ff @(posedge i_clk) begin
    past_r     <= 1'b1;
    mid_past_r <= g_level[LEVELS_A].rows;
    last_sum_r <= g_level[LEVELS].rows[0] + g_level[LEVELS].rows[1];
  end

  logic in_ok;
  logic out_ok;

  always_comb begin
    in_ok = 1'b1;
    for (int r = 0; r < ROWS; r++) begin
      in_ok &= g_level[0].rows[r] == i_rows[r];
    end
    out_ok = !past_r || (W'(o_sum) == last_sum_r);
  end

  a_sum_in :
  assert property (@(posedge i_clk) in_ok);
  a_sum_out :
  assert property (@(posedge i_clk) out_ok);

  for (genvar level = 1; level <= LEVELS; level++) begin : g_lemma
    localparam int PREV = rows_after(ROWS, level - 1);
    localparam int COUNT = rows_after(ROWS, level);
    localparam int GROUPS = PREV / 3;
    localparam int REST = PREV - 3 * GROUPS;

    if (COUNT != 2 * GROUPS + REST) begin : g_bad_count
      $error("bcr_tr_sum_sva: level %0d has %0d rows for %0d", level, COUNT, PREV);
    end

    // groups of three and rows left over
    logic group_ok;
    logic rest_ok;
    logic link_ok;

    always_comb begin
      group_ok = 1'b1;
      rest_ok  = 1'b1;
      for (int group = 0; group < GROUPS; group++) begin
        group_ok &= W'(g_level[level].g_csa.prev[3*group] + g_level[level].g_csa.prev[3*group+1]
            + g_level[level].g_csa.prev[3*group+2])
            == W'(g_level[level].rows[group] + g_level[level].rows[GROUPS+group]);
      end
      for (int rest = 0; rest < REST; rest++) begin
        rest_ok &= g_level[level].rows[2*GROUPS+rest] == g_level[level].g_csa.prev[3*GROUPS+rest];
      end
      link_ok = 1'b1;
      for (int r = 0; r < PREV; r++) begin
        if (level == LEVELS_A + 1) begin
          link_ok &= !past_r || (g_level[level].g_csa.prev[r] == mid_past_r[r]);
        end else begin
          link_ok &= g_level[level].g_csa.prev[r] == g_level[level-1].rows[r];
        end
      end
    end

    a_sum_group :
    assert property (@(posedge i_clk) group_ok);
    a_sum_rest :
    assert property (@(posedge i_clk) rest_ok);
    a_sum_link :
    assert property (@(posedge i_clk) link_ok);
  end

endmodule
