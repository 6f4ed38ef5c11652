package bcr_eq_fir_pkg;

  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  // tap copies, one per group of lanes
  localparam int COPY_LANES = 16;
  localparam int COPIES = ceil_div(LANES, COPY_LANES);

  // window of one beat with H symbols on each side
  localparam int WIN = LANES + 2 * HALF;

  // radix-4 booth products, the symbol is the encoded operand
  localparam int DIGITS = (SYM_W + 1) / 2;
  localparam int PP_W = W_TAP + 2;
  localparam int PP_ROWS = DIGITS + 1;

  // sum of the 4K products of one output, with room for the rounding constant
  localparam int PRODUCTS = TRIBS * NTAPS;
  localparam int SUM_W = W_TAP + SYM_W + $clog2(PRODUCTS) + 1;
  localparam int SUM_ROWS = PP_ROWS * PRODUCTS + 1;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } digit_t;

  typedef digit_t [DIGITS-1:0] sym_digits_t;

  function automatic sym_digits_t booth_encode(input sym_t value);
    logic        [SYM_W:0] ext;
    sym_digits_t           digits;
    ext = {value, 1'b0};
    for (int j = 0; j < DIGITS; j++) begin
      digits[j].one = ext[2*j+1] ^ ext[2*j];
      digits[j].two = (ext[2*j+2] & ~ext[2*j+1] & ~ext[2*j]) | (~ext[2*j+2] & ext[2*j+1] & ext[2*j]);
      digits[j].neg = ext[2*j+2];
    end
    return digits;
  endfunction

  // Row j of digit j times the tap. Each row carries a bias of 2^(PP_W-1) at its own
  // weight in place of its sign extension, and sum_const takes the biases back out.
  // The +1 of a negative digit goes into the next row, and past the last digit
  // into row DIGITS.
  function automatic logic [SUM_W-1:0] booth_row(input sym_digits_t digits, input tap_t tap,
                                                 input int j);
    logic signed [ PP_W-1:0] wide;
    logic        [ PP_W-1:0] mag;
    logic        [ PP_W-1:0] part;
    logic        [SUM_W-1:0] row;
    row = '0;
    if (j < DIGITS) begin
      wide = PP_W'(tap);
      mag = digits[j].one ? wide : (digits[j].two ? (wide <<< 1) : '0);
      part = mag ^ {PP_W{digits[j].neg}};
      row = SUM_W'({~part[PP_W-1], part[PP_W-2:0]}) << (2 * j);
    end
    if (j > 0) begin
      row[2*j-2] = digits[j-1].neg;
    end
    return row;
  endfunction

  // bias correction of all products and the rounding half, modulo 2^SUM_W
  function automatic logic [SUM_W-1:0] sum_const();
    longint unsigned bias;
    bias = 0;
    for (int j = 0; j < DIGITS; j++) begin
      bias += 64'd1 << (PP_W - 1 + 2 * j);
    end
    return SUM_W'((64'd1 << (TAP_FRAC - 1)) - longint'(PRODUCTS) * bias);
  endfunction

endpackage
