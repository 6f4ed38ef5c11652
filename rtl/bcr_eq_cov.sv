module bcr_eq_cov
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // job
    input logic    i_job_valid,
    input eq_job_t i_job,

    // store reads
    output logic                       o_rd_en,
    output logic      [ EQ_SLOT_W-1:0] o_rd_slot,
    output logic      [BEAT_IDX_W-1:0] o_rd_beat,
    output rd_tag_t                    o_rd_tag,
    input  logic                       i_rd_valid,
    input  beat_t                      i_rd_data,
    input  ref_beat_t                  i_rd_ref,
    input  rd_tag_t                    i_rd_tag,

    // frequency step
    input logic             i_w_valid,
    input logic [EST_W-1:0] i_w,

    // correlations
    output logic              o_r_valid,
    output r_set_t            o_r,
    output logic              o_p_valid,
    output p_set_t            o_p,
    output logic   [ET_W-1:0] o_et
);

  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int SHIFTS = 3 * HALF + 1;
  localparam int WIN = LANES + 3 * HALF;
  localparam int PLAIN = TRIBS + 1;
  localparam int CORR_W = max2(R_W, P_W);
  localparam int R_STORED = (R_SWEEPS - 1) * CORR_PAR;
  localparam int P_STORED = (P_SWEEPS - 1) * CORR_PAR;
  localparam int SELECT_LANES = 8;
  localparam int SELECT_COPIES = ceil_div(LANES, SELECT_LANES);

  typedef enum logic [1:0] {
    IDLE = 2'd0,
    RF   = 2'd1,
    P    = 2'd2
  } state_e;

  // operand selects of one correlation: shifted tributary and offset, plain tributary or target
  typedef struct packed {
    logic [TRIBS-1:0][SHIFTS-1:0] shifted;
    logic [PLAIN-1:0]             plain;
  } select_t;

  typedef sym_t [TRIBS-1:0][LANES-1:0] tribs_t;
  typedef sym_t [TRIBS-1:0][WIN-1:0] window_t;

  // c_ab(l): x_a plain, x_b shifted by l
  function automatic select_t r_select(input int index);
    select_t select;
    select = '0;
    for (int a = 0; a < TRIBS; a++) begin
      for (int b = 0; b < TRIBS; b++) begin
        for (int l = 0; l < NTAPS; l++) begin
          if ((l > 0 || a <= b) && r_index(a, b, l) == index) begin
            select.plain[a] = 1'b1;
            select.shifted[b][HALF+l] = 1'b1;
          end
        end
      end
    end
    return select;
  endfunction

  // P(aK+n, c): target c plain, x_a shifted by n - H
  function automatic select_t p_select(input int index);
    select_t select;
    select = '0;
    for (int a = 0; a < TRIBS; a++) begin
      for (int n = 0; n < NTAPS; n++) begin
        for (int c = 0; c < TRIBS; c++) begin
          if (p_index(a, n, c) == index) begin
            select.plain[TRIBS]  = 1'b1;
            select.shifted[a][n] = 1'b1;
          end
        end
      end
    end
    return select;
  endfunction

  // selects that a slot's register can ever hold, over every tag
  function automatic select_t slot_reach(input int slot);
    select_t reach;
    reach = '0;
    for (int sweep = 0; sweep < 2 ** SWEEP_W; sweep++) begin
      reach |= r_select(sweep * CORR_PAR + slot) | p_select(sweep * CORR_PAR + slot);
    end
    return reach;
  endfunction

  function automatic tribs_t split(input beat_t beat);
    tribs_t tribs;
    for (int lane = 0; lane < LANES; lane++) begin
      tribs[0][lane] = beat.x[lane].i;
      tribs[1][lane] = beat.x[lane].q;
      tribs[2][lane] = beat.y[lane].i;
      tribs[3][lane] = beat.y[lane].q;
    end
    return tribs;
  endfunction

  // job settings
  state_e                       state_r;
  logic                         busy_r;
  logic        [ EQ_SLOT_W-1:0] slot_r;
  logic        [BEAT_IDX_W-1:0] beat_last_r;
  logic        [   SWEEP_W-1:0] rf_last_r;
  logic        [     AMP_W-1:0] amp_r;
  logic        [     EST_W-1:0] w_r;
  logic                         w_seen_r;
  logic        [BEAT_IDX_W-1:0] beat_r;
  logic        [   SWEEP_W-1:0] sweep_r;

  logic        [       T_W-1:0] job_tb;
  logic        [    EQ_M_W-1:0] job_passes;
  logic        [BEAT_IDX_W-1:0] beat_last;
  logic        [   SWEEP_W-1:0] sweep_last;
  logic                         rd_en;
  sweep_kind_e                  rd_kind;
  logic        [   SWEEP_W-1:0] rd_sweep;
  logic        [BEAT_IDX_W-1:0] rd_beat;
  logic                         rd_last;
  logic        [     EST_W-1:0] step;

  assign job_tb     = i_job.cfg.t >> LANE_SHIFT;
  assign job_passes = (i_job.cfg.m + 1'b1) >> 1;

  // read issue, from the job's start cycle
  always_comb begin
    rd_en      = 1'b0;
    rd_kind    = SWEEP_RF;
    rd_sweep   = sweep_r;
    rd_beat    = beat_r;
    beat_last  = beat_last_r;
    sweep_last = rf_last_r;
    if (i_job_valid) begin
      rd_en     = 1'b1;
      rd_sweep  = '0;
      rd_beat   = '0;
      beat_last = BEAT_IDX_W'(job_tb - 1'b1);
      if (int'(job_passes) > R_SWEEPS) begin
        sweep_last = SWEEP_W'(job_passes - 1'b1);
      end else begin
        sweep_last = SWEEP_W'(R_SWEEPS - 1);
      end
    end else if (state_r == RF) begin
      rd_en = 1'b1;
    end else if (state_r == P) begin
      rd_en      = w_seen_r || i_w_valid;
      rd_kind    = SWEEP_P;
      sweep_last = SWEEP_W'(P_SWEEPS - 1);
    end
    rd_last = rd_beat == beat_last;
  end

  assign step           = i_w_valid ? i_w : w_r;

  assign o_rd_en        = rd_en;
  assign o_rd_slot      = i_job_valid ? i_job.slot : slot_r;
  assign o_rd_beat      = rd_beat;
  assign o_rd_tag.kind  = rd_kind;
  assign o_rd_tag.sweep = rd_sweep;
  assign o_rd_tag.beat  = rd_beat;
  assign o_rd_tag.last  = rd_last;
  assign o_rd_tag.first = rd_beat == '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= IDLE;
      w_seen_r <= 1'b0;
      beat_r   <= '0;
      sweep_r  <= '0;
    end else begin
      if (i_job_valid) begin
        w_seen_r <= 1'b0;
      end else if (i_w_valid) begin
        w_seen_r <= 1'b1;
      end
      if (rd_en) begin
        if (!rd_last) begin
          beat_r <= rd_beat + 1'b1;
        end else begin
          beat_r <= '0;
        end
        if (rd_last && rd_sweep == sweep_last) begin
          sweep_r <= '0;
          state_r <= (rd_kind == SWEEP_RF) ? P : IDLE;
        end else begin
          if (rd_last) begin
            sweep_r <= rd_sweep + 1'b1;
          end
          if (i_job_valid) begin
            state_r <= RF;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_job_valid) begin
      slot_r      <= i_job.slot;
      beat_last_r <= beat_last;
      rf_last_r   <= sweep_last;
      amp_r       <= i_job.cfg.amp;
    end
    if (i_w_valid) begin
      w_r <= i_w;
    end
  end

  // target of each P read
  logic   nco_valid;
  tribs_t target;

  assign nco_valid = rd_en && rd_kind == SWEEP_P;

  bcr_eq_cov_target u_target (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(nco_valid),
      .i_first(nco_valid && rd_beat == '0),
      .i_step (step),
      .i_amp  (amp_r),
      .i_ref  (i_rd_ref),
      .o_t    (target)
  );

  // returned beats: s1 the newest, s2 the center, s3 the one before it
  logic    s1_valid_r;
  rd_tag_t s1_tag_r;
  tribs_t  s1_data_r;
  logic    s2_valid_r;
  rd_tag_t s2_tag_r;
  tribs_t  s2_data_r;
  tribs_t  s3_data_r;

  // A slot's operand selects reach every bit of its operands. Each group of lanes has its own
  // copy, kept apart in synthesis, so that the copy is placed among its loads.
  (* keep *)
  select_t [SELECT_COPIES-1:0] select_r[CORR_PAR];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_rd_valid;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_tag_r  <= i_rd_tag;
    s1_data_r <= split(i_rd_data);
    s2_tag_r  <= s1_tag_r;
    s2_data_r <= s1_data_r;
    s3_data_r <= s2_data_r;
    for (int slot = 0; slot < CORR_PAR; slot++) begin
      for (int copy = 0; copy < SELECT_COPIES; copy++) begin
        if (s1_tag_r.kind == SWEEP_P) begin
          select_r[slot][copy] <= p_select(int'(s1_tag_r.sweep) * CORR_PAR + slot);
        end else begin
          select_r[slot][copy] <= r_select(int'(s1_tag_r.sweep) * CORR_PAR + slot);
        end
      end
    end
  end

  // window of the center beat, zero outside the sweep
  window_t window;

  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int pos = 0; pos < WIN; pos++) begin
        if (pos < HALF) begin
          window[trib][pos] = s2_tag_r.first ? '0 : s3_data_r[trib][LANES-HALF+pos];
        end else if (pos < LANES + HALF) begin
          window[trib][pos] = s2_data_r[trib][pos-HALF];
        end else begin
          window[trib][pos] = s2_tag_r.last ? '0 : s1_data_r[trib][pos-LANES-HALF];
        end
      end
    end
  end

  // correlation engine
  logic                 add;
  logic                 c_add   [CORR_PAR];
  logic    [CORR_W-1:0] c_sum   [CORR_PAR];
  rd_tag_t              b_tag_r;
  rd_tag_t              c_tag_r;

  assign add = s2_valid_r;

  for (genvar slot = 0; slot < CORR_PAR; slot++) begin : g_slot
    // The copies keep the select bits that no tag sets, which the mask leaves without loads.
    localparam select_t REACH = slot_reach(slot);

    sym_t [LANES-1:0] mcand;
    sym_t [LANES-1:0] mplier;

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        select_t select;
        select       = select_r[slot][lane/SELECT_LANES] & REACH;
        mcand[lane]  = '0;
        mplier[lane] = '0;
        for (int trib = 0; trib < TRIBS; trib++) begin
          for (int shift = 0; shift < SHIFTS; shift++) begin
            if (select.shifted[trib][shift]) begin
              mcand[lane] |= window[trib][lane+shift];
            end
          end
          if (select.plain[trib]) begin
            mplier[lane] |= s2_data_r[trib][lane];
          end
        end
        if (select.plain[TRIBS]) begin
          mplier[lane] |= target[slot%TRIBS][lane];
        end
      end
    end

    bcr_eq_cov_dot #(
        .W       (CORR_W),
        .PRODUCTS(LANES)
    ) u_dot (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_add     (add),
        .i_first   (add && s2_tag_r.first),
        .i_mcand   (mcand),
        .i_mplier  (mplier),
        .o_add     (c_add[slot]),
        .o_acc_next(c_sum[slot])
    );
  end

  // target energy, X in P sweep 0 and Y in sweep 1
  localparam int ET_PRODUCTS = 2 * LANES;

  logic                   et_add;
  sym_t [ET_PRODUCTS-1:0] et_operand;
  logic                   et_c_add;
  logic [       ET_W-1:0] et_sum;

  assign et_add = s2_valid_r && s2_tag_r.kind == SWEEP_P && s2_tag_r.sweep < SWEEP_W'(2);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      et_operand[lane]       = target[{s2_tag_r.sweep[0], 1'b0}][lane];
      et_operand[LANES+lane] = target[{s2_tag_r.sweep[0], 1'b1}][lane];
    end
  end

  bcr_eq_cov_dot #(
      .W       (ET_W),
      .PRODUCTS(ET_PRODUCTS)
  ) u_energy (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_add     (et_add),
      .i_first   (et_add && s2_tag_r.first && s2_tag_r.sweep == '0),
      .i_mcand   (et_operand),
      .i_mplier  (et_operand),
      .o_add     (et_c_add),
      .o_acc_next(et_sum)
  );

  always_ff @(posedge i_clk) begin
    b_tag_r <= s2_tag_r;
    c_tag_r <= b_tag_r;
  end

  // sweep results
  logic              end_rf;
  logic              end_p;
  logic              r_done;
  logic              p_done;
  r_val_t            r_stored_r[R_STORED];
  p_val_t            p_stored_r[P_STORED];
  logic   [ET_W-1:0] et_r;

  assign end_rf = c_add[0] && c_tag_r.last && c_tag_r.kind == SWEEP_RF;
  assign end_p  = c_add[0] && c_tag_r.last && c_tag_r.kind == SWEEP_P;
  assign r_done = end_rf && c_tag_r.sweep == SWEEP_W'(R_SWEEPS - 1);
  assign p_done = end_p && c_tag_r.sweep == SWEEP_W'(P_SWEEPS - 1);

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < R_STORED; index++) begin
      if (end_rf && int'(c_tag_r.sweep) == index / CORR_PAR) begin
        r_stored_r[index] <= r_val_t'(c_sum[index%CORR_PAR]);
      end
    end
    for (int index = 0; index < P_STORED; index++) begin
      if (end_p && int'(c_tag_r.sweep) == index / CORR_PAR) begin
        p_stored_r[index] <= p_val_t'(c_sum[index%CORR_PAR]);
      end
    end
    if (et_c_add && c_tag_r.last && c_tag_r.sweep == SWEEP_W'(1)) begin
      et_r <= et_sum;
    end
  end

  // outputs, held until the next job's pulse
  always_ff @(posedge i_clk) begin
    if (r_done) begin
      for (int index = 0; index < R_CORRS; index++) begin
        if (index < R_STORED) begin
          o_r[index] <= r_stored_r[index];
        end else begin
          o_r[index] <= r_val_t'(c_sum[index-R_STORED]);
        end
      end
    end
    if (p_done) begin
      for (int index = 0; index < P_CORRS; index++) begin
        if (index < P_STORED) begin
          o_p[index] <= p_stored_r[index];
        end else begin
          o_p[index] <= p_val_t'(c_sum[index-P_STORED]);
        end
      end
      o_et <= et_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_r_valid <= 1'b0;
      o_p_valid <= 1'b0;
      busy_r    <= 1'b0;
    end else begin
      o_r_valid <= r_done;
      o_p_valid <= p_done;
      if (i_job_valid) begin
        busy_r <= 1'b1;
      end else if (o_p_valid) begin
        busy_r <= 1'b0;
      end
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, i_job.seq, i_job.cfg.bank, i_job.cfg.thr, i_job.cfg.lambda, c_tag_r.beat,
                       c_tag_r.first};

  // checks
  logic r_sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_sent_r <= 1'b0;
    end else if (i_job_valid) begin
      r_sent_r <= 1'b0;
    end else if (o_r_valid) begin
      r_sent_r <= 1'b1;
    end
  end

  property p_job_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_job_valid |-> !busy_r && state_r == IDLE;
  endproperty

  property p_job_shape;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_job_valid |-> job_tb != '0 && int'(job_tb) <= TB_MAX && (i_job.cfg.t & T_W'(LANES - 1)) == '0;
  endproperty

  property p_w_once;
    @(posedge i_clk) disable iff (!i_rst_n) i_w_valid |-> busy_r && !w_seen_r && !i_job_valid;
  endproperty

  // reads issued in the cycles before a reset are flushed by it
  property p_rd_return;
    @(posedge i_clk) disable iff (!i_rst_n)
    ($past(i_rst_n, 1) && $past(i_rst_n, RD_LAT)) |-> i_rd_valid == $past(o_rd_en, RD_LAT);
  endproperty

  property p_rd_tag;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_tag == $past(
        o_rd_tag, RD_LAT
    );
  endproperty

  // a beat inside a sweep is followed by the next one in the next cycle
  property p_beats_in_row;
    @(posedge i_clk) disable iff (!i_rst_n)
    s2_valid_r && !s2_tag_r.last |-> s1_valid_r && s1_tag_r.kind == s2_tag_r.kind
        && s1_tag_r.sweep == s2_tag_r.sweep && s1_tag_r.beat == s2_tag_r.beat + 1'b1;
  endproperty

  property p_reads_in_job;
    @(posedge i_clk) disable iff (!i_rst_n) o_rd_en |-> busy_r || i_job_valid;
  endproperty

  property p_r_before_p;
    @(posedge i_clk) disable iff (!i_rst_n) o_p_valid |-> r_sent_r && busy_r;
  endproperty

  a_job_idle :
  assert property (p_job_idle);
  a_job_shape :
  assert property (p_job_shape);
  a_w_once :
  assert property (p_w_once);
  a_rd_return :
  assert property (p_rd_return);
  a_rd_tag :
  assert property (p_rd_tag);
  a_beats_in_row :
  assert property (p_beats_in_row);
  a_reads_in_job :
  assert property (p_reads_in_job);
  a_r_before_p :
  assert property (p_r_before_p);

`ifndef SYNTHESIS
  // No stage stalls, so R and P come at fixed cycles after the job start, in the last cycles
  // that the job length allows. These checks fail as soon as a change costs a cycle. The bound
  // of P takes w at the bound of bcr_eq_foe, as the job length does.
  int job_age_r;
  int job_t_r;
  int job_m_r;
  int check_tb;
  int w_bound;
  int r_bound;
  int p_bound;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_age_r <= 0;
    end else if (i_job_valid) begin
      job_age_r <= 1;
      job_t_r   <= int'(i_job.cfg.t);
      job_m_r   <= int'(i_job.cfg.m);
    end else begin
      job_age_r <= job_age_r + 1;
    end
  end

  assign check_tb = job_t_r >> LANE_SHIFT;
  assign w_bound  = foe_cycles(job_t_r, job_m_r);
  assign r_bound  = check_tb * R_SWEEPS + R_LAT;
  assign p_bound  = max2(check_tb * R_SWEEPS, w_bound) + check_tb * P_SWEEPS + P_LAT;

  property p_r_in_time;
    @(posedge i_clk) disable iff (!i_rst_n)
    busy_r && !r_sent_r && !o_r_valid |-> job_age_r < r_bound;
  endproperty

  property p_p_in_time;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r && !o_p_valid |-> job_age_r < p_bound;
  endproperty

  a_r_in_time :
  assert property (p_r_in_time);
  a_p_in_time :
  assert property (p_p_in_time);
`endif

endmodule
