module bcr_eq_fir
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
  import bcr_eq_fir_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // delayed stream
    input logic     i_dl_valid,
    input beat_t    i_dl_data,
    input eq_side_t i_dl_side,

    // set of the next burst, SET_LEAD cycles ahead of its first beat
    input logic       i_set_valid,
    input tap_set_t   i_set,
    input eq_record_t i_set_rec,

    // equalized stream
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast,

    // burst record
    output logic       o_rec_valid,
    output eq_record_t o_rec
);

  localparam int STAGES = 4;

  if (FIR_PIPE != STAGES) begin : g_bad_pipe
    $error("FIR_PIPE does not match the filter pipeline");
  end

  typedef sym_t [TRIBS-1:0][LANES-1:0] tribs_t;
  typedef sym_t [TRIBS-1:0][HALF-1:0] edge_t;

  function automatic logic [LANE_CNT_W-1:0] beat_lanes(input logic trunc, input logic last,
                                                       input logic [LANE_CNT_W-1:0] lanes);
    if (trunc) begin
      return LANE_CNT_W'(LANES);
    end
    return lane_count(last, lanes);
  endfunction

  // tributaries XI, XQ, YI, YQ, lanes past the count zero
  function automatic tribs_t to_tribs(input beat_t data, input logic [LANE_CNT_W-1:0] count);
    tribs_t tribs;
    for (int lane = 0; lane < LANES; lane++) begin
      tribs[0][lane] = data.x[lane].i;
      tribs[1][lane] = data.x[lane].q;
      tribs[2][lane] = data.y[lane].i;
      tribs[3][lane] = data.y[lane].q;
      if (lane >= int'(count)) begin
        for (int trib = 0; trib < TRIBS; trib++) begin
          tribs[trib][lane] = '0;
        end
      end
    end
    return tribs;
  endfunction

  // bank control
  logic active_r;
  logic pend_r;
  logic in_first;
  logic in_bank;

  assign in_first = i_dl_valid && i_dl_side.first;
  assign in_bank  = (in_first && pend_r) ? !active_r : active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      pend_r   <= 1'b0;
    end else begin
      if (in_first && pend_r) begin
        active_r <= !active_r;
        pend_r   <= 1'b0;
      end
      if (i_set_valid) begin
        pend_r <= 1'b1;
      end
    end
  end

  // tap banks, a copy per group of lanes
  tap_set_t                          set_r;
  logic       [1:0][COPIES-1:0]      set_we_r;
  tap_set_t   [1:0][COPIES-1:0]      bank_r;
  eq_record_t [1:0]                  rec_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      set_we_r <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        set_we_r[bank] <= {COPIES{i_set_valid && (bank == int'(!active_r))}};
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_set_valid) begin
      set_r <= i_set;
      rec_bank_r[!active_r] <= i_set_rec;
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int copy = 0; copy < COPIES; copy++) begin
        if (set_we_r[bank][copy]) begin
          bank_r[bank][copy] <= set_r;
        end
      end
    end
  end

  // stage 0, input beat
  tribs_t in_data;

  assign in_data = to_tribs(i_dl_data, beat_lanes(i_dl_side.trunc, i_dl_side.last, i_dl_side.lanes));

  logic                    s0_valid_r;
  eq_side_t                s0_side_r;
  tribs_t                  s0_data_r;
  logic       [COPIES-1:0] s0_sel_r;
  eq_record_t              s0_rec_r;
  edge_t                   prev_tail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= i_dl_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    s0_side_r <= i_dl_side;
    s0_data_r <= in_data;
    s0_sel_r  <= {COPIES{in_bank}};
    s0_rec_r  <= rec_bank_r[in_bank];
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int pos = 0; pos < HALF; pos++) begin
        prev_tail_r[trib][pos] <= (s0_valid_r && !s0_side_r.last)
            ? s0_data_r[trib][LANES-HALF+pos] : '0;
      end
    end
  end

  // stage 1, window with the look-ahead from the next beat, and
  // the taps of the beat's bank
  logic next_same;
  sym_t window[TRIBS][WIN];

  assign next_same = s0_valid_r && !s0_side_r.last && i_dl_valid;

  always_comb begin
    for (int trib = 0; trib < TRIBS; trib++) begin
      for (int pos = 0; pos < WIN; pos++) begin
        sym_t value;
        if (pos < HALF) begin
          value = prev_tail_r[trib][pos];
        end else if (pos < HALF + LANES) begin
          value = s0_data_r[trib][pos-HALF];
        end else begin
          value = next_same ? in_data[trib][pos-HALF-LANES] : '0;
        end
        window[trib][pos] = value;
      end
    end
  end

  logic                     s1_valid_r;
  eq_side_t                 s1_side_r;
  eq_record_t               s1_rec_r;
  tap_set_t    [COPIES-1:0] s1_taps_r;
  sym_t                     s1_window_r[TRIBS][WIN];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= s0_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_side_r   <= s0_side_r;
    s1_rec_r    <= s0_rec_r;
    for (int copy = 0; copy < COPIES; copy++) begin
      s1_taps_r[copy] <= s0_sel_r[copy] ? bank_r[1][copy] : bank_r[0][copy];
    end
    s1_window_r <= window;
  end

  // Each lane's keep is decoded from the beat's lane count a stage ahead and
  // registered, so that it reaches the lanes straight from a register.
  logic [LANE_CNT_W-1:0] s1_count;
  logic [     LANES-1:0] s2_keep_r;

  assign s1_count = beat_lanes(s1_side_r.trunc, s1_side_r.last, s1_side_r.lanes);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_keep_r <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        s2_keep_r[lane] <= s1_valid_r && (lane < int'(s1_count));
      end
    end
  end

  // stage 2 and 3, products in the lanes
  logic                            s2_valid_r;
  eq_side_t                        s2_side_r;
  eq_record_t                      s2_rec_r;
  logic       [  LANE_CNT_W-1:0]   s2_count;
  sym_t       [       LANES-1:0][TRIBS-1:0] lane_y;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_valid_r <= 1'b0;
    end else begin
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s2_side_r <= s1_side_r;
    s2_rec_r  <= s1_rec_r;
  end

  assign s2_count = beat_lanes(s2_side_r.trunc, s2_side_r.last, s2_side_r.lanes);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sym_t lane_sym[TRIBS][NTAPS];

    always_comb begin
      for (int trib = 0; trib < TRIBS; trib++) begin
        for (int n = 0; n < NTAPS; n++) begin
          lane_sym[trib][n] = s1_window_r[trib][lane+n];
        end
      end
    end

    bcr_eq_fir_lane u_lane (
        .i_clk   (i_clk),
        .i_sym   (lane_sym),
        .i_taps  (s1_taps_r[lane/COPY_LANES]),
        .i_keep  (s2_keep_r[lane]),
        .o_y     (lane_y[lane])
    );
  end

  // stage 3, output
  logic       out_valid_r;
  tuser_in_t  out_user_r;
  logic       out_last_r;
  eq_record_t out_rec_r;
  beat_t      out_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_user_r  <= '0;
      out_last_r  <= 1'b0;
      out_rec_r   <= '0;
    end else begin
      out_valid_r <= s2_valid_r;
      out_user_r  <= '0;
      out_last_r  <= 1'b0;
      out_rec_r   <= '0;
      if (s2_valid_r) begin
        out_user_r.start <= s2_side_r.first;
        out_user_r.src   <= s2_side_r.src;
        out_user_r.lanes <= s2_side_r.last ? s2_count : '0;
        out_last_r       <= s2_side_r.last;
        if (s2_side_r.first) begin
          out_rec_r <= s2_rec_r;
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      out_data.x[lane].i = lane_y[lane][0];
      out_data.x[lane].q = lane_y[lane][1];
      out_data.y[lane].i = lane_y[lane][2];
      out_data.y[lane].q = lane_y[lane][3];
    end
  end

  assign o_m_tvalid  = out_valid_r && i_rst_n;
  assign o_m_tdata   = o_m_tvalid ? BEAT_W'(out_data) : '0;
  assign o_m_tuser   = o_m_tvalid ? TUSER_IN_W'(out_user_r) : '0;
  assign o_m_tlast   = o_m_tvalid && out_last_r;
  assign o_rec_valid = o_m_tvalid && out_user_r.start;
  assign o_rec       = o_rec_valid ? out_rec_r : '0;

  logic unused_ok;
  assign unused_ok = &{1'b0, s2_side_r.seq};

  // checks
  property p_set_for_first;
    @(posedge i_clk) disable iff (!i_rst_n) in_first |-> pend_r;
  endproperty

  property p_switch_at_first;
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) && !$stable(active_r) |-> $past(in_first);
  endproperty

  property p_set_not_pending;
    @(posedge i_clk) disable iff (!i_rst_n) i_set_valid |-> !pend_r && !in_first;
  endproperty

  property p_burst_unbroken;
    @(posedge i_clk) disable iff (!i_rst_n)
    (s0_valid_r && !s0_side_r.last) |-> (i_dl_valid && !i_dl_side.first);
  endproperty

  property p_out_start_spacing;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_m_tvalid && out_user_r.start) |-> !$past(o_rec_valid, 1) && !$past(o_rec_valid, 2);
  endproperty

  property p_out_unbroken;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_m_tvalid && !out_user_r.start) |-> $past(o_m_tvalid && !o_m_tlast);
  endproperty

  property p_out_opens;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_m_tvalid && out_user_r.start) |-> !$past(o_m_tvalid && !o_m_tlast);
  endproperty

  a_set_for_first :
  assert property (p_set_for_first);
  a_switch_at_first :
  assert property (p_switch_at_first);
  a_set_not_pending :
  assert property (p_set_not_pending);
  a_burst_unbroken :
  assert property (p_burst_unbroken);
  a_out_start_spacing :
  assert property (p_out_start_spacing);
  a_out_unbroken :
  assert property (p_out_unbroken);
  a_out_opens :
  assert property (p_out_opens);

endmodule
