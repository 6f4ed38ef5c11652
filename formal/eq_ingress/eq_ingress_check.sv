module bcr_eq_ingress_check
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
#(
    parameter int DELAY = 6
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input logic                     i_s_tvalid,
    input beat_t                    i_s_tdata,
    input tuser_in_t                i_s_tuser,
    input logic                     i_s_tlast,
    input eq_cfg_t                  i_cfg,
    input bank_t                    i_bank0,
    input bank_t                    i_bank1,
    input logic      [EQ_SLOTS-1:0] i_slot_free
);

  logic      [EQ_TS_W-1:0] now;
  logic                    desc_valid;
  eq_desc_t                desc;
  logic                    train_valid;
  eq_train_t               train;
  logic                    rd_valid;
  beat_t                   rd_data;
  ref_beat_t               rd_ref;
  rd_tag_t                 rd_tag;
  logic                    dl_valid;
  beat_t                   dl_data;
  eq_side_t                dl_side;
  logic                    ev_burst_in;
  logic                    ev_framing_err;
  logic                    ev_truncated;

  // store reads are left idle, they are not part of the proof
  bcr_eq_ingress #(
      .DELAY(DELAY)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_s_tvalid      (i_s_tvalid),
      .i_s_tdata       (i_s_tdata),
      .i_s_tuser       (i_s_tuser),
      .i_s_tlast       (i_s_tlast),
      .i_cfg           (i_cfg),
      .i_bank0         (i_bank0),
      .i_bank1         (i_bank1),
      .o_now           (now),
      .i_slot_free     (i_slot_free),
      .o_desc_valid    (desc_valid),
      .o_desc          (desc),
      .o_train_valid   (train_valid),
      .o_train         (train),
      .i_rd_en         (1'b0),
      .i_rd_slot       ('0),
      .i_rd_beat       ('0),
      .i_rd_tag        ('0),
      .o_rd_valid      (rd_valid),
      .o_rd_data       (rd_data),
      .o_rd_ref        (rd_ref),
      .o_rd_tag        (rd_tag),
      .o_dl_valid      (dl_valid),
      .o_dl_data       (dl_data),
      .o_dl_side       (dl_side),
      .o_ev_burst_in   (ev_burst_in),
      .o_ev_framing_err(ev_framing_err),
      .o_ev_truncated  (ev_truncated)
  );

  // the proof starts in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // T is a multiple of 64 from 64 to T_MAX
  logic cfg_ok;

  assign cfg_ok = ((i_cfg.t & T_W'(T_STEP - 1)) == '0) && (i_cfg.t >= T_W'(T_MIN))
               && (i_cfg.t <= T_W'(T_MAX));

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    assume (cfg_ok);
  end

  bcr_eq_ingress_sva #(
      .DELAY(DELAY)
  ) u_sva (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_s_tvalid   (i_s_tvalid),
      .i_s_tdata    (i_s_tdata),
      .i_s_tuser    (i_s_tuser),
      .i_s_tlast    (i_s_tlast),
      .i_cfg        (i_cfg),
      .i_slot_free  (i_slot_free),
      .o_desc_valid (desc_valid),
      .o_desc       (desc),
      .o_train_valid(train_valid),
      .o_train      (train),
      .o_dl_valid   (dl_valid),
      .o_dl_data    (dl_data),
      .o_dl_side    (dl_side)
  );

  // reachability
  c_train_full :
  cover property (@(posedge i_clk) started_r && train_valid && !train.short_len);
  c_train_short_len :
  cover property (@(posedge i_clk) started_r && train_valid && train.short_len
                  && !train.short_train);
  c_train_cut :
  cover property (@(posedge i_clk) started_r && train_valid && train.short_train);
  c_line_trunc :
  cover property (@(posedge i_clk) started_r && dl_valid && dl_side.trunc);
  c_line_second :
  cover property (@(posedge i_clk) started_r && dl_valid && dl_side.first && (dl_side.seq == 1));
  c_desc_busy :
  cover property (@(posedge i_clk) started_r && desc_valid && !desc.admitted);

endmodule
