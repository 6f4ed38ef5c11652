module bcr_tr_interp_coef
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter int CG_W   = 16,
    parameter int COPIES = 1
) (
    input logic i_clk,

    input logic [TR_PH_W-1:0] i_phase,
    input logic [ TR_G_W-1:0] i_gain,

    output logic signed [CG_W-1:0] o_cg[COPIES][TR_TAPS]
);

  // the scaled taps feed only the free lanes
  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int tap = 0; tap < TR_TAPS; tap++) begin
        o_cg[copy][tap] = '0;
      end
    end
  end

endmodule
