module bcr_xcorr
  import bcr_pkg::*;
  import bcr_xcorr_pkg::*;
(
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [TS_W-1:0] i_now,

    // admission
    input  logic              i_alloc_valid,
    input  logic [SLOT_W-1:0] i_alloc_slot,
    output logic [ SLOTS-1:0] o_slot_free,

    // fourth powers
    input logic                 i_z_valid,
    input zbeat_t               i_z_data,
    input tap_side_t            i_z_side,
    input logic      [C0_W-1:0] i_c0,

    // window store read
    output logic                    o_rd_en,
    output logic   [    SLOT_W-1:0] o_rd_slot,
    output logic   [WIN_BEAT_W-1:0] o_rd_beat,
    input  zbeat_t                  i_rd_data,

    // jobs to bcr_solve
    input  logic      i_ctx_free,
    output logic      o_job_valid,
    output job_t      o_job,
    output logic      o_lag_valid,
    output lag_pair_t o_lag,
    output logic      o_end_valid,
    output job_end_t  o_end
);

  localparam int BEATS_W = WIN_BEAT_W + 1;
  localparam int IDX_W = $clog2(PASS_CYCLES_MAX + 1);
  localparam int SYMS_W = BEATS_W + LANE_CNT_W;
  localparam int LANE_SHIFT = $clog2(LANES);
  localparam int PER_PASS_W = max2(N_W - LANE_SHIFT, $clog2(SOLVE_PASS_MIN + 1));

  typedef logic [BEATS_W-1:0] beats_t;
  typedef logic [IDX_W-1:0] idx_t;

  function automatic idx_t pass_len(input beats_t beats);
    return (int'(beats) > SOLVE_PASS_MIN) ? IDX_W'(beats) : IDX_W'(SOLVE_PASS_MIN);
  endfunction

  function automatic logic [PASS_W-1:0] pass_count(input logic [M_W-1:0] m);
    return PASS_W'(({1'b0, m} + 1'b1) >> 1);
  endfunction

  // latest first operand whose result is queued a cycle before the first beat leaves the line
  function automatic logic [TS_W-1:0] job_limit(input logic [TS_W-1:0] t_first,
                                                input logic [N_W-1:0] n, input logic [M_W-1:0] m);
    logic [PER_PASS_W-1:0] per_pass;
    logic [      TS_W-1:0] cycles;
    per_pass = PER_PASS_W'(n >> LANE_SHIFT);
    if (int'(per_pass) < SOLVE_PASS_MIN) begin
      per_pass = PER_PASS_W'(SOLVE_PASS_MIN);
    end
    cycles = TS_W'(pass_count(m)) * TS_W'(per_pass);
    return t_first + TS_W'(DELAY_BEATS - BACK_CYCLES) - cycles;
  endfunction

  function automatic logic is_late(input logic [TS_W-1:0] limit, input logic [TS_W-1:0] now);
    logic [TS_W-1:0] slack;
    slack = limit - now;
    return slack[TS_W-1];
  endfunction

  // late in the next cycle, as the time base counts every cycle
  function automatic logic late_next(input logic [TS_W-1:0] limit, input logic [TS_W-1:0] now);
    return is_late(limit - 1'b1, now);
  endfunction

  // slot state; late_r holds whether a job's deadline is past, a cycle ahead
  logic   [ SLOTS-1:0] busy_r;
  logic   [ SLOTS-1:0] open_r;
  logic   [ SLOTS-1:0] full_r;
  logic   [ SLOTS-1:0] wait_r;
  logic   [ SLOTS-1:0] late_r;
  logic   [SLOT_W-1:0] older_r;
  logic   [ SEQ_W-1:0] slot_seq_r  [SLOTS];
  logic   [   M_W-1:0] slot_m_r    [SLOTS];
  beats_t              slot_beats_r[SLOTS];
  logic   [  TS_W-1:0] slot_limit_r[SLOTS];
  logic   [ END_W-1:0] slot_end_r  [SLOTS];
  logic   [  C0_W-1:0] slot_c0_r   [SLOTS];

  assign o_slot_free = ~busy_r;

  // arriving window beat
  logic   [    SLOT_W-1:0] z_slot;
  logic                    z_first;
  logic                    z_last;
  logic                    z_short;
  beats_t                  z_beat;
  logic   [LANE_CNT_W-1:0] z_lanes;
  logic   [    SYMS_W-1:0] z_symbols;
  logic   [       M_W-1:0] z_m;
  logic   [      TS_W-1:0] z_limit;
  logic   [      TS_W-1:0] z_store_limit;

  assign z_slot = i_z_side.slot;
  assign z_first = i_z_valid && i_z_side.first;
  assign z_last = i_z_valid && i_z_side.last;
  assign z_beat = i_z_side.first ? '0 : slot_beats_r[z_slot];
  assign z_lanes = lane_count(i_z_side.last, i_z_side.lanes);
  assign z_symbols = (SYMS_W'(z_beat) << LANE_SHIFT) + SYMS_W'(z_lanes);
  assign z_m = i_z_side.first ? i_z_side.cfg.m : slot_m_r[z_slot];
  assign z_short = z_last && ((int'(z_symbols) < N_MIN) || (z_symbols <= SYMS_W'({z_m, 1'b0})));
  assign z_limit = job_limit(i_z_side.t_first, i_z_side.cfg.n, i_z_side.cfg.m);

  // A stored job's first operand reaches the MACs two cycles after it starts, so its limit is two
  // cycles earlier than that of a job started on arrival.
  assign z_store_limit = z_limit - TS_W'(2);

  // running job: the op of this cycle (live) or the op whose read goes out in this cycle (store)
  logic                     run_r;
  logic                     run_live_r;
  logic                     run_done_r;
  logic     [   PASS_W-1:0] run_pass_r;
  idx_t                     run_idx_r;
  beats_t                   run_beats_r;
  logic     [   PASS_W-1:0] run_passes_r;
  logic     [   SLOT_W-1:0] run_slot_r;
  logic     [    SEQ_W-1:0] run_seq_r;
  logic     [      M_W-1:0] run_m_r;
  logic     [    END_W-1:0] run_end_r;

  // store op whose read data is on its way, and the store op at the MACs in this cycle
  logic                     pend_store_r;
  logic                     pend_rd_r;
  logic                     pend_first_r;
  logic                     pend_end_r;
  op_tag_t                  pend_tag_r;
  logic                     op_store_r;
  logic                     op_rd_r;
  logic                     op_first_r;
  logic                     op_end_r;
  op_tag_t                  op_tag_r;

  // end queue
  logic     [    SEQ_W-1:0] eq_seq_r     [END_DEPTH];
  job_end_e                 eq_status_r  [END_DEPTH];
  logic     [END_DEPTH-1:0] eq_done_r;
  logic     [      END_W:0] eq_head_r;
  logic     [      END_W:0] eq_tail_r;
  logic     [    END_W-1:0] eq_tail_idx;
  logic                     eq_push;
  logic                     eq_pop;

  assign eq_tail_idx = eq_tail_r[END_W-1:0];

  // start, drop and the idle cycles
  logic              idle_now;
  logic              live_start;
  logic [SLOT_W-1:0] cand;
  logic              cand_ready;
  logic              cand_late;
  logic              cand_go;
  logic              drop;
  logic              store_start;

  assign idle_now = !op_store_r && !pend_store_r && !run_r;

  assign live_start = z_first && !z_short && idle_now && (wait_r == '0) && i_ctx_free && !is_late(
      z_limit, i_now
  );

  assign cand = wait_r[older_r] ? older_r : ~older_r;
  assign cand_ready = wait_r[cand] && full_r[cand];
  assign cand_late = late_r[cand];
  assign drop = cand_ready && cand_late;

  // A waiting job is never ready during a live pass, because its window follows the live one, so
  // it starts once the running job has no read left. Its first read goes out whether a solver
  // context is free or not, so that i_ctx_free reaches no output, and without the start its data
  // is not used.
  assign cand_go = cand_ready && !cand_late && !run_r;
  assign store_start = cand_go && i_ctx_free;

  // live first pass
  logic   live_op;
  logic   live_data;
  logic   live_last;
  beats_t live_beats;
  logic   live_end;
  logic   live_abort;
  logic   live_finish;
  logic   live_to_store;

  // The first beat of a live job can neither end its window nor its pass, as a
  // one-beat window is short, so the pass end is taken from the registers alone.
  assign live_op = live_start || run_live_r;
  assign live_data = live_start || (run_live_r && !run_done_r);
  assign live_last = run_live_r && !run_done_r && i_z_side.last;
  assign live_beats = live_last ? BEATS_W'(run_idx_r + 1'b1) : run_beats_r;
  assign live_abort = live_last && z_short;
  assign live_end = run_live_r && (run_done_r || live_last) && !live_abort
      && (int'(run_idx_r) + 1 >= SOLVE_PASS_MIN);
  assign live_finish = live_end && (run_passes_r == PASS_W'(1));
  assign live_to_store = live_end && (run_passes_r != PASS_W'(1));

  // store op whose read goes out in this cycle, when it is taken
  logic                iss_valid;
  logic   [PASS_W-1:0] iss_pass;
  idx_t                iss_idx;
  beats_t              iss_beats;
  logic   [PASS_W-1:0] iss_passes;
  logic   [SLOT_W-1:0] iss_slot;
  logic   [ SEQ_W-1:0] iss_seq;
  logic   [   M_W-1:0] iss_m;
  logic   [ END_W-1:0] iss_end_idx;
  logic                iss_rd;
  logic                iss_first;
  logic                iss_end;
  logic                iss_last;
  logic                iss_last_read;

  always_comb begin
    iss_valid   = (run_r && !run_live_r) || store_start || live_to_store;
    iss_pass    = run_pass_r;
    iss_idx     = run_idx_r;
    iss_beats   = run_beats_r;
    iss_passes  = run_passes_r;
    iss_slot    = run_slot_r;
    iss_seq     = run_seq_r;
    iss_m       = run_m_r;
    iss_end_idx = run_end_r;
    if (cand_go) begin
      iss_pass    = PASS_W'(1);
      iss_idx     = '0;
      iss_beats   = slot_beats_r[cand];
      iss_passes  = pass_count(slot_m_r[cand]);
      iss_slot    = cand;
      iss_seq     = slot_seq_r[cand];
      iss_m       = slot_m_r[cand];
      iss_end_idx = slot_end_r[cand];
    end else if (live_to_store) begin
      // the second op of the pass, as the first takes the beat read ahead
      iss_pass  = PASS_W'(2);
      iss_idx   = IDX_W'(1);
      iss_beats = live_beats;
    end
  end

  assign iss_rd = BEATS_W'(iss_idx) < iss_beats;
  assign iss_first = iss_idx == '0;
  assign iss_end = iss_idx == pass_len(iss_beats) - 1'b1;
  assign iss_last = iss_end && (iss_pass == iss_passes);
  assign iss_last_read = iss_valid && (iss_pass == iss_passes)
      && (BEATS_W'(iss_idx) == iss_beats - 1'b1);

  // Store reads, all decided by registers but the one at the end of a live pass: the running
  // job's store op, a waiting job's first beat, and for a live job with later passes its
  // window's first beat, a cycle after the start. No other read follows until the live pass ends,
  // so the read data still holds that beat for the first op of the second pass, which follows the
  // live pass without a gap. The second beat is read in the cycle the live pass ends, also when
  // its window turns out short, which keeps the window's length off the read.
  logic rd_live;
  logic rd_ahead;
  logic rd_second;

  assign rd_live = run_live_r && (run_passes_r != PASS_W'(1));
  assign rd_ahead = rd_live && (run_idx_r == IDX_W'(1));
  assign rd_second = rd_live && (run_done_r || i_z_side.last)
      && (int'(run_idx_r) + 1 >= SOLVE_PASS_MIN);

  assign o_rd_en = (run_r && !run_live_r && (BEATS_W'(run_idx_r) < run_beats_r)) || cand_go
      || rd_ahead || rd_second;

  // with no job running only a waiting job's first beat can be read
  always_comb begin
    o_rd_slot = run_r ? run_slot_r : cand;
    if (!run_r || rd_ahead) begin
      o_rd_beat = '0;
    end else if (run_live_r) begin
      o_rd_beat = WIN_BEAT_W'(1);
    end else begin
      o_rd_beat = run_idx_r[WIN_BEAT_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      run_live_r <= 1'b0;
    end else if (live_start) begin
      run_r      <= 1'b1;
      run_live_r <= 1'b1;
    end else if (iss_valid) begin
      run_r      <= !iss_last;
      run_live_r <= 1'b0;
    end else if (run_live_r && (live_abort || live_finish)) begin
      run_r      <= 1'b0;
      run_live_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (live_start) begin
      run_done_r   <= z_last;
      run_pass_r   <= PASS_W'(1);
      run_idx_r    <= IDX_W'(1);
      run_beats_r  <= BEATS_W'(1);
      run_passes_r <= pass_count(i_z_side.cfg.m);
      run_slot_r   <= z_slot;
      run_seq_r    <= i_z_side.seq;
      run_m_r      <= i_z_side.cfg.m;
      run_end_r    <= eq_tail_idx;
    end else if (iss_valid) begin
      run_beats_r  <= iss_beats;
      run_passes_r <= iss_passes;
      run_slot_r   <= iss_slot;
      run_seq_r    <= iss_seq;
      run_m_r      <= iss_m;
      run_end_r    <= iss_end_idx;
      if (iss_end) begin
        run_pass_r <= iss_pass + 1'b1;
        run_idx_r  <= '0;
      end else begin
        run_pass_r <= iss_pass;
        run_idx_r  <= iss_idx + 1'b1;
      end
    end else if (run_live_r) begin
      run_idx_r <= run_idx_r + 1'b1;
      if (live_last) begin
        run_done_r  <= 1'b1;
        run_beats_r <= live_beats;
      end
    end
  end

  // The selects of the MAC operands fan out to every operand bit. Each polarization and group of
  // lanes has its own copy, kept apart in synthesis, so that the copy is placed among its loads.
  (* keep *)
  logic [COPIES-1:0][PASSES_MAX-1:0] sel_r;
  (* keep *)
  logic [COPIES-1:0] op_data_r;

  // The read data reaches the MACs two cycles after the read. When a live pass goes on from the
  // store, the second pass's first op takes the beat read ahead in the next cycle.
  op_tag_t ahead_tag;

  always_comb begin
    ahead_tag.end_idx = run_end_r;
    ahead_tag.last    = 1'b0;
    ahead_tag.m       = run_m_r;
    ahead_tag.slot    = run_slot_r;
    ahead_tag.pass    = PASS_W'(2);
    ahead_tag.seq     = run_seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_store_r <= 1'b0;
      pend_rd_r    <= 1'b0;
      pend_first_r <= 1'b0;
      pend_end_r   <= 1'b0;
      op_store_r   <= 1'b0;
      op_rd_r      <= 1'b0;
      op_data_r    <= '0;
      op_first_r   <= 1'b0;
      op_end_r     <= 1'b0;
    end else begin
      pend_store_r <= iss_valid;
      pend_rd_r    <= iss_valid && iss_rd;
      pend_first_r <= iss_valid && iss_first;
      pend_end_r   <= iss_valid && iss_end;
      op_store_r   <= pend_store_r || live_to_store;
      op_rd_r      <= pend_rd_r || live_to_store;
      op_data_r    <= {COPIES{pend_rd_r || live_to_store}};
      op_first_r   <= pend_first_r || live_to_store;
      op_end_r     <= pend_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    pend_tag_r.end_idx <= iss_end_idx;
    pend_tag_r.last    <= iss_last;
    pend_tag_r.m       <= iss_m;
    pend_tag_r.slot    <= iss_slot;
    pend_tag_r.pass    <= iss_pass;
    pend_tag_r.seq     <= iss_seq;
    op_tag_r           <= live_to_store ? ahead_tag : pend_tag_r;
  end

  // lag pair of the op at the MACs, pass 1 for a live op
  always_ff @(posedge i_clk) begin
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int pass = 0; pass < PASSES_MAX; pass++) begin
        if (pend_store_r) begin
          sel_r[copy][pass] <= int'(pend_tag_r.pass) == pass + 1;
        end else begin
          sel_r[copy][pass] <= pass == (live_to_store ? 1 : 0);
        end
      end
    end
  end

  // correlator
  logic    mac_add;
  logic    mac_first;
  logic    mac_end;
  logic    mac_keep;
  op_tag_t mac_tag;
  zbeat_t  mac_cur;
  logic    lag_end;
  op_tag_t lag_tag;
  lag_sum_t lag_a;
  lag_sum_t lag_b;

  always_comb begin
    if (live_op) begin
      mac_add         = live_data;
      mac_first       = live_start;
      mac_end         = live_end;
      mac_keep        = !live_end && !live_abort;
      mac_tag.end_idx = live_start ? eq_tail_idx : run_end_r;
      mac_tag.last    = live_finish;
      mac_tag.m       = live_start ? i_z_side.cfg.m : run_m_r;
      mac_tag.slot    = live_start ? z_slot : run_slot_r;
      mac_tag.pass    = PASS_W'(1);
      mac_tag.seq     = live_start ? i_z_side.seq : run_seq_r;
    end else begin
      mac_add   = op_rd_r;
      mac_first = op_first_r;
      mac_end   = op_end_r;
      mac_keep  = op_store_r && !op_end_r;
      mac_tag   = op_tag_r;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      mac_cur.x[lane] = op_data_r[lane/COPY_LANES] ? i_rd_data.x[lane] : i_z_data.x[lane];
      mac_cur.y[lane] = op_data_r[COPY_GROUPS+lane/COPY_LANES] ? i_rd_data.y[lane]
          : i_z_data.y[lane];
    end
  end

  bcr_xcorr_mac u_mac (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_add  (mac_add),
      .i_first(mac_first),
      .i_end  (mac_end),
      .i_tag  (mac_tag),
      .i_sel  (sel_r),
      .i_keep (mac_keep),
      .i_cur  (mac_cur),
      .o_end  (lag_end),
      .o_tag  (lag_tag),
      .o_lag_a(lag_a),
      .o_lag_b(lag_b)
  );

  // Window energy, captured per slot. A short window's energy is not kept, because a one-beat
  // window can take a slot freed at its job's last read while the job's last lag pairs still read
  // the slot's energy.
  logic [C0_LAT-1:0] cap_valid_r;
  logic [SLOT_W-1:0] cap_slot_r  [C0_LAT];
  logic [  C0_W-1:0] lag_c0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_valid_r <= '0;
    end else begin
      cap_valid_r <= {cap_valid_r[C0_LAT-2:0], z_last && !z_short};
    end
  end

  always_ff @(posedge i_clk) begin
    cap_slot_r[0] <= z_slot;
    for (int stage = 1; stage < C0_LAT; stage++) begin
      cap_slot_r[stage] <= cap_slot_r[stage-1];
    end
    if (cap_valid_r[C0_LAT-1]) begin
      slot_c0_r[cap_slot_r[C0_LAT-1]] <= i_c0;
    end
  end

  assign lag_c0 = (cap_valid_r[C0_LAT-1] && (cap_slot_r[C0_LAT-1] == lag_tag.slot))
      ? i_c0 : slot_c0_r[lag_tag.slot];

  // Lag pairs, registered twice: the first register sits at the MAC trees and the second is
  // free to sit near the ports. A job's end is marked as its last pair leaves the first.
  logic                  pair_valid_r;
  lag_pair_t             pair_r;
  logic                  pair_last_r;
  logic      [END_W-1:0] pair_end_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pair_valid_r <= 1'b0;
      o_lag_valid  <= 1'b0;
    end else begin
      pair_valid_r <= lag_end;
      o_lag_valid  <= pair_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lag_end) begin
      pair_r.seq     <= lag_tag.seq;
      pair_r.pass    <= lag_tag.pass;
      pair_r.lag_a   <= lag_a;
      pair_r.lag_b   <= (2 * int'(lag_tag.pass) > int'(lag_tag.m)) ? '0 : lag_b;
      pair_r.c0      <= lag_c0;
      pair_last_r    <= lag_tag.last;
      pair_end_idx_r <= lag_tag.end_idx;
    end
    if (pair_valid_r) begin
      o_lag <= pair_r;
    end
  end

  // jobs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_job_valid <= 1'b0;
    end else begin
      o_job_valid <= live_start || store_start;
    end
  end

  always_ff @(posedge i_clk) begin
    if (live_start) begin
      o_job.m   <= i_z_side.cfg.m;
      o_job.seq <= i_z_side.seq;
    end else if (store_start) begin
      o_job.m   <= slot_m_r[cand];
      o_job.seq <= slot_seq_r[cand];
    end
  end

  // slots
  logic [SLOTS-1:0] free;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      free[slot] = (z_short && (int'(z_slot) == slot)) || (drop && (int'(cand) == slot))
          || (iss_last_read && (int'(iss_slot) == slot))
          || (live_finish && (int'(run_slot_r) == slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r  <= '0;
      open_r  <= '0;
      full_r  <= '0;
      wait_r  <= '0;
      late_r  <= '0;
      older_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (i_alloc_valid && (int'(i_alloc_slot) == slot)) begin
          busy_r[slot] <= 1'b1;
        end else if (free[slot]) begin
          busy_r[slot] <= 1'b0;
        end
        if (z_first && (int'(z_slot) == slot)) begin
          late_r[slot] <= late_next(z_store_limit, i_now);
        end else if (busy_r[slot] && late_next(slot_limit_r[slot], i_now)) begin
          late_r[slot] <= 1'b1;
        end
        if (i_z_valid && (int'(z_slot) == slot)) begin
          open_r[slot] <= !z_last;
          full_r[slot] <= z_last && !z_short;
        end
        if (z_first && (int'(z_slot) == slot)) begin
          wait_r[slot] <= !live_start && !z_short;
        end else if (z_short && (int'(z_slot) == slot)) begin
          wait_r[slot] <= 1'b0;
        end else if ((store_start || drop) && (int'(cand) == slot)) begin
          wait_r[slot] <= 1'b0;
        end
      end
      if (z_first) begin
        older_r <= wait_r[~z_slot] ? ~z_slot : z_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_z_valid) begin
      slot_beats_r[z_slot] <= z_beat + 1'b1;
    end
    if (z_first) begin
      slot_seq_r[z_slot]   <= i_z_side.seq;
      slot_m_r[z_slot]     <= i_z_side.cfg.m;
      slot_limit_r[z_slot] <= z_store_limit;
      slot_end_r[z_slot]   <= eq_tail_idx;
    end
  end

  // ends in burst order
  logic             end_short;
  logic [END_W-1:0] end_short_idx;
  logic             end_done;

  assign eq_push = z_first;
  assign eq_pop = (eq_head_r != eq_tail_r) && eq_done_r[eq_head_r[END_W-1:0]];
  assign end_short = z_short && !z_first;
  assign end_short_idx = slot_end_r[z_slot];
  assign end_done = pair_valid_r && pair_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      eq_head_r <= '0;
      eq_tail_r <= '0;
      eq_done_r <= '0;
    end else begin
      if (eq_push) begin
        eq_tail_r <= eq_tail_r + 1'b1;
        eq_done_r[eq_tail_idx] <= z_short;
      end
      if (end_short) begin
        eq_done_r[end_short_idx] <= 1'b1;
      end
      if (drop) begin
        eq_done_r[slot_end_r[cand]] <= 1'b1;
      end
      if (end_done) begin
        eq_done_r[pair_end_idx_r] <= 1'b1;
      end
      if (eq_pop) begin
        eq_head_r <= eq_head_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (eq_push) begin
      eq_seq_r[eq_tail_idx]    <= i_z_side.seq;
      eq_status_r[eq_tail_idx] <= JOB_SHORT;
    end
    if (end_short) begin
      eq_status_r[end_short_idx] <= JOB_SHORT;
    end
    if (drop) begin
      eq_status_r[slot_end_r[cand]] <= JOB_BUSY;
    end
    if (end_done) begin
      eq_status_r[pair_end_idx_r] <= JOB_DONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_end_valid <= 1'b0;
    end else begin
      o_end_valid <= eq_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (eq_pop) begin
      o_end.seq    <= eq_seq_r[eq_head_r[END_W-1:0]];
      o_end.status <= eq_status_r[eq_head_r[END_W-1:0]];
    end
  end

  // checks
  logic                  job_on_r;
  logic [    PASS_W-1:0] chk_pass_r;
  logic [       END_W:0] eq_count;
  logic                  first_op_now;
  logic                  last_op_now;
  logic                  ctx_free_r;
  logic [    SLOT_W-1:0] rd_slot_r;
  logic [WIN_BEAT_W-1:0] rd_beat_r;

  assign eq_count = eq_tail_r - eq_head_r;
  assign first_op_now = live_start || (op_store_r && op_first_r && (op_tag_r.pass == PASS_W'(1)));
  assign last_op_now = (op_store_r && op_tag_r.last) || live_finish || live_abort;

  always_ff @(posedge i_clk) begin
    ctx_free_r <= i_ctx_free;
    if (o_rd_en) begin
      rd_slot_r <= o_rd_slot;
      rd_beat_r <= o_rd_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_on_r   <= 1'b0;
      chk_pass_r <= '0;
    end else begin
      if (first_op_now) begin
        job_on_r <= 1'b1;
      end else if (last_op_now) begin
        job_on_r <= 1'b0;
      end
      if (lag_end) begin
        chk_pass_r <= lag_tag.last ? '0 : lag_tag.pass;
      end
    end
  end

  function automatic logic pending(input logic [END_W-1:0] idx, input logic [END_W:0] head,
                                   input logic [END_W:0] tail, input logic [END_DEPTH-1:0] done);
    logic [END_W:0] offset;
    offset = {1'b0, idx} - {1'b0, head[END_W-1:0]};
    offset[END_W] = 1'b0;
    return (offset < tail - head) && !done[idx];
  endfunction

  property p_alloc_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc_valid |-> o_slot_free[i_alloc_slot];
  endproperty

  property p_first_in_slot;
    @(posedge i_clk) disable iff (!i_rst_n) z_first |-> (busy_r[z_slot] && !open_r[z_slot]);
  endproperty

  // disable iff reads the reset after the edge that ends a one-cycle reset, so the
  // sampled i_rst_n keeps a beat of the reset cycle out of the antecedent
  property p_beats_follow;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_rst_n && i_z_valid && !i_z_side.last) |=> (i_z_valid && !i_z_side.first && $stable(
        z_slot
    ));
  endproperty

  property p_live_beats;
    @(posedge i_clk) disable iff (!i_rst_n)
        (run_live_r && !run_done_r) |-> (i_z_valid && (z_slot == run_slot_r));
  endproperty

  // a job's first op reaches the MACs after the last op of the job before it
  property p_one_job;
    @(posedge i_clk) disable iff (!i_rst_n) first_op_now |-> !job_on_r;
  endproperty

  property p_start_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
        (live_start || store_start) |=> !(live_start || store_start);
  endproperty

  property p_one_source;
    @(posedge i_clk) disable iff (!i_rst_n) !(op_store_r && run_live_r);
  endproperty

  property p_job_ctx;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid |-> ctx_free_r;
  endproperty

  property p_end_queue_room;
    @(posedge i_clk) disable iff (!i_rst_n) eq_push |-> (int'(eq_count) < END_DEPTH);
  endproperty

  property p_short_once;
    @(posedge i_clk) disable iff (!i_rst_n) end_short |-> pending(
        end_short_idx, eq_head_r, eq_tail_r, eq_done_r
    );
  endproperty

  property p_drop_once;
    @(posedge i_clk) disable iff (!i_rst_n) drop |-> pending(
        slot_end_r[cand], eq_head_r, eq_tail_r, eq_done_r
    );
  endproperty

  property p_done_once;
    @(posedge i_clk) disable iff (!i_rst_n) end_done |-> pending(
        pair_end_idx_r, eq_head_r, eq_tail_r, eq_done_r
    );
  endproperty

  property p_ends_apart;
    @(posedge i_clk) disable iff (!i_rst_n)
        !(end_short && drop && (end_short_idx == slot_end_r[cand]))
        && !(end_short && end_done && (end_short_idx == pair_end_idx_r))
        && !(drop && end_done && (slot_end_r[cand] == pair_end_idx_r));
  endproperty

  property p_pass_order;
    @(posedge i_clk) disable iff (!i_rst_n) lag_end |-> (lag_tag.pass == chk_pass_r + 1'b1);
  endproperty

  property p_pass_count;
    @(posedge i_clk) disable iff (!i_rst_n)
        (lag_end && lag_tag.last) |-> (lag_tag.pass == pass_count(
        lag_tag.m
    ));
  endproperty

  property p_no_ready_live;
    @(posedge i_clk) disable iff (!i_rst_n) run_live_r |-> !cand_ready;
  endproperty

  // the second pass of a live job starts with the beat read ahead
  property p_read_ahead;
    @(posedge i_clk) disable iff (!i_rst_n)
        live_to_store |-> ((rd_slot_r == run_slot_r) && (rd_beat_r == '0));
  endproperty

  property p_read_written;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_rd_en |-> (busy_r[o_rd_slot] && (BEATS_W'(o_rd_beat) < slot_beats_r[o_rd_slot]));
  endproperty

  a_alloc_free :
  assert property (p_alloc_free);
  a_first_in_slot :
  assert property (p_first_in_slot);
  a_beats_follow :
  assert property (p_beats_follow);
  a_live_beats :
  assert property (p_live_beats);
  a_one_job :
  assert property (p_one_job);
  a_start_apart :
  assert property (p_start_apart);
  a_one_source :
  assert property (p_one_source);
  a_job_ctx :
  assert property (p_job_ctx);
  a_end_queue_room :
  assert property (p_end_queue_room);
  a_short_once :
  assert property (p_short_once);
  a_drop_once :
  assert property (p_drop_once);
  a_done_once :
  assert property (p_done_once);
  a_ends_apart :
  assert property (p_ends_apart);
  a_pass_order :
  assert property (p_pass_order);
  a_pass_count :
  assert property (p_pass_count);
  a_no_ready_live :
  assert property (p_no_ready_live);
  a_read_ahead :
  assert property (p_read_ahead);
  a_read_written :
  assert property (p_read_written);

endmodule
