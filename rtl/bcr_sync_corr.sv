module bcr_sync_corr
  import bcr_pkg::*;
#(
    parameter int FAN       = 4,
    parameter int BLOCKS    = LANES / (FAN * FAN),
    parameter int TERM_W    = SYM_W + 2,
    parameter int BLOCK_W   = TERM_W + 2 * $clog2(FAN),
    parameter int BLOCK_E_W = SYM_W + 1 + 2 * $clog2(FAN)
) (
    input logic                 i_clk,
    input lanes_t               i_lanes,
    input logic   [2*LANES-1:0] i_word,

    output logic signed [  BLOCK_W-1:0] o_re    [BLOCKS],
    output logic signed [  BLOCK_W-1:0] o_im    [BLOCKS],
    output logic        [BLOCK_E_W-1:0] o_energy[BLOCKS]
);

  localparam int QUADS = LANES / FAN;
  localparam int QUAD_W = TERM_W + $clog2(FAN);
  localparam int QUAD_E_W = SYM_W + 1 + $clog2(FAN);

  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [QUAD_W-1:0] quad_t;
  typedef logic signed [BLOCK_W-1:0] block_t;
  typedef logic [QUAD_E_W-1:0] quad_e_t;
  typedef logic [BLOCK_E_W-1:0] block_e_t;

  function automatic term_t signed_term(input sym_t value, input logic negate);
    term_t wide;
    wide = term_t'(value);
    return negate ? -wide : wide;
  endfunction

  // symbol terms and sums of four lanes
  quad_t   quad_re  [QUADS];
  quad_t   quad_im  [QUADS];
  quad_e_t quad_e   [QUADS];
  quad_t   quad_re_r[QUADS];
  quad_t   quad_im_r[QUADS];
  quad_e_t quad_e_r [QUADS];

  always_comb begin
    for (int quad = 0; quad < QUADS; quad++) begin
      quad_re[quad] = '0;
      quad_im[quad] = '0;
      quad_e[quad]  = '0;
      for (int part = 0; part < FAN; part++) begin
        int   lane;
        sym_t sym_i;
        sym_t sym_q;
        logic neg_i;
        logic neg_q;
        lane = quad * FAN + part;
        sym_i = i_lanes[lane].i;
        sym_q = i_lanes[lane].q;
        neg_i = i_word[2*lane];
        neg_q = i_word[2*lane+1];
        quad_re[quad] = quad_re[quad] + quad_t'(signed_term(sym_i, neg_i)) +
            quad_t'(signed_term(sym_q, neg_q));
        quad_im[quad] = quad_im[quad] + quad_t'(signed_term(sym_q, neg_i)) +
            quad_t'(signed_term(sym_i, !neg_q));
        quad_e[quad] = quad_e[quad] + quad_e_t'(signed_term(sym_i, sym_i[SYM_W-1])) +
            quad_e_t'(signed_term(sym_q, sym_q[SYM_W-1]));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    quad_re_r <= quad_re;
    quad_im_r <= quad_im;
    quad_e_r  <= quad_e;
  end

  // sums of sixteen lanes
  block_t   block_re  [BLOCKS];
  block_t   block_im  [BLOCKS];
  block_e_t block_e   [BLOCKS];
  block_t   block_re_r[BLOCKS];
  block_t   block_im_r[BLOCKS];
  block_e_t block_e_r [BLOCKS];

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      block_re[block] = '0;
      block_im[block] = '0;
      block_e[block]  = '0;
      for (int part = 0; part < FAN; part++) begin
        block_re[block] = block_re[block] + block_t'(quad_re_r[block*FAN+part]);
        block_im[block] = block_im[block] + block_t'(quad_im_r[block*FAN+part]);
        block_e[block]  = block_e[block] + block_e_t'(quad_e_r[block*FAN+part]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    block_re_r <= block_re;
    block_im_r <= block_im;
    block_e_r  <= block_e;
  end

  assign o_re     = block_re_r;
  assign o_im     = block_im_r;
  assign o_energy = block_e_r;

  // checks
  initial begin
    assert (LANES == BLOCKS * FAN * FAN)
    else $error("bcr_sync_corr: LANES must be a multiple of %0d", FAN * FAN);
  end

endmodule
