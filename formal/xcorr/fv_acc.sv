module fv_acc
  import bcr_pkg::*;
#(
    parameter bit ENERGY = 1'b0,
    parameter int W      = ENERGY ? C0_W : ACC_W
) (
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         i_add,
    input logic         i_clear,
    input logic [W-1:0] i_sum,
    input logic [W-1:0] i_carry
);

  // A beat adds 2 LANES complex products (lag sums) or 2 LANES energies (C(0)),
  // each at most 2 * 2048^2 with full-scale z, so LANES * 2^24 in all.
  localparam bit SIGNED = !ENERGY;
  localparam longint BEAT_MAX = longint'(LANES) << (2 * (Z_W - 1) + 2);
  localparam int BEATS_MAX = WIN_BEATS_MAX;

  localparam int SHADOW_W = W + 8;
  localparam int COUNT_W = $clog2(BEATS_MAX + 1);

  typedef logic signed [SHADOW_W-1:0] shadow_t;

  logic    [      W-1:0] acc_next;
  logic    [      W-1:0] acc;
  logic    [      W-1:0] beat;
  shadow_t               beat_wide;
  shadow_t               shadow_r;
  shadow_t               shadow_next;
  shadow_t               acc_wide;
  shadow_t               acc_next_wide;
  logic    [COUNT_W-1:0] count_r;
  logic                  started_r;

  bcr_xcorr_acc #(
      .W(W)
  ) u_acc (
      .i_clk     (i_clk),
      .i_add     (i_add),
      .i_clear   (i_clear),
      .i_sum     (i_sum),
      .i_carry   (i_carry),
      .o_acc_next(acc_next),
      .o_acc     (acc)
  );

  // the value one beat brings, as the tree presents it in carry-save form
  assign beat = i_sum + i_carry;
  assign beat_wide = SIGNED ? SHADOW_W'(signed'(beat)) : SHADOW_W'(beat);
  assign acc_wide = SIGNED ? SHADOW_W'(signed'(acc)) : SHADOW_W'(acc);
  assign acc_next_wide = SIGNED ? SHADOW_W'(signed'(acc_next)) : SHADOW_W'(acc_next);
  assign shadow_next = (i_clear ? '0 : shadow_r) + (i_add ? beat_wide : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      started_r <= 1'b0;
      count_r   <= '0;
      shadow_r  <= '0;
    end else if (i_add || i_clear) begin
      started_r <= 1'b1;
      count_r   <= (i_clear ? '0 : count_r) + COUNT_W'(i_add);
      shadow_r  <= shadow_next;
    end
  end

  // input constraints
  always_comb begin
    if (!started_r) begin
      assume (!i_add || i_clear);
    end
    if (i_add && !i_clear) begin
      assume (int'(count_r) < BEATS_MAX);
    end
    if (i_add) begin
      assume ((beat_wide <= shadow_t'(BEAT_MAX)) && (beat_wide >= -shadow_t'(BEAT_MAX)));
    end
  end

  // reset in the first cycle
  logic init_r = 1'b1;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
  end

  always_comb begin
    if (init_r) begin
      assume (!i_rst_n);
    end
  end

  // the accumulator never wraps
  always_ff @(posedge i_clk) begin
    if (i_rst_n && started_r) begin
      assert (acc_wide == shadow_r);
      assert (int'(count_r) <= BEATS_MAX);
      assert ((shadow_r <= shadow_t'(longint'(count_r) * BEAT_MAX))
              && (shadow_r >= -shadow_t'(longint'(count_r) * BEAT_MAX)));
    end
    if (i_rst_n && (i_add || i_clear) && (started_r || i_clear)) begin
      assert (acc_next_wide == shadow_next);
    end
  end

endmodule
