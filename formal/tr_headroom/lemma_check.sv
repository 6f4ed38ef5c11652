module bcr_tr_lemma_check
  import bcr_tr_pkg::*;
(
    input logic                                               i_clk,
    input logic [TR_SPB + 2 * TR_D - 3:2][$bits(tr_zc_t)-1:0] i_z,
    input logic [             TR_D - 2:0]                     i_re_keep,
    input logic [             TR_D - 2:0][               1:0] i_re_form,
    input logic [             TR_D - 2:0]                     i_re_neg,
    input logic [             TR_D - 2:0]                     i_im_keep,
    input logic [             TR_D - 2:0][               1:0] i_im_form,
    input logic [             TR_D - 2:0]                     i_im_neg,
    input logic [             TR_C_W-1:0]                     i_re_ones,
    input logic [             TR_C_W-1:0]                     i_im_ones
);

  // the ones rows are free too, since no lemma needs their count

  localparam int REACH = TR_SPB + 2 * TR_D - 2;
  localparam int TERMS = TR_D - 1;

  tr_zc_t                   z      [2:REACH-1];
  logic signed [TR_Z_W:0]   zs     [2:REACH-1];
  logic signed [TR_Z_W:0]   zd     [2:REACH-1];
  logic                     re_keep[    TERMS];
  logic        [       1:0] re_form[    TERMS];
  logic                     re_neg [    TERMS];
  logic                     im_keep[    TERMS];
  logic        [       1:0] im_form[    TERMS];
  logic                     im_neg [    TERMS];
  logic signed [TR_C_W-1:0] c_re   [   TR_SPB];
  logic signed [TR_C_W-1:0] c_im   [   TR_SPB];

  always_comb begin
    for (int m = 2; m < REACH; m++) begin
      z[m] = i_z[m];
      zs[m] = (TR_Z_W + 1)'(z[m].i) + (TR_Z_W + 1)'(z[m].q);
      zd[m] = (TR_Z_W + 1)'(z[m].i) - (TR_Z_W + 1)'(z[m].q);
    end
    for (int k = 0; k < TERMS; k++) begin
      re_keep[k] = i_re_keep[k];
      re_form[k] = i_re_form[k];
      re_neg[k]  = i_re_neg[k];
      im_keep[k] = i_im_keep[k];
      im_form[k] = i_im_form[k];
      im_neg[k]  = i_im_neg[k];
    end
  end

  // the squarers lie outside these proofs, held in reset with their outputs open
  bcr_tr_detect_corr u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (1'b0),
      .i_valid  (1'b0),
      .i_z      (z),
      .i_zs     (zs),
      .i_zd     (zd),
      .i_re_keep(re_keep),
      .i_re_form(re_form),
      .i_re_neg (re_neg),
      .i_im_keep(im_keep),
      .i_im_form(im_form),
      .i_im_neg (im_neg),
      .i_re_ones(i_re_ones),
      .i_im_ones(i_im_ones),
      .o_re     (c_re),
      .o_im     (c_im),
      .o_p      ()
  );

endmodule

bind bcr_tr_detect_corr bcr_tr_rows_sva u_rows_sva (
    .i_clk    (i_clk),
    .i_z      (i_z),
    .i_re_keep(i_re_keep),
    .i_re_form(i_re_form),
    .i_re_neg (i_re_neg),
    .i_im_keep(i_im_keep),
    .i_im_form(i_im_form),
    .i_im_neg (i_im_neg),
    .i_re_ones(i_re_ones),
    .i_im_ones(i_im_ones)
);

bind bcr_tr_detect_sum bcr_tr_sum_sva #(
    .W       (W),
    .ROWS    (ROWS),
    .LEVELS_A(LEVELS_A),
    .LEVELS  (LEVELS)
) u_sum_sva (
    .i_clk (i_clk),
    .i_rows(i_rows),
    .o_sum (o_sum)
);
