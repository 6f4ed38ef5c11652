package bcr_xcorr_pkg;

  import bcr_pkg::*;

  // cycles from the window's last z beat at the bcr_pow4 output to its C(0) on o_c0
  localparam int C0_LAT = 3;

  // copies of the operand selects, one for each polarization and group of lanes
  localparam int COPY_LANES = 4;
  localparam int COPY_GROUPS = ceil_div(LANES, COPY_LANES);
  localparam int COPIES = 2 * COPY_GROUPS;

  // per-burst end queue
  localparam int END_DEPTH = QUEUE_DEPTH;
  localparam int END_W = $clog2(END_DEPTH);

  // operand tag carried down the correlator pipeline
  typedef struct packed {
    logic [END_W-1:0]  end_idx;
    logic              last;
    logic [M_W-1:0]    m;
    logic [SLOT_W-1:0] slot;
    logic [PASS_W-1:0] pass;
    logic [SEQ_W-1:0]  seq;
  } op_tag_t;

  // radix-4 booth products of two z components
  localparam int BOOTH_DIGITS = (Z_W + 1) / 2;
  localparam int PP_W = Z_W + 2;
  localparam int PP_ROWS = BOOTH_DIGITS + 1;
  localparam int PP_SPAN = 2 * (BOOTH_DIGITS - 1) + PP_W;

  typedef struct packed {
    logic neg;
    logic two;
    logic one;
  } booth_t;

  typedef booth_t [BOOTH_DIGITS-1:0] booth_z_t;
  typedef logic [PP_ROWS-1:0][PP_SPAN-1:0] pp_rows_t;

  function automatic booth_z_t booth_encode(input z_t y);
    logic     [Z_W:0] ext;
    booth_z_t         digits;
    ext = {y, 1'b0};
    for (int j = 0; j < BOOTH_DIGITS; j++) begin
      digits[j].one = ext[2*j+1] ^ ext[2*j];
      digits[j].two = (ext[2*j+2] & ~ext[2*j+1] & ~ext[2*j]) | (~ext[2*j+2] & ext[2*j+1] & ext[2*j]);
      digits[j].neg = ext[2*j+2];
    end
    return digits;
  endfunction

  // Rows of digits * x, each with its sign extension folded into pp_const. The
  // negate input flips the sign of every digit, which negates the product.
  function automatic pp_rows_t booth_rows(input booth_z_t digits, input z_t x, input logic negate);
    logic signed [        PP_W-1:0] wide;
    logic        [        PP_W-1:0] mag;
    logic        [        PP_W-1:0] part;
    logic        [BOOTH_DIGITS-1:0] neg;
    pp_rows_t                       rows;
    rows = '0;
    wide = PP_W'(x);
    for (int j = 0; j < BOOTH_DIGITS; j++) begin
      neg[j] = digits[j].neg ^ negate;
      mag = digits[j].one ? wide : (digits[j].two ? (wide <<< 1) : '0);
      part = mag ^ {PP_W{neg[j]}};
      rows[j][2*j+:PP_W] = {~part[PP_W-1], part[PP_W-2:0]};
      if (j > 0) begin
        rows[j][2*j-2] = neg[j-1];
      end
    end
    rows[PP_ROWS-1][2*BOOTH_DIGITS-2] = neg[BOOTH_DIGITS-1];
    return rows;
  endfunction

  // constant that completes the rows of count products, modulo 2^64
  function automatic longint unsigned pp_const(input int count);
    longint unsigned per_product;
    per_product = 0;
    for (int j = 0; j < BOOTH_DIGITS; j++) begin
      per_product += 64'd1 << (PP_W - 1 + 2 * j);
    end
    return -(longint'(count) * per_product);
  endfunction

  // rows left after levels of 3:2 compressors
  function automatic int csa_rows(input int rows, input int levels);
    int left;
    left = rows;
    for (int level = 0; level < levels; level++) begin
      if (left > 2) begin
        left = 2 * (left / 3) + left % 3;
      end
    end
    return left;
  endfunction

  function automatic int csa_levels(input int rows);
    int levels;
    int left;
    levels = 0;
    left   = rows;
    while (left > 2) begin
      left = 2 * (left / 3) + left % 3;
      levels++;
    end
    return levels;
  endfunction

endpackage
