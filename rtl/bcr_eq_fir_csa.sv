module bcr_eq_fir_csa
  import bcr_eq_fir_pkg::*;
#(
    parameter int W       = 27,
    parameter int ROWS_IN = 169
) (
    input  logic [W-1:0] i_rows[ROWS_IN],
    output logic [W-1:0] o_rows[2]
);

  localparam int LEVELS = csa_levels(ROWS_IN);

  // Sums of a level go first and carries after them, so that rows of equal
  // weight meet again at the next level.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int ROWS = csa_rows(ROWS_IN, level);
    logic [W-1:0] rows[ROWS];

    if (level == 0) begin : g_first
      assign rows = i_rows;
    end else begin : g_next
      localparam int PREV = csa_rows(ROWS_IN, level - 1);
      localparam int TRIPLES = PREV / 3;

      for (genvar triple = 0; triple < TRIPLES; triple++) begin : g_triple
        logic [W-1:0] a;
        logic [W-1:0] b;
        logic [W-1:0] c;
        logic [W-2:0] carry;

        assign a = g_level[level-1].rows[3*triple];
        assign b = g_level[level-1].rows[3*triple+1];
        assign c = g_level[level-1].rows[3*triple+2];
        assign carry = (a[W-2:0] & b[W-2:0]) | (a[W-2:0] & c[W-2:0]) | (b[W-2:0] & c[W-2:0]);
        assign rows[triple] = a ^ b ^ c;
        assign rows[TRIPLES+triple] = {carry, 1'b0};
      end

      for (genvar rest = 0; rest < PREV - 3 * TRIPLES; rest++) begin : g_rest
        assign rows[2*TRIPLES+rest] = g_level[level-1].rows[3*TRIPLES+rest];
      end
    end
  end

  assign o_rows = g_level[LEVELS].rows;

endmodule
