module tb_port_checks
  import bcr_pkg::*;
(
    `include "monitor_ports.svh"
);

  localparam int RAW_W = $bits(tuser_out_raw_t);
  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int POL_W = LANES * SYM_PAIR_W;
  localparam int FIRST_OUT_MAX = DELAY_BEATS + SYNC_WAIT + 48;

  tuser_out_raw_t out_user;
  record_t out_rec;
  result_t out_res;
  tuser_in_t in_user;
  logic [POL_W-1:0] pad_mask;
  logic last_valid;
  logic stalled;
  logic access;
  logic table_access;
  logic not_estimated;

  assign out_user = tuser_out_raw_t'(o_m_tuser[RAW_W-1:0]);
  assign out_rec = out_user.rec;
  assign out_res = out_user.rec.res;
  assign in_user = tuser_in_t'(i_s_tuser);
  assign pad_mask = {POL_W{1'b1}} << (SYM_PAIR_W * out_user.lanes);
  assign last_valid = o_m_tvalid && o_m_tlast;
  assign stalled = o_m_tvalid && !i_m_tready;
  assign access = i_psel && i_penable;
  assign table_access = (i_paddr[11:10] == 2'b01) && !(i_pwrite && (i_pstrb != 4'hf));
  assign not_estimated = out_res.reason == FB_SHORT || out_res.reason == FB_BUSY;

  // index of the coming rising edge, stepped between edges so that every region agrees
  int cycle = 0;

  always @(negedge i_clk) begin
    cycle++;
  end

  function automatic void fail(input string msg);
    tb_pkg::error($sformatf("cycle %0d: %s", cycle, msg));
  endfunction

  default clocking cb @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // reset
  a_reset_tvalid :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_m_tvalid)
  else fail("o_m_tvalid is not low while i_rst_n is low");

  a_reset_pready :
  assert property (disable iff (1'b0) !i_rst_n |-> !o_pready)
  else fail("o_pready is not low while i_rst_n is low");

  // unknown values
  a_known_tvalid :
  assert property (!$isunknown(o_m_tvalid))
  else fail("o_m_tvalid is unknown");

  a_known_beat :
  assert property (o_m_tvalid |-> !$isunknown({o_m_tdata, o_m_tuser, o_m_tlast}))
  else fail("o_m_tdata, o_m_tuser or o_m_tlast unknown with o_m_tvalid high");

  a_known_irq :
  assert property (!$isunknown(o_irq))
  else fail("o_irq is unknown");

  a_known_pready :
  assert property (access |-> !$isunknown(o_pready))
  else fail("o_pready is unknown in an access phase");

  a_known_response :
  assert property (access && o_pready |-> !$isunknown({o_prdata, o_pslverr}))
  else fail("o_prdata or o_pslverr unknown at the end of an access");

  // wait states
  a_no_wait :
  assert property (access && !table_access |-> o_pready)
  else fail($sformatf("o_pready low in an access to 0x%03h, which may not wait", i_paddr));

  a_table_wait :
  assert property (i_psel && !i_penable && table_access |=> !o_pready)
  else fail($sformatf("source table access to 0x%03h without its wait state", i_paddr));

  // stream handshake
  a_hold_tvalid :
  assert property (stalled |=> o_m_tvalid)
  else fail("o_m_tvalid dropped before i_m_tready");

  a_hold_tdata :
  assert property (stalled |=> $stable(o_m_tdata))
  else fail("o_m_tdata changed while waiting for i_m_tready");

  a_hold_tuser :
  assert property (stalled |=> $stable(o_m_tuser))
  else fail("o_m_tuser changed while waiting for i_m_tready");

  a_hold_tlast :
  assert property (stalled |=> $stable(o_m_tlast))
  else fail("o_m_tlast changed while waiting for i_m_tready");

  // sideband layout
  a_reserved_zero :
  assert property (o_m_tvalid |-> (o_m_tuser >> RAW_W) == '0)
  else fail("reserved o_m_tuser bits set");

  a_record_zero :
  assert property (o_m_tvalid && !o_m_tlast |-> out_rec == '0)
  else fail("record fields not zero on a beat without tlast");

  a_lanes_full :
  assert property (o_m_tvalid && !o_m_tlast |-> out_user.lanes == LANE_CNT_W'(LANES))
  else fail($sformatf("lanes %0d on a beat without tlast", out_user.lanes));

  a_lanes_range :
  assert property (last_valid |-> out_user.lanes != 0 && out_user.lanes <= LANE_CNT_W'(LANES))
  else fail($sformatf("lanes %0d on a tlast beat", out_user.lanes));

  a_pad_zero_x :
  assert property (last_valid |-> (o_m_tdata[POL_W-1:0] & pad_mask) == '0)
  else fail($sformatf("x symbols past lanes %0d are not zero", out_user.lanes));

  a_pad_zero_y :
  assert property (last_valid |-> (o_m_tdata[2*POL_W-1:POL_W] & pad_mask) == '0)
  else fail($sformatf("y symbols past lanes %0d are not zero", out_user.lanes));

  // record rules
  a_applied_est :
  assert property (last_valid && !out_res.fallback |-> out_res.step == out_res.est)
  else fail("fallback clear but step differs from est");

  a_reason_none :
  assert property (last_valid && !out_res.fallback |-> out_res.reason == FB_NONE)
  else fail("fallback clear but reason set");

  a_stored_with_fallback :
  assert property (last_valid && !out_res.fallback |-> !out_res.no_stored)
  else fail("fallback clear but no_stored set");

  a_reason_set :
  assert property (last_valid && out_res.fallback |-> out_res.reason != FB_NONE)
  else fail("fallback set with reason none");

  a_no_stored_zero :
  assert property (last_valid && out_res.no_stored |-> out_res.step == '0)
  else fail("no_stored set but step is not zero");

  a_not_estimated :
  assert property (last_valid && not_estimated |-> out_res.est == '0 && out_res.quality == '0)
  else fail("est or quality not zero on a burst that was not estimated");

  a_rot_x :
  assert property (last_valid && !out_rec.found_x |-> out_rec.rot_x == '0)
  else fail("rot_x set without found_x");

  a_rot_y :
  assert property (last_valid && !out_rec.found_y |-> out_rec.rot_y == '0)
  else fail("rot_y set without found_y");

  a_bad :
  assert property (last_valid |-> out_rec.bad == (out_rec.bad_trunc || out_rec.bad_overrun))
  else fail("bad differs from bad_trunc or bad_overrun");

  // accepted bursts at the input port, index = sequence number unwrapped
  int in_first[$];
  logic [SRC_W-1:0] in_src[$];
  int in_beats[$];
  int in_lanes[$];
  bit in_closed[$];
  bit in_trunc[$];
  bit in_open = 0;
  bit have_start = 0;
  int last_start = 0;

  // output bursts
  int out_next = 0;
  int out_cur = 0;
  bit out_open = 0;
  int out_beats = 0;
  logic [SEQ_W-1:0] out_seq;
  logic [SRC_W-1:0] out_src;
  bit ready_always = 1;
  int skipped = 0;
  int out_bursts = 0;
  int accepted_bursts = 0;
  int accepted_beats = 0;

  function automatic int lane_count(input logic [LANE_CNT_W-1:0] lanes);
    return (lanes == 0 || lanes > LANE_CNT_W'(LANES)) ? LANES : int'(lanes);
  endfunction

  function automatic void close_input(input bit trunc);
    int last;
    last = in_first.size() - 1;
    in_closed[last] = 1;
    in_trunc[last] = trunc;
    in_open = 0;
  endfunction

  function automatic void track_input();
    bit spaced;
    if (!i_s_tvalid) begin
      if (in_open) begin
        close_input(1);
      end
      return;
    end

    if (in_user.start) begin
      spaced = !have_start || (cycle - last_start >= START_SPACING);
      if (in_open) begin
        close_input(1);
      end
      if (spaced) begin
        in_first.push_back(cycle);
        in_src.push_back(in_user.src);
        in_beats.push_back(1);
        in_lanes.push_back(LANES);
        in_closed.push_back(0);
        in_trunc.push_back(0);
        in_open = 1;
        have_start = 1;
        last_start = cycle;
        accepted_bursts++;
        accepted_beats++;
      end
    end else if (in_open) begin
      in_beats[in_beats.size()-1]++;
      accepted_beats++;
    end

    if (in_open && i_s_tlast) begin
      in_lanes[in_lanes.size()-1] = lane_count(in_user.lanes);
      close_input(0);
    end
  endfunction

  function automatic void track_output();
    logic [SEQ_W-1:0] delta;
    int idx;

    if (out_user.first != !out_open) begin
      fail($sformatf(
           "first=%0d on output beat %0d of seq %0d",
           out_user.first,
           out_open ? out_beats : 0,
           out_user.seq
           ));
    end

    if (!out_open) begin
      delta = out_user.seq - SEQ_W'(out_next);
      idx   = out_next + int'(delta);
      if (idx >= in_first.size()) begin
        fail($sformatf(
             "output seq %0d (burst %0d after reset) was never accepted, %0d accepted",
             out_user.seq,
             idx,
             in_first.size()
             ));
        idx = -1;
      end else begin
        tb_pkg::count();
        skipped += int'(delta);
        if (out_user.src != in_src[idx]) begin
          fail($sformatf(
               "seq %0d src %0d, accepted with src %0d", out_user.seq, out_user.src, in_src[idx]));
        end
        if (ready_always && cycle - in_first[idx] > FIRST_OUT_MAX) begin
          fail($sformatf(
               "seq %0d first beat %0d cycles after its input (limit %0d)",
               out_user.seq,
               cycle - in_first[idx],
               FIRST_OUT_MAX
               ));
        end
      end
      out_cur   = idx;
      out_open  = 1;
      out_beats = 0;
      out_seq   = out_user.seq;
      out_src   = out_user.src;
    end else if (out_user.seq != out_seq || out_user.src != out_src) begin
      fail($sformatf(
           "seq %0d src %0d inside the burst of seq %0d src %0d",
           out_user.seq,
           out_user.src,
           out_seq,
           out_src
           ));
    end
    out_beats++;

    if (!o_m_tlast) begin
      return;
    end
    out_open = 0;
    out_bursts++;
    if (out_cur < 0) begin
      return;
    end
    out_next = out_cur + 1;
    tb_pkg::count();
    if (!in_closed[out_cur]) begin
      fail($sformatf("seq %0d ended at the output before its input ended", out_seq));
    end else begin
      if (out_beats > in_beats[out_cur]) begin
        fail($sformatf("seq %0d has %0d beats out, %0d in", out_seq, out_beats, in_beats[out_cur]));
      end
      if (out_user.rec.bad_overrun != (out_beats < in_beats[out_cur])) begin
        fail($sformatf(
             "seq %0d bad_overrun=%0d with %0d of %0d beats out",
             out_seq,
             out_user.rec.bad_overrun,
             out_beats,
             in_beats[out_cur]
             ));
      end
      if (out_user.rec.bad_trunc != in_trunc[out_cur]) begin
        fail($sformatf(
             "seq %0d bad_trunc=%0d, input truncated=%0d",
             out_seq,
             out_user.rec.bad_trunc,
             in_trunc[out_cur]
             ));
      end
      if (int'(out_user.lanes) != in_lanes[out_cur]) begin
        fail(
            $sformatf(
            "seq %0d last beat lanes %0d, input had %0d", out_seq, out_user.lanes, in_lanes[out_cur]
            ));
      end
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_first.delete();
      in_src.delete();
      in_beats.delete();
      in_lanes.delete();
      in_closed.delete();
      in_trunc.delete();
      in_open = 0;
      have_start = 0;
      out_next = 0;
      out_open = 0;
      ready_always = 1;
      skipped = 0;
      out_bursts = 0;
      accepted_bursts = 0;
      accepted_beats = 0;
    end else begin
      track_input();
      if (!i_m_tready) begin
        ready_always = 0;
      end
      if (o_m_tvalid && i_m_tready) begin
        track_output();
      end
    end
  end

endmodule
