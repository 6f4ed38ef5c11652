module bcr_xcorr_mac
  import bcr_pkg::*;
  import bcr_xcorr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // operand beat
    input logic                                 i_add,
    input logic                                 i_first,
    input logic                                 i_end,
    input op_tag_t                              i_tag,
    input logic    [COPIES-1:0][PASSES_MAX-1:0] i_sel,
    input logic                                 i_keep,
    input zbeat_t                               i_cur,

    // lag sums
    output logic     o_end,
    output op_tag_t  o_tag,
    output lag_sum_t o_lag_a,
    output lag_sum_t o_lag_b
);

  localparam int POLS = 2;
  localparam int PARTS = 4;
  localparam int EXT_LANES = (HIST_BEATS + 1) * LANES;
  localparam int LAG_PRODUCTS = 2 * POLS * LANES;
  localparam int LAG_ROWS = PP_ROWS * LAG_PRODUCTS + 1;
  localparam int LAG_LEVELS = csa_levels(LAG_ROWS);
  // The first stage also selects the lag operands and forms the booth rows, so it takes fewer
  // compressor levels than the second. The third ends in the accumulator's carry-propagate add.
  localparam int LEVELS_A = (LAG_LEVELS + 1) * 2 / 5;
  localparam int LEVELS_B = (LAG_LEVELS - LEVELS_A) * 3 / 4;
  localparam int LEVELS_C = LAG_LEVELS - LEVELS_A - LEVELS_B;
  localparam int ROWS_A = csa_rows(LAG_ROWS, LEVELS_A);
  localparam int ROWS_B = csa_rows(ROWS_A, LEVELS_B);
  localparam logic [ACC_W-1:0] LAG_CONST = ACC_W'(pp_const(LAG_PRODUCTS));

  typedef zc_t [POLS-1:0][LANES-1:0] zpol_t;
  typedef zc_t [POLS-1:0][EXT_LANES-1:0] zext_t;

  // history of earlier beats of the pass, cleared between passes
  zbeat_t hist_r[HIST_BEATS];

  always_ff @(posedge i_clk) begin
    for (int beat = 0; beat < HIST_BEATS; beat++) begin
      if (!i_keep) begin
        hist_r[beat] <= '0;
      end else if (beat == 0) begin
        hist_r[beat] <= i_cur;
      end else begin
        hist_r[beat] <= hist_r[beat-1];
      end
    end
  end

  // operands: z_k from the current beat, z_(k-m) from the lag window
  zpol_t cur;
  zext_t ext;
  zpol_t lag_a;
  zpol_t lag_b;

  always_comb begin
    cur[0] = i_cur.x;
    cur[1] = i_cur.y;
    for (int lane = 0; lane < EXT_LANES; lane++) begin
      if (lane >= HIST_BEATS * LANES) begin
        ext[0][lane] = i_cur.x[lane-HIST_BEATS*LANES];
        ext[1][lane] = i_cur.y[lane-HIST_BEATS*LANES];
      end else begin
        ext[0][lane] = hist_r[HIST_BEATS-1-lane/LANES].x[lane%LANES];
        ext[1][lane] = hist_r[HIST_BEATS-1-lane/LANES].y[lane%LANES];
      end
    end
  end

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lag_a[pol][lane] = '0;
        lag_b[pol][lane] = '0;
        for (int pass = 0; pass < PASSES_MAX; pass++) begin
          if (i_sel[pol*COPY_GROUPS+lane/COPY_LANES][pass]) begin
            lag_a[pol][lane] |= ext[pol][HIST_BEATS*LANES+lane-(2*pass+1)];
          end
          if (i_sel[pol*COPY_GROUPS+lane/COPY_LANES][pass] && (2 * pass + 2 <= M_MAX)) begin
            lag_b[pol][lane] |= ext[pol][HIST_BEATS*LANES+lane-(2*pass+2)];
          end
        end
      end
    end
  end

  // partial product rows of the four lag components, ordered by booth digit
  logic [PARTS-1:0][LAG_ROWS-1:0][ACC_W-1:0] rows;

  always_comb begin
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        booth_z_t digits_i;
        booth_z_t digits_q;
        pp_rows_t terms    [PARTS][2];
        int       product;
        digits_i = booth_encode(cur[pol][lane].i);
        digits_q = booth_encode(cur[pol][lane].q);
        terms[0][0] = booth_rows(digits_i, lag_a[pol][lane].i, 1'b0);
        terms[0][1] = booth_rows(digits_q, lag_a[pol][lane].q, 1'b0);
        terms[1][0] = booth_rows(digits_q, lag_a[pol][lane].i, 1'b0);
        terms[1][1] = booth_rows(digits_i, lag_a[pol][lane].q, 1'b1);
        terms[2][0] = booth_rows(digits_i, lag_b[pol][lane].i, 1'b0);
        terms[2][1] = booth_rows(digits_q, lag_b[pol][lane].q, 1'b0);
        terms[3][0] = booth_rows(digits_q, lag_b[pol][lane].i, 1'b0);
        terms[3][1] = booth_rows(digits_i, lag_b[pol][lane].q, 1'b1);
        product = 2 * (pol * LANES + lane);
        for (int part = 0; part < PARTS; part++) begin
          for (int term = 0; term < 2; term++) begin
            for (int row = 0; row < PP_ROWS; row++) begin
              rows[part][row*LAG_PRODUCTS+product+term] = ACC_W'(terms[part][term][row]);
            end
          end
        end
      end
    end
    for (int part = 0; part < PARTS; part++) begin
      rows[part][LAG_ROWS-1] = LAG_CONST;
    end
  end

  // pipeline control
  logic    a_add_r;
  logic    a_first_r;
  logic    a_end_r;
  op_tag_t a_tag_r;
  logic    b_add_r;
  logic    b_first_r;
  logic    b_end_r;
  op_tag_t b_tag_r;
  logic    c_add_r;
  logic    c_first_r;
  logic    c_end_r;
  op_tag_t c_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_add_r <= 1'b0;
      a_end_r <= 1'b0;
      b_add_r <= 1'b0;
      b_end_r <= 1'b0;
      c_add_r <= 1'b0;
      c_end_r <= 1'b0;
    end else begin
      a_add_r <= i_add;
      a_end_r <= i_end;
      b_add_r <= a_add_r;
      b_end_r <= a_end_r;
      c_add_r <= b_add_r;
      c_end_r <= b_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_first_r <= i_first;
    a_tag_r   <= i_tag;
    b_first_r <= a_first_r;
    b_tag_r   <= a_tag_r;
    c_first_r <= b_first_r;
    c_tag_r   <= b_tag_r;
  end

  // reduction and accumulation per lag component
  logic [PARTS-1:0][ACC_W-1:0] acc_next;
  logic [PARTS-1:0][ACC_W-1:0] acc_held;

  for (genvar part = 0; part < PARTS; part++) begin : g_part
    logic [ROWS_A-1:0][ACC_W-1:0] tree_a;
    logic [ROWS_A-1:0][ACC_W-1:0] tree_a_r;
    logic [ROWS_B-1:0][ACC_W-1:0] tree_b;
    logic [ROWS_B-1:0][ACC_W-1:0] tree_b_r;
    logic [       1:0][ACC_W-1:0] tree_c;
    logic [       1:0][ACC_W-1:0] tree_c_r;

    bcr_xcorr_csa #(
        .W      (ACC_W),
        .ROWS_IN(LAG_ROWS),
        .LEVELS (LEVELS_A)
    ) u_tree_a (
        .i_rows(rows[part]),
        .o_rows(tree_a)
    );

    always_ff @(posedge i_clk) begin
      tree_a_r <= tree_a;
    end

    bcr_xcorr_csa #(
        .W      (ACC_W),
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
        .W      (ACC_W),
        .ROWS_IN(ROWS_B),
        .LEVELS (LEVELS_C)
    ) u_tree_c (
        .i_rows(tree_b_r),
        .o_rows(tree_c)
    );

    always_ff @(posedge i_clk) begin
      tree_c_r <= tree_c;
    end

    bcr_xcorr_acc #(
        .W(ACC_W)
    ) u_acc (
        .i_clk     (i_clk),
        .i_add     (c_add_r),
        .i_clear   (c_first_r && c_add_r),
        .i_sum     (tree_c_r[0]),
        .i_carry   (tree_c_r[1]),
        .o_acc_next(acc_next[part]),
        .o_acc     (acc_held[part])
    );
  end

  assign o_end     = c_end_r;
  assign o_tag     = c_tag_r;
  assign o_lag_a.i = acc_next[0];
  assign o_lag_a.q = acc_next[1];
  assign o_lag_b.i = acc_next[2];
  assign o_lag_b.q = acc_next[3];

  // checks
`ifndef SYNTHESIS
  localparam int SHADOW_W = ACC_W + 8;

  typedef logic signed [SHADOW_W-1:0] shadow_t;

  shadow_t shadow_beat    [PARTS];
  shadow_t shadow_beat_a_r[PARTS];
  shadow_t shadow_beat_b_r[PARTS];
  shadow_t shadow_beat_c_r[PARTS];
  shadow_t shadow_acc_r   [PARTS];
  shadow_t shadow_acc_next[PARTS];
  logic    shadow_ok;
  logic    shadow_held;
  logic    c_added_r;

  always_comb begin
    for (int part = 0; part < PARTS; part++) begin
      shadow_beat[part] = '0;
    end
    for (int pol = 0; pol < POLS; pol++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        longint a;
        longint b;
        longint c;
        longint d;
        a = longint'(cur[pol][lane].i);
        b = longint'(cur[pol][lane].q);
        c = longint'(lag_a[pol][lane].i);
        d = longint'(lag_a[pol][lane].q);
        shadow_beat[0] += SHADOW_W'(a * c + b * d);
        shadow_beat[1] += SHADOW_W'(b * c - a * d);
        c = longint'(lag_b[pol][lane].i);
        d = longint'(lag_b[pol][lane].q);
        shadow_beat[2] += SHADOW_W'(a * c + b * d);
        shadow_beat[3] += SHADOW_W'(b * c - a * d);
      end
    end
  end

  always_comb begin
    shadow_ok   = 1'b1;
    shadow_held = 1'b1;
    for (int part = 0; part < PARTS; part++) begin
      shadow_acc_next[part] = (c_first_r ? '0 : shadow_acc_r[part]) + shadow_beat_c_r[part];
      if (shadow_acc_next[part] != SHADOW_W'(signed'(acc_next[part]))) begin
        shadow_ok = 1'b0;
      end
      if (shadow_acc_r[part] != SHADOW_W'(signed'(acc_held[part]))) begin
        shadow_held = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    c_added_r       <= c_add_r;
    shadow_beat_a_r <= shadow_beat;
    shadow_beat_b_r <= shadow_beat_a_r;
    shadow_beat_c_r <= shadow_beat_b_r;
    if (c_add_r) begin
      shadow_acc_r <= shadow_acc_next;
    end
  end

  // the accumulator equals the wide sum, so it never wrapped
  property p_acc_headroom;
    @(posedge i_clk) disable iff (!i_rst_n) c_add_r |-> shadow_ok;
  endproperty

  property p_acc_held;
    @(posedge i_clk) disable iff (!i_rst_n) c_added_r |-> shadow_held;
  endproperty

  a_acc_headroom :
  assert property (p_acc_headroom);
  a_acc_held :
  assert property (p_acc_held);
`endif

  // at most a window of beats is added per pass, as the headroom proof assumes
  logic [WIN_BEAT_W:0] adds_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      adds_r <= '0;
    end else if (i_add) begin
      adds_r <= i_first ? (WIN_BEAT_W + 1)'(1) : adds_r + 1'b1;
    end
  end

  property p_adds_per_pass;
    @(posedge i_clk) disable iff (!i_rst_n) int'(adds_r) <= WIN_BEATS_MAX;
  endproperty

  property p_first_adds;
    @(posedge i_clk) disable iff (!i_rst_n) i_first |-> i_add;
  endproperty

  property p_one_lag_pair;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        i_sel[0]
    );
  endproperty

  property p_sel_copies;
    @(posedge i_clk) disable iff (!i_rst_n) i_sel == {COPIES{i_sel[0]}};
  endproperty

  a_adds_per_pass :
  assert property (p_adds_per_pass);
  a_first_adds :
  assert property (p_first_adds);
  a_one_lag_pair :
  assert property (p_one_lag_pair);
  a_sel_copies :
  assert property (p_sel_copies);

endmodule
