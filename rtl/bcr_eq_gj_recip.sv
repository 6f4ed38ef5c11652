module bcr_eq_gj_recip
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_valid,
    input  gj_m_t                i_d,
    output logic                 o_valid,
    output logic                 o_ok,
    output logic [NB_W-1:0]      o_nb,
    output logic [RECIP_W-1:0]   o_q
);

  // D = d << (GJ_W - 1 - nb) lies in [2^(GJ_W-2), 2^(GJ_W-1)), and q = floor(2^(2 GJ_W - 3) / D)
  localparam int D_W = GJ_W - 1;
  localparam int NUM_SHIFT = 2 * GJ_W - 3;
  localparam int TBL_BITS = 8;
  localparam int TBL_SIZE = 1 << TBL_BITS;
  localparam int Y_W = D_W + 1;
  localparam int DY_W = D_W + Y_W;
  localparam int E_W = NUM_SHIFT - TBL_BITS + 1;
  localparam int YE_W = Y_W + E_W + 1;
  localparam int STAGES = 9;

  typedef logic [Y_W-1:0] seed_t;
  typedef seed_t [TBL_SIZE-1:0] table_t;

  // Seeds are rounded reciprocals of the middle of each interval. With 8 index bits one Newton
  // step lands on the floor or one below it, which the remainder check then settles.
  function automatic table_t seed_table();
    table_t seeds;
    longint middle;
    for (int index = 0; index < TBL_SIZE; index++) begin
      middle = (longint'(1) << (D_W - 1)) + (longint'(index) << (D_W - 1 - TBL_BITS)) +
          (longint'(1) << (D_W - 2 - TBL_BITS));
      seeds[index] = seed_t'(((longint'(1) << NUM_SHIFT) + middle / 2) / middle);
    end
    return seeds;
  endfunction

  localparam table_t SEEDS = seed_table();

  function automatic int bit_length(input logic [GJ_W-2:0] value);
    int length;
    length = 0;
    for (int bit_index = 0; bit_index < GJ_W - 1; bit_index++) begin
      if (value[bit_index]) begin
        length = bit_index + 1;
      end
    end
    return length;
  endfunction

  logic [STAGES-1:0] valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-2:0], i_valid};
    end
  end

  assign o_valid = valid_r[STAGES-1];

  // normalize
  logic            ok_r[STAGES];
  logic [NB_W-1:0] nb_r[STAGES];
  logic [ D_W-1:0] norm_r;
  logic [NB_W-1:0] d_nb;
  logic            d_ok;

  assign d_ok = !i_d[GJ_W-1] && (i_d != '0);
  assign d_nb = NB_W'(bit_length(i_d[GJ_W-2:0]));

  always_ff @(posedge i_clk) begin
    ok_r[0] <= d_ok;
    nb_r[0] <= d_ok ? d_nb : '0;
    norm_r  <= D_W'(i_d[GJ_W-2:0]) << (NB_W'(D_W) - d_nb);
    for (int stage = 1; stage < STAGES; stage++) begin
      ok_r[stage] <= ok_r[stage-1];
      nb_r[stage] <= nb_r[stage-1];
    end
  end

  // seed
  logic [D_W-1:0] d_r[2:7];
  seed_t          seed_r[2:5];

  always_ff @(posedge i_clk) begin
    d_r[2]    <= norm_r;
    seed_r[2] <= SEEDS[norm_r[D_W-2-:TBL_BITS]];
    for (int stage = 3; stage <= 7; stage++) begin
      d_r[stage] <= d_r[stage-1];
    end
    for (int stage = 3; stage <= 5; stage++) begin
      seed_r[stage] <= seed_r[stage-1];
    end
  end

  // Newton step
  logic        [DY_W-1:0] dy_r;
  logic signed [E_W-1:0] err_r;
  logic signed [YE_W-1:0] ye_r;
  seed_t                 y1_r[6:7];
  logic        [DY_W:0]   err_full;

  assign err_full = (DY_W + 1)'(longint'(1) << NUM_SHIFT) - {1'b0, dy_r};

  always_ff @(posedge i_clk) begin
    dy_r     <= DY_W'(d_r[2]) * DY_W'(seed_r[2]);
    err_r    <= E_W'(signed'(err_full));
    ye_r     <= YE_W'(signed'({1'b0, seed_r[4]})) * YE_W'(err_r);
    y1_r[6]  <= seed_r[5] + seed_t'(ye_r >>> NUM_SHIFT);
    y1_r[7]  <= y1_r[6];
  end

  // remainder check
  logic [DY_W-1:0] dq_r;
  logic [DY_W-1:0] rem_r;
  seed_t          y1_last_r;

  always_ff @(posedge i_clk) begin
    dq_r      <= DY_W'(d_r[6]) * DY_W'(y1_r[6]);
    rem_r     <= DY_W'(longint'(1) << NUM_SHIFT) - dq_r;
    y1_last_r <= y1_r[7];
  end

  logic [RECIP_W-1:0] q_r;
  logic [D_W-1:0]     d_last_r;

  always_ff @(posedge i_clk) begin
    d_last_r <= d_r[7];
  end

  // Newton lands at most one below the floor
  always_ff @(posedge i_clk) begin
    if (!ok_r[STAGES-2]) begin
      q_r <= '0;
    end else if (rem_r >= DY_W'(d_last_r)) begin
      q_r <= RECIP_W'(y1_last_r) + 1'b1;
    end else begin
      q_r <= RECIP_W'(y1_last_r);
    end
  end

  assign o_ok = ok_r[STAGES-1];
  assign o_nb = nb_r[STAGES-1];
  assign o_q  = q_r;

  // checks
  property p_seed_error;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[2] && ok_r[2] |-> (err_full[DY_W:E_W-1] == '0) || (err_full[DY_W:E_W-1] == '1);
  endproperty

  property p_one_correction;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[7] && ok_r[7] |-> {1'b0, rem_r} < (DY_W + 1)'({d_last_r, 1'b0});
  endproperty

  a_seed_error :
  assert property (p_seed_error);
  a_one_correction :
  assert property (p_one_correction);

endmodule
