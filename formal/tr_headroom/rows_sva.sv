module bcr_tr_rows_sva
  import bcr_tr_pkg::*;
(
    input logic                i_clk,
    input tr_zc_t              i_z      [2:TR_SPB + 2 * TR_D - 3],
    input logic                i_re_keep[               TR_D - 1],
    input logic   [       1:0] i_re_form[               TR_D - 1],
    input logic                i_re_neg [               TR_D - 1],
    input logic                i_im_keep[               TR_D - 1],
    input logic   [       1:0] i_im_form[               TR_D - 1],
    input logic                i_im_neg [               TR_D - 1],
    input logic   [TR_C_W-1:0] i_re_ones,
    input logic   [TR_C_W-1:0] i_im_ones
);

  // the rows are read by name from the unit

  localparam int TERMS = TR_D - 1;
  localparam int EXACT_W = TR_C_W + 2;

  typedef logic signed [EXACT_W-1:0] exact_t;

  function automatic exact_t form_of(input tr_zc_t z, input logic [1:0] form);
    case (form)
      2'd0: return exact_t'(z.i) + exact_t'(z.i);
      2'd1: return exact_t'(z.q) + exact_t'(z.q);
      2'd2: return exact_t'(z.i) + exact_t'(z.q);
      default: return exact_t'(z.i) - exact_t'(z.q);
    endcase
  endfunction

  function automatic exact_t term(input tr_zc_t z, input logic keep, input logic [1:0] form,
                                  input logic neg);
    if (!keep) begin
      return '0;
    end
    return neg ? -form_of(z, form) : form_of(z, form);
  endfunction

  localparam exact_t BOUND = exact_t'(longint'(1) << TR_Z_W);

  for (genvar cand = 0; cand < TR_SPB; cand++) begin : g_check
    logic re_ok;
    logic im_ok;
    logic ones_ok;
    logic range_ok;

    always_comb begin
      exact_t re_term;
      exact_t im_term;
      re_ok    = 1'b1;
      im_ok    = 1'b1;
      range_ok = 1'b1;
      for (int k = 1; k <= TERMS; k++) begin
        re_term = term(i_z[cand+2*k], i_re_keep[k-1], i_re_form[k-1], i_re_neg[k-1]);
        im_term = term(i_z[cand+2*k], i_im_keep[k-1], i_im_form[k-1], i_im_neg[k-1]);
        re_ok &= TR_C_W'(g_cand[cand].u_cand.re_rows[k-1] + TR_C_W'(i_re_neg[k-1]))
            == TR_C_W'(re_term);
        im_ok &= TR_C_W'(g_cand[cand].u_cand.im_rows[k-1] + TR_C_W'(i_im_neg[k-1]))
            == TR_C_W'(im_term);
        range_ok &= (re_term >= -BOUND) && (re_term <= BOUND);
        range_ok &= (im_term >= -BOUND) && (im_term <= BOUND);
      end
      ones_ok = (g_cand[cand].u_cand.re_rows[TERMS] == i_re_ones)
          && (g_cand[cand].u_cand.im_rows[TERMS] == i_im_ones);
    end

    a_rows_re :
    assert property (@(posedge i_clk) re_ok);
    a_rows_im :
    assert property (@(posedge i_clk) im_ok);
    a_rows_ones :
    assert property (@(posedge i_clk) ones_ok);
    a_rows_range :
    assert property (@(posedge i_clk) range_ok);
  end

endmodule
