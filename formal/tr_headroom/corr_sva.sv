module bcr_tr_corr_sva
  import bcr_tr_pkg::*;
(
    input logic                     i_clk,
    input tr_zc_t                   i_z      [2:TR_SPB + 2 * TR_D - 3],
    input logic                     i_re_keep[               TR_D - 1],
    input logic        [       1:0] i_re_form[               TR_D - 1],
    input logic                     i_re_neg [               TR_D - 1],
    input logic                     i_im_keep[               TR_D - 1],
    input logic        [       1:0] i_im_form[               TR_D - 1],
    input logic                     i_im_neg [               TR_D - 1],
    input logic        [TR_C_W-1:0] i_re_ones,
    input logic        [TR_C_W-1:0] i_im_ones,
    input logic signed [TR_C_W-1:0] o_re     [                 TR_SPB],
    input logic signed [TR_C_W-1:0] o_im     [                 TR_SPB]
);

  localparam int TERMS = TR_D - 1;
  localparam int LATENCY = 2;
  localparam int EXACT_W = TR_C_W + 2;

  typedef logic signed [EXACT_W-1:0] exact_t;

  // a term is at most 2^TR_Z_W in magnitude, so D - 1 of them must fit TR_C_W signed bits
  if (longint'(TERMS) << TR_Z_W > (longint'(1) << (TR_C_W - 1)) - 1) begin : g_bad_width
    $error("bcr_tr_corr_sva: %0d terms of 2^%0d overflow %0d bits", TERMS, TR_Z_W, TR_C_W);
  end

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

  // exact sums of every candidate, two bits wider than C, and the negations the ones rows
  // complete
  exact_t re_exact[TR_SPB];
  exact_t im_exact[TR_SPB];
  int   re_negs;
  int   im_negs;
  logic ones_match;
  logic known;

  always_comb begin
    re_negs = 0;
    im_negs = 0;
    for (int k = 0; k < TERMS; k++) begin
      re_negs += int'(i_re_neg[k]);
      im_negs += int'(i_im_neg[k]);
    end
    ones_match = (int'(i_re_ones) == re_negs) && (int'(i_im_ones) == im_negs);
    for (int cand = 0; cand < TR_SPB; cand++) begin
      re_exact[cand] = '0;
      im_exact[cand] = '0;
      for (int k = 1; k <= TERMS; k++) begin
        re_exact[cand] += term(i_z[cand+2*k], i_re_keep[k-1], i_re_form[k-1], i_re_neg[k-1]);
        im_exact[cand] += term(i_z[cand+2*k], i_im_keep[k-1], i_im_form[k-1], i_im_neg[k-1]);
      end
    end
`ifdef FORMAL
    known = 1'b1;
`else
    known = !$isunknown({i_re_ones, i_im_ones});
    for (int m = 2; m < TR_SPB + 2 * TR_D - 2; m++) begin
      known &= !$isunknown(i_z[m]);
    end
    for (int k = 0; k < TERMS; k++) begin
      known &= !$isunknown({i_re_keep[k], i_re_form[k], i_re_neg[k]});
      known &= !$isunknown({i_im_keep[k], i_im_form[k], i_im_neg[k]});
    end
    known &= ones_match;
`endif
  end

  // the same sums at the outputs, LATENCY cycles later
  exact_t             re_exact_r[LATENCY][TR_SPB];
  exact_t             im_exact_r[LATENCY][TR_SPB];
  // The trees have no reset. A random start state in simulation fills the checker's stages
  // too, so they are cleared once at time zero, and the weights are checked from the fourth
  // cycle on, after the unit's reset.
`ifdef FORMAL
  logic [LATENCY-1:0] known_r = '0;
`else
  logic [LATENCY-1:0] known_r;
  logic [        1:0] age_r;

  initial begin
    known_r = '0;
    age_r   = '0;
  end

  always_ff @(posedge i_clk) begin
    if (age_r != 2'd3) begin
      age_r <= age_r + 1'b1;
    end
  end
`endif

  always_ff @(posedge i_clk) begin
    re_exact_r[0] <= re_exact;
    im_exact_r[0] <= im_exact;
    for (int stage = 1; stage < LATENCY; stage++) begin
      re_exact_r[stage] <= re_exact_r[stage-1];
      im_exact_r[stage] <= im_exact_r[stage-1];
    end
    known_r <= {known_r[LATENCY-2:0], known};
  end

  // The proof checks one candidate, held in a register without reset so that its start value
  // is free, which covers each of them; simulation checks all. The candidate is picked by
  // comparison, because an index by the free value into these arrays gave the proof a false
  // failure, and an anyconst variable was read as a constant.
  logic re_ok;
  logic im_ok;

`ifdef FORMAL
  logic [TR_SPB_SHIFT-1:0] pick;

  always_ff @(posedge i_clk) begin
    pick <= pick;
  end
`endif

  always_comb begin
    re_ok = 1'b1;
    im_ok = 1'b1;
    for (int cand = 0; cand < TR_SPB; cand++) begin
`ifdef FORMAL
      if (pick == TR_SPB_SHIFT'(cand)) begin
        re_ok &= exact_t'(o_re[cand]) == re_exact_r[LATENCY-1][cand];
        im_ok &= exact_t'(o_im[cand]) == im_exact_r[LATENCY-1][cand];
      end
`else
      re_ok &= exact_t'(o_re[cand]) == re_exact_r[LATENCY-1][cand];
      im_ok &= exact_t'(o_im[cand]) == im_exact_r[LATENCY-1][cand];
`endif
    end
  end

  // Every ones row counts the negated terms of its tree. The proof assumes it of its free
  // weights, simulation checks it.
`ifdef FORMAL
  always_comb begin
    assume (ones_match);
  end
`else
  a_corr_ones :
  assert property (@(posedge i_clk) (age_r != 2'd3) || ones_match);
`endif

  // every candidate's C is the exact sum of its terms, so neither part wraps
  a_corr_re :
  assert property (@(posedge i_clk) !known_r[LATENCY-1] || re_ok);
  a_corr_im :
  assert property (@(posedge i_clk) !known_r[LATENCY-1] || im_ok);

endmodule
