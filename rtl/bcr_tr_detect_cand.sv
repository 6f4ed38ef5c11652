module bcr_tr_detect_cand
  import bcr_tr_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_valid,
    input  logic                     [3:0][TR_Z_W:0] i_form   [TR_D - 1],
    input  logic                                  i_re_keep[TR_D - 1],
    input  logic                     [       1:0] i_re_form[TR_D - 1],
    input  logic                                  i_re_neg [TR_D - 1],
    input  logic                                  i_im_keep[TR_D - 1],
    input  logic                     [       1:0] i_im_form[TR_D - 1],
    input  logic                                  i_im_neg [TR_D - 1],
    input  logic                     [TR_C_W-1:0] i_re_ones,
    input  logic                     [TR_C_W-1:0] i_im_ones,
    output logic signed              [TR_C_W-1:0] o_re,
    output logic signed              [TR_C_W-1:0] o_im,
    output logic                     [TR_MET_W-1:0] o_p
);

  localparam int TERMS = TR_D - 1;
  localparam int TERM_W = TR_Z_W + 1;
  localparam int ROWS = TERMS + 1;

  typedef logic signed [TERM_W-1:0] term_t;

  // A negated term enters as its complement, and the ones that complete the negations come in
  // as one more row.
  logic [TR_C_W-1:0] re_rows[ROWS];
  logic [TR_C_W-1:0] im_rows[ROWS];

  always_comb begin
    term_t re_term;
    term_t im_term;
    for (int k = 1; k <= TERMS; k++) begin
      re_term = ({TERM_W{i_re_keep[k-1]}} & i_form[k-1][i_re_form[k-1]]) ^ {TERM_W{i_re_neg[k-1]}};
      im_term = ({TERM_W{i_im_keep[k-1]}} & i_form[k-1][i_im_form[k-1]]) ^ {TERM_W{i_im_neg[k-1]}};
      re_rows[k-1] = TR_C_W'(re_term);
      im_rows[k-1] = TR_C_W'(im_term);
    end
    re_rows[TERMS] = i_re_ones;
    im_rows[TERMS] = i_im_ones;
  end

  bcr_tr_detect_sum #(
      .W   (TR_C_W),
      .ROWS(ROWS)
  ) u_re (
      .i_clk (i_clk),
      .i_rows(re_rows),
      .o_sum (o_re)
  );

  bcr_tr_detect_sum #(
      .W   (TR_C_W),
      .ROWS(ROWS)
  ) u_im (
      .i_clk (i_clk),
      .i_rows(im_rows),
      .o_sum (o_im)
  );

  bcr_tr_detect_square u_square (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_re   (o_re),
      .i_im   (o_im),
      .o_p    (o_p)
  );

endmodule
