module bcr_xcorr_csa
  import bcr_xcorr_pkg::*;
#(
    parameter int W        = 36,
    parameter int ROWS_IN  = 9,
    parameter int LEVELS   = 1,
    parameter int ROWS_OUT = csa_rows(ROWS_IN, LEVELS)
) (
    input  logic [ ROWS_IN-1:0][W-1:0] i_rows,
    output logic [ROWS_OUT-1:0][W-1:0] o_rows
);

  // Each level packs three rows into a sum row and a carry row. Sums go first and
  // carries after them, so that rows of equal weight meet again at the next level.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int ROWS = csa_rows(ROWS_IN, level);
    logic [ROWS-1:0][W-1:0] rows;

    if (level == 0) begin : g_first
      assign rows = i_rows;
    end else begin : g_next
      localparam int PREV = csa_rows(ROWS_IN, level - 1);
      localparam int GROUPS = (PREV > 2) ? PREV / 3 : 0;

      always_comb begin
        for (int group = 0; group < GROUPS; group++) begin
          rows[group] = g_level[level-1].rows[3*group] ^ g_level[level-1].rows[3*group+1]
              ^ g_level[level-1].rows[3*group+2];
          rows[GROUPS+group] = W'({
            (g_level[level-1].rows[3*group] & g_level[level-1].rows[3*group+1])
                | (g_level[level-1].rows[3*group] & g_level[level-1].rows[3*group+2])
                | (g_level[level-1].rows[3*group+1] & g_level[level-1].rows[3*group+2]),
            1'b0
          });
        end
        for (int rest = 0; rest < PREV - 3 * GROUPS; rest++) begin
          rows[2*GROUPS+rest] = g_level[level-1].rows[3*GROUPS+rest];
        end
      end
    end
  end

  assign o_rows = g_level[LEVELS].rows;

endmodule
