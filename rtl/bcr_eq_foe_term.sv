module bcr_eq_foe_term
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int TERM_W = 2 * SYM_W + 3
) (
    input logic i_clk,

    // symbol k and symbol k-m of both polarizations
    input logic     i_keep,
    input cplx_t    i_x,
    input cplx_t    i_y,
    input ref_sym_t i_ref,
    input cplx_t    i_x_lag,
    input cplx_t    i_y_lag,
    input ref_sym_t i_ref_lag,

    // conj(delta_k(m)) (r_X,k conj(r_X,k-m) + r_Y,k conj(r_Y,k-m)), two cycles later
    output logic signed [TERM_W-1:0] o_re,
    output logic signed [TERM_W-1:0] o_im
);

  localparam int V_W = SYM_W + 2;

  typedef logic signed [2:0] weight_t;
  typedef logic signed [V_W-1:0] v_t;

  typedef struct packed {
    v_t q;
    v_t i;
  } v_cplx_t;

  // +1 when two reference bits agree, -1 otherwise
  function automatic weight_t agree(input logic a, input logic b);
    return (a == b) ? weight_t'(1) : weight_t'(-1);
  endfunction

  function automatic v_t scale(input logic signed [SYM_W-1:0] value, input weight_t weight);
    v_t wide;
    v_t scaled;
    wide = v_t'(value);
    case (weight)
      weight_t'(2): scaled = wide <<< 1;
      weight_t'(1): scaled = wide;
      weight_t'(-1): scaled = -wide;
      weight_t'(-2): scaled = -(wide <<< 1);
      default: scaled = '0;
    endcase
    return scaled;
  endfunction

  // delta from the reference bits, both parts in -2..2
  weight_t delta_re;
  weight_t delta_im;

  always_comb begin
    logic signed [3:0] twice_re;
    logic signed [3:0] twice_im;
    twice_re = agree(i_ref[0], i_ref_lag[0]) + agree(i_ref[1], i_ref_lag[1]) +
        agree(i_ref[2], i_ref_lag[2]) + agree(i_ref[3], i_ref_lag[3]);
    twice_im = agree(i_ref[1], i_ref_lag[0]) - agree(i_ref[0], i_ref_lag[1]) +
        agree(i_ref[3], i_ref_lag[2]) - agree(i_ref[2], i_ref_lag[3]);
    delta_re = i_keep ? weight_t'(twice_re >>> 1) : '0;
    delta_im = i_keep ? weight_t'(twice_im >>> 1) : '0;
  end

  // stage 1: conj(delta) r_k and the masked r_k-m
  v_cplx_t v_x_r;
  v_cplx_t v_y_r;
  cplx_t   lag_x_r;
  cplx_t   lag_y_r;

  always_ff @(posedge i_clk) begin
    v_x_r.i <= scale(i_x.i, delta_re) + scale(i_x.q, delta_im);
    v_x_r.q <= scale(i_x.q, delta_re) - scale(i_x.i, delta_im);
    v_y_r.i <= scale(i_y.i, delta_re) + scale(i_y.q, delta_im);
    v_y_r.q <= scale(i_y.q, delta_re) - scale(i_y.i, delta_im);
    lag_x_r <= i_keep ? i_x_lag : '0;
    lag_y_r <= i_keep ? i_y_lag : '0;
  end

  // stage 2: v conj(r_k-m) over both polarizations
  typedef logic signed [TERM_W-1:0] term_t;

  always_ff @(posedge i_clk) begin
    o_re <= term_t'(v_x_r.i) * term_t'(lag_x_r.i) + term_t'(v_x_r.q) * term_t'(lag_x_r.q)
        + term_t'(v_y_r.i) * term_t'(lag_y_r.i) + term_t'(v_y_r.q) * term_t'(lag_y_r.q);
    o_im <= term_t'(v_x_r.q) * term_t'(lag_x_r.i) - term_t'(v_x_r.i) * term_t'(lag_x_r.q)
        + term_t'(v_y_r.q) * term_t'(lag_y_r.i) - term_t'(v_y_r.i) * term_t'(lag_y_r.q);
  end

endmodule
