module bcr_eq_fir_lane
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import bcr_eq_fir_pkg::*;
(
    input logic i_clk,

    // symbols x_a,k+n-H of this lane, booth encoded, and the taps of its group
    input sym_digits_t i_digits[TRIBS][NTAPS],
    input tap_set_t    i_taps,

    // output kept in the next cycle, else zero
    input logic i_keep,

    output sym_t [TRIBS-1:0] o_y
);

  localparam logic [SUM_W-1:0] CONST = sum_const();

  logic [TRIBS-1:0][1:0][SUM_W-1:0] pair;
  logic [TRIBS-1:0][1:0][SUM_W-1:0] pair_r;

  for (genvar out = 0; out < TRIBS; out++) begin : g_out
    logic [SUM_W-1:0] rows[SUM_ROWS];
    logic [SUM_W-1:0] sums[2];

    // partial products, ordered by booth digit
    always_comb begin
      for (int index = 0; index < SUM_ROWS - 1; index++) begin
        int in;
        int n;
        int row;
        row = index / PRODUCTS;
        in = (index % PRODUCTS) / NTAPS;
        n = index % NTAPS;
        rows[index] = booth_row(i_digits[in][n], i_taps[tap_index(out, in, n)], row);
      end
      rows[SUM_ROWS-1] = CONST;
    end

    bcr_eq_fir_csa #(
        .W      (SUM_W),
        .ROWS_IN(SUM_ROWS)
    ) u_tree (
        .i_rows(rows),
        .o_rows(sums)
    );

    assign pair[out][0] = sums[0];
    assign pair[out][1] = sums[1];
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair;
  end

  // carry-propagate add, round and saturate
  sym_t [TRIBS-1:0] y_next;
  sym_t [TRIBS-1:0] y_r;

  always_comb begin
    for (int out = 0; out < TRIBS; out++) begin
      logic signed [SUM_W-1:0] sum;
      logic signed [SUM_W-1:0] shifted;
      sum = pair_r[out][0] + pair_r[out][1];
      shifted = sum >>> TAP_FRAC;
      if (shifted[SUM_W-1:SYM_W-1] == '0 || shifted[SUM_W-1:SYM_W-1] == '1) begin
        y_next[out] = shifted[SYM_W-1:0];
      end else begin
        y_next[out] = {shifted[SUM_W-1], {(SYM_W - 1) {~shifted[SUM_W-1]}}};
      end
      if (!i_keep) begin
        y_next[out] = '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_r <= y_next;
  end

  assign o_y = y_r;

endmodule
