module bcr_tr_timing_tone
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_beat_valid,
    input  tr_beat_t                     i_beat,
    input  logic     [TR_BEAT_IDX_W-1:0] i_beat_idx,
    output logic                         o_valid,
    output logic     [TR_BEAT_IDX_W-1:0] o_idx,
    output tr_tone_t                     o_tone
);

  localparam int SPB = TR_SPB;
  localparam int BLOCK = (SPB < 8) ? SPB : 8;
  localparam int BLOCKS = SPB / BLOCK;
  localparam int KINDS = 8;
  localparam int SUMS = 2 * KINDS;
  localparam int TERM_W = 2 * SYM_W + 4;
  localparam int SUM_W = TERM_W + $clog2(SPB);
  localparam int EDGE_W = 2 * SYM_W + 2;
  localparam int FIELD_W = TR_TONE_W + 1;

  // kinds of squared magnitude, each summed over even and odd samples
  localparam int K_X = 0;
  localparam int K_Y = 1;
  localparam int K_XY = 2;
  localparam int K_XJY = 3;
  localparam int K_SX = 4;
  localparam int K_SY = 5;
  localparam int K_S = 6;
  localparam int K_SJ = 7;

  typedef logic signed [FIELD_W-1:0] field_t;

  // squared magnitudes at the two edges of a beat, sample 0 and the next beat's sample 0
  typedef struct packed {
    logic [EDGE_W-1:0] xjy;
    logic [EDGE_W-1:0] xy;
    logic [EDGE_W-1:0] y;
    logic [EDGE_W-1:0] x;
  } edge_t;

  function automatic logic [EDGE_W-1:0] mag2_11(input logic signed [SYM_W:0] re,
                                                input logic signed [SYM_W:0] im);
    return EDGE_W'(re * re) + EDGE_W'(im * im);
  endfunction

  function automatic edge_t edge_terms(input cplx_t px, input cplx_t py);
    edge_t result;
    logic signed [SYM_W:0] xi;
    logic signed [SYM_W:0] xq;
    logic signed [SYM_W:0] yi;
    logic signed [SYM_W:0] yq;
    xi = (SYM_W + 1)'(px.i);
    xq = (SYM_W + 1)'(px.q);
    yi = (SYM_W + 1)'(py.i);
    yq = (SYM_W + 1)'(py.q);
    result.x = mag2_11(xi, xq);
    result.y = mag2_11(yi, yq);
    result.xy = mag2_11(xi + yi, xq + yq);
    result.xjy = mag2_11(xi - yq, xq + yi);
    return result;
  endfunction

  // squared magnitudes of the sums of samples n and n + 1
  typedef struct packed {
    logic [TERM_W-1:0] sj;
    logic [TERM_W-1:0] s;
    logic [TERM_W-1:0] sy;
    logic [TERM_W-1:0] sx;
  } pair_t;

  function automatic pair_t pair_terms(input cplx_t x0, input cplx_t x1, input cplx_t y0,
                                       input cplx_t y1);
    pair_t result;
    logic signed [SYM_W:0] sxi;
    logic signed [SYM_W:0] sxq;
    logic signed [SYM_W:0] syi;
    logic signed [SYM_W:0] syq;
    logic signed [SYM_W+1:0] si;
    logic signed [SYM_W+1:0] sq;
    logic signed [SYM_W+1:0] sji;
    logic signed [SYM_W+1:0] sjq;
    sxi = (SYM_W + 1)'(x0.i) + (SYM_W + 1)'(x1.i);
    sxq = (SYM_W + 1)'(x0.q) + (SYM_W + 1)'(x1.q);
    syi = (SYM_W + 1)'(y0.i) + (SYM_W + 1)'(y1.i);
    syq = (SYM_W + 1)'(y0.q) + (SYM_W + 1)'(y1.q);
    si = (SYM_W + 2)'(sxi) + (SYM_W + 2)'(syi);
    sq = (SYM_W + 2)'(sxq) + (SYM_W + 2)'(syq);
    sji = (SYM_W + 2)'(sxi) - (SYM_W + 2)'(syq);
    sjq = (SYM_W + 2)'(sxq) + (SYM_W + 2)'(syi);
    result.sx = TERM_W'(mag2_11(sxi, sxq));
    result.sy = TERM_W'(mag2_11(syi, syq));
    result.s = TERM_W'(si * si) + TERM_W'(sq * sq);
    result.sj = TERM_W'(sji * sji) + TERM_W'(sjq * sjq);
    return result;
  endfunction

  // previous beat
  tr_beat_t                     prev_r;
  logic                         prev_valid_r;
  logic     [TR_BEAT_IDX_W-1:0] prev_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prev_valid_r <= 1'b0;
    end else begin
      prev_valid_r <= i_beat_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_beat_valid) begin
      prev_r     <= i_beat;
      prev_idx_r <= i_beat_idx;
    end
  end

  // samples 0 to SPB of the previous beat, the last from the new beat
  cplx_t [SPB:0] x;
  cplx_t [SPB:0] y;

  always_comb begin
    x = {i_beat.x[0], prev_r.x};
    y = {i_beat.y[0], prev_r.y};
  end

  // squared magnitudes of every sample; those of the last sample's pair with the next
  // beat wait a stage, so that no square hangs on the beat at the input
  logic [SPB-1:0][KINDS-1:0][TERM_W-1:0] terms;

  for (genvar n = 0; n < SPB; n++) begin : g_sample
    logic signed [SYM_W:0] xi;
    logic signed [SYM_W:0] xq;
    logic signed [SYM_W:0] yi;
    logic signed [SYM_W:0] yq;
    pair_t pair;

    always_comb begin
      xi = (SYM_W + 1)'(x[n].i);
      xq = (SYM_W + 1)'(x[n].q);
      yi = (SYM_W + 1)'(y[n].i);
      yq = (SYM_W + 1)'(y[n].q);
      if (n < SPB - 1) begin
        pair = pair_terms(x[n], x[n+1], y[n], y[n+1]);
      end else begin
        pair = '0;
      end

      terms[n][K_X]   = TERM_W'(mag2_11(xi, xq));
      terms[n][K_Y]   = TERM_W'(mag2_11(yi, yq));
      terms[n][K_XY]  = TERM_W'(mag2_11(xi + yi, xq + yq));
      terms[n][K_XJY] = TERM_W'(mag2_11(xi - yq, xq + yi));
      terms[n][K_SX]  = pair.sx;
      terms[n][K_SY]  = pair.sy;
      terms[n][K_S]   = pair.s;
      terms[n][K_SJ]  = pair.sj;
    end
  end

  // block sums in carry-save form, even samples in sum 2k, odd in 2k + 1
  logic  [       BLOCKS-1:0][SUMS-1:0][1:0][SUM_W-1:0] block_r;
  logic                                                valid_1_r;
  logic  [TR_BEAT_IDX_W-1:0]                           idx_1_r;
  edge_t                                               first_1_r;
  cplx_t                                               last_x_1_r;
  cplx_t                                               last_y_1_r;
  cplx_t                                               next_x_1_r;
  cplx_t                                               next_y_1_r;

  for (genvar block = 0; block < BLOCKS; block++) begin : g_block
    for (genvar sum = 0; sum < SUMS; sum++) begin : g_sum
      logic [BLOCK/2-1:0][SUM_W-1:0] rows;
      logic [SUM_W-1:0] row_sum;
      logic [SUM_W-1:0] row_carry;

      always_comb begin
        for (int k = 0; k < BLOCK / 2; k++) begin
          rows[k] = SUM_W'(terms[BLOCK*block+2*k+sum%2][sum/2]);
        end
      end

      bcr_tr_timing_csa #(
          .W   (SUM_W),
          .ROWS(BLOCK / 2)
      ) u_csa (
          .i_rows (rows),
          .o_sum  (row_sum),
          .o_carry(row_carry)
      );

      always_ff @(posedge i_clk) begin
        block_r[block][sum] <= {row_carry, row_sum};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
    end else begin
      valid_1_r <= i_beat_valid && prev_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    idx_1_r <= prev_idx_r;
    first_1_r <= edge_terms(x[0], y[0]);
    last_x_1_r <= x[SPB-1];
    last_y_1_r <= y[SPB-1];
    next_x_1_r <= x[SPB];
    next_y_1_r <= y[SPB];
  end

  // beat sums, still in carry-save form
  logic  [         SUMS-1:0][1:0][SUM_W-1:0] total_2_r;
  logic                                      valid_2_r;
  logic  [TR_BEAT_IDX_W-1:0]                 idx_2_r;
  edge_t                                     first_2_r;
  edge_t                                     next_2_r;
  pair_t                                     last_2_r;

  for (genvar sum = 0; sum < SUMS; sum++) begin : g_total
    logic [2*BLOCKS-1:0][SUM_W-1:0] rows;
    logic [SUM_W-1:0] row_sum;
    logic [SUM_W-1:0] row_carry;

    always_comb begin
      for (int block = 0; block < BLOCKS; block++) begin
        rows[2*block]   = block_r[block][sum][0];
        rows[2*block+1] = block_r[block][sum][1];
      end
    end

    bcr_tr_timing_csa #(
        .W   (SUM_W),
        .ROWS(2 * BLOCKS)
    ) u_csa (
        .i_rows (rows),
        .o_sum  (row_sum),
        .o_carry(row_carry)
    );

    always_ff @(posedge i_clk) begin
      total_2_r[sum] <= {row_carry, row_sum};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_2_r <= 1'b0;
    end else begin
      valid_2_r <= valid_1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    idx_2_r   <= idx_1_r;
    first_2_r <= first_1_r;
    next_2_r  <= edge_terms(next_x_1_r, next_y_1_r);
    last_2_r  <= pair_terms(last_x_1_r, next_x_1_r, last_y_1_r, next_y_1_r);
  end

  // Fields, each twice its value before the last shift, in FIELD_W bits. The sums'
  // carry-save rows wrap at 2^SUM_W, which the fields' width drops. The products come from squared
  // magnitudes of sums, 2 Re(x y*) = |x + y|^2 - |x|^2 - |y|^2 and 2 Im(x y*) =
  // |x + jy|^2 - |x|^2 - |y|^2, and the alternating sum of |x(n)|^2 + |x(n+1)|^2 over a
  // beat leaves only its first sample and the next beat's first.
  field_t alt_x;
  field_t alt_y;
  field_t alt_xy;
  field_t alt_xjy;
  field_t alt_sx;
  field_t alt_sy;
  field_t alt_s;
  field_t alt_sj;
  field_t edge_r0;
  field_t edge_i0;
  field_t edge_rn;
  field_t edge_in;
  field_t twice_s12r;
  field_t twice_s12i;
  field_t twice_h11;
  field_t twice_h22;
  field_t twice_h12r;
  field_t twice_h12i;

  function automatic field_t alt(input int kind);
    return field_t'(total_2_r[2*kind][0]) + field_t'(total_2_r[2*kind][1])
        - field_t'(total_2_r[2*kind+1][0]) - field_t'(total_2_r[2*kind+1][1]);
  endfunction

  always_comb begin
    alt_x      = alt(K_X);
    alt_y      = alt(K_Y);
    alt_xy     = alt(K_XY);
    alt_xjy    = alt(K_XJY);
    alt_sx     = alt(K_SX) - field_t'(last_2_r.sx);
    alt_sy     = alt(K_SY) - field_t'(last_2_r.sy);
    alt_s      = alt(K_S) - field_t'(last_2_r.s);
    alt_sj     = alt(K_SJ) - field_t'(last_2_r.sj);

    // twice the real and imaginary part of x y* at both edges
    edge_r0    = field_t'(first_2_r.xy) - field_t'(first_2_r.x) - field_t'(first_2_r.y);
    edge_i0    = field_t'(first_2_r.xjy) - field_t'(first_2_r.x) - field_t'(first_2_r.y);
    edge_rn    = field_t'(next_2_r.xy) - field_t'(next_2_r.x) - field_t'(next_2_r.y);
    edge_in    = field_t'(next_2_r.xjy) - field_t'(next_2_r.x) - field_t'(next_2_r.y);

    twice_s12r = alt_xy - alt_x - alt_y;
    twice_s12i = alt_xjy - alt_x - alt_y;
    twice_h11  = alt_sx - field_t'(first_2_r.x) + field_t'(next_2_r.x);
    twice_h22  = alt_sy - field_t'(first_2_r.y) + field_t'(next_2_r.y);
    twice_h12r = alt_s - alt_sx - alt_sy - edge_r0 + edge_rn;
    twice_h12i = alt_sj - alt_sx - alt_sy - edge_i0 + edge_in;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid <= 1'b0;
    end else begin
      o_valid <= valid_2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    o_idx       <= idx_2_r;
    o_tone.s11e <= TR_TONE_W'(total_2_r[2*K_X][0] + total_2_r[2*K_X][1]);
    o_tone.s11o <= TR_TONE_W'(total_2_r[2*K_X+1][0] + total_2_r[2*K_X+1][1]);
    o_tone.s22e <= TR_TONE_W'(total_2_r[2*K_Y][0] + total_2_r[2*K_Y][1]);
    o_tone.s22o <= TR_TONE_W'(total_2_r[2*K_Y+1][0] + total_2_r[2*K_Y+1][1]);
    o_tone.s12r <= TR_TONE_W'(twice_s12r >>> 1);
    o_tone.s12i <= TR_TONE_W'(twice_s12i >>> 1);
    o_tone.h11  <= TR_TONE_W'(twice_h11 >>> 1);
    o_tone.h22  <= TR_TONE_W'(twice_h22 >>> 1);
    o_tone.h12r <= TR_TONE_W'(twice_h12r >>> 1);
    o_tone.h12i <= TR_TONE_W'(twice_h12i >>> 1);
  end

  // checks
  initial begin
    assert (FIELD_W < SUM_W)
    else $error("bcr_tr_timing_tone: fields of %0d bits see the wrap of the sums", FIELD_W);
    assert (SPB % BLOCK == 0)
    else $error("bcr_tr_timing_tone: %0d samples do not split into groups of %0d", SPB, BLOCK);
  end

  property p_idx_step;
    @(posedge i_clk) disable iff (!i_rst_n) valid_1_r && $past(
        valid_1_r
    ) |-> idx_1_r == $past(
        idx_1_r
    ) + 1'b1;
  endproperty

  a_idx_step :
  assert property (p_idx_step);

endmodule
