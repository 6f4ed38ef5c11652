module bcr_nco_rot
  import bcr_pkg::*;
(
    input  logic                    i_clk,
    input  cplx_t                   i_sym,
    input  logic signed [LUT_W-1:0] i_cos,
    input  logic signed [LUT_W-1:0] i_sin,
    output cplx_t                   o_sym
);

  localparam int SUM_W = SYM_W + LUT_W + 1;
  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(1 << (ROT_SHIFT - 1));
  localparam logic signed [SUM_W-1:0] OUT_MAX = SUM_W'(SYM_MAX);
  localparam logic signed [SUM_W-1:0] OUT_MIN = SUM_W'(SYM_MIN);

  function automatic sym_t saturate(input logic signed [SUM_W-1:0] value);
    if (value > OUT_MAX) begin
      return sym_t'(OUT_MAX);
    end
    if (value < OUT_MIN) begin
      return sym_t'(OUT_MIN);
    end
    return sym_t'(value);
  endfunction

  logic signed [SUM_W-1:0] re;
  logic signed [SUM_W-1:0] im;
  logic signed [SUM_W-1:0] cos_ext;
  logic signed [SUM_W-1:0] sin_ext;
  logic signed [SUM_W-1:0] re_r;
  logic signed [SUM_W-1:0] im_r;

  // multiply by cos - j sin
  assign re      = SUM_W'(i_sym.i);
  assign im      = SUM_W'(i_sym.q);
  assign cos_ext = SUM_W'(i_cos);
  assign sin_ext = SUM_W'(i_sin);

  always_ff @(posedge i_clk) begin
    re_r <= re * cos_ext + im * sin_ext + ROUND;
    im_r <= im * cos_ext - re * sin_ext + ROUND;
  end

  // scale and saturate
  always_ff @(posedge i_clk) begin
    o_sym.i <= saturate(re_r >>> ROT_SHIFT);
    o_sym.q <= saturate(im_r >>> ROT_SHIFT);
  end

endmodule
