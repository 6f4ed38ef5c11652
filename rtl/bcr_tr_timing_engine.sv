module bcr_tr_timing_engine
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_beat_valid,
    input  logic      [TR_BEAT_IDX_W-1:0] i_beat_idx,
    input  logic                          i_tone_valid,
    input  logic      [TR_BEAT_IDX_W-1:0] i_tone_idx,
    input  tr_tone_t                      i_tone,
    input  logic                          i_dec_valid,
    input  tr_dec_t                       i_dec,
    output logic                          o_phase_push,
    output tr_phase_t                     o_phase,
    output logic                          o_desc_push,
    output tr_desc_t                      o_desc
);

  localparam int FIELDS = 10;
  localparam int SUM_W = TR_TSUM_W;
  localparam int HIST_W = $clog2(TR_HIST_BEATS);
  localparam int BURSTS = 16;
  localparam int BURST_W = $clog2(BURSTS);
  localparam int A_W = SUM_W + 2;
  localparam int SH_W = $clog2(A_W + 1);
  localparam int AN_W = TR_NORM_W;
  localparam int NW = 24;
  localparam int ETA_W = NW + 14;
  localparam int PART_W = NW + 14;
  localparam int FULL_W = 2 * NW;
  localparam int PRODS = 11;
  localparam int DET_W = FULL_W + 2;
  localparam int WEAK_W = 2 * AN_W + 8;
  localparam int MT_W = TR_CORDIC_W;
  localparam int MT_HALF = MT_W / 2;
  localparam int MT2_W = 2 * MT_W + 1;
  localparam int ITERS = 16;
  localparam int CORDIC_LAT = ITERS / 2 + 1;
  localparam int GAIN_PIPE = 9;
  localparam int X_W = TR_SAMPLE_W + TR_FINE_FRAC;
  localparam int LAST = 22;
  localparam int S_CORDIC = 9;
  localparam int S_RULE = S_CORDIC + CORDIC_LAT + 2;
  localparam int S_GAIN = LAST - GAIN_PIPE;
  localparam int S_TAIL = LAST - 1;
  localparam logic [ITERS*ANG_W-1:0] ATAN_BITS = (ITERS * ANG_W)'(atan_pack(ANG_W, ITERS));
  localparam logic [ITERS-1:0][ANG_W-1:0] ATAN = ATAN_BITS;

  typedef logic [FIELDS-1:0][SUM_W-1:0] sums_t;
  typedef logic signed [NW-1:0] norm_t;

  typedef struct packed {
    tr_dec_t                  dec;
    logic [TR_BEAT_IDX_W-1:0] base;
    logic [TR_LEN_W-1:0]      jm1;
  } burst_t;

  typedef struct packed {
    logic               valid;
    logic               first;
    logic               last;
    logic               found;
    logic [BURST_W-1:0] tag;
  } ctl_t;

  function automatic logic [SH_W-1:0] bitlen(input logic [A_W-1:0] value);
    logic [SH_W-1:0] length;
    length = '0;
    for (int bit_idx = 0; bit_idx < A_W; bit_idx++) begin
      if (value[bit_idx]) begin
        length = SH_W'(bit_idx + 1);
      end
    end
    return length;
  endfunction

  function automatic logic signed [TR_CORDIC_IN_W-1:0] sat_in(input logic signed [DET_W-1:0] value);
    logic signed [DET_W-1:0] shifted;
    shifted = value >>> TR_DET_SHIFT;
    return TR_CORDIC_IN_W'(saturate(longint'(shifted), TR_CORDIC_IN_W));
  endfunction

  // tone history, as running sums so that a window is one difference
  sums_t [TR_HIST_BEATS-1:0] hist_r;
  sums_t acc_r;
  sums_t tone_ext;
  sums_t acc_nxt;

  always_comb begin
    tone_ext[0] = SUM_W'(i_tone.s11e);
    tone_ext[1] = SUM_W'(i_tone.s11o);
    tone_ext[2] = SUM_W'(i_tone.s22e);
    tone_ext[3] = SUM_W'(i_tone.s22o);
    tone_ext[4] = SUM_W'(i_tone.s12r);
    tone_ext[5] = SUM_W'(i_tone.s12i);
    tone_ext[6] = SUM_W'(i_tone.h11);
    tone_ext[7] = SUM_W'(i_tone.h22);
    tone_ext[8] = SUM_W'(i_tone.h12r);
    tone_ext[9] = SUM_W'(i_tone.h12i);
    for (int field = 0; field < FIELDS; field++) begin
      acc_nxt[field] = acc_r[field] + tone_ext[field];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      acc_r <= '0;
    end else if (i_tone_valid) begin
      acc_r <= acc_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tone_valid) begin
      hist_r[i_tone_idx[HIST_W-1:0]] <= acc_nxt;
    end
  end

  // bursts from their decision until their first beat leaves the engine
  burst_t [BURSTS-1:0] table_r;
  logic   [ BURST_W:0] wr_ptr_r;
  logic   [ BURST_W:0] st_ptr_r;
  logic   [ BURST_W:0] hd_ptr_r;
  burst_t              dec_entry;
  logic                start;
  logic                retire;
  ctl_t                ctl_r     [1:LAST];

  always_comb begin
    dec_entry.dec = i_dec;
    if (i_dec.found) begin
      dec_entry.base = i_dec.peak[TR_SAMPLE_W-1:TR_SPB_SHIFT];
    end else begin
      dec_entry.base = i_dec.grant.start[TR_TS_W-1:TR_LANE_SHIFT];
    end
    dec_entry.jm1 = (i_dec.grant.len - TR_LEN_W'(1)) >> TR_LANE_SHIFT;
  end

  always_ff @(posedge i_clk) begin
    if (i_dec_valid) begin
      table_r[wr_ptr_r[BURST_W-1:0]] <= dec_entry;
    end
  end

  assign retire = ctl_r[S_TAIL].valid && ctl_r[S_TAIL].first;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      st_ptr_r <= '0;
      hd_ptr_r <= '0;
    end else begin
      if (i_dec_valid) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (start) begin
        st_ptr_r <= st_ptr_r + 1'b1;
      end
      if (retire) begin
        hd_ptr_r <= hd_ptr_r + 1'b1;
      end
    end
  end

  // beat read in the next cycle, TR_ENGINE_LAG cycles after it was at the port
  logic   [TR_BEAT_IDX_W-1:0] eng_next;
  burst_t                     st_entry;
  logic                       st_pending;
  logic   [TR_BEAT_IDX_W-1:0] st_wait;
  logic                       start_due;
  logic                       cont;

  logic                       rd_valid_r;
  ctl_t                       rd_ctl_r;
  logic   [     TR_LEN_W-1:0] rd_pos_r;
  logic   [TR_BEAT_IDX_W-1:0] rd_beat_r;
  logic   [TR_BEAT_IDX_W-1:0] rd_base_r;
  logic   [     TR_LEN_W-1:0] rd_jm1_r;
  logic   [       TR_H_W-1:0] rd_half_r;
  logic   [       HIST_W-1:0] rd_hi_r;
  logic   [       HIST_W-1:0] rd_lo_r;

  logic   [     TR_LEN_W-1:0] nx_pos;
  logic   [TR_BEAT_IDX_W-1:0] nx_beat;
  logic   [TR_BEAT_IDX_W-1:0] nx_base;
  logic   [     TR_LEN_W-1:0] nx_jm1;
  logic   [       TR_H_W-1:0] nx_half;
  logic   [      BURST_W-1:0] nx_tag;
  logic                       nx_found;

  always_comb begin
    eng_next   = i_beat_idx - TR_BEAT_IDX_W'(TR_ENGINE_LAG - 2);
    st_entry   = table_r[st_ptr_r[BURST_W-1:0]];
    st_pending = st_ptr_r != wr_ptr_r;
    st_wait    = eng_next - st_entry.base;
    start_due  = i_beat_valid && st_pending && !st_wait[TR_BEAT_IDX_W-1];
    cont       = rd_valid_r && (rd_pos_r != rd_jm1_r);
    start      = !cont && start_due;

    if (cont) begin
      nx_pos   = rd_pos_r + 1'b1;
      nx_beat  = rd_beat_r + 1'b1;
      nx_base  = rd_base_r;
      nx_jm1   = rd_jm1_r;
      nx_half  = rd_half_r;
      nx_tag   = rd_ctl_r.tag;
      nx_found = rd_ctl_r.found;
    end else begin
      nx_pos   = '0;
      nx_beat  = st_entry.base;
      nx_base  = st_entry.base;
      nx_jm1   = st_entry.jm1;
      nx_half  = st_entry.dec.half;
      nx_tag   = st_ptr_r[BURST_W-1:0];
      nx_found = st_entry.dec.found;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= cont || start;
    end
  end

  // window clipped to the burst, read as history entries hi and lo - 1
  always_ff @(posedge i_clk) begin
    rd_pos_r       <= nx_pos;
    rd_beat_r      <= nx_beat;
    rd_base_r      <= nx_base;
    rd_jm1_r       <= nx_jm1;
    rd_half_r      <= nx_half;
    rd_ctl_r.valid <= 1'b1;
    rd_ctl_r.first <= nx_pos == '0;
    rd_ctl_r.last  <= nx_pos == nx_jm1;
    rd_ctl_r.found <= nx_found;
    rd_ctl_r.tag   <= nx_tag;
    if (nx_jm1 - nx_pos >= TR_LEN_W'(nx_half)) begin
      rd_hi_r <= HIST_W'(nx_beat + TR_BEAT_IDX_W'(nx_half));
    end else begin
      rd_hi_r <= HIST_W'(nx_base + TR_BEAT_IDX_W'(nx_jm1));
    end
    if (nx_pos >= TR_LEN_W'(nx_half)) begin
      rd_lo_r <= HIST_W'(nx_beat - TR_BEAT_IDX_W'(nx_half) - 1'b1);
    end else begin
      rd_lo_r <= HIST_W'(nx_base - 1'b1);
    end
  end

  // per-beat control through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 1; stage <= LAST; stage++) begin
        ctl_r[stage] <= '0;
      end
    end else begin
      ctl_r[1]       <= rd_ctl_r;
      ctl_r[1].valid <= rd_valid_r;
      for (int stage = 2; stage <= LAST; stage++) begin
        ctl_r[stage] <= ctl_r[stage-1];
      end
    end
  end

  // history read
  sums_t hi_1_r;
  sums_t lo_1_r;

  always_ff @(posedge i_clk) begin
    hi_1_r <= hist_r[rd_hi_r];
    lo_1_r <= hist_r[rd_lo_r];
  end

  // Window sums, each a carry-select difference: the upper half is formed for both
  // borrows while the lower half settles, which keeps the stage to one half's carry.
  localparam int LOW_W = SUM_W / 2;
  localparam int UP_W = SUM_W - LOW_W;

  sums_t win_2_r;

  always_ff @(posedge i_clk) begin
    logic [ LOW_W:0] low_half;
    logic [UP_W-1:0] up_borrow;
    logic [UP_W-1:0] up_clear;
    for (int field = 0; field < FIELDS; field++) begin
      low_half  = {1'b0, hi_1_r[field][LOW_W-1:0]} - {1'b0, lo_1_r[field][LOW_W-1:0]};
      up_clear  = hi_1_r[field][SUM_W-1:LOW_W] - lo_1_r[field][SUM_W-1:LOW_W];
      up_borrow = hi_1_r[field][SUM_W-1:LOW_W] + ~lo_1_r[field][SUM_W-1:LOW_W];
      win_2_r[field] <= {low_half[LOW_W] ? up_borrow : up_clear, low_half[LOW_W-1:0]};
    end
  end

  // total power and the even-odd differences
  logic        [A_W-1:0] a_3_r;
  logic signed [SUM_W:0] f_3_r [8];

  always_ff @(posedge i_clk) begin
    a_3_r <= A_W'(win_2_r[0]) + A_W'(win_2_r[1]) + A_W'(win_2_r[2]) + A_W'(win_2_r[3]);
    f_3_r[0] <= $signed({1'b0, win_2_r[0]}) - $signed({1'b0, win_2_r[1]});
    f_3_r[1] <= $signed({1'b0, win_2_r[2]}) - $signed({1'b0, win_2_r[3]});
    for (int field = 4; field < FIELDS; field++) begin
      f_3_r[field-2] <= (SUM_W + 1)'($signed(win_2_r[field]));
    end
  end

  // normalization
  logic  [SH_W-1:0] len_3;
  logic  [SH_W-1:0] sh_3;
  norm_t            n_4_r  [8];
  logic  [AN_W-1:0] an_4_r;

  always_comb begin
    len_3 = bitlen(a_3_r);
    sh_3  = (len_3 > SH_W'(TR_NORM_W)) ? len_3 - SH_W'(TR_NORM_W) : '0;
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < 8; k++) begin
      n_4_r[k] <= NW'(f_3_r[k] >>> sh_3);
    end
    an_4_r <= AN_W'(a_3_r >> sh_3);
  end

  // eta terms
  norm_t            s11_5_r;
  norm_t            s22_5_r;
  norm_t            a_5_r;
  norm_t            b_5_r;
  norm_t            e11_5_r;
  norm_t            e22_5_r;
  norm_t            c_5_r;
  norm_t            d_5_r;
  logic  [AN_W-1:0] an_5_r;

  function automatic norm_t eta_term(input norm_t value, input int shift);
    logic signed [ETA_W-1:0] product;
    product = ETA_W'(value) * ETA_W'(TR_ETA);
    return NW'((product + (ETA_W'(1) <<< (shift - 1))) >>> shift);
  endfunction

  always_ff @(posedge i_clk) begin
    s11_5_r <= n_4_r[0];
    s22_5_r <= n_4_r[1];
    a_5_r   <= n_4_r[2];
    b_5_r   <= n_4_r[3];
    e11_5_r <= eta_term(n_4_r[4], TR_ETA_FRAC);
    e22_5_r <= eta_term(n_4_r[5], TR_ETA_FRAC);
    c_5_r   <= eta_term(n_4_r[6], TR_ETA_FRAC + 1);
    d_5_r   <= eta_term(n_4_r[7], TR_ETA_FRAC + 1);
    an_5_r  <= an_4_r;
  end

  // determinant products, each in two halves of its second factor
  norm_t                            mul_x      [     PRODS];
  norm_t                            mul_y      [     PRODS];
  logic signed [        PART_W-1:0] part_hi_6_r[     PRODS];
  logic signed [        PART_W-1:0] part_lo_6_r[     PRODS];
  logic signed [TR_CORDIC_IN_W-1:0] tre_r      [6:S_CORDIC];
  logic signed [TR_CORDIC_IN_W-1:0] tim_r      [6:S_CORDIC];

  always_comb begin
    mul_x[0]  = s11_5_r;
    mul_y[0]  = s22_5_r;
    mul_x[1]  = e11_5_r;
    mul_y[1]  = e22_5_r;
    mul_x[2]  = a_5_r;
    mul_y[2]  = a_5_r;
    mul_x[3]  = b_5_r;
    mul_y[3]  = b_5_r;
    mul_x[4]  = c_5_r;
    mul_y[4]  = c_5_r;
    mul_x[5]  = d_5_r;
    mul_y[5]  = d_5_r;
    mul_x[6]  = s11_5_r;
    mul_y[6]  = e22_5_r;
    mul_x[7]  = e11_5_r;
    mul_y[7]  = s22_5_r;
    mul_x[8]  = a_5_r;
    mul_y[8]  = c_5_r;
    mul_x[9]  = b_5_r;
    mul_y[9]  = d_5_r;
    mul_x[10] = NW'(an_5_r);
    mul_y[10] = NW'(an_5_r);
  end

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PRODS; k++) begin
      part_hi_6_r[k] <= PART_W'(mul_x[k]) * PART_W'($signed(mul_y[k][NW-1:12]));
      part_lo_6_r[k] <= PART_W'(mul_x[k]) * PART_W'($signed({1'b0, mul_y[k][11:0]}));
    end
    tre_r[6] <= TR_CORDIC_IN_W'(s11_5_r + s22_5_r);
    tim_r[6] <= TR_CORDIC_IN_W'(e11_5_r + e22_5_r);
    for (int stage = 7; stage <= S_CORDIC; stage++) begin
      tre_r[stage] <= tre_r[stage-1];
      tim_r[stage] <= tim_r[stage-1];
    end
  end

  logic signed [FULL_W-1:0] prod_7_r[PRODS];

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < PRODS; k++) begin
      prod_7_r[k] <= (FULL_W'(part_hi_6_r[k]) <<< 12) + FULL_W'(part_lo_6_r[k]);
    end
  end

  // determinant sums
  logic signed [ DET_W-1:0] r1_8_r;
  logic signed [ DET_W-1:0] r2_8_r;
  logic signed [ DET_W-1:0] r3_8_r;
  logic signed [ DET_W-1:0] i1_8_r;
  logic signed [ DET_W-1:0] i2_8_r;
  logic        [WEAK_W-1:0] weak_r [8:S_RULE-1];

  always_ff @(posedge i_clk) begin
    r1_8_r <= DET_W'(prod_7_r[0]) - DET_W'(prod_7_r[1]);
    r2_8_r <= DET_W'(prod_7_r[4]) + DET_W'(prod_7_r[5]);
    r3_8_r <= DET_W'(prod_7_r[2]) + DET_W'(prod_7_r[3]);
    i1_8_r <= DET_W'(prod_7_r[6]) + DET_W'(prod_7_r[7]);
    i2_8_r <= DET_W'(prod_7_r[8]) + DET_W'(prod_7_r[9]);
    weak_r[8] <= WEAK_W'((FULL_W'(TR_K_WEAK) * prod_7_r[10]) >>> TR_K_WEAK_FRAC);
    for (int stage = 9; stage <= S_RULE - 1; stage++) begin
      weak_r[stage] <= weak_r[stage-1];
    end
  end

  logic signed [DET_W-1:0] re_9_r;
  logic signed [DET_W-1:0] im_9_r;

  always_ff @(posedge i_clk) begin
    re_9_r <= r1_8_r + r2_8_r - r3_8_r;
    im_9_r <= i1_8_r - (i2_8_r <<< 1);
  end

  // angles and magnitudes of trace and determinant
  logic [ MT_W-1:0] mt;
  logic [ MT_W-1:0] md;
  logic [ANG_W-1:0] at;
  logic [ANG_W-1:0] ad;

  bcr_cordic #(
      .IN_W (TR_CORDIC_IN_W),
      .WIDTH(TR_CORDIC_W),
      .ITERS(ITERS),
      .ANG_W(ANG_W),
      .ATAN (ATAN)
  ) u_trace_cordic (
      .i_clk  (i_clk),
      .i_x    (tre_r[S_CORDIC]),
      .i_y    (tim_r[S_CORDIC]),
      .o_mag  (mt),
      .o_angle(at)
  );

  bcr_cordic #(
      .IN_W (TR_CORDIC_IN_W),
      .WIDTH(TR_CORDIC_W),
      .ITERS(ITERS),
      .ANG_W(ANG_W),
      .ATAN (ATAN)
  ) u_det_cordic (
      .i_clk  (i_clk),
      .i_x    (sat_in(re_9_r)),
      .i_y    (sat_in(im_9_r)),
      .o_mag  (md),
      .o_angle(ad)
  );

  // strong and weak tests
  localparam int KMD_W = MT_W + 6;

  logic [MT_W+MT_HALF-1:0] mt_hi_19_r;
  logic [MT_W+MT_HALF-1:0] mt_lo_19_r;
  logic [       KMD_W-1:0] kmd_19_r;
  logic [            15:0] pt_19_r;
  logic [            15:0] p1_19_r;
  always_ff @(posedge i_clk) begin
    mt_hi_19_r <= (MT_W + MT_HALF)'(mt) * (MT_W + MT_HALF)'(mt[MT_W-1:MT_HALF]);
    mt_lo_19_r <= (MT_W + MT_HALF)'(mt) * (MT_W + MT_HALF)'(mt[MT_HALF-1:0]);
    kmd_19_r   <= KMD_W'(md) * KMD_W'(TR_K_TRACE);
    pt_19_r    <= at[ANG_W-1-:16];
    p1_19_r    <= {1'b0, ad[ANG_W-1-:15]};
  end

  logic [    MT2_W-1:0] mt2;
  logic [    MT2_W-1:0] kterm;
  logic                 strong_20_r;
  logic                 weak_20_r;
  logic [         15:0] pt_20_r;
  logic [         15:0] p1_20_r;
  logic [         15:0] pref_20_r;
  logic                 pref_peak;
  logic [TR_FINE_W-1:0] pref_fine;
  logic [          5:0] x_mod;

  always_comb begin
    mt2 = (MT2_W'(mt_hi_19_r) << MT_HALF) + MT2_W'(mt_lo_19_r);
    kterm = MT2_W'(kmd_19_r) << (TR_DET_SHIFT - TR_K_TRACE_FRAC);
    pref_peak = table_r[ctl_r[S_RULE-1].tag].dec.peak[0];
    pref_fine = table_r[ctl_r[S_RULE-1].tag].dec.fine;
    x_mod = {pref_peak, 5'b0} + 6'(pref_fine);
  end

  always_ff @(posedge i_clk) begin
    strong_20_r <= mt2 >= kterm;
    weak_20_r   <= (mt2 + kterm) < MT2_W'(weak_r[S_RULE-1]);
    pt_20_r     <= pt_19_r;
    p1_20_r     <= p1_19_r;
    pref_20_r   <= {x_mod, 10'b0};
  end

  // phase rule, unwrap and drift limit
  logic signed [        15:0] ref16;
  logic signed [        15:0] d1;
  logic signed [        15:0] d2;
  logic signed [        15:0] dt;
  logic signed [        15:0] p2;
  logic signed [        15:0] psel;
  logic signed [        15:0] dsel;
  logic                       pick1;
  logic signed [  TR_PHI_W:0] raw;
  logic signed [  TR_PHI_W:0] low;
  logic signed [  TR_PHI_W:0] high;
  logic signed [TR_PHI_W-1:0] phi_nxt;
  logic                       lim_now;
  logic signed [TR_PHI_W-1:0] phi_r;
  logic signed [TR_PHI_W-1:0] base_r;
  logic                       lim_r;
  ctl_t                       ctl_20;

  always_comb begin
    ctl_20  = ctl_r[S_RULE];
    ref16   = ctl_20.first ? pref_20_r : phi_r[15:0];
    p2      = {1'b1, p1_20_r[14:0]};
    d1      = p1_20_r - ref16;
    d2      = d1 ^ 16'h8000;
    dt      = pt_20_r - ref16;
    pick1   = (d1 >= -16'sd16384) && (d1 <= 16'sd16384);
    psel    = strong_20_r ? pt_20_r : (pick1 ? p1_20_r : p2);
    dsel    = strong_20_r ? dt : (pick1 ? d1 : d2);
    raw     = (TR_PHI_W + 1)'(phi_r) + (TR_PHI_W + 1)'(dsel);
    low     = (TR_PHI_W + 1)'(base_r) - (TR_PHI_W + 1)'(1 << TR_PHI_FRAC);
    high    = (TR_PHI_W + 1)'(base_r) + (TR_PHI_W + 1)'(1 << TR_PHI_FRAC);
    lim_now = 1'b0;
    if (!ctl_20.found) begin
      phi_nxt = '0;
    end else if (ctl_20.first) begin
      phi_nxt = TR_PHI_W'(weak_20_r ? ref16 : psel);
    end else if (weak_20_r) begin
      phi_nxt = phi_r;
    end else if (raw < low) begin
      phi_nxt = TR_PHI_W'(low);
      lim_now = 1'b1;
    end else if (raw > high) begin
      phi_nxt = TR_PHI_W'(high);
      lim_now = 1'b1;
    end else begin
      phi_nxt = TR_PHI_W'(raw);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_20.valid) begin
      phi_r <= phi_nxt;
      if (ctl_20.first) begin
        base_r <= phi_nxt;
        lim_r  <= 1'b0;
      end else begin
        lim_r <= lim_r || lim_now;
      end
    end
  end

  // start symbol and per-beat position
  ctl_t                       ctl_21;
  tr_dec_t                    tail;
  logic        [     X_W-1:0] x_pos;
  logic        [ TR_TS_W-1:0] m0;
  logic signed [  TR_PHI_W:0] q_full;
  logic signed [TR_PHI_W-1:0] drift_22_r;
  logic        [ TR_PH_W-1:0] ph_22_r;
  logic signed [         3:0] qq_22_r;
  logic                       lim_22_r;
  logic        [ TR_TS_W-1:0] m0_22_r;
  logic        [ TR_TS_W-1:0] t0_22_r;
  logic signed [TR_PHI_W-1:0] phib_22_r;
  tr_dec_t                    dec_22_r;

  always_comb begin
    ctl_21 = ctl_r[S_TAIL];
    tail   = table_r[ctl_21.tag].dec;
    x_pos  = {tail.peak, TR_FINE_FRAC'(0)} + X_W'(tail.fine);
    if (tail.found) begin
      m0 = TR_TS_W'(((48'(x_pos) << 10) - 48'(phi_r) + (48'd1 << 15)) >> 16);
    end else begin
      m0 = tail.grant.start;
    end
    q_full = ((TR_PHI_W + 1)'(phi_r) + (TR_PHI_W + 1)'(256)) >>> 9;
  end

  always_ff @(posedge i_clk) begin
    drift_22_r <= phi_r - base_r;
    ph_22_r    <= TR_PH_W'(q_full);
    qq_22_r    <= 4'(q_full >>> TR_PH_W);
    lim_22_r   <= lim_r;
    if (ctl_21.valid && ctl_21.first) begin
      m0_22_r   <= m0;
      t0_22_r   <= tail.grant.start;
      phib_22_r <= phi_r;
      dec_22_r  <= tail;
    end
  end

  // gain, timed to leave with the first beat
  logic    [TR_G_W-1:0] gain;
  logic    [TR_E_W-1:0] gain_energy;
  logic    [TR_LEVEL_W-1:0] gain_level;

  assign gain_energy = table_r[ctl_r[S_GAIN].tag].dec.energy;
  assign gain_level  = table_r[ctl_r[S_GAIN].tag].dec.level;

  bcr_tr_timing_gain #(
      .PIPE(GAIN_PIPE)
  ) u_gain (
      .i_clk   (i_clk),
      .i_energy(gain_energy),
      .i_level (gain_level),
      .o_gain  (gain)
  );

  // phase entry and descriptor
  localparam int SHIFT_SUM_W = TR_SPB_SHIFT + 3;

  ctl_t                           ctl_22;
  logic        [TR_SPB_SHIFT-1:0] r_now;
  logic        [TR_SPB_SHIFT-1:0] r_burst_r;
  logic        [TR_SPB_SHIFT-1:0] r_use;
  logic signed [ SHIFT_SUM_W-1:0] shift_sum;
  logic        [       TR_TS_W:0] start_sample;
  logic signed [     TR_TS_W-1:0] m0_diff;
  logic signed [     TR_TS_W+9:0] offset_full;

  always_comb begin
    ctl_22 = ctl_r[LAST];
    start_sample = {m0_22_r, 1'b0} + (TR_TS_W + 1)'(6);
    r_now = start_sample[TR_SPB_SHIFT-1:0];
    r_use = ctl_22.first ? r_now : r_burst_r;
    shift_sum = SHIFT_SUM_W'({1'b0, r_use}) + SHIFT_SUM_W'(TR_SPB - 9) + SHIFT_SUM_W'(qq_22_r);
    m0_diff = m0_22_r - t0_22_r;
    offset_full  = ((TR_TS_W + 10)'(m0_diff) <<< TR_OFF_FRAC)
        + (TR_TS_W + 10)'(phib_22_r >>> (TR_PHI_FRAC - TR_OFF_FRAC));

    o_phase_push = ctl_22.valid;
    o_phase.last = ctl_22.last;
    o_phase.limit = lim_22_r;
    o_phase.drift = drift_22_r;
    o_phase.phase = ph_22_r;
    o_phase.shift = TR_SHIFT_W'(shift_sum);

    o_desc_push = ctl_22.valid && ctl_22.first;
    o_desc.len = dec_22_r.grant.len;
    o_desc.first_out = TR_BEAT_IDX_W'(start_sample >> TR_SPB_SHIFT) + 1'b1;
    o_desc.rec.seq = dec_22_r.seq;
    o_desc.rec.src = dec_22_r.grant.src;
    o_desc.rec.found = dec_22_r.found;
    o_desc.rec.offset = TR_OFF_W'(saturate(longint'(offset_full), TR_OFF_W));
    o_desc.rec.phase = phib_22_r[TR_PHI_FRAC-1:0];
    if (dec_22_r.found) begin
      o_desc.rec.metric = dec_22_r.metric;
      o_desc.rec.energy = dec_22_r.energy;
      o_desc.rec.gain   = gain;
    end else begin
      o_desc.rec.metric = '0;
      o_desc.rec.energy = '0;
      o_desc.rec.gain   = TR_G_W'(TR_G_UNITY);
    end
  end

  always_ff @(posedge i_clk) begin
    if (ctl_22.valid && ctl_22.first) begin
      r_burst_r <= r_now;
    end
  end

  logic unused_ok;
  assign unused_ok = &{
    1'b0,
    i_tone_idx,
    at[ANG_W-17:0],
    ad[ANG_W-16:0],
    ctl_20,
    pref_fine,
    ctl_21,
    ctl_22,
    dec_22_r,
    shift_sum
  };

  // checks
  initial begin
    assert (TR_ENGINE_LAG >= TR_H_MAX + TR_TONE_PIPE + 2)
    else $error("bcr_tr_timing_engine: lag %0d too short for the tone", TR_ENGINE_LAG);
    assert (TR_HIST_BEATS >= TR_ENGINE_LAG + TR_H_MAX + 2)
    else $error("bcr_tr_timing_engine: history of %0d beats too short", TR_HIST_BEATS);
    assert (LAST + 1 <= TR_ENGINE_PIPE)
    else $error("bcr_tr_timing_engine: %0d stages exceed the budget", LAST);
    assert (S_RULE + 1 == S_TAIL)
    else $error("bcr_tr_timing_engine: stage numbers out of step");
  end

  property p_table_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid |-> wr_ptr_r - hd_ptr_r < (BURST_W + 1)'(BURSTS);
  endproperty

  property p_half_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_dec_valid |-> i_dec.half >= TR_H_W'(TR_H_MIN) && i_dec.half <= TR_H_W'(TR_H_MAX);
  endproperty

  property p_start_on_time;
    @(posedge i_clk) disable iff (!i_rst_n) start |-> st_wait == '0;
  endproperty

  property p_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(cont && start_due);
  endproperty

  property p_engine_lag;
    @(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r && i_beat_valid |-> rd_beat_r == i_beat_idx - TR_BEAT_IDX_W'(TR_ENGINE_LAG - 1);
  endproperty

  property p_retire_head;
    @(posedge i_clk) disable iff (!i_rst_n)
    retire |-> hd_ptr_r != wr_ptr_r && hd_ptr_r[BURST_W-1:0] == ctl_r[S_TAIL].tag;
  endproperty

  a_table_room :
  assert property (p_table_room);
  a_half_range :
  assert property (p_half_range);
  a_start_on_time :
  assert property (p_start_on_time);
  a_no_collision :
  assert property (p_no_collision);
  a_engine_lag :
  assert property (p_engine_lag);
  a_retire_head :
  assert property (p_retire_head);

endmodule
