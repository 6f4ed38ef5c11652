module bcr_eq_cov_target
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // one read, step taken on the first beat of a sweep
    input logic             i_valid,
    input logic             i_first,
    input logic [EST_W-1:0] i_step,
    input logic [AMP_W-1:0] i_amp,

    // reference of that read, RD_LAT cycles later
    input ref_beat_t i_ref,

    // target tributaries, RD_LAT + 2 cycles after the read
    output sym_t [TRIBS-1:0][LANES-1:0] o_t
);

  localparam logic [EST_W-1:0] INDEX_ROUND = EST_W'(1) << (EST_W - LUT_IDX_W - 1);
  localparam int SUM_W = AMP_W + LUT_W + 3;
  localparam int T_SHIFT = 11;

  typedef logic signed [SUM_W-1:0] sum_t;

  logic                             phase_valid;
  logic                             phase_first;
  logic      [LANES-1:0][EST_W-1:0] phase_theta;
  logic      [LANES-1:0][LUT_W-1:0] lut_cos;
  logic      [LANES-1:0][LUT_W-1:0] lut_sin;
  ref_beat_t                        ref_r;

  // phase of each lane
  bcr_nco_phase #(
      .OFFSET(INDEX_ROUND)
  ) u_phase (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .i_first(i_first),
      .i_step (i_step),
      .o_valid(phase_valid),
      .o_first(phase_first),
      .o_theta(phase_theta)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    bcr_nco_lut u_lut (
        .i_clk(i_clk),
        .i_idx(phase_theta[lane][EST_W-1-:LUT_IDX_W]),
        .o_cos(lut_cos[lane]),
        .o_sin(lut_sin[lane])
    );
  end

  always_ff @(posedge i_clk) begin
    ref_r <= i_ref;
  end

  // (A ((+-c) + (+-s)) + 2^10) >>> 11, with each negation as an inversion plus one
  function automatic sum_t rotate(input logic [AMP_W-1:0] amp, input logic [LUT_W-1:0] c,
                                  input logic neg_c, input logic [LUT_W-1:0] s, input logic neg_s);
    logic signed [LUT_W+1:0] pair;
    sum_t sum;
    pair = (LUT_W + 2)'(signed'(c ^ {LUT_W{neg_c}})) + (LUT_W + 2)'(signed'(s ^ {LUT_W{neg_s}}))
         + (LUT_W + 2)'(neg_c) + (LUT_W + 2)'(neg_s);
    sum = sum_t'(amp) * sum_t'(pair) + sum_t'(1 << (T_SHIFT - 1));
    return sum >>> T_SHIFT;
  endfunction

  // target, bits of the reference set for -1
  sum_t [TRIBS-1:0][LANES-1:0] t_wide;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < 2; pol++) begin
        logic neg_i;
        logic neg_q;
        neg_i = ref_r[lane][2*pol];
        neg_q = ref_r[lane][2*pol+1];
        t_wide[2*pol][lane] = rotate(i_amp, lut_cos[lane], neg_i, lut_sin[lane], !neg_q);
        t_wide[2*pol+1][lane] = rotate(i_amp, lut_cos[lane], neg_q, lut_sin[lane], neg_i);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        o_t[trib][lane] <= sym_t'(t_wide[trib][lane]);
      end
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, phase_first};

  // checks
  logic fits;

  always_comb begin
    fits = 1'b1;
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (t_wide[trib][lane] != sum_t'(sym_t'(t_wide[trib][lane]))) begin
          fits = 1'b0;
        end
      end
    end
  end

  // a target is a multiplier operand of SYM_W bits
  property p_target_fits;
    @(posedge i_clk) disable iff (!i_rst_n) phase_valid |=> fits;
  endproperty

  property p_first_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_valid;
  endproperty

  a_target_fits :
  assert property (p_target_fits);
  a_first_valid :
  assert property (p_first_valid);

endmodule
