module bcr_eq_cov_dot
  import bcr_pkg::*;
  import bcr_xcorr_pkg::csa_rows;
  import bcr_xcorr_pkg::csa_levels;
#(
    parameter int W        = 30,
    parameter int PRODUCTS = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // operands, booth digits are taken from the multiplier
    input logic                i_add,
    input logic                i_first,
    input sym_t [PRODUCTS-1:0] i_mcand,
    input sym_t [PRODUCTS-1:0] i_mplier,

    // sum so far, two cycles later, with this beat added
    output logic         o_add,
    output logic [W-1:0] o_acc_next
);

  localparam int DIGITS = (SYM_W + 1) / 2;
  localparam int PART_W = SYM_W + 2;
  localparam int PART_ROWS = DIGITS + 1;
  localparam int SPAN = 2 * (DIGITS - 1) + PART_W;
  localparam int ROWS = PART_ROWS * PRODUCTS + 1;
  localparam int LEVELS = csa_levels(ROWS);
  // The last stage ends in the accumulator's carry-propagate add and the first also selects the
  // operands upstream, so the middle stage takes most of the compressor levels.
  localparam int LEVELS_C = (LEVELS > 2) ? 2 : LEVELS;
  localparam int LEVELS_A = (LEVELS - LEVELS_C) / 3;
  localparam int LEVELS_B = LEVELS - LEVELS_C - LEVELS_A;
  localparam int ROWS_A = csa_rows(ROWS, LEVELS_A);
  localparam int ROWS_B = csa_rows(ROWS_A, LEVELS_B);

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] digits_t;
  typedef logic [PART_ROWS-1:0][SPAN-1:0] part_rows_t;

  // radix-4 booth digits of a symbol
  function automatic digits_t encode(input sym_t y);
    logic    [SYM_W:0] ext;
    digits_t           digits;
    ext = {y, 1'b0};
    for (int j = 0; j < DIGITS; j++) begin
      digits[j].one = ext[2*j+1] ^ ext[2*j];
      digits[j].two = (ext[2*j+2] & ~ext[2*j+1] & ~ext[2*j]) | (~ext[2*j+2] & ext[2*j+1] & ext[2*j]);
      digits[j].neg = ext[2*j+2];
    end
    return digits;
  endfunction

  // Each row holds its part with the sign bit inverted, which adds 2^(PART_W-1) at its weight.
  // The constant row takes those offsets back out.
  function automatic part_rows_t part_rows(input digits_t digits, input sym_t x);
    logic signed [PART_W-1:0] wide;
    logic        [PART_W-1:0] mag;
    logic        [PART_W-1:0] part;
    part_rows_t               result;
    result = '0;
    wide   = PART_W'(x);
    for (int j = 0; j < DIGITS; j++) begin
      mag = digits[j].one ? wide : (digits[j].two ? (wide <<< 1) : '0);
      part = mag ^ {PART_W{digits[j].neg}};
      result[j][2*j+:PART_W] = {~part[PART_W-1], part[PART_W-2:0]};
      if (j > 0) begin
        result[j][2*j-2] = digits[j-1].neg;
      end
    end
    result[PART_ROWS-1][2*DIGITS-2] = digits[DIGITS-1].neg;
    return result;
  endfunction

  function automatic logic [W-1:0] row_offsets();
    longint unsigned per_product;
    per_product = 0;
    for (int j = 0; j < DIGITS; j++) begin
      per_product += 64'd1 << (PART_W - 1 + 2 * j);
    end
    return W'(-(longint'(PRODUCTS) * per_product));
  endfunction

  localparam logic [W-1:0] OFFSETS = row_offsets();

  // partial product rows
  logic [ROWS-1:0][W-1:0] rows;

  always_comb begin
    for (int product = 0; product < PRODUCTS; product++) begin
      part_rows_t parts;
      parts = part_rows(encode(i_mplier[product]), i_mcand[product]);
      for (int row = 0; row < PART_ROWS; row++) begin
        rows[row*PRODUCTS+product] = W'(parts[row]);
      end
    end
    rows[ROWS-1] = OFFSETS;
  end

  // pipeline control. The dot products of a unit share their add and first
  // inputs, and the add and clear of each accumulator reach every bit of it.
  // Each instance keeps its own registers, kept apart in synthesis so that
  // they are placed among their loads.
  (* keep *)
  logic a_add_r;
  (* keep *)
  logic a_first_r;
  (* keep *)
  logic b_add_r;
  (* keep *)
  logic b_first_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_add_r <= 1'b0;
      b_add_r <= 1'b0;
    end else begin
      a_add_r <= i_add;
      b_add_r <= a_add_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_first_r <= i_first;
    b_first_r <= a_first_r;
  end

  // reduction
  logic [ROWS_A-1:0][W-1:0] tree_a;
  logic [ROWS_A-1:0][W-1:0] tree_a_r;
  logic [ROWS_B-1:0][W-1:0] tree_b;
  logic [ROWS_B-1:0][W-1:0] tree_b_r;
  logic [       1:0][W-1:0] tree_c;
  logic [     W-1:0]        acc_held;

  bcr_xcorr_csa #(
      .W      (W),
      .ROWS_IN(ROWS),
      .LEVELS (LEVELS_A)
  ) u_tree_a (
      .i_rows(rows),
      .o_rows(tree_a)
  );

  always_ff @(posedge i_clk) begin
    tree_a_r <= tree_a;
  end

  bcr_xcorr_csa #(
      .W      (W),
      .ROWS_IN(ROWS_A),
      .LEVELS (LEVELS_B)
  ) u_tree_b (
      .i_rows(tree_a_r),
      .o_rows(tree_b)
  );

  always_ff @(posedge i_clk) begin
    tree_b_r <= tree_b;
  end

  bcr_xcorr_csa #(
      .W      (W),
      .ROWS_IN(ROWS_B),
      .LEVELS (LEVELS_C)
  ) u_tree_c (
      .i_rows(tree_b_r),
      .o_rows(tree_c)
  );

  bcr_xcorr_acc #(
      .W(W)
  ) u_acc (
      .i_clk     (i_clk),
      .i_add     (b_add_r),
      .i_clear   (b_first_r && b_add_r),
      .i_sum     (tree_c[0]),
      .i_carry   (tree_c[1]),
      .o_acc_next(o_acc_next),
      .o_acc     (acc_held)
  );

  assign o_add = b_add_r;

  logic unused_ok;
  assign unused_ok = &{1'b0, acc_held};

  // checks
`ifndef SYNTHESIS
  localparam int SHADOW_W = W + 8;

  typedef logic signed [SHADOW_W-1:0] shadow_t;

  shadow_t shadow_beat;
  shadow_t shadow_beat_a_r;
  shadow_t shadow_beat_b_r;
  shadow_t shadow_acc_r;
  shadow_t shadow_acc_next;

  always_comb begin
    shadow_beat = '0;
    for (int product = 0; product < PRODUCTS; product++) begin
      shadow_beat += SHADOW_W'(longint'(i_mcand[product]) * longint'(i_mplier[product]));
    end
    shadow_acc_next = (b_first_r ? '0 : shadow_acc_r) + shadow_beat_b_r;
  end

  always_ff @(posedge i_clk) begin
    shadow_beat_a_r <= shadow_beat;
    shadow_beat_b_r <= shadow_beat_a_r;
    if (b_add_r) begin
      shadow_acc_r <= shadow_acc_next;
    end
  end

  // the accumulator equals the wide sum, so no product or sum wrapped
  property p_acc_exact;
    @(posedge i_clk) disable iff (!i_rst_n)
    b_add_r |-> shadow_acc_next == SHADOW_W'(signed'(o_acc_next));
  endproperty

  property p_first_adds;
    @(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_add;
  endproperty

  a_acc_exact :
  assert property (p_acc_exact);
  a_first_adds :
  assert property (p_first_adds);
`endif

endmodule
