module bcr_cordic #(
    parameter int                          IN_W      = 22,
    parameter int                          WIDTH     = IN_W,
    parameter int                          ITERS     = 16,
    parameter int                          ANG_W     = 24,
    parameter int                          PER_STAGE = 2,
    parameter logic [ITERS-1:0][ANG_W-1:0] ATAN      = '0
) (
    input  logic                    i_clk,
    input  logic signed [ IN_W-1:0] i_x,
    input  logic signed [ IN_W-1:0] i_y,
    output logic        [WIDTH-1:0] o_mag,
    output logic        [ANG_W-1:0] o_angle
);

  // magnitude and angle free, so every phase and every rule outcome is reachable
  (* anyseq *) logic [WIDTH-1:0] free_mag;
  (* anyseq *) logic [ANG_W-1:0] free_angle;

  assign o_mag   = free_mag;
  assign o_angle = free_angle;

endmodule
