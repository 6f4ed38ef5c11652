module bcr_tr_interp_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
#(
    parameter bit SIDE = 1'b1
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input logic                         i_dl_valid,
    input logic     [TR_BEAT_IDX_W-1:0] i_dl_idx,
    input logic                         i_desc_valid,
    input tr_desc_t                     i_desc,
    input tr_phase_t                    i_phase,
    input logic                         o_desc_pop,
    input logic                         o_phase_pop,
    input logic                         o_valid,
    input tr_side_t                     o_side
);

  localparam int BEATS_W = TR_LEN_W + 1;
  localparam int PIPE = TR_INTERP_PIPE;

  // beats issued of the current burst, J = ceil(L / LANES)
  logic                  busy_r;
  logic [ BEATS_W-1:0]   done_r;
  logic [ BEATS_W-1:0]   beats;
  logic [ BEATS_W-1:0]   done;
  logic                  start;
  logic                  active;
  logic                  last;
  tr_side_t              side;

  assign beats = (BEATS_W'(i_desc.len) + BEATS_W'(LANES - 1)) / BEATS_W'(LANES);
  assign start = !busy_r && i_dl_valid && i_desc_valid && (i_dl_idx == i_desc.first_out);
  assign active = start || busy_r;
  assign done = busy_r ? done_r : '0;
  assign last = (done + 1'b1 == beats);

  always_comb begin
    side       = '0;
    side.first = (done == '0);
    side.last  = last;
    side.lanes = LANE_CNT_W'(LANES);
    side.src   = i_desc.rec.src;
    if (last) begin
      side.lanes      = LANE_CNT_W'(int'(i_desc.len) - (int'(beats) - 1) * LANES);
      side.erec.seq   = i_desc.rec.seq;
      side.erec.src   = i_desc.rec.src;
      side.erec.drift = i_phase.drift;
      side.erec.limit = i_phase.limit;
    end
    if (done == '0) begin
      side.srec = i_desc.rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      done_r <= '0;
    end else if (active) begin
      busy_r <= !last;
      done_r <= done + 1'b1;
    end
  end

  // expected beats at the output, TR_INTERP_PIPE cycles later
  logic     [PIPE-1:0] valid_r;
  tr_side_t [PIPE-1:0] side_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[PIPE-2:0], active};
    end
    side_r <= {side_r[PIPE-2:0], side};
  end

  // one burst of J beats per descriptor, each beat with its burst's tags
  a_phase_pop :
  assert property (@(posedge i_clk) !i_rst_n || (o_phase_pop == active));
  a_desc_pop :
  assert property (@(posedge i_clk) !i_rst_n || (o_desc_pop == (active && last)));
  a_valid :
  assert property (@(posedge i_clk) !SIDE || !i_rst_n || (o_valid == valid_r[PIPE-1]));
  a_side :
  assert property (@(posedge i_clk) !SIDE || !i_rst_n
                   || (o_side == (o_valid ? side_r[PIPE-1] : '0)));

endmodule
