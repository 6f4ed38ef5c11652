module bcr_nco_rot
  import bcr_pkg::*;
(
    input  logic                    i_clk,
    input  cplx_t                   i_sym,
    input  logic signed [LUT_W-1:0] i_cos,
    input  logic signed [LUT_W-1:0] i_sin,
    output cplx_t                   o_sym
);

  localparam int TERM_W = SYM_W + LUT_W;
  localparam int SUM_W = TERM_W + 1;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 << (ROT_SHIFT - 1));

  logic signed [TERM_W-1:0] re;
  logic signed [TERM_W-1:0] im;
  logic signed [TERM_W-1:0] cos_ext;
  logic signed [TERM_W-1:0] sin_ext;
  logic signed [TERM_W-1:0] re_cos_r;
  logic signed [TERM_W-1:0] im_sin_r;
  logic signed [TERM_W-1:0] im_cos_r;
  logic signed [TERM_W-1:0] re_sin_r;
  logic signed [ SUM_W-1:0] re_sum;
  logic signed [ SUM_W-1:0] im_sum;

  // products of the multiply by cos - j sin
  assign re      = TERM_W'(i_sym.i);
  assign im      = TERM_W'(i_sym.q);
  assign cos_ext = TERM_W'(i_cos);
  assign sin_ext = TERM_W'(i_sin);

  always_ff @(posedge i_clk) begin
    re_cos_r <= re * cos_ext;
    im_sin_r <= im * sin_ext;
    im_cos_r <= im * cos_ext;
    re_sin_r <= re * sin_ext;
  end

  // sum, scale and saturate
  assign re_sum = SUM_W'(re_cos_r) + SUM_W'(im_sin_r) + ROUND;
  assign im_sum = SUM_W'(im_cos_r) - SUM_W'(re_sin_r) + ROUND;

  always_ff @(posedge i_clk) begin
    o_sym.i <= sym_t'(saturate(longint'(re_sum) >>> ROT_SHIFT, SYM_W));
    o_sym.q <= sym_t'(saturate(longint'(im_sum) >>> ROT_SHIFT, SYM_W));
  end

endmodule
