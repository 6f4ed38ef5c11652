module bcr_eq_taps
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                i_valid,
    input gj_out_t             i_gj,
    input p_set_t              i_p,
    input logic     [ET_W-1:0] i_et,
    input logic [EQ_THR_W-1:0] i_thr,

    output logic                 o_valid,
    output tap_set_t             o_taps,
    output logic                 o_fit_ok,
    output logic [QUAL_EQ_W-1:0] o_quality
);

  localparam int LIMIT = W_LAT - 1;
  localparam int AGE_W = $clog2(LIMIT + 1);

  // free latency of 1 to W_LAT - 1 cycles and a free result
  (* anyseq *) logic answer;
  (* anyseq *) tap_set_t free_taps;
  (* anyseq *) logic free_fit_ok;
  (* anyseq *) logic [QUAL_EQ_W-1:0] free_quality;
  logic pending_r;
  logic [AGE_W-1:0] age_r;
  logic fire;

  assign fire = (i_valid || pending_r) && (answer || (i_valid ? (LIMIT == 1)
                                                      : (age_r == AGE_W'(LIMIT - 1))));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
      o_valid   <= 1'b0;
      age_r     <= '0;
    end else begin
      o_valid <= fire;
      if (fire) begin
        pending_r <= 1'b0;
      end else if (i_valid) begin
        pending_r <= 1'b1;
        age_r     <= AGE_W'(1);
      end else if (pending_r) begin
        age_r <= age_r + 1'b1;
      end
    end
  end

  // With EQ_FREE_TOP_W set, only that many top bits of a set are free, the same in every tap,
  // which keeps a long search short. A set moves as one word, so a set out of place still shows.
  tap_set_t set;

`ifdef EQ_FREE_TOP_W
  always_comb begin
    for (int tap = 0; tap < NTAPS_ALL; tap++) begin
      set[tap] = tap_t'({free_taps[0][W_TAP-1-:`EQ_FREE_TOP_W], (W_TAP - `EQ_FREE_TOP_W)'(0)});
    end
  end
`else
  assign set = free_taps;
`endif

  always_ff @(posedge i_clk) begin
    if (fire) begin
      o_taps    <= set;
      o_fit_ok  <= free_fit_ok;
      o_quality <= free_quality;
    end
  end

  logic unused_ok;
  assign unused_ok = &{1'b0, i_gj, i_p, i_et, i_thr};

endmodule
