module bcr_eq_fir_lane
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import bcr_eq_fir_pkg::*;
(
    input logic i_clk,

    // symbols x_a,k+n-H of this lane and the taps of its group
    input sym_t     i_sym [TRIBS][NTAPS],
    input tap_set_t i_taps,

    // output kept in the next cycle, else zero
    input logic i_keep,

    output sym_t [TRIBS-1:0] o_y
);

  localparam logic signed [SUM_W-1:0] HALF_LSB = SUM_W'(1) <<< (TAP_FRAC - 1);

  // The products and the rounding half are written as one sum, which synthesis
  // builds as one carry-save tree with a single carry-propagate add at its end.
  // Products written out as booth rows would be kept as plain gates instead.
  logic signed [SUM_W-1:0] sum  [TRIBS];
  logic signed [SUM_W-1:0] sum_r[TRIBS];

  always_comb begin
    for (int out = 0; out < TRIBS; out++) begin
      sum[out] = HALF_LSB;
      for (int in = 0; in < TRIBS; in++) begin
        for (int n = 0; n < NTAPS; n++) begin
          sum[out] += SUM_W'(i_taps[tap_index(out, in, n)]) * SUM_W'(i_sym[in][n]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum;
  end

  // scale and saturate
  sym_t [TRIBS-1:0] y_next;
  sym_t [TRIBS-1:0] y_r;

  always_comb begin
    for (int out = 0; out < TRIBS; out++) begin
      logic signed [SUM_W-1:0] shifted;
      shifted = sum_r[out] >>> TAP_FRAC;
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
