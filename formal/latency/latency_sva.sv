module bcr_latency_sva
  import bcr_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_z_valid,
    input tap_side_t             i_z_side,
    input logic                  i_job_valid,
    input job_t                  i_job,
    input logic                  i_res_push,
    input logic      [SEQ_W-1:0] i_res_push_seq
);

  // A tracked burst's result can wait up to DELAY_BEATS cycles, and bursts start at least
  // START_SPACING cycles apart, so this many trackers never reuse one that is still waiting.
  localparam int TRACKS = 1 << $clog2(DELAY_BEATS / START_SPACING + 2);
  localparam int TRACK_W = $clog2(TRACKS);
  localparam int BEATS_W = WIN_BEAT_W + 1;
  localparam int BOUND_W = 16;

  // cycles from the window's last z beat to the result in the queue
  function automatic logic [BOUND_W-1:0] bound(input logic [M_W-1:0] m,
                                               input logic [BEATS_W-1:0] beats);
    logic [BOUND_W-1:0] passes;
    logic [BOUND_W-1:0] pass_len;
    passes   = BOUND_W'((int'(m) + 1) / 2);
    pass_len = (int'(beats) > SOLVE_PASS_MIN) ? BOUND_W'(beats) : BOUND_W'(SOLVE_PASS_MIN);
    return passes * pass_len - BOUND_W'(beats) + BOUND_W'(BACK_CYCLES);
  endfunction

  // a job that starts on its first z beat is the estimator found idle
  logic               z_first_r;
  logic [  SEQ_W-1:0] z_seq_r;
  logic [BEATS_W-1:0] z_beats_r;
  logic [BEATS_W-1:0] last_beats;
  logic               live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_first_r <= 1'b0;
    end else begin
      z_first_r <= i_z_valid && i_z_side.first;
    end
    z_seq_r <= i_z_side.seq;
    if (i_z_valid) begin
      z_beats_r <= last_beats;
    end
  end

  assign last_beats = i_z_side.first ? BEATS_W'(1) : z_beats_r + 1'b1;
  assign live = z_first_r && i_job_valid && (i_job.seq == z_seq_r);

  // Results are pushed in burst order, so a burst finds no earlier result outstanding when the
  // result of the burst before it is in the queue. Behind a backlog only the deadline applies,
  // which bcr_top checks for every burst as its first beat leaves the delay line.
  logic [SEQ_W-1:0] pushed_seq_r;
  logic             idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pushed_seq_r <= '1;
    end else if (i_res_push) begin
      pushed_seq_r <= i_res_push_seq;
    end
  end

  assign idle = live && (pushed_seq_r == z_seq_r - 1'b1);

  // one tracker per burst that finds the estimator idle, picked by the low bits of its sequence
  // number
  logic [ TRACKS-1:0] track_valid_r;
  logic [ TRACKS-1:0] track_ended_r;
  logic [  SEQ_W-1:0] track_seq_r   [TRACKS];
  logic [    M_W-1:0] track_m_r     [TRACKS];
  logic [BOUND_W-1:0] track_bound_r [TRACKS];
  logic [BOUND_W-1:0] track_count_r [TRACKS];
  logic [ TRACKS-1:0] track_start;
  logic [ TRACKS-1:0] track_last;
  logic [ TRACKS-1:0] track_pushed;
  logic [TRACK_W-1:0] live_idx;

  assign live_idx = TRACK_W'(z_seq_r);

  always_comb begin
    for (int idx = 0; idx < TRACKS; idx++) begin
      track_start[idx] = idle && (int'(live_idx) == idx);
      track_pushed[idx] = track_valid_r[idx] && i_res_push && (i_res_push_seq == track_seq_r[idx]);
      track_last[idx]   = i_z_valid && i_z_side.last && (track_start[idx]
          || (track_valid_r[idx] && !track_ended_r[idx] && (i_z_side.seq == track_seq_r[idx])));
    end
  end

  always_ff @(posedge i_clk) begin
    for (int idx = 0; idx < TRACKS; idx++) begin
      if (!i_rst_n) begin
        track_valid_r[idx] <= 1'b0;
      end else if (track_start[idx]) begin
        track_valid_r[idx] <= 1'b1;
        track_ended_r[idx] <= track_last[idx];
        track_seq_r[idx]   <= z_seq_r;
        track_m_r[idx]     <= i_job.m;
      end else if (track_pushed[idx]) begin
        track_valid_r[idx] <= 1'b0;
      end else if (track_last[idx]) begin
        track_ended_r[idx] <= 1'b1;
      end
      if (track_last[idx]) begin
        track_bound_r[idx] <= bound(track_start[idx] ? i_job.m : track_m_r[idx], last_beats);
        track_count_r[idx] <= BOUND_W'(1);
      end else begin
        track_count_r[idx] <= track_count_r[idx] + 1'b1;
      end
    end
  end

  // the result is in the queue by the bound
  for (genvar idx = 0; idx < TRACKS; idx++) begin : g_track
    a_latency :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (track_valid_r[idx] && track_ended_r[idx] && (track_count_r[idx] == track_bound_r[idx]))
        |-> track_pushed[idx]);

    a_track_free :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        track_start[idx] |-> !track_valid_r[idx] || track_pushed[idx]);
  end

endmodule
