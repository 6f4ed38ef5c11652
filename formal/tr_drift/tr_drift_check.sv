module bcr_tr_drift_check
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic     i_clk,
    input logic     i_rst_n,
    input tr_beat_t i_beat,
    input logic     i_dec_valid,
    input tr_dec_t  i_dec,
    input logic     i_desc_pop,
    input logic     i_phase_pop
);

  localparam int IDX_W = TR_BEAT_IDX_W;

  // beat stream as the ingress gives it, beat 0 in the first cycle after reset
  logic             beat_valid_r;
  logic [IDX_W-1:0] beat_idx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      beat_idx_r   <= '1;
    end else begin
      beat_valid_r <= 1'b1;
      beat_idx_r   <= beat_idx_r + 1'b1;
    end
  end

  logic      desc_valid;
  tr_desc_t  desc;
  logic      phase_valid;
  tr_phase_t phase;

  bcr_tr_timing u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_beat_valid (beat_valid_r),
      .i_beat       (i_beat),
      .i_beat_idx   (beat_idx_r),
      .i_dec_valid  (i_dec_valid),
      .i_dec        (i_dec),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .i_desc_pop   (i_desc_pop),
      .o_phase_valid(phase_valid),
      .o_phase      (phase),
      .i_phase_pop  (i_phase_pop)
  );

  bcr_tr_timing_sva u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_phase_valid(phase_valid),
      .o_phase      (phase)
  );

  // the proof starts in reset, and the queues are read only when they hold an entry
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (!i_desc_pop || desc_valid);
    assume (!i_phase_pop || phase_valid);
  end

  // reachability
  c_limit :
  cover property (@(posedge i_clk) started_r && i_rst_n && phase_valid && phase.limit
                  && !phase.last);

endmodule
