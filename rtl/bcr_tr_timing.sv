module bcr_tr_timing
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_beat_valid,
    input  tr_beat_t                      i_beat,
    input  logic      [TR_BEAT_IDX_W-1:0] i_beat_idx,
    input  logic                          i_dec_valid,
    input  tr_dec_t                       i_dec,
    output logic                          o_desc_valid,
    output tr_desc_t                      o_desc,
    input  logic                          i_desc_pop,
    output logic                          o_phase_valid,
    output tr_phase_t                     o_phase,
    input  logic                          i_phase_pop
);

  // The tone of beat b leaves the tone unit with beat b + TONE_LAG on i_beat and is in
  // the history one cycle later.
  localparam int TONE_LAG = 4;

  // tone of every beat
  logic                         tone_valid;
  logic     [TR_BEAT_IDX_W-1:0] tone_idx;
  tr_tone_t                     tone;

  bcr_tr_timing_tone u_tone (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat      (i_beat),
      .i_beat_idx  (i_beat_idx),
      .o_valid     (tone_valid),
      .o_idx       (tone_idx),
      .o_tone      (tone)
  );

  // history and per-beat engine
  logic      phase_push;
  tr_phase_t phase_in;
  logic      desc_push;
  tr_desc_t  desc_in;

  bcr_tr_timing_engine u_engine (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat_idx  (i_beat_idx),
      .i_tone_valid(tone_valid),
      .i_tone_idx  (tone_idx),
      .i_tone      (tone),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .o_phase_push(phase_push),
      .o_phase     (phase_in),
      .o_desc_push (desc_push),
      .o_desc      (desc_in)
  );

  // queues to the interpolator
  bcr_tr_timing_queue #(
      .WIDTH($bits(tr_desc_t)),
      .DEPTH(TR_DESC_DEPTH)
  ) u_desc_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (desc_push),
      .i_data (desc_in),
      .i_pop  (i_desc_pop),
      .o_valid(o_desc_valid),
      .o_data (o_desc)
  );

  bcr_tr_timing_queue #(
      .WIDTH($bits(tr_phase_t)),
      .DEPTH(TR_PHASE_DEPTH)
  ) u_phase_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (phase_push),
      .i_data (phase_in),
      .i_pop  (i_phase_pop),
      .o_valid(o_phase_valid),
      .o_data (o_phase)
  );

  // checks
  initial begin
    assert (TONE_LAG + 1 <= TR_TONE_PIPE)
    else $error("bcr_tr_timing: tone history written after its budget");
  end

  property p_tone_in_time;
    @(posedge i_clk) disable iff (!i_rst_n)
    tone_valid |-> i_beat_valid && tone_idx == i_beat_idx - TR_BEAT_IDX_W'(TONE_LAG);
  endproperty

  a_tone_in_time :
  assert property (p_tone_in_time);

endmodule
