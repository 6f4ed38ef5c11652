module bcr_eq_ingress_sva
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int DELAY = EQ_DELAY_BEATS
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_s_tvalid,
    input beat_t                    i_s_tdata,
    input tuser_in_t                i_s_tuser,
    input logic                     i_s_tlast,
    input eq_cfg_t                  i_cfg,
    input logic      [EQ_SLOTS-1:0] i_slot_free,
    input logic                     o_desc_valid,
    input eq_desc_t                 o_desc,
    input logic                     o_train_valid,
    input eq_train_t                o_train,
    input logic                     o_dl_valid,
    input beat_t                    o_dl_data,
    input eq_side_t                 o_dl_side
);

  localparam int STAGES = DELAY - 1;
  localparam int GAP_W = $clog2(START_SPACING + 1);
  localparam int IDX_W = T_W + 1;

  // framing at the port
  logic                  open_r;
  logic                  discard_r;
  logic [     GAP_W-1:0] since_r;
  logic [  EQ_SEQ_W-1:0] seq_r;
  logic [   EQ_TS_W-1:0] now_r;
  logic                  port_start;
  logic                  accept;
  logic                  keep;
  logic                  follow;
  logic [LANE_CNT_W-1:0] port_lanes;

  assign port_start = i_s_tvalid && i_s_tuser.start;
  assign accept = port_start && (since_r == GAP_W'(START_SPACING));
  assign keep = accept || (i_s_tvalid && !i_s_tuser.start && open_r);
  assign follow = i_s_tvalid && !i_s_tuser.start;

  always_comb begin
    port_lanes = LANE_CNT_W'(LANES);
    if (i_s_tlast && (i_s_tuser.lanes >= LANE_CNT_W'(1))
        && (i_s_tuser.lanes <= LANE_CNT_W'(LANES))) begin
      port_lanes = i_s_tuser.lanes;
    end
  end

  // beat one cycle after the port, where its end and its settings are known
  logic                   held_r;
  beat_t                  held_data_r;
  logic                   held_tlast_r;
  logic                   held_first_r;
  logic  [LANE_CNT_W-1:0] held_lanes_r;
  logic  [  EQ_SEQ_W-1:0] held_seq_r;
  logic  [     SRC_W-1:0] held_src_r;
  logic  [   EQ_TS_W-1:0] held_time_r;
  logic                   held_last;
  eq_side_t               held_side;

  assign held_last = held_tlast_r || !follow;

  always_comb begin
    held_side.first = held_first_r;
    held_side.last  = held_last;
    held_side.lanes = held_lanes_r;
    held_side.src   = held_src_r;
    held_side.seq   = held_seq_r;
    held_side.trunc = held_last && !held_tlast_r;
  end

  // training position
  logic [IDX_W-1:0] idx_r;
  logic [IDX_W-1:0] tb_r;
  logic [IDX_W-1:0] idx;
  logic [IDX_W-1:0] tb;
  logic             in_train;
  logic             train_full;
  logic             train_cut;
  logic             long_enough;

  assign idx = held_first_r ? '0 : idx_r;
  assign tb = held_first_r ? IDX_W'(i_cfg.t / LANES) : tb_r;
  assign in_train = held_r && (idx < tb);
  assign train_full = in_train && (idx == tb - 1'b1)
                   && !(held_tlast_r && (held_lanes_r != LANE_CNT_W'(LANES)));
  assign train_cut = in_train && held_last && !train_full;

  // T + H symbols reached when the next beat follows with H lanes or more
  assign long_enough = !held_tlast_r && follow && (port_lanes >= LANE_CNT_W'(HALF));

  // expected outputs
  logic     [STAGES-1:0] expect_valid_r;
  eq_side_t [STAGES-1:0] expect_side_r;
  beat_t    [STAGES-1:0] expect_data_r;
  logic     [       1:0] expect_desc_r;
  eq_desc_t              expect_desc_r2;
  logic     [       1:0] expect_train_r;
  eq_train_t [      1:0] expect_train_data_r;
  logic     [       1:0] expect_train_admit_r;
  eq_desc_t              held_desc;
  eq_train_t             held_train;
  logic                  held_admit;

  always_comb begin
    held_desc.t_first  = held_time_r;
    held_desc.cfg      = i_cfg;
    held_desc.slot     = i_slot_free[0] ? EQ_SLOT_W'(0) : EQ_SLOT_W'(1);
    held_desc.admitted = |i_slot_free;
    held_desc.src      = held_src_r;
    held_desc.seq      = held_seq_r;
  end

  always_ff @(posedge i_clk) begin
    if (held_first_r) begin
      expect_desc_r2 <= held_desc;
    end
  end

  always_comb begin
    held_train.short_len   = train_cut || !long_enough;
    held_train.short_train = train_cut;
    held_train.slot        = expect_desc_r2.slot;
    held_train.seq         = held_seq_r;
    held_admit             = expect_desc_r2.admitted;
    if (held_first_r) begin
      held_train.slot = held_desc.slot;
      held_admit      = held_desc.admitted;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r         <= 1'b0;
      discard_r      <= 1'b0;
      since_r        <= GAP_W'(START_SPACING);
      seq_r          <= '0;
      now_r          <= '0;
      held_r         <= 1'b0;
      expect_valid_r <= '0;
      expect_desc_r  <= '0;
      expect_train_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
      if (accept) begin
        since_r <= GAP_W'(1);
        seq_r   <= seq_r + 1'b1;
      end else if (since_r != GAP_W'(START_SPACING)) begin
        since_r <= since_r + 1'b1;
      end

      if (!i_s_tvalid) begin
        open_r <= 1'b0;
      end else if (i_s_tuser.start) begin
        open_r    <= accept && !i_s_tlast;
        discard_r <= !accept && !i_s_tlast;
      end else if (i_s_tlast) begin
        open_r    <= 1'b0;
        discard_r <= 1'b0;
      end

      held_r         <= keep;
      expect_valid_r <= {expect_valid_r[STAGES-2:0], held_r};
      expect_desc_r  <= {expect_desc_r[0], accept};
      expect_train_r <= {expect_train_r[0], train_full || train_cut};
    end
  end

  always_ff @(posedge i_clk) begin
    expect_side_r       <= {expect_side_r[STAGES-2:0], held_side};
    expect_data_r       <= {expect_data_r[STAGES-2:0], held_data_r};
    expect_train_data_r <= {expect_train_data_r[0], held_train};
    expect_train_admit_r <= {expect_train_admit_r[0], held_admit};
    if (keep) begin
      held_data_r  <= i_s_tdata;
      held_tlast_r <= i_s_tlast;
      held_first_r <= accept;
      held_lanes_r <= port_lanes;
    end
    if (accept) begin
      held_seq_r  <= seq_r;
      held_src_r  <= i_s_tuser.src;
      held_time_r <= now_r;
    end
    if (held_first_r) begin
      tb_r <= tb;
    end
    if (held_r) begin
      idx_r <= (idx < tb) ? idx + 1'b1 : idx;
    end
  end

  // accepted starts, counted at the descriptor
  logic [GAP_W-1:0] desc_since_r;
  logic             owed_r;
  logic [EQ_SEQ_W-1:0] owed_seq_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_since_r <= GAP_W'(START_SPACING);
      owed_r       <= 1'b0;
    end else begin
      if (o_desc_valid) begin
        desc_since_r <= GAP_W'(1);
      end else if (desc_since_r != GAP_W'(START_SPACING)) begin
        desc_since_r <= desc_since_r + 1'b1;
      end
      if (o_desc_valid) begin
        owed_r     <= 1'b1;
        owed_seq_r <= o_desc.seq;
      end else if (o_train_valid) begin
        owed_r <= 1'b0;
      end
    end
  end

  // every kept beat leaves the line DELAY cycles after the port, once and in order
  a_line_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_dl_valid == expect_valid_r[STAGES-1]));
  a_line_data :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || (o_dl_data == expect_data_r[STAGES-1]));

  // framing, sequence number and source of its own burst on every line beat
  a_line_side :
  assert property (@(posedge i_clk) !i_rst_n || !o_dl_valid
                   || (o_dl_side == expect_side_r[STAGES-1]));

  // one descriptor per accepted start, starts 3 cycles apart or more
  a_desc_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_desc_valid == expect_desc_r[1]));
  a_desc :
  assert property (@(posedge i_clk) !i_rst_n || !o_desc_valid
                   || (o_desc.admitted ? (o_desc == expect_desc_r2)
                       : ({o_desc.t_first, o_desc.cfg, o_desc.src, o_desc.seq}
                          == {expect_desc_r2.t_first, expect_desc_r2.cfg,
                              expect_desc_r2.src, expect_desc_r2.seq})));
  a_desc_spacing :
  assert property (@(posedge i_clk) !i_rst_n || !o_desc_valid
                   || (desc_since_r == GAP_W'(START_SPACING)));

  // training report in its cycle, one per accepted burst
  a_train_valid :
  assert property (@(posedge i_clk) !i_rst_n || (o_train_valid == expect_train_r[1]));
  a_train :
  assert property (@(posedge i_clk) !i_rst_n || !o_train_valid
                   || ({o_train.short_len, o_train.short_train, o_train.seq}
                       == {expect_train_data_r[1].short_len, expect_train_data_r[1].short_train,
                           expect_train_data_r[1].seq}));
  a_train_slot :
  assert property (@(posedge i_clk) !i_rst_n || !o_train_valid || !expect_train_admit_r[1]
                   || (o_train.slot == expect_train_data_r[1].slot));
  a_train_owed :
  assert property (@(posedge i_clk) !i_rst_n || !o_train_valid
                   || (owed_r && (o_train.seq == owed_seq_r)));
  a_train_before_next :
  assert property (@(posedge i_clk) !i_rst_n || !(o_desc_valid && owed_r) || o_train_valid);

endmodule
