module bcr_tr_window_check
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_beat_valid,
    input logic     [    TR_BEAT_IDX_W-1:0]   i_beat_idx,
    input logic                               i_tone_valid,
    input logic     [    TR_BEAT_IDX_W-1:0]   i_tone_idx,
    input tr_tone_t                           i_tone,
    input logic                               i_dec_valid,
    input tr_dec_t                            i_dec,
    input logic     [9:0][TR_TSUM_W+1:0]      i_sum
);

  localparam int FIELDS = 10;
  localparam int UNSIGNED = 4;
  localparam int BEATS = 2 * TR_H_MAX + 1;
  localparam int S_W = TR_TSUM_W + 2;
  localparam longint U_MAX = longint'(BEATS) * ((longint'(1) << TR_TONE_W) - 1);
  localparam longint S_MAX = longint'(BEATS) * ((longint'(1) << (TR_TONE_W - 1)) - 1);
  localparam longint S_MIN = -longint'(BEATS) * (longint'(1) << (TR_TONE_W - 1));

  logic      phase_push;
  tr_phase_t phase;
  logic      desc_push;
  tr_desc_t  desc;

  bcr_tr_timing_engine u_dut (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_beat_valid(i_beat_valid),
      .i_beat_idx  (i_beat_idx),
      .i_tone_valid(i_tone_valid),
      .i_tone_idx  (i_tone_idx),
      .i_tone      (i_tone),
      .i_dec_valid (i_dec_valid),
      .i_dec       (i_dec),
      .o_phase_push(phase_push),
      .o_phase     (phase),
      .o_desc_push (desc_push),
      .o_desc      (desc)
  );

  // The script cuts the two history entries read for a window and connects them and the
  // stages after them here. The entries differ by the window's exact sum, a free value within
  // the bound of BEATS tones at their port widths.
  logic [FIELDS-1:0][TR_TSUM_W-1:0] probe_hi;
  logic [FIELDS-1:0][TR_TSUM_W-1:0] probe_lo;
  logic [FIELDS-1:0][TR_TSUM_W-1:0] probe_win;
  logic [TR_TSUM_W+1:0]             probe_power;
  longint                           exact[FIELDS];

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    for (int field = 0; field < FIELDS; field++) begin
      exact[field] = longint'($signed(i_sum[field]));
      if (field < UNSIGNED) begin
        assume ((exact[field] >= 0) && (exact[field] <= U_MAX));
      end else begin
        assume ((exact[field] >= S_MIN) && (exact[field] <= S_MAX));
      end
      assume (probe_hi[field] == probe_lo[field] + TR_TSUM_W'(i_sum[field]));
    end
  end

  bcr_tr_window_sva u_sva (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_check(1'b1),
      .i_exact(exact),
      .i_win  (probe_win),
      .i_power(probe_power)
  );

endmodule
