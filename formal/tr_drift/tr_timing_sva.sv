module bcr_tr_timing_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic      i_clk,
    input logic      i_rst_n,
    input logic      o_phase_valid,
    input tr_phase_t o_phase
);

  localparam logic signed [TR_PHI_W-1:0] SYMBOL = TR_PHI_W'(1 << TR_PHI_FRAC);

  // the drift of every beat within one symbol of the burst's first phase
  a_drift :
  assert property (@(posedge i_clk) !i_rst_n || !o_phase_valid
                   || (($signed(o_phase.drift) >= -SYMBOL) && ($signed(o_phase.drift) <= SYMBOL)));

endmodule
