module bcr_tr_top
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // input stream, two samples a symbol
    input logic                 i_s_tvalid,
    input logic [TR_BEAT_W-1:0] i_s_tdata,

    // grants
    input  logic                  i_g_tvalid,
    input  logic [TR_GRANT_W-1:0] i_g_tdata,
    output logic                  o_g_tready,

    // output stream, the input ports of bcr_eq_top
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast,

    // burst records
    output logic                 o_srec_valid,
    output logic [TR_SREC_W-1:0] o_srec,
    output logic                 o_erec_valid,
    output logic [TR_EREC_W-1:0] o_erec,

    // apb
    input  logic        i_psel,
    input  logic        i_penable,
    input  logic        i_pwrite,
    input  logic [11:0] i_paddr,
    input  logic [31:0] i_pwdata,
    input  logic [ 3:0] i_pstrb,
    input  logic [ 2:0] i_pprot,
    output logic        o_pready,
    output logic [31:0] o_prdata,
    output logic        o_pslverr,

    output logic o_irq
);

  // elaboration checks
  if (64 % LANES != 0 || LANES % GROUP != 0) begin : g_bad_lanes
    $error("LANES must divide 64 and be a multiple of 8");
  end
  if (TR_D % 8 != 0 || (TR_D != 32 && TR_D != 128)) begin : g_bad_d
    $error("TR_D must be 32 or 128");
  end
  if (TR_W_MAX < TR_W_MIN || TR_W_MAX >= (1 << TR_HW_W)) begin : g_bad_w_max
    $error("TR_W_MAX out of range");
  end
  if (TR_LOOKAHEAD * TR_SPB < 2 * (TR_D - 1)) begin : g_bad_lookahead
    $error("look-ahead shorter than a candidate's pattern");
  end
  if (TR_LOOKAHEAD + 1 > TR_SPAN_GAP) begin : g_bad_span_gap
    $error("span gap shorter than the detector's look-ahead");
  end
  if (TR_ENGINE_LAG < TR_H_MAX + 1 + TR_TONE_PIPE) begin : g_bad_engine_lag
    $error("engine lag shorter than the tone of the smoothing window");
  end
  if (TR_DL_CYCLES < TR_ENGINE_LAG + TR_ENGINE_PIPE + 1) begin : g_bad_delay
    $error("delay line shorter than the engine");
  end
  if (TR_LATENCY > TR_LATENCY_MAX) begin : g_bad_latency
    $error("fixed delay over its limit");
  end
  if (TR_HIST_BEATS < TR_ENGINE_LAG + TR_H_MAX + 1) begin : g_bad_history
    $error("tone history shorter than the engine lag and the smoothing window");
  end
  if (TR_SHIFT_MAX < 2 * TR_SPB - 8 || TR_SPB < 12) begin : g_bad_shift
    $error("three-beat window too short for the drift and the taps");
  end

  // beat streams
  logic [TR_TS_W-1:0] now;
  logic beat_valid;
  tr_beat_t beat;
  logic [TR_BEAT_IDX_W-1:0] beat_idx;
  logic win_start;
  tr_win_t win;
  logic dl_valid;
  tr_beat_t dl_beat;
  logic [TR_BEAT_IDX_W-1:0] dl_idx;

  // settings
  logic [TR_THR_W-1:0] thr;
  logic [TR_LEVEL_W-1:0] level;
  logic [TR_H_W-1:0] half;
  logic [TR_PAT_W-1:0] pattern;

  // decision and queues
  logic dec_valid;
  tr_dec_t dec;
  logic desc_valid;
  tr_desc_t desc;
  logic desc_pop;
  logic phase_valid;
  tr_phase_t phase;
  logic phase_pop;

  // interpolated beats
  logic out_valid;
  beat_t out_beat;
  tr_side_t out_side;

  // events
  tr_events_t ingress_events;
  tr_events_t detect_events;
  tr_events_t egress_events;
  tr_events_t events;

  assign events = ingress_events | detect_events | egress_events;

  bcr_tr_ingress u_ingress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_s_tvalid  (i_s_tvalid),
      .i_s_tdata   (tr_beat_t'(i_s_tdata)),
      .i_g_tvalid  (i_g_tvalid),
      .i_g_tdata   (tr_grant_t'(i_g_tdata)),
      .o_g_tready  (o_g_tready),
      .o_now       (now),
      .o_beat_valid(beat_valid),
      .o_beat      (beat),
      .o_beat_idx  (beat_idx),
      .o_win_start (win_start),
      .o_win       (win),
      .o_dl_valid  (dl_valid),
      .o_dl_beat   (dl_beat),
      .o_dl_idx    (dl_idx),
      .o_events    (ingress_events)
  );

  bcr_tr_detect u_detect (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(beat_valid),
      .i_beat      (beat),
      .i_beat_idx  (beat_idx),
      .i_win_start (win_start),
      .i_win       (win),
      .i_pattern   (pattern),
      .i_thr       (thr),
      .i_half      (half),
      .i_level     (level),
      .o_dec_valid (dec_valid),
      .o_dec       (dec),
      .o_events    (detect_events)
  );

  bcr_tr_timing u_timing (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (beat_valid),
      .i_beat       (beat),
      .i_beat_idx   (beat_idx),
      .i_dec_valid  (dec_valid),
      .i_dec        (dec),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .i_desc_pop   (desc_pop),
      .o_phase_valid(phase_valid),
      .o_phase      (phase),
      .i_phase_pop  (phase_pop)
  );

  bcr_tr_interp u_interp (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_dl_valid   (dl_valid),
      .i_dl_beat    (dl_beat),
      .i_dl_idx     (dl_idx),
      .i_desc_valid (desc_valid),
      .i_desc       (desc),
      .o_desc_pop   (desc_pop),
      .i_phase_valid(phase_valid),
      .i_phase      (phase),
      .o_phase_pop  (phase_pop),
      .o_valid      (out_valid),
      .o_beat       (out_beat),
      .o_side       (out_side)
  );

  bcr_tr_egress u_egress (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_valid     (out_valid),
      .i_beat      (out_beat),
      .i_side      (out_side),
      .o_m_tvalid  (o_m_tvalid),
      .o_m_tdata   (o_m_tdata),
      .o_m_tuser   (o_m_tuser),
      .o_m_tlast   (o_m_tlast),
      .o_srec_valid(o_srec_valid),
      .o_srec      (o_srec),
      .o_erec_valid(o_erec_valid),
      .o_erec      (o_erec),
      .o_events    (egress_events)
  );

  bcr_tr_regs u_regs (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_psel   (i_psel),
      .i_penable(i_penable),
      .i_pwrite (i_pwrite),
      .i_paddr  (i_paddr),
      .i_pwdata (i_pwdata),
      .i_pstrb  (i_pstrb),
      .i_pprot  (i_pprot),
      .o_pready (o_pready),
      .o_prdata (o_prdata),
      .o_pslverr(o_pslverr),
      .i_now    (now),
      .i_events (events),
      .o_thr    (thr),
      .o_level  (level),
      .o_half   (half),
      .o_pattern(pattern),
      .o_irq    (o_irq)
  );

  // checks
  property p_no_grant_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_g_tready;
  endproperty

  // beat of the window's last candidate
  logic [TR_TS_W-1:0] dec_last_time;
  logic [TR_BEAT_IDX_W-1:0] dec_last_cand;
  logic signed [TR_BEAT_IDX_W-1:0] dec_age;

  assign dec_last_time = dec.grant.start + TR_TS_W'(dec.grant.half);
  assign dec_last_cand = dec_last_time[TR_TS_W-1:TR_LANE_SHIFT];
  assign dec_age = $signed(beat_idx - dec_last_cand);

  logic unused_ok;
  assign unused_ok = &{1'b0, dec_last_time[TR_LANE_SHIFT-1:0]};

  property p_decision_before_engine;
    @(posedge i_clk) disable iff (!i_rst_n)
      dec_valid |-> dec_age <= TR_BEAT_IDX_W'(TR_LOOKAHEAD + TR_DET_PIPE - 1);
  endproperty

  property p_output_in_burst;
    @(posedge i_clk) disable iff (!i_rst_n)
      !o_m_tvalid |-> (o_m_tdata == '0) && (o_m_tuser == '0) && !o_m_tlast;
  endproperty

  a_no_grant_in_reset :
  assert property (p_no_grant_in_reset)
  else $error("grant ready in reset");

  a_decision_before_engine :
  assert property (p_decision_before_engine)
  else $error("decision later than its budget");

  a_output_in_burst :
  assert property (p_output_in_burst)
  else $error("output fields set outside a burst");

endmodule
