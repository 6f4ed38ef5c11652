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

  localparam int STAGES = ITERS / PER_STAGE;
  localparam logic [ANG_W-1:0] HALF_TURN = ANG_W'(1) << (ANG_W - 1);

  typedef struct packed {
    logic signed [WIDTH-1:0] x;
    logic signed [WIDTH-1:0] y;
    logic [ANG_W-1:0]        a;
  } vec_t;

  function automatic vec_t rotate(input vec_t v, input int i);
    vec_t r;
    if (v.y < 0) begin
      r.x = v.x - (v.y >>> i);
      r.y = v.y + (v.x >>> i);
      r.a = v.a - ATAN[i];
    end else begin
      r.x = v.x + (v.y >>> i);
      r.y = v.y - (v.x >>> i);
      r.a = v.a + ATAN[i];
    end
    return r;
  endfunction

  vec_t stage_r[STAGES+1];

  // left half plane folded onto the right
  always_ff @(posedge i_clk) begin
    if (i_x < 0) begin
      stage_r[0].x <= -WIDTH'(i_x);
      stage_r[0].y <= -WIDTH'(i_y);
      stage_r[0].a <= HALF_TURN;
    end else begin
      stage_r[0].x <= WIDTH'(i_x);
      stage_r[0].y <= WIDTH'(i_y);
      stage_r[0].a <= '0;
    end
  end

  // iterations
  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    vec_t chain[PER_STAGE+1];

    always_comb begin
      chain[0] = stage_r[stage];
      for (int step = 0; step < PER_STAGE; step++) begin
        chain[step+1] = rotate(chain[step], stage * PER_STAGE + step);
      end
    end

    always_ff @(posedge i_clk) begin
      stage_r[stage+1] <= chain[PER_STAGE];
    end
  end

  assign o_mag   = stage_r[STAGES].x;
  assign o_angle = stage_r[STAGES].a;

  // checks
  initial begin
    assert (STAGES * PER_STAGE == ITERS)
    else $error("bcr_cordic: PER_STAGE must divide ITERS");
    assert (WIDTH >= IN_W)
    else $error("bcr_cordic: WIDTH must hold the input");
  end

endmodule
