module bcr_eq_gj_row
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int COPIES = 4
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_mul_en,
    input  logic                   i_sub_en,
    input  gj_m_t                  i_pivot,
    input  gj_m_t     [COPIES-1:0] i_col,
    input  gj_m_t     [DIM:0]      i_pivot_row,
    input  gj_m_t     [DIM:0]      i_row,
    output gj_m_t     [DIM:0]      o_row
);

  typedef logic signed [GJ_PROD_W-1:0] prod_t;

  localparam int DIFF_MAG_W = GJ_PROD_W - 1;
  localparam int LOW_W = GJ_W / 2;
  localparam int HIGH_W = GJ_W - LOW_W;
  localparam int PART_W = GJ_W + HIGH_W + 1;

  typedef logic signed [PART_W-1:0] part_t;

  // Lane l of a row holds stored column l, and lane DIM the diagonal entry that the in-place
  // store keeps aside. Lane 0 is the pivot column: its own entry there is taken as zero, the
  // pivot row gives its aside entry, and the aside lane takes no second product.
  function automatic int bit_length(input logic [DIFF_MAG_W-1:0] value);
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < DIFF_MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  // The two products are taken in halves of the shared factor, so that each cycle holds a
  // GJ_W x GJ_W/2 multiply and the full carry-propagate add falls in the next stage.
  function automatic part_t low_part(input logic [LOW_W-1:0] low, input gj_m_t value);
    return part_t'(signed'({1'b0, low})) * part_t'(value);
  endfunction

  function automatic part_t high_part(input logic signed [HIGH_W-1:0] high, input gj_m_t value);
    return part_t'(high) * part_t'(value);
  endfunction

  // lanes served by each copy of the row's pivot-column entry
  function automatic int copy_of(input int lane);
    return lane * COPIES / (DIM + 1);
  endfunction

  // products
  part_t a_low_r[DIM+1];
  part_t a_high_r[DIM+1];
  part_t b_low_r[DIM+1];
  part_t b_high_r[DIM+1];
  gj_m_t a_operand[DIM+1];
  gj_m_t b_operand[DIM+1];

  always_comb begin
    for (int l = 0; l <= DIM; l++) begin
      a_operand[l] = (l == 0) ? '0 : i_row[l];
      if (l == 0) begin
        b_operand[l] = i_pivot_row[DIM];
      end else if (l == DIM) begin
        b_operand[l] = '0;
      end else begin
        b_operand[l] = i_pivot_row[l];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_mul_en) begin
      for (int l = 0; l <= DIM; l++) begin
        a_low_r[l]  <= low_part(i_pivot[LOW_W-1:0], a_operand[l]);
        a_high_r[l] <= high_part(i_pivot[GJ_W-1:LOW_W], a_operand[l]);
        b_low_r[l]  <= low_part(i_col[copy_of(l)][LOW_W-1:0], b_operand[l]);
        b_high_r[l] <= high_part(i_col[copy_of(l)][GJ_W-1:LOW_W], b_operand[l]);
      end
    end
  end

  prod_t prod_a[DIM+1];
  prod_t prod_b[DIM+1];

  always_comb begin
    for (int l = 0; l <= DIM; l++) begin
      prod_a[l] = (prod_t'(a_high_r[l]) <<< LOW_W) + prod_t'(a_low_r[l]);
      prod_b[l] = (prod_t'(b_high_r[l]) <<< LOW_W) + prod_t'(b_low_r[l]);
    end
  end

  // difference and row magnitude
  // Each bit of the magnitude is the XOR of two neighbouring bits of the difference, not of
  // the bit and the sign. The highest set bit, all that the shift reads, is the same, and the
  // sign bit then drives no wide fan-out behind the adder.
  prod_t              diff_r[DIM+1];
  logic  [DIFF_MAG_W-1:0]  mag_or_r;
  prod_t              diff[DIM+1];
  logic  [DIFF_MAG_W-1:0]  mag_or;

  always_comb begin
    mag_or = '0;
    for (int l = 0; l <= DIM; l++) begin
      diff[l] = (prod_t'(a_high_r[l]) <<< LOW_W) + prod_t'(a_low_r[l]) -
          (prod_t'(b_high_r[l]) <<< LOW_W) - prod_t'(b_low_r[l]);
      mag_or  = mag_or | (diff[l][DIFF_MAG_W-1:0] ^ diff[l][DIFF_MAG_W:1]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sub_en) begin
      for (int l = 0; l <= DIM; l++) begin
        diff_r[l] <= diff[l];
      end
      mag_or_r <= mag_or;
    end
  end

  // leading-sign shift to GJ_W bits
  logic [GJ_SHIFT_W-1:0] row_nb;

  assign row_nb = GJ_SHIFT_W'(bit_length(mag_or_r));

  always_comb begin
    for (int l = 0; l <= DIM; l++) begin
      o_row[l] = gj_m_t'($signed({diff_r[l], {(GJ_W - 1) {1'b0}}}) >>> row_nb);
    end
  end

  // checks
  localparam int WIDE_W = GJ_PROD_W + GJ_W - 1;

  logic [DIM:0] diff_fits;
  logic [DIM:0] norm_fits;
  logic signed [GJ_PROD_W:0] diff_wide;
  logic signed [WIDE_W-1:0] norm_wide;

  always_comb begin
    for (int l = 0; l <= DIM; l++) begin
      diff_wide = {prod_a[l][GJ_PROD_W-1], prod_a[l]} - {prod_b[l][GJ_PROD_W-1], prod_b[l]};
      diff_fits[l] = (diff_wide[GJ_PROD_W] == diff_wide[GJ_PROD_W-1]);
      norm_wide = $signed({diff_r[l], {(GJ_W - 1) {1'b0}}}) >>> row_nb;
      norm_fits[l] = (norm_wide == WIDE_W'(o_row[l]));
    end
  end

  property p_col_copies;
    @(posedge i_clk) disable iff (!i_rst_n) i_mul_en |-> i_col == {COPIES{i_row[0]}};
  endproperty

  property p_product_headroom;
    @(posedge i_clk) disable iff (!i_rst_n) i_sub_en |-> &diff_fits;
  endproperty

  property p_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_sub_en |=> &norm_fits && (int'(row_nb) < GJ_PROD_W);
  endproperty

  a_col_copies :
  assert property (p_col_copies);
  a_product_headroom :
  assert property (p_product_headroom);
  a_shift_range :
  assert property (p_shift_range);

endmodule
