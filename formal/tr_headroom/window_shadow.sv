module bcr_tr_window_shadow
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_tone_valid,
    input logic     [TR_BEAT_IDX_W-1:0]         i_tone_idx,
    input tr_tone_t                             i_tone,
    input logic                                 i_rd_valid,
    input logic     [$clog2(TR_HIST_BEATS)-1:0] i_rd_hi,
    input logic     [$clog2(TR_HIST_BEATS)-1:0] i_rd_lo,
    input logic     [          9:0][TR_TSUM_W-1:0] i_win,
    input logic     [TR_TSUM_W+1:0]             i_power
);

  localparam int FIELDS = 10;
  localparam int HIST_W = $clog2(TR_HIST_BEATS);
  localparam int BEATS = 2 * TR_H_MAX + 1;

  typedef longint tone_t[FIELDS];

  function automatic tone_t fields(input tr_tone_t tone);
    tone_t result;
    result[0] = longint'(tone.s11e);
    result[1] = longint'(tone.s11o);
    result[2] = longint'(tone.s22e);
    result[3] = longint'(tone.s22o);
    result[4] = longint'(tone.s12r);
    result[5] = longint'(tone.s12i);
    result[6] = longint'(tone.h11);
    result[7] = longint'(tone.h22);
    result[8] = longint'(tone.h12r);
    result[9] = longint'(tone.h12i);
    return result;
  endfunction

  // every beat's tone in the history's slot, with a flag for slots written since reset
  tone_t                    tone_r   [TR_HIST_BEATS];
  logic [TR_HIST_BEATS-1:0] written_r;

  always_ff @(posedge i_clk) begin
    if (i_tone_valid) begin
      tone_r[i_tone_idx[HIST_W-1:0]] <= fields(i_tone);
    end
    if (!i_rst_n) begin
      written_r <= '0;
    end else if (i_tone_valid) begin
      written_r[i_tone_idx[HIST_W-1:0]] <= 1'b1;
    end
  end

  // exact sums over the entries after lo up to hi, as the history is read, where lo and every
  // entry summed were written since reset
  logic [HIST_W-1:0] span;
  longint            exact    [FIELDS];
  logic              complete;
  longint            exact_r  [FIELDS];
  logic              check_r;

  always_comb begin
    logic [HIST_W-1:0] slot;
    span     = i_rd_hi - i_rd_lo;
    complete = written_r[i_rd_lo];
    for (int field = 0; field < FIELDS; field++) begin
      exact[field] = 0;
    end
    for (int beat = 1; beat <= BEATS; beat++) begin
      slot = i_rd_lo + HIST_W'(beat);
      if (HIST_W'(beat) <= span) begin
        complete &= written_r[slot];
        for (int field = 0; field < FIELDS; field++) begin
          exact[field] += tone_r[slot][field];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    exact_r <= exact;
    check_r <= i_rst_n && i_rd_valid && complete;
  end

  // a window holds one to BEATS beats
  a_window_beats :
  assert property (@(posedge i_clk) !i_rst_n || !i_rd_valid
                   || ((span != '0) && (int'(span) <= BEATS)));

  bcr_tr_window_sva u_sva (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_check(check_r),
      .i_exact(exact_r),
      .i_win  (i_win),
      .i_power(i_power)
  );

endmodule
