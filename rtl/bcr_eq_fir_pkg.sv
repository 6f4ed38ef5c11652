package bcr_eq_fir_pkg;

  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  // tap copies, one per group of lanes
  localparam int COPY_LANES = 16;
  localparam int COPIES = ceil_div(LANES, COPY_LANES);

  // window of one beat with H symbols on each side
  localparam int WIN = LANES + 2 * HALF;

  // sum of the 4K products of one output, with room for the rounding constant
  localparam int PRODUCTS = TRIBS * NTAPS;
  localparam int SUM_W = W_TAP + SYM_W + $clog2(PRODUCTS) + 1;

endpackage
