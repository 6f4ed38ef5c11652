module bcr_tr_detect
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // beat stream from the ingress
    input logic                         i_beat_valid,
    input tr_beat_t                     i_beat,
    input logic     [TR_BEAT_IDX_W-1:0] i_beat_idx,

    // window start and settings
    input logic                     i_win_start,
    input tr_win_t                  i_win,
    input logic    [  TR_PAT_W-1:0] i_pattern,
    input logic    [  TR_THR_W-1:0] i_thr,
    input logic    [    TR_H_W-1:0] i_half,
    input logic    [TR_LEVEL_W-1:0] i_level,

    // decision
    output logic       o_dec_valid,
    output tr_dec_t    o_dec,
    output tr_events_t o_events
);

  localparam int SPB = TR_SPB;
  localparam int LOOK = TR_LOOKAHEAD;
  localparam int REACH = TR_SPB + 2 * TR_D - 2;
  localparam int TERMS = TR_D - 1;
  localparam int POS_W = TR_SPB_SHIFT;
  localparam int RAW_W = 2 * SYM_W + 2;
  localparam int WINDOWS = 4;
  localparam int WINDOW_W = $clog2(WINDOWS);
  localparam int RADIX = 8;
  localparam int GROUPS1 = SPB / RADIX;
  localparam int GROUPS2 = ceil_div(GROUPS1, RADIX);
  localparam int E_STAGES = 4;
  localparam int PIPE = 13;

  typedef logic signed [RAW_W-1:0] raw_t;
  typedef logic [TR_MET_W-1:0] met_t;

  // a candidate inside the peak search, P being its key
  typedef struct packed {
    logic              pend;
    logic [POS_W-1:0]  pos;
    logic [TR_E_W-1:0] energy;
    met_t              p_next;
    met_t              p_prev;
  } cand_t;

  localparam int CAND_W = $bits(cand_t);

  // a candidate with its sample index, after the beat's search
  typedef struct packed {
    logic [TR_SAMPLE_W-1:0] peak;
    logic                   pend;
    logic [TR_E_W-1:0]      energy;
    met_t                   p_next;
    met_t                   p_prev;
  } peak_t;

  localparam int PEAK_W = $bits(peak_t);

  // settings and grant held with a window
  typedef struct packed {
    tr_win_t               win;
    logic [TR_THR_W-1:0]   thr;
    logic [TR_H_W-1:0]     half;
    logic [TR_LEVEL_W-1:0] level;
  } settings_t;

  // Stage 0 registers the beat inside the unit, in five copies kept apart: one for each sample
  // as the newer and one as the older operand of each of its two products, and one for its power.
  // The products missed the clock from the ingress register across the unit border, and from
  // fewer copies by the fan-out of each bit into the products.
  localparam int PAIR_W = 2 * SYM_W + 1;

  typedef logic signed [PAIR_W-1:0] pair_t;

  (* keep *)
  tr_beat_t re_new_r;
  (* keep *)
  tr_beat_t im_new_r;
  (* keep *)
  tr_beat_t re_old_r;
  (* keep *)
  tr_beat_t im_old_r;
  (* keep *)
  tr_beat_t power_r;
  cplx_t prev_x_r[2];
  cplx_t prev_y_r[2];

  always_ff @(posedge i_clk) begin
    re_new_r <= i_beat;
    im_new_r <= i_beat;
    re_old_r <= i_beat;
    im_old_r <= i_beat;
    power_r  <= i_beat;
    for (int s = 0; s < 2; s++) begin
      prev_x_r[s] <= re_old_r.x[SPB-2+s];
      prev_y_r[s] <= re_old_r.y[SPB-2+s];
    end
  end

  function automatic tr_z_t round_z(input raw_t value);
    raw_t rounded;
    rounded = (value + raw_t'(1 << (TR_Z_SHIFT - 1))) >>> TR_Z_SHIFT;
    if (rounded > raw_t'((1 << (TR_Z_W - 1)) - 1)) begin
      return tr_z_t'((1 << (TR_Z_W - 1)) - 1);
    end
    if (rounded < -raw_t'(1 << (TR_Z_W - 1))) begin
      return tr_z_t'(-(1 << (TR_Z_W - 1)));
    end
    return tr_z_t'(rounded);
  endfunction

  function automatic pair_t dot(input sym_t a_i, input sym_t a_q, input sym_t b_i, input sym_t b_q);
    return pair_t'(a_i) * pair_t'(b_i) + pair_t'(a_q) * pair_t'(b_q);
  endfunction

  function automatic pair_t wedge(input sym_t a_i, input sym_t a_q, input sym_t b_i,
                                  input sym_t b_q);
    return pair_t'(a_i) * pair_t'(b_q) - pair_t'(a_q) * pair_t'(b_i);
  endfunction

  // stage 1: products of the newest samples, summed per polarization
  pair_t re_x_r[SPB];
  pair_t re_y_r[SPB];
  pair_t im_x_r[SPB];
  pair_t im_y_r[SPB];
  pair_t power_x_r[SPB];
  pair_t power_y_r[SPB];

  always_ff @(posedge i_clk) begin
    cplx_t x_re_old;
    cplx_t y_re_old;
    cplx_t x_im_old;
    cplx_t y_im_old;
    for (int s = 0; s < SPB; s++) begin
      x_re_old = (s >= 2) ? re_old_r.x[s-2] : prev_x_r[s];
      y_re_old = (s >= 2) ? re_old_r.y[s-2] : prev_y_r[s];
      x_im_old = (s >= 2) ? im_old_r.x[s-2] : prev_x_r[s];
      y_im_old = (s >= 2) ? im_old_r.y[s-2] : prev_y_r[s];
      re_x_r[s] <= dot(x_re_old.i, x_re_old.q, re_new_r.x[s].i, re_new_r.x[s].q);
      re_y_r[s] <= dot(y_re_old.i, y_re_old.q, re_new_r.y[s].i, re_new_r.y[s].q);
      im_x_r[s] <= wedge(x_im_old.i, x_im_old.q, im_new_r.x[s].i, im_new_r.x[s].q);
      im_y_r[s] <= wedge(y_im_old.i, y_im_old.q, im_new_r.y[s].i, im_new_r.y[s].q);
      power_x_r[s] <= dot(power_r.x[s].i, power_r.x[s].q, power_r.x[s].i, power_r.x[s].q);
      power_y_r[s] <= dot(power_r.y[s].i, power_r.y[s].q, power_r.y[s].i, power_r.y[s].q);
    end
  end

  // Stage 2 forms Z and e, rounded and saturated, and the sum and difference of the parts of Z
  // that the correlation weights take, so that the trees start from registers.
  localparam int TERM_W = TR_Z_W + 1;

  typedef logic signed [TERM_W-1:0] term_t;

  tr_zc_t z_new[SPB];
  term_t zs_new[SPB];
  term_t zd_new[SPB];
  logic [TR_ES_W-1:0] e_new[SPB];

  always_comb begin
    raw_t power;
    for (int s = 0; s < SPB; s++) begin
      z_new[s].i = round_z(raw_t'(re_x_r[s]) + raw_t'(re_y_r[s]));
      z_new[s].q = round_z(raw_t'(im_x_r[s]) + raw_t'(im_y_r[s]));
      zs_new[s] = term_t'(z_new[s].i) + term_t'(z_new[s].q);
      zd_new[s] = term_t'(z_new[s].i) - term_t'(z_new[s].q);
      power = raw_t'(power_x_r[s]) + raw_t'(power_y_r[s]);
      e_new[s] = TR_ES_W'((power + raw_t'(1 << (TR_Z_SHIFT - 1))) >>> TR_Z_SHIFT);
    end
  end

  // stage 3: samples of the last LOOK + 1 beats, the oldest first
  tr_zc_t z_r[LOOK+1][SPB];
  term_t zs_r[LOOK+1][SPB];
  term_t zd_r[LOOK+1][SPB];
  logic [TR_ES_W-1:0] e_r[LOOK+1][SPB];

  always_ff @(posedge i_clk) begin
    z_r[0]  <= z_new;
    zs_r[0] <= zs_new;
    zd_r[0] <= zd_new;
    e_r[0]  <= e_new;
    for (int beat = 1; beat <= LOOK; beat++) begin
      z_r[beat]  <= z_r[beat-1];
      zs_r[beat] <= zs_r[beat-1];
      zd_r[beat] <= zd_r[beat-1];
      e_r[beat]  <= e_r[beat-1];
    end
  end

  tr_zc_t z_reach[2:REACH-1];
  term_t zs_reach[2:REACH-1];
  term_t zd_reach[2:REACH-1];
  logic [TR_ES_W-1:0] e_reach[REACH];

  always_comb begin
    for (int m = 0; m < REACH; m++) begin
      e_reach[m] = e_r[LOOK-m/SPB][m%SPB];
    end
    for (int m = 2; m < REACH; m++) begin
      z_reach[m]  = z_r[LOOK-m/SPB][m%SPB];
      zs_reach[m] = zs_r[LOOK-m/SPB][m%SPB];
      zd_reach[m] = zd_r[LOOK-m/SPB][m%SPB];
    end
  end

  // beat control along the stages
  logic [9:1] valid_r;
  logic [TR_BEAT_IDX_W-1:0] cand_beat_r[1:9];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[8:1], i_beat_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    cand_beat_r[1] <= i_beat_idx - TR_BEAT_IDX_W'(LOOK);
    for (int stage = 2; stage <= 9; stage++) begin
      cand_beat_r[stage] <= cand_beat_r[stage-1];
    end
  end

  // beats whose candidates read only samples from after the reset, for the assertions
  logic [$clog2(LOOK+2):0] filled_r;
  logic [5:1] defined_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filled_r  <= '0;
      defined_r <= '0;
    end else begin
      if (i_beat_valid && filled_r <= ($clog2(LOOK + 2) + 1)'(LOOK)) begin
        filled_r <= filled_r + 1'b1;
      end
      defined_r <= {defined_r[4:1], i_beat_valid && filled_r > ($clog2(LOOK + 2) + 1)'(LOOK)};
    end
  end

  // Pattern weights, decoded once per symbol when a window starts. With s(b) = 1 - 2b, each
  // product of two pattern signs is s of their XOR, so 2 - (number of set XORs) gives v_k.
  typedef logic signed [2:0] weight_t;

  function automatic void weight(input logic [3:0] last, input logic [3:0] now, output weight_t re,
                                 output weight_t im);
    logic [3:0] re_flips;
    logic [3:0] im_flips;
    re_flips = last ^ now;
    im_flips = {~(last[3] ^ now[2]), last[2] ^ now[3], ~(last[1] ^ now[0]), last[0] ^ now[1]};
    re = weight_t'(2) - weight_t'($countones(re_flips));
    im = weight_t'(2) - weight_t'($countones(im_flips));
  endfunction

  // conj(v) Z has Re = vr Re Z + vi Im Z and Im = vr Im Z - vi Re Z, each a kept form of Z
  // (0 for 2 Re Z, 1 for 2 Im Z, 2 for Re Z + Im Z, 3 for Re Z - Im Z) and a sign
  typedef struct packed {
    logic       keep;
    logic [1:0] form;
    logic       neg;
  } part_t;

  function automatic void terms_of(input weight_t vr, input weight_t vi, output part_t re,
                                   output part_t im);
    re = '0;
    im = '0;
    if (vr != 0 && vi == 0) begin
      re = '{keep: 1'b1, form: 2'd0, neg: vr < 0};
      im = '{keep: 1'b1, form: 2'd1, neg: vr < 0};
    end else if (vr == 0 && vi != 0) begin
      re = '{keep: 1'b1, form: 2'd1, neg: vi < 0};
      im = '{keep: 1'b1, form: 2'd0, neg: vi > 0};
    end else if (vr != 0 && vr == vi) begin
      re = '{keep: 1'b1, form: 2'd2, neg: vr < 0};
      im = '{keep: 1'b1, form: 2'd3, neg: vr > 0};
    end else if (vr != 0) begin
      re = '{keep: 1'b1, form: 2'd3, neg: vr < 0};
      im = '{keep: 1'b1, form: 2'd2, neg: vr < 0};
    end
  endfunction

  part_t re_part[TERMS];
  part_t im_part[TERMS];
  logic [TR_C_W-1:0] re_ones;
  logic [TR_C_W-1:0] im_ones;
  logic re_keep_r[TERMS];
  logic [1:0] re_form_r[TERMS];
  logic re_neg_r[TERMS];
  logic im_keep_r[TERMS];
  logic [1:0] im_form_r[TERMS];
  logic im_neg_r[TERMS];
  logic [TR_C_W-1:0] re_ones_r;
  logic [TR_C_W-1:0] im_ones_r;

  always_comb begin
    weight_t vr;
    weight_t vi;
    re_ones = '0;
    im_ones = '0;
    for (int k = 1; k <= TERMS; k++) begin
      weight(i_pattern[4*(k-1)+:4], i_pattern[4*k+:4], vr, vi);
      terms_of(vr, vi, re_part[k-1], im_part[k-1]);
      re_ones += TR_C_W'(re_part[k-1].neg);
      im_ones += TR_C_W'(im_part[k-1].neg);
    end
  end

  // The previous window's last candidates are in the trees no later than the cycle of the next
  // window's start, before its weights apply, so one set of weights serves both. Reset clears
  // them, so that every metric is defined.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < TERMS; k++) begin
        re_keep_r[k] <= 1'b0;
        re_neg_r[k]  <= 1'b0;
        im_keep_r[k] <= 1'b0;
        im_neg_r[k]  <= 1'b0;
      end
      re_ones_r <= '0;
      im_ones_r <= '0;
    end else if (i_win_start) begin
      for (int k = 0; k < TERMS; k++) begin
        re_keep_r[k] <= re_part[k].keep;
        re_neg_r[k]  <= re_part[k].neg;
        im_keep_r[k] <= im_part[k].keep;
        im_neg_r[k]  <= im_part[k].neg;
      end
      re_ones_r <= re_ones;
      im_ones_r <= im_ones;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_start) begin
      for (int k = 0; k < TERMS; k++) begin
        re_form_r[k] <= re_part[k].form;
        im_form_r[k] <= im_part[k].form;
      end
    end
  end

  // stages 4 and 5 correlation, 6 and 7 metric, 4 to 7 energy
  met_t p_s7[SPB];
  logic [TR_E_W-1:0] energy_s7[SPB];

  // Each candidate squares its own sums, so the sums leave bcr_tr_detect_corr only for the
  // proofs of the correlation and are left open here.
  bcr_tr_detect_corr u_corr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (defined_r[5]),
      .i_z      (z_reach),
      .i_zs     (zs_reach),
      .i_zd     (zd_reach),
      .i_re_keep(re_keep_r),
      .i_re_form(re_form_r),
      .i_re_neg (re_neg_r),
      .i_im_keep(im_keep_r),
      .i_im_form(im_form_r),
      .i_im_neg (im_neg_r),
      .i_re_ones(re_ones_r),
      .i_im_ones(im_ones_r),
      .o_re     (),
      .o_im     (),
      .o_p      (p_s7)
  );

  bcr_tr_detect_energy #(
      .STAGES(E_STAGES)
  ) u_energy (
      .i_clk   (i_clk),
      .i_e     (e_reach),
      .o_energy(energy_s7)
  );

  // window queue, written at the window start and read by the search from stage 5 on
  settings_t settings_r[WINDOWS];
  logic [TR_SAMPLE_W-1:0] win_first_r[WINDOWS];
  logic [TR_SAMPLE_W-1:0] win_last_r[WINDOWS];
  logic [WINDOW_W:0] put_r;
  logic [WINDOW_W:0] search_r;
  logic [WINDOW_W:0] free_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      put_r <= '0;
    end else if (i_win_start) begin
      put_r <= put_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_win_start) begin
      settings_r[put_r[WINDOW_W-1:0]].win <= i_win;
      settings_r[put_r[WINDOW_W-1:0]].thr <= i_thr;
      settings_r[put_r[WINDOW_W-1:0]].half <= i_half;
      settings_r[put_r[WINDOW_W-1:0]].level <= i_level;
      win_first_r[put_r[WINDOW_W-1:0]] <= {i_win.grant.start - TR_TS_W'(i_win.grant.half), 1'b0};
      win_last_r[put_r[WINDOW_W-1:0]] <= {i_win.grant.start + TR_TS_W'(i_win.grant.half), 1'b0};
    end
  end

  // Stage 5 places the next beat against every queued window, as the window will read in the
  // next cycle, so that stage 6 only selects the oldest open one. A window written now begins
  // after the beat that stage 5 places, so it is marked outside without reading the ports.
  logic [SPB-1:0] mask_r[WINDOWS];
  logic near_r[WINDOWS];
  logic ahead_r[WINDOWS];
  logic at_first_r[WINDOWS];
  logic at_last_r[WINDOWS];

  always_ff @(posedge i_clk) begin
    logic fresh;
    logic signed [TR_BEAT_IDX_W-1:0] from_first;
    logic signed [TR_BEAT_IDX_W-1:0] from_last;
    logic [POS_W-1:0] low;
    logic [POS_W-1:0] high;
    for (int slot = 0; slot < WINDOWS; slot++) begin
      fresh = i_win_start && put_r[WINDOW_W-1:0] == WINDOW_W'(slot);
      from_first = cand_beat_r[5] - win_first_r[slot][TR_SAMPLE_W-1:POS_W];
      from_last = cand_beat_r[5] - win_last_r[slot][TR_SAMPLE_W-1:POS_W];
      low = (from_first == 0) ? win_first_r[slot][POS_W-1:0] : '0;
      high = (from_last == 0) ? win_last_r[slot][POS_W-1:0] : POS_W'(SPB - 1);
      near_r[slot] <= !fresh && from_first >= 0 && from_last <= 0;
      ahead_r[slot] <= fresh || from_last <= 0;
      at_first_r[slot] <= !fresh && from_first == 0;
      at_last_r[slot] <= !fresh && from_last == 0;
      for (int s = 0; s < SPB; s++) begin
        mask_r[slot][s] <= POS_W'(s) >= low && POS_W'(s) <= high;
      end
    end
  end

  // stage 6: the candidates of the beat that lie in the oldest open window
  logic [WINDOW_W-1:0] head;
  logic head_valid;
  logic in_window;
  logic first_beat;
  logic last_beat;

  always_comb begin
    head       = search_r[WINDOW_W-1:0];
    head_valid = search_r != put_r;
    in_window  = valid_r[6] && head_valid && near_r[head];
    first_beat = in_window && at_first_r[head];
    last_beat  = in_window && at_last_r[head];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      search_r <= '0;
    end else if (last_beat) begin
      search_r <= search_r + 1'b1;
    end
  end

  logic [SPB-1:0] take_s7;
  logic [9:7] in_window_r;
  logic first_r[7:9];
  logic last_r[7:9];
  logic [WINDOW_W-1:0] slot_idx_r[7:9];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_window_r <= '0;
    end else begin
      in_window_r <= {in_window_r[8:7], in_window};
    end
  end

  always_ff @(posedge i_clk) begin
    take_s7       <= in_window ? mask_r[head] : '0;
    first_r[7]    <= first_beat;
    last_r[7]     <= last_beat;
    slot_idx_r[7] <= head;
    for (int stage = 8; stage <= 9; stage++) begin
      first_r[stage]    <= first_r[stage-1];
      last_r[stage]     <= last_r[stage-1];
      slot_idx_r[stage] <= slot_idx_r[stage-1];
    end
  end

  // stage 7: candidates with their neighbours, the previous beat's last one before the first
  met_t p_last_r;
  met_t p_first_r[8:9];

  always_ff @(posedge i_clk) begin
    p_last_r     <= p_s7[SPB-1];
    p_first_r[8] <= p_s7[0];
    p_first_r[9] <= p_first_r[8];
  end

  logic leaf_valid[SPB];
  met_t leaf_key[SPB];
  logic [CAND_W-1:0] leaf_data[SPB];

  always_comb begin
    cand_t cand;
    for (int s = 0; s < SPB; s++) begin
      cand.pend     = s == SPB - 1;
      cand.pos      = POS_W'(s);
      cand.energy   = energy_s7[s];
      cand.p_next   = (s == SPB - 1) ? '0 : p_s7[(s+1)%SPB];
      cand.p_prev   = (s == 0) ? p_last_r : p_s7[(s+SPB-1)%SPB];
      leaf_valid[s] = take_s7[s];
      leaf_key[s]   = p_s7[s];
      leaf_data[s]  = cand;
    end
  end

  // stage 8: best of each group of eight
  logic best1_valid_r[GROUPS1];
  met_t best1_key_r[GROUPS1];
  logic [CAND_W-1:0] best1_data_r[GROUPS1];

  for (genvar group = 0; group < GROUPS1; group++) begin : g_best1
    logic in_valid[RADIX];
    met_t in_key[RADIX];
    logic [CAND_W-1:0] in_data[RADIX];
    logic best_valid;
    met_t best_key;
    logic [CAND_W-1:0] best_data;

    always_comb begin
      for (int entry = 0; entry < RADIX; entry++) begin
        in_valid[entry] = leaf_valid[group*RADIX+entry];
        in_key[entry]   = leaf_key[group*RADIX+entry];
        in_data[entry]  = leaf_data[group*RADIX+entry];
      end
    end

    bcr_tr_detect_max #(
        .N     (RADIX),
        .KEY_W (TR_MET_W),
        .DATA_W(CAND_W)
    ) u_max (
        .i_valid(in_valid),
        .i_key  (in_key),
        .i_data (in_data),
        .o_valid(best_valid),
        .o_key  (best_key),
        .o_data (best_data)
    );

    always_ff @(posedge i_clk) begin
      best1_valid_r[group] <= best_valid;
      best1_key_r[group]   <= best_key;
      best1_data_r[group]  <= best_data;
    end
  end

  // stage 9: best of the beat, in at most two parts
  logic best2_valid_r[GROUPS2];
  met_t best2_key_r[GROUPS2];
  logic [CAND_W-1:0] best2_data_r[GROUPS2];

  for (genvar group = 0; group < GROUPS2; group++) begin : g_best2
    localparam int FIRST = group * RADIX;
    localparam int COUNT = (GROUPS1 - FIRST < RADIX) ? GROUPS1 - FIRST : RADIX;
    logic in_valid[COUNT];
    met_t in_key[COUNT];
    logic [CAND_W-1:0] in_data[COUNT];
    logic best_valid;
    met_t best_key;
    logic [CAND_W-1:0] best_data;

    always_comb begin
      for (int entry = 0; entry < COUNT; entry++) begin
        in_valid[entry] = best1_valid_r[FIRST+entry];
        in_key[entry]   = best1_key_r[FIRST+entry];
        in_data[entry]  = best1_data_r[FIRST+entry];
      end
    end

    bcr_tr_detect_max #(
        .N     (COUNT),
        .KEY_W (TR_MET_W),
        .DATA_W(CAND_W)
    ) u_max (
        .i_valid(in_valid),
        .i_key  (in_key),
        .i_data (in_data),
        .o_valid(best_valid),
        .o_key  (best_key),
        .o_data (best_data)
    );

    always_ff @(posedge i_clk) begin
      best2_valid_r[group] <= best_valid;
      best2_key_r[group]   <= best_key;
      best2_data_r[group]  <= best_data;
    end
  end

  // Stage 10 merges the running peak with the beat's best, earlier candidates first. The metric
  // after a beat's last candidate belongs to the next beat, so a running peak there (pend) takes
  // it from that beat's first candidate one cycle later.
  logic run_valid_r;
  met_t run_key_r;
  peak_t run_r;
  logic merge_valid[GROUPS2+1];
  met_t merge_key[GROUPS2+1];
  logic [PEAK_W-1:0] merge_data[GROUPS2+1];
  logic merged_valid;
  met_t merged_key;
  peak_t merged;

  always_comb begin
    peak_t entry;
    cand_t cand;
    entry = run_r;
    if (run_r.pend) begin
      entry.p_next = p_first_r[9];
      entry.pend   = 1'b0;
    end
    merge_valid[0] = run_valid_r && !first_r[9];
    merge_key[0]   = run_key_r;
    merge_data[0]  = entry;
    for (int group = 0; group < GROUPS2; group++) begin
      cand                 = best2_data_r[group];
      entry.peak           = {cand_beat_r[9], cand.pos};
      entry.pend           = cand.pend;
      entry.energy         = cand.energy;
      entry.p_next         = cand.p_next;
      entry.p_prev         = cand.p_prev;
      merge_valid[group+1] = best2_valid_r[group];
      merge_key[group+1]   = best2_key_r[group];
      merge_data[group+1]  = entry;
    end
  end

  bcr_tr_detect_max #(
      .N     (GROUPS2 + 1),
      .KEY_W (TR_MET_W),
      .DATA_W(PEAK_W)
  ) u_merge (
      .i_valid(merge_valid),
      .i_key  (merge_key),
      .i_data (merge_data),
      .o_valid(merged_valid),
      .o_key  (merged_key),
      .o_data (merged)
  );

  logic step;
  logic done;

  assign step = valid_r[9] && in_window_r[9];
  assign done = step && last_r[9];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_valid_r <= 1'b0;
    end else if (step) begin
      run_valid_r <= merged_valid && !last_r[9];
    end
  end

  always_ff @(posedge i_clk) begin
    if (step) begin
      run_key_r <= merged_key;
      run_r     <= merged;
    end
  end

  // The window's peak is held while its decision is formed. Windows end at least four beats
  // apart, so it is not overwritten before the decision leaves.
  logic [3:1] dec_r;
  met_t peak_key_r;
  peak_t peak_r;
  settings_t dec_settings_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_r <= '0;
    end else begin
      dec_r <= {dec_r[2:1], done};
    end
  end

  always_ff @(posedge i_clk) begin
    if (done) begin
      peak_key_r     <= merged_valid ? merged_key : '0;
      peak_r         <= merged;
      dec_settings_r <= settings_r[slot_idx_r[9]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r <= '0;
    end else if (done) begin
      free_r <= free_r + 1'b1;
    end
  end

  // stages 11 to 13: threshold test and fine offset
  logic found_s13;
  logic signed [TR_FINE_W-1:0] fine_s13;

  bcr_tr_detect_decide u_decide (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (dec_r[1]),
      .i_p     (peak_key_r),
      .i_p_prev(peak_r.p_prev),
      .i_p_next(peak_r.p_next),
      .i_energy(peak_r.energy),
      .i_thr   (dec_settings_r.thr),
      .o_found (found_s13),
      .o_fine  (fine_s13)
  );

  // stage 13: decision, with the last stage of the test
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_dec_valid <= 1'b0;
      o_events    <= '0;
    end else begin
      o_dec_valid        <= dec_r[3];
      o_events           <= '0;
      o_events.found     <= dec_r[3] && found_s13;
      o_events.not_found <= dec_r[3] && !found_s13;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dec_r[3]) begin
      o_dec.seq       <= dec_settings_r.win.seq;
      o_dec.grant     <= dec_settings_r.win.grant;
      o_dec.last_beat <= dec_settings_r.win.last_beat;
      o_dec.found     <= found_s13;
      o_dec.peak      <= peak_r.peak;
      o_dec.fine      <= fine_s13;
      o_dec.metric    <= peak_key_r;
      o_dec.energy    <= peak_r.energy;
      o_dec.half      <= dec_settings_r.half;
      o_dec.level     <= dec_settings_r.level;
    end
  end

  // build checks
  if (LOOK * SPB < 2 * (TR_D - 1)) begin : g_bad_look
    $error(
        "bcr_tr_detect: %0d beats of look-ahead do not reach %0d samples past a beat",
        LOOK,
        2 * (TR_D - 1)
    );
  end
  if (LOOK > TR_SPAN_GAP) begin : g_bad_gap
    $error("bcr_tr_detect: the next window's weights would reach the trees of the last one");
  end
  if (GROUPS2 > 2 || SPB % RADIX != 0) begin : g_bad_spb
    $error("bcr_tr_detect: the peak search takes %0d samples a beat in two levels of eight", SPB);
  end
  if (PIPE >= TR_DET_PIPE) begin : g_bad_pipe
    $error("bcr_tr_detect: %0d stages exceed TR_DET_PIPE", PIPE);
  end

  // assertions
  logic [WINDOW_W:0] open_windows;
  logic [WINDOW_W:0] searched;

  assign open_windows = put_r - free_r;
  assign searched = search_r - free_r;

  logic signed [TR_BEAT_IDX_W-1:0] new_from_first;

  assign new_from_first = cand_beat_r[5]
      - TR_BEAT_IDX_W'((i_win.grant.start - TR_TS_W'(i_win.grant.half)) >> (POS_W - 1));

  property p_new_window_later;
    @(posedge i_clk) disable iff (!i_rst_n) i_win_start && valid_r[5] |-> new_from_first < 0;
  endproperty

  property p_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_win_start |-> open_windows < (WINDOW_W + 1)'(WINDOWS);
  endproperty

  property p_search_order;
    @(posedge i_clk) disable iff (!i_rst_n) searched <= open_windows;
  endproperty

  property p_head_ahead;
    @(posedge i_clk) disable iff (!i_rst_n) valid_r[6] && head_valid |-> ahead_r[head];
  endproperty

  property p_decision_apart;
    @(posedge i_clk) disable iff (!i_rst_n) done |-> dec_r == '0;
  endproperty

  property p_peak_held;
    @(posedge i_clk) disable iff (!i_rst_n) dec_r[1] |-> !peak_r.pend;
  endproperty

  property p_peak_found;
    @(posedge i_clk) disable iff (!i_rst_n) done |-> merged_valid && !merged.pend;
  endproperty

  property p_window_open;
    @(posedge i_clk) disable iff (!i_rst_n) done |-> free_r != put_r;
  endproperty

  a_new_window_later :
  assert property (p_new_window_later);
  a_queue_room :
  assert property (p_queue_room);
  a_search_order :
  assert property (p_search_order);
  a_head_ahead :
  assert property (p_head_ahead);
  a_decision_apart :
  assert property (p_decision_apart);
  a_peak_held :
  assert property (p_peak_held);
  a_peak_found :
  assert property (p_peak_found);
  a_window_open :
  assert property (p_window_open);

endmodule
