module bcr_tr_span_identity
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic [      TR_TS_W-1:0] i_start,
    input logic [      TR_HW_W-1:0] i_half,
    input logic [     TR_LEN_W-1:0] i_len,
    input logic [TR_BEAT_IDX_W-1:0] i_beat
);

  localparam int IDX_W = TR_BEAT_IDX_W;
  localparam int SHIFT = TR_LANE_SHIFT;

  // the specification's formulas
  logic [TR_TS_W-1:0] first_ts;
  logic [TR_TS_W-1:0] end_ts;
  logic [  IDX_W-1:0] first_beat;
  logic [  IDX_W-1:0] last_beat;
  logic [TR_LEN_W:0]  len_beats;

  assign first_ts = i_start - TR_TS_W'(i_half) - TR_TS_W'(TR_SPAN_BEFORE);
  assign end_ts = i_start + TR_TS_W'(i_half) + TR_TS_W'(TR_SPAN_AFTER);
  assign first_beat = IDX_W'(first_ts >> SHIFT);
  assign len_beats = ((TR_LEN_W + 1)'(i_len) + (TR_LEN_W + 1)'(LANES - 1)) >> SHIFT;
  assign last_beat = IDX_W'(end_ts >> SHIFT) + IDX_W'(len_beats);

  // the forms of the ingress model
  logic [TR_TS_W-1:0] diff_sum;
  logic [TR_HW_W+1:0] after_low;
  logic [  IDX_W-1:0] split_last;

  assign diff_sum = i_start + ~TR_TS_W'(i_half) + ~{i_beat, SHIFT'(0)};
  assign after_low = (TR_HW_W + 2)'(i_start[SHIFT-1:0]) + (TR_HW_W + 2)'(i_half)
      + (TR_HW_W + 2)'(TR_SPAN_AFTER);
  assign split_last = i_start[TR_TS_W-1:SHIFT] + IDX_W'(after_low >> SHIFT)
      + IDX_W'(i_len >> SHIFT) + IDX_W'(i_len[SHIFT-1:0] != '0);

  always_comb begin
    a_diff : assert (diff_sum[TR_TS_W-1:SHIFT] == first_beat - i_beat);
    a_last : assert (split_last == last_beat);
  end

endmodule
