module bcr_eq_gj
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_valid,
    input  r_set_t              i_r,
    input  logic [LAMBDA_W-1:0] i_lambda,
    output logic                o_valid,
    output gj_out_t             o_gj
);

  localparam int A0_W = R_W + 1;
  localparam int A0_MAG_W = A0_W - 1;
  localparam int PIVOT_W = $clog2(DIM);
  localparam int LAT_W = $clog2(GJ_LAT + 2);

  // The right half starts at 2^(GJ_W-2) on its diagonal, as the reference model does, so that
  // the inverse keeps its precision through the first pivots. The tap shift takes it back.
  localparam int ONE_SHIFT = GJ_W - 2;

  typedef logic signed [A0_W-1:0] a0_t;

  function automatic int bit_length(input logic [A0_MAG_W-1:0] value);
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < A0_MAG_W; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  function automatic int diag_index(input int index);
    for (int trib = 0; trib < TRIBS; trib++) begin
      if (index == r_index(trib, trib, 0)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // entry of A0 at (a K + n, b K + n2)
  function automatic int a0_index(input int row, input int col);
    int a;
    int n;
    int b;
    int n2;
    a  = row / NTAPS;
    n  = row % NTAPS;
    b  = col / NTAPS;
    n2 = col % NTAPS;
    if (n2 >= n) begin
      return r_index(a, b, n2 - n);
    end
    return r_index(b, a, n - n2);
  endfunction

  // control
  logic               busy_r;
  logic               take_r;
  logic               load_r;
  logic               run_r;
  logic [        1:0] phase_r;
  logic [PIVOT_W-1:0] pivot_r;
  logic               loop_done_r;
  logic               out_valid_r;
  logic               recip_valid;
  logic               last_pivot;

  assign last_pivot = (int'(pivot_r) == DIM - 1) && (phase_r == 2'd2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      take_r      <= 1'b0;
      load_r      <= 1'b0;
      run_r       <= 1'b0;
      phase_r     <= '0;
      pivot_r     <= '0;
      loop_done_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      take_r      <= i_valid;
      load_r      <= take_r;
      loop_done_r <= run_r && last_pivot;
      out_valid_r <= recip_valid;
      if (i_valid) begin
        busy_r <= 1'b1;
      end else if (out_valid_r) begin
        busy_r <= 1'b0;
      end
      if (load_r) begin
        run_r   <= 1'b1;
        phase_r <= '0;
        pivot_r <= '0;
      end else if (run_r) begin
        if (phase_r == 2'd2) begin
          phase_r <= '0;
          pivot_r <= pivot_r + 1'b1;
          if (last_pivot) begin
            run_r <= 1'b0;
          end
        end else begin
          phase_r <= phase_r + 1'b1;
        end
      end
    end
  end

  assign o_valid = out_valid_r;

  // The correlations are taken into registers first, because the diagonal add and the OR
  // tree do not fit behind the input delay of the unit's ports.
  r_set_t              r_r;
  logic [LAMBDA_W-1:0] lambda_r;

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      r_r      <= i_r;
      lambda_r <= i_lambda;
    end
  end

  // A0 and its magnitude
  a0_t              a0_r[R_CORRS];
  logic [A0_MAG_W-1:0] a0_mag_r;
  a0_t              a0_in[R_CORRS];
  logic [A0_MAG_W-1:0] a0_mag;

  for (genvar index = 0; index < R_CORRS; index++) begin : g_a0
    if (diag_index(index) != 0) begin : g_diag
      assign a0_in[index] = a0_t'(r_r[index]) + a0_t'({1'b0, lambda_r});
    end else begin : g_off
      assign a0_in[index] = a0_t'(r_r[index]);
    end
  end

  // The diagonal, after its add, joins the magnitude in the next cycle to keep the add and
  // the OR tree apart.
  always_comb begin
    a0_mag = '0;
    for (int index = 0; index < R_CORRS; index++) begin
      if (diag_index(index) == 0) begin
        a0_mag = a0_mag | (a0_in[index][A0_MAG_W-1:0] ^ {A0_MAG_W{a0_in[index][A0_MAG_W]}});
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_r) begin
      a0_r     <= a0_in;
      a0_mag_r <= a0_mag;
    end
  end

  // global shift
  int                    sh0_value;
  logic [GJ_SHIFT_W-1:0] sh0;
  logic [GJ_SHIFT_W-1:0] sh0_r;
  gj_m_t                 a0_scaled[R_CORRS];

  logic [A0_MAG_W-1:0] full_mag;

  always_comb begin
    full_mag = a0_mag_r;
    for (int index = 0; index < R_CORRS; index++) begin
      if (diag_index(index) != 0) begin
        full_mag = full_mag | (a0_r[index][A0_MAG_W-1:0] ^ {A0_MAG_W{a0_r[index][A0_MAG_W]}});
      end
    end
  end

  assign sh0_value = (bit_length(full_mag) > GJ_W - 1) ? bit_length(full_mag) - (GJ_W - 1) : 0;
  assign sh0 = GJ_SHIFT_W'(sh0_value);

  always_comb begin
    for (int index = 0; index < R_CORRS; index++) begin
      a0_scaled[index] = gj_m_t'(a0_r[index] >>> sh0);
    end
  end

  // The pivot, the pivot row and the pivot-column entry of each row drive every lane, so each
  // is kept in COPIES registers beside the store, loaded with the same value and kept apart in
  // synthesis, to cut the fan-out.
  localparam int COPIES = 8;

  // working matrix, stored in place and turned by one row and one column at every pivot so that
  // the pivot is always at (0, 0); after DIM pivots the order is the original one again
  gj_x_t mat_r;
  gj_m_t [DIM-1:0] aside_r;
  gj_m_t [DIM:0] row_out[DIM];
  gj_m_t [DIM:0] pivot_row;
  (* keep *)
  gj_m_t [COPIES-1:0] pivot_copy_r;
  (* keep *)
  gj_m_t [COPIES-1:0] col_copy_r[DIM];
  (* keep *)
  gj_m_t [DIM:0] pivot_row_copy_r[COPIES];
  logic mul_en;
  logic sub_en;
  logic write_en;

  assign mul_en = run_r && (phase_r == 2'd0);
  assign sub_en = run_r && (phase_r == 2'd1);
  assign write_en = run_r && (phase_r == 2'd2);
  assign pivot_row = {aside_r[0], mat_r[0]};

  for (genvar row = 1; row < DIM; row++) begin : g_row
    bcr_eq_gj_row #(
        .COPIES(COPIES)
    ) u_row (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_mul_en   (mul_en),
        .i_sub_en   (sub_en),
        .i_pivot    (pivot_copy_r[(row-1)*COPIES/(DIM-1)]),
        .i_col      (col_copy_r[row]),
        .i_pivot_row(pivot_row_copy_r[(row-1)*COPIES/(DIM-1)]),
        .i_row      ({aside_r[row], mat_r[row]}),
        .o_row      (row_out[row])
    );
  end

  assign row_out[0] = '0;

  always_ff @(posedge i_clk) begin
    if (load_r) begin
      sh0_r <= sh0;
      for (int row = 0; row < DIM; row++) begin
        for (int col = 0; col < DIM; col++) begin
          mat_r[row][col] <= a0_scaled[a0_index(row, col)];
        end
        aside_r[row] <= gj_m_t'(1 << ONE_SHIFT);
        col_copy_r[row] <= {COPIES{a0_scaled[a0_index(row, 0)]}};
      end
      pivot_copy_r <= {COPIES{a0_scaled[a0_index(0, 0)]}};
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int col = 0; col < DIM; col++) begin
          pivot_row_copy_r[copy][col] <= a0_scaled[a0_index(0, col)];
        end
        pivot_row_copy_r[copy][DIM] <= gj_m_t'(1 << ONE_SHIFT);
      end
    end else if (write_en) begin
      for (int row = 1; row < DIM; row++) begin
        for (int col = 1; col < DIM; col++) begin
          mat_r[row-1][col-1] <= row_out[row][col];
        end
        mat_r[row-1][DIM-1] <= row_out[row][0];
        aside_r[row-1]      <= row_out[row][DIM];
        col_copy_r[row-1]   <= {COPIES{row_out[row][1]}};
      end
      col_copy_r[DIM-1] <= {COPIES{mat_r[0][1]}};
      pivot_copy_r      <= {COPIES{row_out[1][1]}};
      for (int copy = 0; copy < COPIES; copy++) begin
        for (int col = 1; col < DIM; col++) begin
          pivot_row_copy_r[copy][col-1] <= row_out[1][col];
        end
        pivot_row_copy_r[copy][DIM-1] <= row_out[1][0];
        pivot_row_copy_r[copy][DIM]   <= row_out[1][DIM];
      end
      for (int col = 1; col < DIM; col++) begin
        mat_r[DIM-1][col-1] <= mat_r[0][col];
      end
      mat_r[DIM-1][DIM-1] <= aside_r[0];
      aside_r[DIM-1]      <= mat_r[0][0];
    end
  end

  // reciprocals of the final pivots, one pipeline a row
  logic [DIM-1:0]              recip_valid_row;
  logic [DIM-1:0]              recip_ok;
  logic [DIM-1:0][NB_W-1:0]    recip_nb;
  logic [DIM-1:0][RECIP_W-1:0] recip_q;

  for (genvar row = 0; row < DIM; row++) begin : g_recip
    bcr_eq_gj_recip u_recip (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(loop_done_r),
        .i_d    (aside_r[row]),
        .o_valid(recip_valid_row[row]),
        .o_ok   (recip_ok[row]),
        .o_nb   (recip_nb[row]),
        .o_q    (recip_q[row])
    );
  end

  assign recip_valid = &recip_valid_row;

  // result
  gj_out_t gj_r;

  always_ff @(posedge i_clk) begin
    if (recip_valid) begin
      gj_r.pivot_ok <= recip_ok;
      gj_r.sh0      <= sh0_r;
      gj_r.nb       <= recip_nb;
      gj_r.q        <= recip_q;
      gj_r.x        <= mat_r;
    end
  end

  assign o_gj = gj_r;

  // checks
  logic [LAT_W-1:0] age_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      age_r <= '0;
    end else if (i_valid) begin
      age_r <= LAT_W'(1);
    end else if (busy_r && (int'(age_r) <= GJ_LAT)) begin
      age_r <= age_r + 1'b1;
    end
  end

  property p_no_valid_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> !busy_r;
  endproperty

  property p_out_in_job;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> busy_r && (int'(age_r) <= GJ_LAT);
  endproperty

  property p_latency;
    @(posedge i_clk) disable iff (!i_rst_n) busy_r |-> int'(age_r) <= GJ_LAT;
  endproperty

  property p_sh0_range;
    @(posedge i_clk) disable iff (!i_rst_n) load_r |-> sh0_value < (1 << GJ_SHIFT_W);
  endproperty

  logic [COPIES-1:0] row_copy_same;

  always_comb begin
    for (int copy = 0; copy < COPIES; copy++) begin
      row_copy_same[copy] = (pivot_row_copy_r[copy] == pivot_row);
    end
  end

  property p_pivot_row_copies;
    @(posedge i_clk) disable iff (!i_rst_n) run_r |-> &row_copy_same;
  endproperty

  property p_loop_in_job;
    @(posedge i_clk) disable iff (!i_rst_n) run_r |-> busy_r && !load_r && !take_r;
  endproperty

  a_no_valid_while_busy :
  assert property (p_no_valid_while_busy);
  a_out_in_job :
  assert property (p_out_in_job);
  a_latency :
  assert property (p_latency);
  a_sh0_range :
  assert property (p_sh0_range);
  a_loop_in_job :
  assert property (p_loop_in_job);
  a_pivot_row_copies :
  assert property (p_pivot_row_copies);

endmodule
