module bcr_tr_detect_corr
  import bcr_tr_pkg::*;
(
    input  logic                     i_clk,
    input  tr_zc_t                   i_z      [2:TR_SPB + 2 * TR_D - 3],
    input  logic                     i_re_keep[               TR_D - 1],
    input  logic        [       1:0] i_re_form[               TR_D - 1],
    input  logic                     i_re_neg [               TR_D - 1],
    input  logic                     i_im_keep[               TR_D - 1],
    input  logic        [       1:0] i_im_form[               TR_D - 1],
    input  logic                     i_im_neg [               TR_D - 1],
    input  logic        [TR_C_W-1:0] i_re_ones,
    input  logic        [TR_C_W-1:0] i_im_ones,
    output logic signed [TR_C_W-1:0] o_re     [                 TR_SPB],
    output logic signed [TR_C_W-1:0] o_im     [                 TR_SPB]
);

  localparam int REACH = TR_SPB + 2 * TR_D - 2;
  localparam int TERMS = TR_D - 1;
  localparam int TERM_W = TR_Z_W + 1;
  localparam int ROWS = TERMS + 1;

  typedef logic signed [TERM_W-1:0] term_t;

  // forms of each sample, shared by every candidate: 2 Re Z, 2 Im Z, Re Z + Im Z, Re Z - Im Z
  term_t form[2:REACH-1][4];

  always_comb begin
    for (int m = 2; m < REACH; m++) begin
      form[m][0] = {i_z[m].i, 1'b0};
      form[m][1] = {i_z[m].q, 1'b0};
      form[m][2] = term_t'(i_z[m].i) + term_t'(i_z[m].q);
      form[m][3] = term_t'(i_z[m].i) - term_t'(i_z[m].q);
    end
  end

  // One tree per candidate and part. A negated term enters as its complement, and the ones that
  // complete the negations come in as one more row.
  for (genvar cand = 0; cand < TR_SPB; cand++) begin : g_cand
    logic [TR_C_W-1:0] re_rows[ROWS];
    logic [TR_C_W-1:0] im_rows[ROWS];

    always_comb begin
      term_t re_term;
      term_t im_term;
      for (int k = 1; k <= TERMS; k++) begin
        re_term = ({TERM_W{i_re_keep[k-1]}} & form[cand+2*k][i_re_form[k-1]])
            ^ {TERM_W{i_re_neg[k-1]}};
        im_term = ({TERM_W{i_im_keep[k-1]}} & form[cand+2*k][i_im_form[k-1]])
            ^ {TERM_W{i_im_neg[k-1]}};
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
        .o_sum (o_re[cand])
    );

    bcr_tr_detect_sum #(
        .W   (TR_C_W),
        .ROWS(ROWS)
    ) u_im (
        .i_clk (i_clk),
        .i_rows(im_rows),
        .o_sum (o_im[cand])
    );
  end

endmodule
