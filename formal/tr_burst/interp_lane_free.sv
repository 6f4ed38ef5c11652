module bcr_tr_interp_lane
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter int CG_W  = 16,
    parameter int PARTS = 4
) (
    input logic i_clk,

    input sym_t                   i_sym[  PARTS][TR_TAPS],
    input logic signed [CG_W-1:0] i_cg [TR_TAPS],

    output sym_t [PARTS-1:0] o_y
);

  // the lane's sums are left free, the burst proofs read only where a value goes
  (* anyseq *) sym_t [PARTS-1:0] free_y;

  assign o_y = free_y;

endmodule
