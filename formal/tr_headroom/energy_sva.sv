module bcr_tr_energy_sva
  import bcr_tr_pkg::*;
#(
    parameter int STAGES = 4
) (
    input logic               i_clk,
    input logic [TR_ES_W-1:0] i_e     [TR_SPB + 2 * TR_D - 2],
    input logic [ TR_E_W-1:0] o_energy[               TR_SPB]
);

  localparam int LATENCY = STAGES;
  localparam int EXACT_W = TR_E_W + 2;

  typedef logic [EXACT_W-1:0] exact_t;

  // D samples of TR_ES_W bits must fit TR_E_W bits
  if (longint'(TR_D) * ((longint'(1) << TR_ES_W) - 1) > (longint'(1) << TR_E_W) - 1) begin : g_bad_width
    $error("bcr_tr_energy_sva: %0d samples overflow %0d bits", TR_D, TR_E_W);
  end

  // exact energy of every candidate, two bits wider than E
  exact_t exact[TR_SPB];
  logic known;

  always_comb begin
    for (int cand = 0; cand < TR_SPB; cand++) begin
      exact[cand] = '0;
      for (int k = 0; k < TR_D; k++) begin
        exact[cand] += exact_t'(i_e[cand+2*k]);
      end
    end
`ifdef FORMAL
    known = 1'b1;
`else
    known = 1'b1;
    for (int m = 0; m < TR_SPB + 2 * TR_D - 2; m++) begin
      known &= !$isunknown(i_e[m]);
    end
`endif
  end

  exact_t             exact_r[LATENCY][TR_SPB];
  // The trees have no reset. A random start state in simulation fills the checker's stages
  // too, so they are cleared once at time zero.
`ifdef FORMAL
  logic [LATENCY-1:0] known_r = '0;
`else
  logic [LATENCY-1:0] known_r;

  initial known_r = '0;
`endif

  always_ff @(posedge i_clk) begin
    exact_r[0] <= exact;
    for (int stage = 1; stage < LATENCY; stage++) begin
      exact_r[stage] <= exact_r[stage-1];
    end
    known_r <= {known_r[LATENCY-2:0], known};
  end

  // The proof checks one candidate, held in a register without reset so that its start value
  // is free, which covers each of them; simulation checks all. The candidate is picked by
  // comparison, because an index by the free value into these arrays gave the proof a false
  // failure, and an anyconst variable was read as a constant.
  logic ok;

`ifdef FORMAL
  logic [TR_SPB_SHIFT-1:0] pick;

  always_ff @(posedge i_clk) begin
    pick <= pick;
  end
`endif

  always_comb begin
    ok = 1'b1;
    for (int cand = 0; cand < TR_SPB; cand++) begin
`ifdef FORMAL
      if (pick == TR_SPB_SHIFT'(cand)) begin
        ok &= exact_t'(o_energy[cand]) == exact_r[LATENCY-1][cand];
      end
`else
      ok &= exact_t'(o_energy[cand]) == exact_r[LATENCY-1][cand];
`endif
    end
  end

  // every candidate's E is the exact sum of its D samples
  a_energy :
  assert property (@(posedge i_clk) !known_r[LATENCY-1] || ok);

endmodule
