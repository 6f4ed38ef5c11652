module bcr_eq_fir_csa #(
    parameter int W       = 27,
    parameter int ROWS_IN = 169
) (
    input  logic [W-1:0] i_rows[ROWS_IN],
    output logic [W-1:0] o_rows[2]
);

  // Each level packs three rows into a sum row and a carry row. Sums go first and
  // carries after them, so that rows of equal weight meet again at the next level.
  always_comb begin
    logic [W-1:0] rows[ROWS_IN];
    logic [W-1:0] next[ROWS_IN];
    int left;
    int triples;
    rows = i_rows;
    next = i_rows;
    left = ROWS_IN;
    triples = 0;
    while (left > 2) begin
      triples = left / 3;
      for (int triple = 0; triple < triples; triple++) begin
        next[triple] = rows[3*triple] ^ rows[3*triple+1] ^ rows[3*triple+2];
        next[triples+triple] = {
          (rows[3*triple][W-2:0] & rows[3*triple+1][W-2:0])
              | (rows[3*triple][W-2:0] & rows[3*triple+2][W-2:0])
              | (rows[3*triple+1][W-2:0] & rows[3*triple+2][W-2:0]),
          1'b0
        };
      end
      for (int rest = 0; rest < left - 3 * triples; rest++) begin
        next[2*triples+rest] = rows[3*triples+rest];
      end
      left = left - triples;
      rows = next;
    end
    o_rows[0] = rows[0];
    o_rows[1] = rows[1];
  end

endmodule
