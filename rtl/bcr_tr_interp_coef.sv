module bcr_tr_interp_coef
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
  import bcr_tr_coef_pkg::*;
#(
    parameter int CG_W   = 16,
    parameter int COPIES = 1
) (
    input logic i_clk,

    input logic [TR_PH_W-1:0] i_phase,
    input logic [ TR_G_W-1:0] i_gain,

    // taps of the phase scaled by the gain, two cycles later
    output logic signed [CG_W-1:0] o_cg[COPIES][TR_TAPS]
);

  localparam int SCALED_W = TR_COEF_W + TR_G_W + 1;
  localparam logic signed [SCALED_W-1:0] HALF_LSB = SCALED_W'(1) <<< (TR_G_FRAC - 1);

  // table row and gain
  logic [TR_TAPS-1:0][TR_COEF_W-1:0] row_r;
  logic [ TR_G_W-1:0]                gain_r;

  always_ff @(posedge i_clk) begin
    row_r  <= TR_COEF[i_phase];
    gain_r <= i_gain;
  end

  // eight products, rounded
  logic signed [CG_W-1:0] cg[TR_TAPS];
  logic [TR_TAPS-1:0] fits;

  always_comb begin
    for (int tap = 0; tap < TR_TAPS; tap++) begin
      logic signed [SCALED_W-1:0] scaled;
      logic signed [SCALED_W-1:0] top;
      scaled = SCALED_W'($signed(row_r[tap])) * $signed({1'b0, gain_r}) + HALF_LSB;
      cg[tap] = CG_W'(scaled >>> TR_G_FRAC);
      top = scaled >>> (TR_G_FRAC + CG_W - 1);
      fits[tap] = (top == '0) || (top == '1);
    end
  end

  // The scaled taps drive every lane, so each group of lanes reads a copy of its own, kept
  // apart in synthesis, to cut the fan-out.
  (* keep *)
  logic signed [CG_W-1:0] copy_r[COPIES][TR_TAPS];

  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      copy_r[copy] <= cg;
    end
  end

  assign o_cg = copy_r;

  // checks
  property p_taps_fit;
    @(posedge i_clk) !$isunknown(
        {row_r, gain_r}
    ) |-> &fits;
  endproperty

  a_taps_fit :
  assert property (p_taps_fit);

endmodule
