module bcr_tr_window_sva
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
(
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                i_check,
    input longint                              i_exact[10],
    input logic   [     9:0][TR_TSUM_W-1:0]    i_win,
    input logic   [TR_TSUM_W+1:0]              i_power
);

  localparam int FIELDS = 10;
  localparam int UNSIGNED = 4;
  localparam int BEATS = 2 * TR_H_MAX + 1;

  // a window of BEATS tones at full scale must fit TR_TSUM_W bits, and four of them A
  if (longint'(BEATS) * ((longint'(1) << TR_TONE_W) - 1) > (longint'(1) << TR_TSUM_W) - 1
      || longint'(BEATS) << (TR_TONE_W - 1) > longint'(1) << (TR_TSUM_W - 1)) begin : g_bad_width
    $error("bcr_tr_window_sva: %0d beats of %0d bits overflow %0d bits", BEATS, TR_TONE_W,
           TR_TSUM_W);
  end

  // exact sums, given with the history entries and checked a cycle and two cycles later
  longint exact_1_r[FIELDS];
  longint power_2_r;
  logic   check_1_r;
  logic   check_2_r;

  always_ff @(posedge i_clk) begin
    exact_1_r <= i_exact;
    power_2_r <= exact_1_r[0] + exact_1_r[1] + exact_1_r[2] + exact_1_r[3];
    if (!i_rst_n) begin
      check_1_r <= 1'b0;
      check_2_r <= 1'b0;
    end else begin
      check_1_r <= i_check;
      check_2_r <= check_1_r;
    end
  end

  logic window_ok;

  always_comb begin
    window_ok = 1'b1;
    for (int field = 0; field < FIELDS; field++) begin
      if (field < UNSIGNED) begin
        window_ok &= longint'({1'b0, i_win[field]}) == exact_1_r[field];
      end else begin
        window_ok &= longint'($signed(i_win[field])) == exact_1_r[field];
      end
    end
  end

  // every window sum and the total power are exact, so no field wraps
  a_window :
  assert property (@(posedge i_clk) !i_rst_n || !check_1_r || window_ok);
  a_power :
  assert property (@(posedge i_clk) !i_rst_n || !check_2_r
                   || (longint'({1'b0, i_power}) == power_2_r));

endmodule
