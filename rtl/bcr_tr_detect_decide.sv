module bcr_tr_detect_decide
  import bcr_tr_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic        [ TR_MET_W-1:0] i_p,
    input  logic        [ TR_MET_W-1:0] i_p_prev,
    input  logic        [ TR_MET_W-1:0] i_p_next,
    input  logic        [   TR_E_W-1:0] i_energy,
    input  logic        [ TR_THR_W-1:0] i_thr,
    output logic                        o_found,
    output logic signed [TR_FINE_W-1:0] o_fine
);

  localparam int E2_PARTS = 8;
  localparam int PART_W = (2 * TR_E_W + E2_PARTS - 1) / E2_PARTS;
  localparam int PROD_W = TR_THR_W + PART_W;
  localparam int TEST_W = TR_MET_W + TR_THR_FRAC + 1;
  localparam int DEN_W = TR_MET_W + 4;
  localparam int STEPS = 1 << (TR_FINE_FRAC - 1);
  localparam int ODDS = STEPS / 2;
  localparam int MULT_W = DEN_W - 1 + $clog2(STEPS);
  localparam int RATIO_W = TR_MET_W + 2 + TR_FINE_FRAC + $clog2(STEPS) + 1;
  localparam int Q_W = TR_FINE_FRAC;

  // odd part and shift of each multiple of den
  function automatic int odd_of(input int step);
    int odd;
    odd = step;
    while (odd % 2 == 0) begin
      odd = odd >> 1;
    end
    return odd;
  endfunction

  function automatic int shift_of(input int step);
    int shift;
    shift = 0;
    while ((step >> shift) % 2 == 0) begin
      shift++;
    end
    return shift;
  endfunction

  typedef logic signed [DEN_W-1:0] den_t;

  // Stage 1 squares E and forms |num| and den from the peak and its neighbours.
  logic [       TR_MET_W-1:0] p_r;
  logic                       p_zero_r;
  logic [       TR_THR_W-1:0] thr_r;
  logic [       2*TR_E_W-1:0] e2_r;
  logic [       TR_MET_W-1:0] num_abs_r;
  logic                       num_neg_r;
  den_t                       den_r;

  den_t                       num;
  den_t                       num_back;
  den_t                       den;

  always_comb begin
    num      = den_t'(i_p_next) - den_t'(i_p_prev);
    num_back = den_t'(i_p_prev) - den_t'(i_p_next);
    den      = (den_t'(i_p) <<< 2) - (den_t'(i_p_prev) <<< 1) - (den_t'(i_p_next) <<< 1);
  end

  always_ff @(posedge i_clk) begin
    p_r       <= i_p;
    p_zero_r  <= i_p == '0;
    thr_r     <= i_thr;
    e2_r      <= i_energy * i_energy;
    num_neg_r <= i_p_next < i_p_prev;
    num_abs_r <= TR_MET_W'((i_p_next < i_p_prev) ? num_back : num);
    den_r     <= den;
  end

  // Stage 2 forms the threshold product in eight parts of E^2, the sign of den and its odd
  // multiples, each as a sum of den shifted by the set bits of its factor.
  logic [TR_MET_W-1:0] p_s2_r;
  logic p_zero_s2_r;
  logic [PROD_W-1:0] prod_r[E2_PARTS];
  logic [TR_MET_W-1:0] num_abs_s2_r;
  logic num_neg_s2_r;
  logic den_pos_s2_r;
  logic [DEN_W-2:0] den_s2_r;
  logic [MULT_W-1:0] odd_r[1:ODDS-1];
  logic [E2_PARTS*PART_W-1:0] e2_wide;

  assign e2_wide = (E2_PARTS * PART_W)'(e2_r);

  always_ff @(posedge i_clk) begin
    logic [MULT_W-1:0] odd_sum;
    p_s2_r      <= p_r;
    p_zero_s2_r <= p_zero_r;
    for (int part = 0; part < E2_PARTS; part++) begin
      prod_r[part] <= thr_r * e2_wide[PART_W*part+:PART_W];
    end
    num_abs_s2_r <= num_abs_r;
    num_neg_s2_r <= num_neg_r;
    den_pos_s2_r <= den_r > 0;
    den_s2_r     <= (DEN_W - 1)'(den_r);
    for (int odd = 1; odd < ODDS; odd++) begin
      odd_sum = '0;
      for (int shift = 0; shift < $clog2(STEPS); shift++) begin
        if (((2 * odd + 1) >> shift) % 2 == 1) begin
          odd_sum += MULT_W'((DEN_W - 1)'(den_r)) << shift;
        end
      end
      odd_r[odd] <= odd_sum;
    end
  end

  // Stage 3 tests P 2^16 >= THR E^2 and divides, for the register of the decision. The quotient
  // min(16, 32 |num| / den) has five bits only, so 32 |num| is compared with all sixteen
  // multiples of den in one step.
  logic signed [TEST_W:0] margin;
  logic [MULT_W-1:0] multiple[1:STEPS];
  logic [STEPS-1:0] ge;
  logic [Q_W:0] quotient;

  always_comb begin
    margin = (TEST_W + 1)'({p_s2_r, TR_THR_FRAC'(0)});
    for (int part = 0; part < E2_PARTS; part++) begin
      margin -= (TEST_W + 1)'(prod_r[part]) << (PART_W * part);
    end
    for (int step = 1; step <= STEPS; step++) begin
      if (odd_of(step) == 1) begin
        multiple[step] = MULT_W'(den_s2_r);
      end else begin
        multiple[step] = odd_r[odd_of(step)>>1];
      end
      ge[step-1] = RATIO_W'({num_abs_s2_r, TR_FINE_FRAC'(0)}) >=
          RATIO_W'(multiple[step]) << shift_of(step);
    end
    quotient = '0;
    for (int step = 0; step < STEPS; step++) begin
      quotient += (Q_W + 1)'(ge[step]);
    end
  end

  always_comb begin
    o_found = !p_zero_s2_r && margin >= 0;
    if (!den_pos_s2_r) begin
      o_fine = '0;
    end else if (num_neg_s2_r) begin
      o_fine = -TR_FINE_W'(quotient);
    end else begin
      o_fine = TR_FINE_W'(quotient);
    end
  end

  // assertions
  logic [2:1] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1], i_valid};
    end
  end

  property p_fine_range;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[2] |-> o_fine <= $signed(
        TR_FINE_W'(STEPS)
    ) && o_fine >= -$signed(
        TR_FINE_W'(STEPS)
    );
  endproperty

  property p_den_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[2] && den_pos_s2_r |-> den_s2_r != '0;
  endproperty

  a_fine_range :
  assert property (p_fine_range);
  a_den_nonzero :
  assert property (p_den_nonzero);

endmodule
