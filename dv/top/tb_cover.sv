module tb_cover
  import bcr_pkg::*;
(
    `include "monitor_ports.svh"
);

  localparam int RAW_W = $bits(tuser_out_raw_t);
  localparam int FIRST_OUT_MAX = DELAY_BEATS + SYNC_WAIT + 48;
  localparam int CFG_SETTLE = DELAY_BEATS + 32;
  localparam int HISTORY = 8192;

  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_EST_CFG = 12'h008;
  localparam logic [11:0] ADDR_CPE_CFG = 12'h010;
  localparam logic [11:0] ADDR_STATUS = 12'h018;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h01c;
  localparam logic [11:0] ADDR_TABLE_FIRST = 12'h400;
  localparam logic [11:0] ADDR_TABLE_LAST = 12'h7fc;

  typedef enum int {
    EV_BEAT_WITHOUT_BURST,
    EV_EARLY_START,
    EV_DISCARDED_BEAT,
    EV_TRUNC_BY_START,
    EV_TRUNC_BY_EARLY_START,
    EV_TRUNC_BY_IDLE
  } framing_e;

  typedef enum int {
    EV_RESET_IN_BURST,
    EV_RESET_WITH_OUTPUT_DUE,
    EV_BEAT_AFTER_RESET,
    EV_ACCESS_AFTER_RESET
  } reset_e;

  typedef enum int {
    EV_BUFFER_FULL,
    EV_DROPPED_BEATS,
    EV_LOST_BURST
  } buffer_e;

  typedef enum int {
    EV_TABLE_WAIT,
    EV_WRITE_ERROR,
    EV_READ_ERROR
  } apb_e;

  tuser_out_raw_t out_user;
  record_t out_rec;
  tuser_in_t in_user;
  logic access;

  assign out_user = tuser_out_raw_t'(o_m_tuser[RAW_W-1:0]);
  assign out_rec  = out_user.rec;
  assign in_user  = tuser_in_t'(i_s_tuser);
  assign access   = i_psel && i_penable;

  // settings as the APB port last wrote them
  int cfg_n = N_RESET;
  int cfg_m = M_RESET;
  int cfg_l = L_RESET;
  logic [7:0] irq_enable = '0;

  // accepted bursts at the input port since reset
  int in_first[$];
  int in_beats[$];
  int in_symbols[$];
  int in_n[$];
  int in_m[$];
  int in_l[$];
  bit in_est_sure[$];
  bit in_l_sure[$];
  bit in_open = 0;
  bit discarding = 0;
  bit have_start = 0;
  int last_start = 0;

  // accepted input beats before each cycle, for the buffer fill estimate
  int beats_before[HISTORY];
  int beats_total = 0;
  int cycle = 0;
  bit prev_rst_n = 0;

  // estimates written by bursts whose records have left, until the entry is written or cleared
  bit stored_known[SRCS];
  logic [EST_W-1:0] stored_value[SRCS];

  // output side
  int out_next = 0;
  int out_index = -1;
  bit out_open = 0;
  int out_beats = 0;
  int stall_length = 0;
  bit ready_low = 0;
  int ready_low_start = 0;
  bit waiting_at_start = 0;
  bit fill_seen = 0;
  bit apb_waited = 0;

  // sampled values
  framing_e framing_event;
  reset_e reset_event;
  buffer_e buffer_event;
  apb_e apb_event;
  int irq_source;
  int rec_reason;
  bit rec_fallback;
  int rec_table;
  int rec_rot_x;
  int rec_rot_y;
  int rec_slips;
  int rec_lanes;
  int rec_bad;
  bit rec_short;
  bit rec_reused;
  int rec_n;
  int rec_m;
  int rec_l;
  bit rec_known;
  bit rec_est_sure;
  bit rec_l_sure;
  bit rec_estimated;

  covergroup cg_framing;
    kind: coverpoint framing_event {
      bins beat_without_burst = {EV_BEAT_WITHOUT_BURST};
      bins early_start = {EV_EARLY_START};
      bins discarded_beat = {EV_DISCARDED_BEAT};
      bins truncated_by_start = {EV_TRUNC_BY_START};
      bins truncated_by_early_start = {EV_TRUNC_BY_EARLY_START};
      bins truncated_by_idle = {EV_TRUNC_BY_IDLE};
    }
  endgroup

  covergroup cg_record;
    reason: coverpoint rec_reason iff (rec_fallback) {
      bins quality = {FB_QUALITY};
      bins short_window = {FB_SHORT};
      bins busy = {FB_BUSY};
    }
    table_use: coverpoint rec_table {
      bins reliable_written = {0};
      bins stored_applied = {2};
      bins no_stored = {3};
    }
    rotation_x: coverpoint rec_rot_x {
      bins absent = {0};
      bins rot0 = {4};
      bins rot1 = {5};
      bins rot2 = {6};
      bins rot3 = {7};
    }
    rotation_y: coverpoint rec_rot_y {
      bins absent = {0};
      bins rot0 = {4};
      bins rot1 = {5};
      bins rot2 = {6};
      bins rot3 = {7};
    }
    slips: coverpoint rec_slips {bins nonzero = {[1 : 255]};}
    last_lanes: coverpoint rec_lanes {
      bins one = {1};
      bins middle = {[2 : LANES - 2]};
      bins all_but_one = {LANES - 1};
      bins all = {LANES};
    }
    bad: coverpoint rec_bad {
      bins truncated = {2};
      bins overrun = {1};
    }
    table_written: coverpoint rec_reused {bins applied_later = {1};}
    shorter_than_n: coverpoint rec_short iff (rec_known && rec_est_sure) {bins yes = {1};}
    window_n: coverpoint rec_n iff (rec_known && rec_est_sure && rec_estimated) {
      bins n256 = {256};
      bins n1024 = {1024};
    }
    lags_m: coverpoint rec_m iff (rec_known && rec_est_sure && rec_estimated) {
      bins one = {1};
      bins odd = {3, 5, 7, 9, 11, 13, 15, 17, 19, 21, 23, 25, 27, 29, 31, 33, 35, 37, 39, 41, 43,
                  45, 47, 49, 51, 53, 55, 57, 59, 61, 63};
      bins m_max = {M_MAX};
    }
    cpe_l: coverpoint rec_l iff (rec_known && rec_l_sure) {
      bins l4 = {4};
      bins l16 = {16};
    }
  endgroup

  covergroup cg_stall;
    length: coverpoint stall_length {
      bins one = {1};
      bins about16 = {[15 : 17]};
      bins thirty_two = {32};
    }
  endgroup

  covergroup cg_buffer;
    kind: coverpoint buffer_event {
      bins full = {EV_BUFFER_FULL};
      bins dropped_beats = {EV_DROPPED_BEATS};
      bins lost_burst = {EV_LOST_BURST};
    }
  endgroup

  covergroup cg_apb;
    kind: coverpoint apb_event {
      bins table_wait = {EV_TABLE_WAIT};
      bins write_error = {EV_WRITE_ERROR};
      bins read_error = {EV_READ_ERROR};
    }
  endgroup

  covergroup cg_irq;
    source: coverpoint irq_source {
      bins framing = {0};
      bins truncated = {1};
      bins overrun = {2};
      bins lost = {3};
      bins fallback = {4};
      bins sync_absent = {5};
      bins slip = {6};
      bins seq_err = {7};
    }
  endgroup

  covergroup cg_reset;
    kind: coverpoint reset_event {
      bins in_burst = {EV_RESET_IN_BURST};
      bins with_output_due = {EV_RESET_WITH_OUTPUT_DUE};
      bins beat_in_first_cycle = {EV_BEAT_AFTER_RESET};
      bins access_in_first_cycle = {EV_ACCESS_AFTER_RESET};
    }
  endgroup

  cg_framing framing_cover = new();
  cg_record record_cover = new();
  cg_stall stall_cover = new();
  cg_buffer buffer_cover = new();
  cg_apb apb_cover = new();
  cg_irq irq_cover = new();
  cg_reset reset_cover = new();

  function automatic void note_framing(input framing_e kind);
    framing_event = kind;
    framing_cover.sample();
  endfunction

  function automatic void note_reset(input reset_e kind);
    reset_event = kind;
    reset_cover.sample();
  endfunction

  function automatic void note_buffer(input buffer_e kind);
    buffer_event = kind;
    buffer_cover.sample();
  endfunction

  function automatic void note_apb(input apb_e kind);
    apb_event = kind;
    apb_cover.sample();
  endfunction

  function automatic int lane_count(input logic [LANE_CNT_W-1:0] lanes);
    return (lanes == 0 || lanes > LANE_CNT_W'(LANES)) ? LANES : int'(lanes);
  endfunction

  // input framing
  function automatic void close_input(input bit truncated, input int last_lanes);
    int index;
    index = in_first.size() - 1;
    in_symbols[index] = (in_beats[index] - 1) * LANES + (truncated ? LANES : last_lanes);
    in_open = 0;
  endfunction

  function automatic void open_input();
    in_first.push_back(cycle);
    in_beats.push_back(1);
    in_symbols.push_back(0);
    in_n.push_back(cfg_n);
    in_m.push_back(cfg_m);
    in_l.push_back(cfg_l);
    in_est_sure.push_back(1);
    in_l_sure.push_back(1);
    in_open = 1;
    discarding = 0;
    have_start = 1;
    last_start = cycle;
  endfunction

  // returns whether the beat belongs to an accepted burst
  function automatic bit track_input();
    bit spaced;
    bit kept;
    if (!i_s_tvalid) begin
      if (in_open) begin
        note_framing(EV_TRUNC_BY_IDLE);
        close_input(1, LANES);
      end
      return 0;
    end

    kept = 0;
    if (in_user.start) begin
      spaced = !have_start || (cycle - last_start >= START_SPACING);
      if (in_open) begin
        note_framing(spaced ? EV_TRUNC_BY_START : EV_TRUNC_BY_EARLY_START);
        close_input(1, LANES);
      end
      if (spaced) begin
        open_input();
        kept = 1;
      end else begin
        note_framing(EV_EARLY_START);
        discarding = 1;
      end
    end else if (in_open) begin
      in_beats[in_beats.size()-1]++;
      kept = 1;
    end else if (discarding) begin
      note_framing(EV_DISCARDED_BEAT);
    end else begin
      note_framing(EV_BEAT_WITHOUT_BURST);
    end

    if (i_s_tlast) begin
      if (in_open) begin
        close_input(0, lane_count(in_user.lanes));
      end
      discarding = 0;
    end
    return kept;
  endfunction

  // apb
  function automatic void track_apb();
    if (!access) begin
      return;
    end
    if (!o_pready) begin
      apb_waited = 1;
      return;
    end

    if (apb_waited && i_paddr >= ADDR_TABLE_FIRST && i_paddr <= ADDR_TABLE_LAST) begin
      note_apb(EV_TABLE_WAIT);
    end
    apb_waited = 0;
    if (o_pslverr) begin
      note_apb(i_pwrite ? EV_WRITE_ERROR : EV_READ_ERROR);
      return;
    end

    if (!i_pwrite && i_paddr == ADDR_STATUS) begin
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (o_prdata[bit_index] && irq_enable[bit_index] && o_irq) begin
          irq_source = bit_index;
          irq_cover.sample();
        end
      end
    end
    if (!i_pwrite) begin
      return;
    end

    if (i_paddr >= ADDR_TABLE_FIRST && i_paddr <= ADDR_TABLE_LAST) begin
      stored_known[i_paddr[9:2]] = 0;
    end
    case (i_paddr)
      ADDR_CTRL: begin
        if (i_pwdata[1]) begin
          stored_known = '{default: 0};
        end
      end
      ADDR_EST_CFG: begin
        cfg_n = int'(i_pwdata[10:0]);
        cfg_m = int'(i_pwdata[22:16]);
        // a burst that starts in the cycle the write completes may see either value
        if (in_first.size() > 0 && in_first[in_first.size()-1] == cycle) begin
          in_est_sure[in_first.size()-1] = 0;
        end
      end
      ADDR_CPE_CFG: begin
        cfg_l = int'(i_pwdata[4:0]);
        for (int index = in_first.size() - 1; index >= 0; index--) begin
          if (in_first[index] < cycle - CFG_SETTLE) break;
          in_l_sure[index] = 0;
        end
      end
      ADDR_IRQ_EN: irq_enable = i_pwdata[7:0];
      default: ;
    endcase
  endfunction

  // output
  function automatic void sample_record();
    rec_reason = int'(out_rec.res.reason);
    rec_fallback = out_rec.res.fallback;
    rec_table = int'({out_rec.res.fallback, out_rec.res.no_stored});
    rec_rot_x = int'({out_rec.found_x, out_rec.rot_x});
    rec_rot_y = int'({out_rec.found_y, out_rec.rot_y});
    rec_slips = int'(out_rec.slips);
    rec_lanes = int'(out_user.lanes);
    rec_bad = int'({out_rec.bad_trunc, out_rec.bad_overrun});
    rec_estimated = out_rec.res.reason == FB_NONE || out_rec.res.reason == FB_QUALITY;
    rec_reused = out_rec.res.fallback && !out_rec.res.no_stored && stored_known[out_user.src]
        && out_rec.res.step == stored_value[out_user.src];
    rec_known = out_index >= 0 && out_index < in_first.size();
    if (rec_known) begin
      rec_short = in_symbols[out_index] < in_n[out_index];
      rec_n = in_n[out_index];
      rec_m = in_m[out_index];
      rec_l = in_l[out_index];
      rec_est_sure = in_est_sure[out_index];
      rec_l_sure = in_l_sure[out_index];
    end
    record_cover.sample();
    if (!out_rec.res.fallback) begin
      stored_known[out_user.src] = 1;
      stored_value[out_user.src] = out_rec.res.est;
    end
  endfunction

  function automatic void track_output();
    logic [SEQ_W-1:0] delta;
    if (!out_open) begin
      delta = out_user.seq - SEQ_W'(out_next);
      for (int k = 0; k < int'(delta); k++) begin
        note_buffer(EV_LOST_BURST);
      end
      out_index = out_next + int'(delta);
      out_open  = 1;
      out_beats = 0;
    end
    out_beats++;
    if (!o_m_tlast) begin
      return;
    end

    sample_record();
    if (out_index < in_first.size() && out_beats < in_beats[out_index]) begin
      note_buffer(EV_DROPPED_BEATS);
    end
    out_next = out_index + 1;
    out_open = 0;
  endfunction

  function automatic void track_stall();
    if (o_m_tvalid && !i_m_tready) begin
      stall_length++;
    end else begin
      if (stall_length > 0) begin
        stall_cover.sample();
      end
      stall_length = 0;
    end
  endfunction

  // No internal signal marks a full buffer, so it is inferred from the ports. A beat reaches the
  // buffer DELAY_BEATS to FIRST_OUT_MAX cycles after the input port and holds its entry until it
  // leaves, so once the beat waiting as tready falls and the beats certain to have arrived while it
  // stays low number BUF_DEPTH, the buffer has filled, or dropped beats because it was full.
  function automatic void track_fill();
    int first;
    int last;
    int arrived;
    if (i_m_tready) begin
      ready_low = 0;
      return;
    end

    if (!ready_low) begin
      ready_low = 1;
      ready_low_start = cycle;
      waiting_at_start = o_m_tvalid;
      fill_seen = 0;
    end
    first = ready_low_start - DELAY_BEATS;
    last  = cycle - FIRST_OUT_MAX;
    if (first < 0) first = 0;
    if (first < cycle - HISTORY + 1) first = cycle - HISTORY + 1;
    if (fill_seen || last < first) begin
      return;
    end
    arrived = beats_before[(last+1)%HISTORY] - beats_before[first%HISTORY];
    if (int'(waiting_at_start) + arrived >= BUF_DEPTH) begin
      fill_seen = 1;
      note_buffer(EV_BUFFER_FULL);
    end
  endfunction

  function automatic void track_reset();
    if (prev_rst_n) begin
      if (in_open) begin
        note_reset(EV_RESET_IN_BURST);
      end
      if (out_open || out_next < in_first.size()) begin
        note_reset(EV_RESET_WITH_OUTPUT_DUE);
      end
    end
    in_first.delete();
    in_beats.delete();
    in_symbols.delete();
    in_n.delete();
    in_m.delete();
    in_l.delete();
    in_est_sure.delete();
    in_l_sure.delete();
    in_open = 0;
    discarding = 0;
    have_start = 0;
    cfg_n = N_RESET;
    cfg_m = M_RESET;
    cfg_l = L_RESET;
    irq_enable = '0;
    stored_known = '{default: 0};
    beats_total = 0;
    cycle = 0;
    out_next = 0;
    out_open = 0;
    stall_length = 0;
    ready_low = 0;
    apb_waited = 0;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      track_reset();
    end else begin
      if (!prev_rst_n) begin
        if (i_s_tvalid) note_reset(EV_BEAT_AFTER_RESET);
        if (i_psel) note_reset(EV_ACCESS_AFTER_RESET);
      end
      beats_before[cycle%HISTORY] = beats_total;
      if (track_input()) begin
        beats_total++;
      end
      track_apb();
      if (o_m_tvalid && i_m_tready) begin
        track_output();
      end
      track_stall();
      track_fill();
      cycle++;
    end
    prev_rst_n = i_rst_n;
  end

endmodule
