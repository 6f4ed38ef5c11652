module bcr_tr_timing_tone
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                         i_beat_valid,
    input tr_beat_t                     i_beat,
    input logic     [TR_BEAT_IDX_W-1:0] i_beat_idx,

    output logic                         o_valid,
    output logic     [TR_BEAT_IDX_W-1:0] o_idx,
    output tr_tone_t                     o_tone
);

  // the tone of beat b with beat b + 4, as the unit gives it, with free sums
  localparam int LAG = 4;

  logic [LAG-1:0] valid_r;
  (* anyseq *) tr_tone_t free_tone;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LAG-2:0], i_beat_valid};
    end
  end

  assign o_valid = valid_r[LAG-1] && i_beat_valid;
  assign o_idx   = i_beat_idx - TR_BEAT_IDX_W'(LAG);
  assign o_tone  = free_tone;

endmodule
