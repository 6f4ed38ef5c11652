module bcr_tr_interp_lane
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter int CG_W  = 16,
    parameter int PARTS = 4
) (
    input logic i_clk,

    // samples w[sh + 2i + t] of I and Q of X and Y, and the scaled taps
    input sym_t                   i_sym[  PARTS][TR_TAPS],
    input logic signed [CG_W-1:0] i_cg [TR_TAPS],

    // three cycles later
    output sym_t [PARTS-1:0] o_y
);

  localparam int PAIRS = TR_TAPS / 2;
  localparam int PAIR_W = CG_W + SYM_W + 1;
  localparam int SUM_W = PAIR_W + $clog2(PAIRS) + 1;
  localparam logic signed [SUM_W-1:0] HALF_LSB = SUM_W'(1) <<< (TR_COEF_FRAC - 1);

  // products by pairs of taps
  logic signed [PAIR_W-1:0] pair  [PARTS][PAIRS];
  logic signed [PAIR_W-1:0] pair_r[PARTS][PAIRS];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      for (int index = 0; index < PAIRS; index++) begin
        pair[part][index] = PAIR_W'(i_cg[2*index]) * PAIR_W'(i_sym[part][2*index])
            + PAIR_W'(i_cg[2*index+1]) * PAIR_W'(i_sym[part][2*index+1]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= pair;
  end

  // The pairs and the rounding half are written as one sum, which synthesis builds as one
  // carry-save tree with a single carry-propagate add at its end.
  logic signed [SUM_W-1:0] sum  [PARTS];
  logic signed [SUM_W-1:0] sum_r[PARTS];

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      sum[part] = HALF_LSB;
      for (int index = 0; index < PAIRS; index++) begin
        sum[part] += SUM_W'(pair_r[part][index]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    sum_r <= sum;
  end

  // scale and saturate
  sym_t [PARTS-1:0] y;
  sym_t [PARTS-1:0] y_r;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      logic signed [SUM_W-1:0] shifted;
      shifted = sum_r[part] >>> TR_COEF_FRAC;
      if (shifted[SUM_W-1:SYM_W-1] == '0 || shifted[SUM_W-1:SYM_W-1] == '1) begin
        y[part] = shifted[SYM_W-1:0];
      end else begin
        y[part] = {shifted[SUM_W-1], {(SYM_W - 1) {~shifted[SUM_W-1]}}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    y_r <= y;
  end

  assign o_y = y_r;

endmodule
