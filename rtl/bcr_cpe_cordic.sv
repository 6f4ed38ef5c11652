module bcr_cpe_cordic
  import bcr_pkg::*;
#(
    parameter int IN_W            = WSUM_W,
    parameter int ITERS_PER_STAGE = 2
) (
    input  logic                   i_clk,
    input  logic signed [IN_W-1:0] i_x,
    input  logic signed [IN_W-1:0] i_y,
    output logic        [PA_W-1:0] o_angle
);

  // the negation and the gain of about 1.65 on a vector of up to sqrt(2) full scale
  localparam int XY_W = IN_W + 2;
  localparam int STAGES = CPE_ITERS / ITERS_PER_STAGE;
  localparam logic [PA_W-1:0] HALF_TURN = PA_W'(1) << (PA_W - 1);

  typedef struct packed {
    logic signed [XY_W-1:0] x;
    logic signed [XY_W-1:0] y;
    logic [PA_W-1:0]        a;
  } vec_t;

  function automatic vec_t iterate(input vec_t v, input int i);
    vec_t r;
    if (v.y < 0) begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.a = v.a - CPE_ATAN_TABLE[i];
    end else begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.a = v.a + CPE_ATAN_TABLE[i];
    end
    return r;
  endfunction

  vec_t stage_r[STAGES+1];

  // left half plane folded onto the right
  always_ff @(posedge i_clk) begin
    if (i_x < 0) begin
      stage_r[0].x <= -XY_W'(i_x);
      stage_r[0].y <= -XY_W'(i_y);
      stage_r[0].a <= HALF_TURN;
    end else begin
      stage_r[0].x <= XY_W'(i_x);
      stage_r[0].y <= XY_W'(i_y);
      stage_r[0].a <= '0;
    end
  end

  // rotations
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    vec_t chain[ITERS_PER_STAGE+1];

    always_comb begin
      chain[0] = stage_r[stage];
      for (int step = 0; step < ITERS_PER_STAGE; step++) begin
        chain[step+1] = iterate(chain[step], stage * ITERS_PER_STAGE + step);
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r[stage+1] <= chain[ITERS_PER_STAGE];
    end
  end

  assign o_angle = stage_r[STAGES].a;

  // checks
  initial begin
    assert (STAGES * ITERS_PER_STAGE == CPE_ITERS)
    else $error("bcr_cpe_cordic: ITERS_PER_STAGE must divide CPE_ITERS");
  end

endmodule
