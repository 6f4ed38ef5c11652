module bcr_tr_timing_gain
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter int PIPE = 9
) (
    input  logic                  i_clk,
    input  logic [    TR_E_W-1:0] i_energy,
    input  logic [TR_LEVEL_W-1:0] i_level,
    output logic [    TR_G_W-1:0] o_gain
);

  (* anyseq *) logic [TR_G_W-1:0] free_gain;

  assign o_gain = free_gain;

endmodule
