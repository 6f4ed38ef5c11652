module bcr_eq_acc_sva #(
    parameter int     W        = 30,
    parameter longint BEAT_MAX = 1,
    parameter int     BEATS    = 8,
    parameter bit     UNSIGNED = 1'b0
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_add,
    input logic         i_clear,
    input logic [W-1:0] i_sum,
    input logic [W-1:0] i_carry,
    input logic [W-1:0] i_acc,
    input logic [W-1:0] i_acc_next
);

  localparam int SUM_W = W + 8;
  localparam int COUNT_W = $clog2(BEATS + 1) + 1;

  typedef logic signed [SUM_W-1:0] sum_t;

  function automatic sum_t widen(input logic [W-1:0] value);
    return UNSIGNED ? sum_t'({1'b0, value}) : sum_t'(signed'(value));
  endfunction

  function automatic logic bounded(input sum_t value, input sum_t limit);
    return (value <= limit) && (value >= (UNSIGNED ? sum_t'(0) : -limit));
  endfunction

  // exact sum and number of beats since the clear
  sum_t beat;
  sum_t total_r;
  sum_t total_next;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_next;
  logic started_r;
  logic open;

  assign beat = widen(W'(i_sum + i_carry));
  assign total_next = (i_clear ? '0 : total_r) + beat;
  assign count_next = i_clear ? COUNT_W'(1) : count_r + 1'b1;
  assign open = i_add && (i_clear || started_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
    end else if (i_add && i_clear) begin
      started_r <= 1'b1;
    end
    if (i_add) begin
      total_r <= total_next;
      count_r <= count_next;
    end
  end

  // Each beat's sum is within its full-scale bound, and a sum takes at most BEATS beats after
  // its clear. The proof assumes both, simulation checks them.
  logic beat_ok;
  logic length_ok;

  assign beat_ok = !i_add || bounded(beat, sum_t'(BEAT_MAX));
  assign length_ok = !i_add || i_clear || (started_r && (count_r < COUNT_W'(BEATS)));

`ifdef FORMAL
  always_comb begin
    if (i_rst_n) begin
      assume (beat_ok);
      assume (length_ok);
    end
  end
`else
  a_beat_bound :
  assert property (@(posedge i_clk) !i_rst_n || beat_ok);
  a_sum_length :
  assert property (@(posedge i_clk) !i_rst_n || length_ok);
`endif

  // the sum never wraps: the next value is the exact one
  a_acc_exact :
  assert property (@(posedge i_clk) !i_rst_n || !open || (widen(i_acc_next) == total_next));

  // |acc| <= n x the beat bound, n <= BEATS
  a_acc_bound :
  assert property (@(posedge i_clk) !i_rst_n || !started_r
                   || ((count_r <= COUNT_W'(BEATS)) && (count_r != '0)
                       && bounded(total_r, sum_t'(longint'(count_r) * BEAT_MAX))
                       && (i_acc == W'(total_r))));

endmodule
