module bcr_cpe_pow4
  import bcr_pkg::*;
(
    input  logic  i_clk,
    input  cplx_t i_sym,
    output zc_t   o_z
);

  localparam int SQ_PROD_W = 2 * SYM_W + 2;
  localparam int Z_PROD_W = 2 * SQ_W + 2;
  localparam logic signed [SQ_PROD_W-1:0] SQ_ROUND = SQ_PROD_W'(1 << (SQ_SHIFT - 1));
  localparam logic signed [Z_PROD_W-1:0] Z_ROUND = Z_PROD_W'(1 << (Z_SHIFT - 1));

  // reach of the first squaring, |a^2 - b^2| <= 2^18 and 2ab >= -2 * 512 * 511
  localparam int SQ_RE_MAX = 1 << (2 * (SYM_W - 1) - SQ_SHIFT);
  localparam int SQ_IM_MIN = (SYM_MIN * SYM_MAX * 2 + (1 << (SQ_SHIFT - 1))) >>> SQ_SHIFT;

  typedef logic signed [SQ_W-1:0] sq_t;

  logic signed [SQ_PROD_W-1:0] a;
  logic signed [SQ_PROD_W-1:0] b;
  logic signed [SQ_PROD_W-1:0] sq_re;
  logic signed [SQ_PROD_W-1:0] sq_im;
  sq_t                         u_re_r;
  sq_t                         u_im_r;
  logic signed [ Z_PROD_W-1:0] u_re;
  logic signed [ Z_PROD_W-1:0] u_im;
  logic signed [ Z_PROD_W-1:0] z_re;
  logic signed [ Z_PROD_W-1:0] z_im;

  // first squaring
  assign a     = SQ_PROD_W'(i_sym.i);
  assign b     = SQ_PROD_W'(i_sym.q);
  assign sq_re = (a * a - b * b + SQ_ROUND) >>> SQ_SHIFT;
  assign sq_im = (((a * b) <<< 1) + SQ_ROUND) >>> SQ_SHIFT;

  always_ff @(posedge i_clk) begin
    u_re_r <= sq_t'(sq_re);
    u_im_r <= sq_t'(saturate(longint'(sq_im), SQ_W));
  end

  // second squaring
  assign u_re = Z_PROD_W'(u_re_r);
  assign u_im = Z_PROD_W'(u_im_r);
  assign z_re = (u_re * u_re - u_im * u_im + Z_ROUND) >>> Z_SHIFT;
  assign z_im = (((u_re * u_im) <<< 1) + Z_ROUND) >>> Z_SHIFT;

  always_ff @(posedge i_clk) begin
    o_z.i <= z_t'(saturate(longint'(z_re), Z_W));
    o_z.q <= z_t'(saturate(longint'(z_im), Z_W));
  end

  // checks
  initial begin
    assert (SQ_RE_MAX < (1 << (SQ_W - 1)) && SQ_IM_MIN > -(1 << (SQ_W - 1)))
    else $error("bcr_cpe_pow4: the first squaring needs its saturation back");
  end

  // The real part of the first squaring cannot leave SQ_W bits, so it is not saturated, and
  // the imaginary part saturates only upwards, at a = b = SYM_MIN.
  property p_sq_reach;
    @(posedge i_clk) !$isunknown(i_sym) |->
        (int'(sq_re) <= SQ_RE_MAX && int'(sq_re) >= -SQ_RE_MAX && int'(sq_im) >= SQ_IM_MIN);
  endproperty

  a_sq_reach :
  assert property (p_sq_reach);

endmodule
