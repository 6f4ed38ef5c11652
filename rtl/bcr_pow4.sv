module bcr_pow4
  import bcr_pkg::*;
  import bcr_xcorr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // window tap
    input logic      i_tap_valid,
    input beat_t     i_tap_data,
    input tap_side_t i_tap_side,

    // fourth powers
    output logic                 o_z_valid,
    output zbeat_t               o_z_data,
    output tap_side_t            o_z_side,
    output logic      [C0_W-1:0] o_c0,

    // window store read
    input  logic                    i_rd_en,
    input  logic   [    SLOT_W-1:0] i_rd_slot,
    input  logic   [WIN_BEAT_W-1:0] i_rd_beat,
    output zbeat_t                  o_rd_data
);

  localparam int POLS = 2;
  localparam int SQ1_W = 2 * SYM_W + 1;
  localparam int SQ2_W = 2 * SQ_W + 1;
  localparam int STORE_DEPTH = SLOTS * WIN_BEATS_MAX;
  localparam int STORE_ADDR_W = SLOT_W + WIN_BEAT_W;

  // The RAM wrapper indexes its 32-word tiles with five address bits even when
  // the store is shallower, so the address is widened to match.
  localparam int STORE_RAM_ADDR_W = max2(STORE_ADDR_W, 5);

  // energy tree: two squares per symbol, rows ordered by booth digit
  localparam int C0_PRODUCTS = 2 * POLS * LANES;
  localparam int C0_ROWS = PP_ROWS * C0_PRODUCTS + 1;
  localparam int C0_LEVELS = csa_levels(C0_ROWS);
  localparam int C0_LEVELS_A = (C0_LEVELS + 1) / 2;
  localparam int C0_LEVELS_B = C0_LEVELS - C0_LEVELS_A;
  localparam int C0_ROWS_A = csa_rows(C0_ROWS, C0_LEVELS_A);
  localparam logic [C0_W-1:0] C0_CONST = C0_W'(pp_const(C0_PRODUCTS));

  typedef logic signed [SQ_W-1:0] sq_t;

  typedef struct packed {
    sq_t q;
    sq_t i;
  } sqc_t;

  typedef sqc_t [POLS-1:0][LANES-1:0] sq_beat_t;

  localparam logic signed [SQ1_W-1:0] SQ_HALF = SQ1_W'(1 << (SQ_SHIFT - 1));
  localparam logic signed [SQ2_W-1:0] Z_HALF = SQ2_W'(1 << (Z_SHIFT - 1));

  // reach of the first squaring, |a^2 - b^2| <= 2^18 and 2ab >= -2 * 512 * 511
  localparam int SQ_RE_MAX = 1 << (2 * (SYM_W - 1) - SQ_SHIFT);
  localparam int SQ_IM_MIN = (SYM_MIN * SYM_MAX * 2 + (1 << (SQ_SHIFT - 1))) >>> SQ_SHIFT;

  typedef logic signed [SQ_W:0] sd_t;

  typedef struct packed {
    sd_t diff;
    sd_t sum;
  } sdc_t;

  typedef sdc_t [POLS-1:0][LANES-1:0] sd_beat_t;

  // lanes in use
  logic [LANE_CNT_W-1:0] tap_lanes;
  logic [     LANES-1:0] tap_lane_on;

  // Last is tied high so that the count applies on every beat. The ingress sends a full count on
  // every beat before the last, and the flag stays out of the decode.
  assign tap_lanes = lane_count(1'b1, i_tap_side.lanes);

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_lane_on[lane] = lane < int'(tap_lanes);
    end
  end

  // window beat index
  logic [WIN_BEAT_W:0] beat_next_r;
  logic [WIN_BEAT_W:0] tap_beat;

  assign tap_beat = i_tap_side.first ? '0 : beat_next_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_next_r <= '0;
    end else if (i_tap_valid) begin
      beat_next_r <= tap_beat + 1'b1;
    end
  end

  // first squaring
  sq_beat_t                   sq_next;
  sq_beat_t                   sq_r;
  sd_beat_t                   sd_next;
  sd_beat_t                   sd_r;
  logic                       sq_valid_r;
  tap_side_t                  sq_side_r;
  logic      [WIN_BEAT_W-1:0] sq_beat_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        logic signed [SQ1_W-1:0] a;
        logic signed [SQ1_W-1:0] b;
        cplx_t                   r;
        sq_t                     sq_i;
        sq_t                     sq_q;
        r = (pol == 0) ? i_tap_data.x[lane] : i_tap_data.y[lane];
        a = SQ1_W'(r.i);
        b = SQ1_W'(r.q);
        sq_i = sq_t'(SQ1_W'(a * a - b * b + SQ_HALF) >>> SQ_SHIFT);
        sq_q = sq_t'(saturate(longint'(SQ1_W'(((a * b) <<< 1) + SQ_HALF)) >>> SQ_SHIFT, SQ_W));
        sq_next[pol][lane].i = sq_i;
        sq_next[pol][lane].q = sq_q;

        // operands of the second real part, i^2 - q^2 = (i + q)(i - q)
        sd_next[pol][lane].sum = sd_t'(sq_i) + sd_t'(sq_q);
        sd_next[pol][lane].diff = sd_t'(sq_i) - sd_t'(sq_q);

        // An unused lane squares to zero, so it is cleared after the arithmetic, which takes the
        // lane count decode off the head of the path.
        if (!tap_lane_on[lane]) begin
          sq_next[pol][lane] = '0;
          sd_next[pol][lane] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sq_valid_r <= 1'b0;
    end else begin
      sq_valid_r <= i_tap_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sq_r      <= sq_next;
    sd_r      <= sd_next;
    sq_side_r <= i_tap_side;
    sq_beat_r <= tap_beat[WIN_BEAT_W-1:0];
  end

  // second squaring
  zbeat_t                     z_next;
  zbeat_t                     z_r;
  logic                       z_valid_r;
  tap_side_t                  z_side_r;
  logic      [WIN_BEAT_W-1:0] z_beat_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        logic signed [SQ2_W-1:0] a;
        logic signed [SQ2_W-1:0] b;
        logic signed [SQ2_W-1:0] sum;
        logic signed [SQ2_W-1:0] diff;
        z_t                      z_i;
        z_t                      z_q;
        a    = SQ2_W'(sq_r[pol][lane].i);
        b    = SQ2_W'(sq_r[pol][lane].q);
        sum  = SQ2_W'(sd_r[pol][lane].sum);
        diff = SQ2_W'(sd_r[pol][lane].diff);
        z_i  = z_t'(saturate(longint'(SQ2_W'(sum * diff + Z_HALF)) >>> Z_SHIFT, Z_W));
        z_q  = z_t'(saturate(longint'(SQ2_W'(((a * b) <<< 1) + Z_HALF)) >>> Z_SHIFT, Z_W));
        if (pol == 0) begin
          z_next.x[lane].i = z_i;
          z_next.x[lane].q = z_q;
        end else begin
          z_next.y[lane].i = z_i;
          z_next.y[lane].q = z_q;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      z_valid_r <= 1'b0;
    end else begin
      z_valid_r <= sq_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    z_r      <= z_next;
    z_side_r <= sq_side_r;
    z_beat_r <= sq_beat_r;
  end

  assign o_z_valid = z_valid_r;
  assign o_z_data  = z_r;
  assign o_z_side  = z_side_r;

  // window store
  zbeat_t store_rdata;
  zbeat_t rd_data_r;

  bcr_ram_1r1w #(
      .WIDTH (ZBEAT_W),
      .DEPTH (STORE_DEPTH),
      .ADDR_W(STORE_RAM_ADDR_W)
  ) u_store (
      .i_clk  (i_clk),
      .i_we   (z_valid_r),
      .i_waddr(STORE_RAM_ADDR_W'({z_side_r.slot, z_beat_r})),
      .i_wdata(z_r),
      .i_re   (i_rd_en),
      .i_raddr(STORE_RAM_ADDR_W'({i_rd_slot, i_rd_beat})),
      .o_rdata(store_rdata)
  );

  // The read data leaves the unit from a register, two cycles after the read, and holds until
  // the data of the next read follows it, as the RAM's own does.
  always_ff @(posedge i_clk) begin
    rd_data_r <= store_rdata;
  end

  assign o_rd_data = rd_data_r;

  // energy rows
  logic [C0_ROWS-1:0][C0_W-1:0] c0_rows;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 2 * POLS; part++) begin
        z_t       value;
        pp_rows_t rows;
        case (part)
          0: value = z_r.x[lane].i;
          1: value = z_r.x[lane].q;
          2: value = z_r.y[lane].i;
          default: value = z_r.y[lane].q;
        endcase
        rows = booth_rows(booth_encode(value), value, 1'b0);
        for (int row = 0; row < PP_ROWS; row++) begin
          c0_rows[row*C0_PRODUCTS+lane*2*POLS+part] = C0_W'(rows[row]);
        end
      end
    end
    c0_rows[C0_ROWS-1] = C0_CONST;
  end

  // energy tree, first half
  logic [C0_ROWS_A-1:0][C0_W-1:0] c0_part;
  logic [C0_ROWS_A-1:0][C0_W-1:0] c0_part_r;
  logic                           c0_part_valid_r;
  logic                           c0_part_first_r;

  bcr_xcorr_csa #(
      .W      (C0_W),
      .ROWS_IN(C0_ROWS),
      .LEVELS (C0_LEVELS_A)
  ) u_c0_tree_a (
      .i_rows(c0_rows),
      .o_rows(c0_part)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_part_valid_r <= 1'b0;
    end else begin
      c0_part_valid_r <= z_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c0_part_r       <= c0_part;
    c0_part_first_r <= z_side_r.first;
  end

  // energy tree, second half
  logic [1:0][C0_W-1:0] c0_pair;
  logic [1:0][C0_W-1:0] c0_pair_r;
  logic                 c0_pair_valid_r;
  logic                 c0_pair_first_r;

  bcr_xcorr_csa #(
      .W      (C0_W),
      .ROWS_IN(C0_ROWS_A),
      .LEVELS (C0_LEVELS_B)
  ) u_c0_tree_b (
      .i_rows(c0_part_r),
      .o_rows(c0_pair)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_pair_valid_r <= 1'b0;
    end else begin
      c0_pair_valid_r <= c0_part_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c0_pair_r       <= c0_pair;
    c0_pair_first_r <= c0_part_first_r;
  end

  // window energy
  logic [C0_W-1:0] c0_next;

  bcr_xcorr_acc #(
      .W(C0_W)
  ) u_c0_acc (
      .i_clk     (i_clk),
      .i_add     (c0_pair_valid_r),
      .i_clear   (c0_pair_valid_r && c0_pair_first_r),
      .i_sum     (c0_pair_r[0]),
      .i_carry   (c0_pair_r[1]),
      .o_acc_next(c0_next),
      .o_acc     (o_c0)
  );

  // checks
`ifndef SYNTHESIS
  localparam int SHADOW_W = C0_W + 8;

  logic [SHADOW_W-1:0] shadow_beat;
  logic [SHADOW_W-1:0] shadow_beat_a_r;
  logic [SHADOW_W-1:0] shadow_beat_b_r;
  logic [SHADOW_W-1:0] shadow_acc_r;
  logic [SHADOW_W-1:0] shadow_acc_next;

  always_comb begin
    shadow_beat = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      shadow_beat += SHADOW_W'(int'(z_r.x[lane].i) * int'(z_r.x[lane].i));
      shadow_beat += SHADOW_W'(int'(z_r.x[lane].q) * int'(z_r.x[lane].q));
      shadow_beat += SHADOW_W'(int'(z_r.y[lane].i) * int'(z_r.y[lane].i));
      shadow_beat += SHADOW_W'(int'(z_r.y[lane].q) * int'(z_r.y[lane].q));
    end
  end

  assign shadow_acc_next = (c0_pair_first_r ? '0 : shadow_acc_r) + shadow_beat_b_r;

  logic sd_match;

  always_comb begin
    sd_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        sd_match &= sd_r[pol][lane].sum == sd_t'(sq_r[pol][lane].i) + sd_t'(sq_r[pol][lane].q);
        sd_match &= sd_r[pol][lane].diff == sd_t'(sq_r[pol][lane].i) - sd_t'(sq_r[pol][lane].q);
      end
    end
  end

  // The real part of the first squaring cannot leave SQ_W bits, so it is not saturated, and
  // the imaginary part saturates only upwards, at a = b = SYM_MIN.
  logic sq_in_reach;

  always_comb begin
    sq_in_reach = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int pol = 0; pol < POLS; pol++) begin
        sq_in_reach &= int'(sq_r[pol][lane].i) <= SQ_RE_MAX;
        sq_in_reach &= int'(sq_r[pol][lane].i) >= -SQ_RE_MAX;
        sq_in_reach &= int'(sq_r[pol][lane].q) >= SQ_IM_MIN;
      end
    end
  end

  initial begin
    assert (SQ_RE_MAX < (1 << (SQ_W - 1)) && SQ_IM_MIN > -(1 << (SQ_W - 1)))
    else $error("bcr_pow4: the first squaring needs its saturation back");
  end

  always_ff @(posedge i_clk) begin
    shadow_beat_a_r <= shadow_beat;
    shadow_beat_b_r <= shadow_beat_a_r;
    if (c0_pair_valid_r) begin
      shadow_acc_r <= shadow_acc_next;
    end
  end

  property p_c0_headroom;
    @(posedge i_clk) disable iff (!i_rst_n)
        c0_pair_valid_r |-> (shadow_acc_next == SHADOW_W'(c0_next));
  endproperty

  // o_c0 holds the window's energy C0_LAT cycles after its last z beat
  property p_c0_on_time;
    @(posedge i_clk) disable iff (!i_rst_n)
        (z_valid_r && z_side_r.last) |-> ##C0_LAT (SHADOW_W'(o_c0) == shadow_acc_r);
  endproperty

  property p_sum_diff;
    @(posedge i_clk) disable iff (!i_rst_n) sq_valid_r |-> sd_match;
  endproperty

  property p_sq_reach;
    @(posedge i_clk) disable iff (!i_rst_n) sq_valid_r |-> sq_in_reach;
  endproperty

  a_c0_headroom :
  assert property (p_c0_headroom);
  a_c0_on_time :
  assert property (p_c0_on_time);
  a_sum_diff :
  assert property (p_sum_diff);
  a_sq_reach :
  assert property (p_sq_reach);
`endif

  property p_beat_in_window;
    @(posedge i_clk) disable iff (!i_rst_n) i_tap_valid |-> (int'(tap_beat) < WIN_BEATS_MAX);
  endproperty

  // disable iff reads the reset after the edge that ends a one-cycle reset, so the
  // sampled i_rst_n keeps a beat of the reset cycle out of the antecedent
  property p_beat_follows;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_rst_n && i_tap_valid && !i_tap_side.last) |=> (i_tap_valid && !i_tap_side.first);
  endproperty

  property p_first_after_last;
    @(posedge i_clk) disable iff (!i_rst_n)
        (i_tap_valid && i_tap_side.last) |=> (!i_tap_valid || i_tap_side.first);
  endproperty

  property p_read_known;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> !$isunknown(
        {i_rd_slot, i_rd_beat}
    );
  endproperty

  a_beat_in_window :
  assert property (p_beat_in_window);
  a_beat_follows :
  assert property (p_beat_follows);
  a_first_after_last :
  assert property (p_first_after_last);
  a_read_known :
  assert property (p_read_known);

endmodule
