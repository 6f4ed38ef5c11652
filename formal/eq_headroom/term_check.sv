module bcr_eq_term_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic     i_clk,
    input logic     i_keep,
    input cplx_t    i_x,
    input cplx_t    i_y,
    input ref_sym_t i_ref,
    input cplx_t    i_x_lag,
    input cplx_t    i_y_lag,
    input ref_sym_t i_ref_lag
);

  localparam int TERM_W = 2 * SYM_W + 3;
  localparam int WIDE_W = TERM_W + 2;
  localparam logic signed [WIDE_W-1:0] TERM_MAX = WIDE_W'(8 * (SYM_MAX + 1) * (SYM_MAX + 1));

  logic signed [TERM_W-1:0] term_re;
  logic signed [TERM_W-1:0] term_im;

  // the pipeline is two registers deep, so every output from cycle 2 on is reached
  logic [1:0] age_r = 2'd0;

  always_ff @(posedge i_clk) begin
    if (age_r != 2'd2) begin
      age_r <= age_r + 1'b1;
    end
  end

  bcr_eq_foe_term #(
      .TERM_W(TERM_W)
  ) u_dut (
      .i_clk    (i_clk),
      .i_keep   (i_keep),
      .i_x      (i_x),
      .i_y      (i_y),
      .i_ref    (i_ref),
      .i_x_lag  (i_x_lag),
      .i_y_lag  (i_y_lag),
      .i_ref_lag(i_ref_lag),
      .o_re     (term_re),
      .o_im     (term_im)
  );

  // a lag term is within the beat bound of the lag sums divided by LANES
  a_term_re :
  assert property (@(posedge i_clk) (age_r != 2'd2)
                   || ((WIDE_W'(term_re) <= TERM_MAX) && (WIDE_W'(term_re) >= -TERM_MAX)));
  a_term_im :
  assert property (@(posedge i_clk) (age_r != 2'd2)
                   || ((WIDE_W'(term_im) <= TERM_MAX) && (WIDE_W'(term_im) >= -TERM_MAX)));

endmodule
