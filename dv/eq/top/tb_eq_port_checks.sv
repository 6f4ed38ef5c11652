module tb_eq_port_checks
  import bcr_pkg::*;
  import bcr_eq_pkg::*;
(
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  o_m_tvalid,
    input logic [    BEAT_W-1:0] o_m_tdata,
    input logic [TUSER_IN_W-1:0] o_m_tuser,
    input logic                  o_m_tlast,
    input logic                  o_rec_valid,
    input logic [  EQ_REC_W-1:0] o_rec,
    input logic                  i_psel,
    input logic                  i_penable,
    input logic                  i_pwrite,
    input logic                  o_pready,
    input logic [          31:0] o_prdata,
    input logic                  o_pslverr,
    input logic                  o_irq
);

  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int POL_W = LANES * SYM_PAIR_W;
  localparam int REC_BITS = $bits(eq_record_t);

  tuser_in_t out_user;
  eq_record_t rec;
  logic start_beat;
  logic last_beat;
  logic [POL_W-1:0] pad_mask;
  logic access;

  assign out_user = tuser_in_t'(o_m_tuser);
  assign rec = eq_record_t'(o_rec[REC_BITS-1:0]);
  assign start_beat = o_m_tvalid && out_user.start;
  assign last_beat = o_m_tvalid && o_m_tlast;
  assign pad_mask = {POL_W{1'b1}} << (SYM_PAIR_W * int'(out_user.lanes));
  assign access = i_psel && i_penable;

  // output burst state, updated at the edge
  logic open = 0;
  logic [SRC_W-1:0] open_src = '0;
  logic [EQ_SEQ_W-1:0] next_seq = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      open <= 1'b0;
      next_seq <= '0;
    end else begin
      if (o_m_tvalid) begin
        open <= !o_m_tlast;
      end
      if (start_beat) begin
        open_src <= out_user.src;
      end
      if (o_rec_valid) begin
        next_seq <= next_seq + 1'b1;
      end
    end
  end

  int cycle = 0;

  // registers hold x until the first edge in reset
  logic clocked = 0;

  always @(posedge i_clk) begin
    clocked <= 1'b1;
  end

  always @(negedge i_clk) begin
    cycle++;
  end

  function automatic void fail(input string msg);
    tb_eq_pkg::error($sformatf("port check, edge %0d: %s", cycle, msg));
  endfunction

  default clocking cb @(posedge i_clk);
  endclocking

  // Checks are disabled by the reset level of the cycle that ends, taken at the falling edge.
  // i_rst_n itself rises in the time step of the edge that ends a one-cycle reset, before the
  // check is evaluated, so a burst cut by that reset would be taken for a gap.
  logic reset_cycle = 1;

  always @(negedge i_clk) begin
    reset_cycle <= !i_rst_n;
  end

  default disable iff (reset_cycle);

  // reset
  a_reset_tvalid :
  assert property (disable iff (1'b0) clocked && !i_rst_n |-> !o_m_tvalid)
  else fail("o_m_tvalid high in reset");

  a_reset_rec_valid :
  assert property (disable iff (1'b0) clocked && !i_rst_n |-> !o_rec_valid)
  else fail("o_rec_valid high in reset");

  a_reset_irq :
  assert property (disable iff (1'b0) clocked && !i_rst_n |-> !o_irq)
  else fail("o_irq high in reset");

  a_reset_pready :
  assert property (disable iff (1'b0) clocked && !i_rst_n |-> !o_pready)
  else fail("o_pready high in reset");

  // known values
  a_known_control :
  assert property (!$isunknown({o_m_tvalid, o_rec_valid, o_irq}))
  else fail("o_m_tvalid, o_rec_valid or o_irq unknown");

  a_known_beat :
  assert property (!$isunknown({o_m_tdata, o_m_tuser, o_m_tlast, o_rec}))
  else fail("output data, sideband or record unknown");

  a_known_ready :
  assert property (access |-> !$isunknown(o_pready))
  else fail("o_pready unknown in an access phase");

  a_known_response :
  assert property (access && o_pready |-> !$isunknown(o_pslverr) && (i_pwrite || !$isunknown(o_prdata)))
  else fail("o_pslverr, or o_prdata of a read, unknown at the end of an access");

  // idle cycles
  a_idle_zero :
  assert property (!o_m_tvalid |-> o_m_tdata == '0 && o_m_tuser == '0 && !o_m_tlast)
  else fail("data, sideband or tlast not zero on an idle cycle");

  a_rec_zero :
  assert property (!o_rec_valid |-> o_rec == '0)
  else fail("o_rec not zero without o_rec_valid");

  // burst framing
  a_first_is_start :
  assert property (o_m_tvalid && !open |-> out_user.start)
  else fail("first beat of an output burst without start");

  a_start_only_first :
  assert property (open && o_m_tvalid |-> !out_user.start)
  else fail("start inside an open output burst");

  a_no_gap :
  assert property (open |-> o_m_tvalid)
  else fail("idle cycle inside an output burst");

  a_src_steady :
  assert property (open && o_m_tvalid |-> out_user.src == open_src)
  else fail($sformatf("src %0d inside a burst of src %0d", out_user.src, open_src));

  a_start_spacing :
  assert property (start_beat |=> !start_beat ##1 !start_beat)
  else fail("output starts fewer than 3 cycles apart");

  // lanes field
  a_lanes_zero :
  assert property (o_m_tvalid && !o_m_tlast |-> out_user.lanes == '0)
  else fail($sformatf("lanes %0d on a beat without tlast", out_user.lanes));

  a_lanes_range :
  assert property (last_beat |-> out_user.lanes != '0 && out_user.lanes <= LANE_CNT_W'(LANES))
  else fail($sformatf("lanes %0d on a tlast beat", out_user.lanes));

  a_pad_zero_x :
  assert property (last_beat |-> (o_m_tdata[POL_W-1:0] & pad_mask) == '0)
  else fail($sformatf("x symbols past lanes %0d not zero", out_user.lanes));

  a_pad_zero_y :
  assert property (last_beat |-> (o_m_tdata[2*POL_W-1:POL_W] & pad_mask) == '0)
  else fail($sformatf("y symbols past lanes %0d not zero", out_user.lanes));

  // record
  a_rec_with_start :
  assert property (o_rec_valid |-> start_beat)
  else fail("o_rec_valid without a start beat");

  a_start_with_rec :
  assert property (start_beat |-> o_rec_valid)
  else fail("start beat without o_rec_valid");

  a_rec_src :
  assert property (o_rec_valid |-> rec.src == out_user.src)
  else fail($sformatf("record src %0d on a beat of src %0d", rec.src, out_user.src));

  a_rec_seq :
  assert property (o_rec_valid |-> rec.seq == next_seq)
  else fail($sformatf("record seq %0d, expected %0d", rec.seq, next_seq));

  a_rec_reserved :
  assert property (o_rec_valid |-> (o_rec >> REC_BITS) == '0)
  else fail("reserved record bits set");

  a_rec_kind :
  assert property (o_rec_valid |-> rec.kind != 2'd3)
  else fail("record kind 3");

  a_rec_new :
  assert property (o_rec_valid |-> (rec.kind == SET_NEW) == (rec.reason == FB_NONE))
  else fail($sformatf("record kind %0d with reason %0d", rec.kind, rec.reason));

  a_rec_busy :
  assert property (o_rec_valid && rec.reason == FB_BUSY |-> rec.quality == '0 && rec.step == '0)
  else fail("quality or step not zero on a busy fallback");

endmodule
