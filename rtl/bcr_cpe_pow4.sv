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
    u_re_r <= sq_t'(saturate(longint'(sq_re), SQ_W));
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

endmodule
