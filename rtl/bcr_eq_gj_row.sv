module bcr_eq_gj_row
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_mul_en,
    input  logic                   i_sub_en,
    input  gj_m_t                  i_pivot,
    input  gj_m_t     [DIM:0]      i_pivot_row,
    input  gj_m_t     [DIM:0]      i_row,
    output gj_m_t     [DIM:0]      o_row
);

  typedef logic signed [GJ_PROD_W-1:0] prod_t;

  localparam int DIFF_MAG_W = GJ_PROD_W - 1;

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

  // products
  prod_t prod_a_r[DIM+1];
  prod_t prod_b_r[DIM+1];

  always_ff @(posedge i_clk) begin
    if (i_mul_en) begin
      for (int l = 0; l <= DIM; l++) begin
        if (l == 0) begin
          prod_a_r[l] <= '0;
        end else begin
          prod_a_r[l] <= prod_t'(i_pivot) * prod_t'(i_row[l]);
        end
        if (l == 0) begin
          prod_b_r[l] <= prod_t'(i_row[0]) * prod_t'(i_pivot_row[DIM]);
        end else if (l == DIM) begin
          prod_b_r[l] <= '0;
        end else begin
          prod_b_r[l] <= prod_t'(i_row[0]) * prod_t'(i_pivot_row[l]);
        end
      end
    end
  end

  // difference and row magnitude
  prod_t              diff_r[DIM+1];
  logic  [DIFF_MAG_W-1:0]  mag_or_r;
  prod_t              diff[DIM+1];
  logic  [DIFF_MAG_W-1:0]  mag_or;

  always_comb begin
    mag_or = '0;
    for (int l = 0; l <= DIM; l++) begin
      diff[l] = prod_a_r[l] - prod_b_r[l];
      mag_or  = mag_or | (diff[l][DIFF_MAG_W-1:0] ^ {DIFF_MAG_W{diff[l][DIFF_MAG_W]}});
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
      diff_wide = {prod_a_r[l][GJ_PROD_W-1], prod_a_r[l]} - {prod_b_r[l][GJ_PROD_W-1], prod_b_r[l]};
      diff_fits[l] = (diff_wide[GJ_PROD_W] == diff_wide[GJ_PROD_W-1]);
      norm_wide = $signed({diff_r[l], {(GJ_W - 1) {1'b0}}}) >>> row_nb;
      norm_fits[l] = (norm_wide == WIDE_W'(o_row[l]));
    end
  end

  property p_product_headroom;
    @(posedge i_clk) disable iff (!i_rst_n) i_sub_en |-> &diff_fits;
  endproperty

  property p_shift_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_sub_en |=> &norm_fits && (int'(row_nb) < GJ_PROD_W);
  endproperty

  a_product_headroom :
  assert property (p_product_headroom);
  a_shift_range :
  assert property (p_shift_range);

endmodule
