module bcr_tr_detect_corr
  import bcr_tr_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  tr_zc_t                   i_z      [2:TR_SPB + 2 * TR_D - 3],
    input  logic signed [  TR_Z_W:0] i_zs     [2:TR_SPB + 2 * TR_D - 3],
    input  logic signed [  TR_Z_W:0] i_zd     [2:TR_SPB + 2 * TR_D - 3],
    input  logic                     i_re_keep[               TR_D - 1],
    input  logic        [       1:0] i_re_form[               TR_D - 1],
    input  logic                     i_re_neg [               TR_D - 1],
    input  logic                     i_im_keep[               TR_D - 1],
    input  logic        [       1:0] i_im_form[               TR_D - 1],
    input  logic                     i_im_neg [               TR_D - 1],
    input  logic        [TR_C_W-1:0] i_re_ones,
    input  logic        [TR_C_W-1:0] i_im_ones,
    output logic signed [TR_C_W-1:0] o_re     [                 TR_SPB],
    output logic signed [TR_C_W-1:0] o_im     [                 TR_SPB],
    output logic        [TR_MET_W-1:0] o_p    [                 TR_SPB]
);

  localparam int REACH = TR_SPB + 2 * TR_D - 2;
  localparam int TERMS = TR_D - 1;
  localparam int TERM_W = TR_Z_W + 1;


  // Forms of each sample, shared by every candidate: 2 Re Z, 2 Im Z, Re Z + Im Z, Re Z - Im Z.
  // The sum and the difference come formed, and registered, with Z.
  logic [3:0][TERM_W-1:0] form[2:REACH-1];

  always_comb begin
    for (int m = 2; m < REACH; m++) begin
      form[m][0] = {i_z[m].i, 1'b0};
      form[m][1] = {i_z[m].q, 1'b0};
      form[m][2] = i_zs[m];
      form[m][3] = i_zd[m];
    end
  end

  // Each candidate selects and negates the forms of its own samples, so that a layout of the
  // candidate apart has a port for every shared form rather than for every one of its rows.
  for (genvar cand = 0; cand < TR_SPB; cand++) begin : g_cand
    logic [3:0][TERM_W-1:0] cand_form[TERMS];

    always_comb begin
      for (int k = 1; k <= TERMS; k++) begin
        cand_form[k-1] = form[cand+2*k];
      end
    end

    bcr_tr_detect_cand u_cand (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_valid  (i_valid),
        .i_form   (cand_form),
        .i_re_keep(i_re_keep),
        .i_re_form(i_re_form),
        .i_re_neg (i_re_neg),
        .i_im_keep(i_im_keep),
        .i_im_form(i_im_form),
        .i_im_neg (i_im_neg),
        .i_re_ones(i_re_ones),
        .i_im_ones(i_im_ones),
        .o_re     (o_re[cand]),
        .o_im     (o_im[cand]),
        .o_p      (o_p[cand])
    );
  end

endmodule
