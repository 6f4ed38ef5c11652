// The gate-level simulation defines TB_DUT as the module that holds the netlist.
`ifndef TB_DUT
`define TB_DUT bcr_top
`endif

module tb;
  import bcr_pkg::*;
  import tb_common_pkg::*;

  localparam int RAW_W = $bits(tuser_out_raw_t);
  localparam int SYM_PAIR_W = 2 * SYM_W;
  localparam int SEQ_MOD = 1 << SEQ_W;
  localparam int APB_WAIT_MAX = 1000;
  localparam int END_IDLE = 50;
  localparam int DRAIN_MAX = 2 * (DELAY_BEATS + SYNC_WAIT + BUF_DEPTH) + 1000;
  localparam int OVERRUN_QUIET = DELAY_BEATS + SYNC_WAIT + 2 * BUF_DEPTH + 100;
  localparam int SYMBOL_REPORTS = 4;

  localparam logic [11:0] ADDR_CTRL = 12'h004;
  localparam logic [11:0] ADDR_STATUS = 12'h018;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h01c;
  localparam logic [11:0] ADDR_OVERRUN = 12'h060;
  localparam logic [11:0] ADDR_DROPPED = 12'h064;
  localparam logic [11:0] ADDR_LOST = 12'h068;
  localparam logic [11:0] ADDR_TABLE_FIRST = 12'h400;
  localparam logic [11:0] ADDR_TABLE_LAST = 12'h7fc;

  // ports
  logic clk = 0;
  logic rst_n = 0;
  logic s_tvalid = 0;
  logic [BEAT_W-1:0] s_tdata = '0;
  logic [TUSER_IN_W-1:0] s_tuser = '0;
  logic s_tlast = 0;
  logic m_tvalid;
  logic m_tready = 1;
  logic [BEAT_W-1:0] m_tdata;
  logic [TUSER_OUT_W-1:0] m_tuser;
  logic m_tlast;
  logic psel = 0;
  logic penable = 0;
  logic pwrite = 0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  `TB_DUT dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_s_tvalid(s_tvalid),
      .i_s_tdata (s_tdata),
      .i_s_tuser (s_tuser),
      .i_s_tlast (s_tlast),
      .o_m_tvalid(m_tvalid),
      .i_m_tready(m_tready),
      .o_m_tdata (m_tdata),
      .o_m_tuser (m_tuser),
      .o_m_tlast (m_tlast),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pstrb   (pstrb),
      .i_pprot   (pprot),
      .o_pready  (pready),
      .o_prdata  (prdata),
      .o_pslverr (pslverr),
      .o_irq     (irq)
  );

  bind `TB_DUT tb_port_checks u_port_checks (.*);
  bind `TB_DUT tb_cover u_cover (.*);

  always #1 clk = ~clk;

  // Result queue pushes are observed inside bcr_top. TB_NO_RES_PUSH builds against a bcr_top that
  // lacks them, and a test with latency lines then fails unless it is given +skip_latency.
  logic res_push;
  logic [SEQ_W-1:0] res_push_seq;
`ifdef TB_NO_RES_PUSH
  localparam bit HAVE_RES_PUSH = 0;
  assign res_push = 1'b0;
  assign res_push_seq = '0;
`else
  localparam bit HAVE_RES_PUSH = 1;
  assign res_push = dut.res_push;
  assign res_push_seq = dut.res_push_seq;
`endif

  string name;
  string build;
  int drain_max = DRAIN_MAX;
  bit overrun_mode;
  int out_fd;
  int push_fd;
  int stim_fd;
  int stim_line_no = 0;

  // expected beats, split into segments at resets and into bursts at tlast
  logic [BEAT_W-1:0] exp_data[$];
  logic [TUSER_OUT_W-1:0] exp_user[$];
  bit exp_last[$];
  int exp_line[$];
  int seg_first[$];
  int seg_burst[$];
  int burst_first[$];
  int burst_last[$];

  // latency lines
  int lat_idx[$];
  int lat_first[$];
  int lat_window[$];
  int lat_limit[$];
  int lat_line[$];
  int push_cycle[$];
  logic [SEQ_W-1:0] push_seq[$];

  bit counters_cleared = 0;

  // A netlist keeps no result queue pushes, so its run gives +skip_latency to pass over the
  // latency lines, which are then reported as not checked.
  bit skip_latency = 0;

  // known control outputs, asked for by +x_checks
  bit x_checks = 0;
  bit reset_seen = 0;
  bit reset_done = 0;

  // run state
  int cycle = 0;
  bit stim_done = 0;
  int last_stim_cycle = -1;
  bit prev_rst_n = 0;
  int seg = 0;
  int seg_rx = 0;
  bit out_done = 0;
  int done_cycle = 0;
  int last_valid_cycle = 0;
  bit finished = 0;
  bit stopped = 0;

  // overrun matching
  int ov_burst;
  bit ov_open;
  int ov_cur;
  int ov_ptr;
  int ov_drop;
  bit ov_first_out;
  int ov_lost;
  int ov_gap_lost;
  int ov_overrun;
  int ov_dropped;

  // apb requester, source table accesses may wait while the table is busy
  apb_requester apb = new("apb.txt");

  // interrupt enables as last written, for the o_irq checks
  logic [7:0] irq_enable = '0;

  // files
  function automatic void setup_fail(input string msg);
    vector_fail(name, msg);
  endfunction

  function automatic int open_read(input string file);
    return vector_open(name, build, file);
  endfunction

  function automatic bit is_flag(input int value);
    return value == 0 || value == 1;
  endfunction

  // a negative latency limit means none
  function automatic bit is_negative(input string word);
    return word.len() > 1 && word.getc(0) == "-" && is_dec(word.substr(1, word.len() - 1));
  endfunction

  function automatic void read_mode();
    int fd;
    int line_no;
    string line;
    string words[$];
    fd = open_read("mode.txt");
    line_no = 0;
    if (!next_line(fd, line_no, line)) begin
      setup_fail("mode.txt is empty");
    end
    split(line, words);
    if (words.size() == 1 && words[0] == "exact") begin
      overrun_mode = 0;
    end else if (words.size() == 1 && words[0] == "overrun") begin
      overrun_mode = 1;
    end else begin
      setup_fail($sformatf("mode.txt: unknown mode '%s'", line));
    end
    $fclose(fd);
  endfunction

  function automatic void read_exp();
    int fd;
    int line_no;
    string line;
    int last;
    logic [TUSER_OUT_W+3:0] user;
    logic [BEAT_W+3:0] data;
    int fields;
    bit unknown;
    bit wide;

    fd = open_read("exp.txt");
    line_no = 0;
    seg_first.push_back(0);
    forever begin
      if (!next_line(fd, line_no, line)) break;
      if (line.getc(0) == "R") begin
        seg_first.push_back(exp_data.size());
        continue;
      end
      fields = $sscanf(line, "%d %h %h", last, user, data);
      unknown = $isunknown({user, data});
      wide = user[TUSER_OUT_W+:4] != 0 || data[BEAT_W+:4] != 0;
      if (fields != 3 || !is_flag(last) || unknown || wide) begin
        setup_fail($sformatf("exp.txt line %0d cannot be read", line_no));
      end
      exp_last.push_back(last[0]);
      exp_user.push_back(user[TUSER_OUT_W-1:0]);
      exp_data.push_back(data[BEAT_W-1:0]);
      exp_line.push_back(line_no);
    end
    seg_first.push_back(exp_data.size());
    $fclose(fd);

    // bursts of each segment
    for (int s = 0; s + 1 < seg_first.size(); s++) begin
      seg_burst.push_back(burst_first.size());
      for (int i = seg_first[s]; i < seg_first[s+1]; i++) begin
        if (i == seg_first[s] || exp_last[i-1]) begin
          burst_first.push_back(i);
          burst_last.push_back(-1);
        end
        if (exp_last[i]) begin
          burst_last[burst_last.size()-1] = i;
        end
      end
    end
    seg_burst.push_back(burst_first.size());
  endfunction

  function automatic void read_bursts();
    int fd;
    int line_no;
    string line;
    int seq;
    int first;
    int window;
    int limit;
    int idx;
    string words[$];
    bit readable;

    fd = open_read("bursts.txt");
    line_no = 0;
    idx = -1;
    forever begin
      if (!next_line(fd, line_no, line)) break;
      split(line, words);
      readable = words.size() == 4;
      for (int i = 0; i < words.size(); i++) begin
        readable &= is_dec(words[i]) || (i == 3 && is_negative(words[i]));
      end
      if (!readable) begin
        setup_fail($sformatf("bursts.txt line %0d cannot be read", line_no));
      end
      seq = words[0].atoi();
      first = words[1].atoi();
      window = words[2].atoi();
      limit = is_negative(words[3]) ? -1 : words[3].atoi();

      // lines are in burst order, seq may be given modulo 2^SEQ_W
      idx = idx + 1 + ((seq - (idx + 1)) % SEQ_MOD + SEQ_MOD) % SEQ_MOD;
      lat_idx.push_back(idx);
      lat_first.push_back(first);
      lat_window.push_back(window);
      lat_limit.push_back(limit);
      lat_line.push_back(line_no);
    end
    $fclose(fd);
  endfunction

  function automatic void read_apb();
    int fd;
    int line_no;
    string line;
    string words[$];
    apb_op_t op;
    bit readable;

    fd = open_read("apb.txt");
    line_no = 0;
    forever begin
      if (!next_line(fd, line_no, line)) break;
      split(line, words);
      if (words.size() < 5 || words.size() > 6) begin
        setup_fail($sformatf("apb.txt line %0d cannot be read", line_no));
      end
      op.line = line_no;
      op.at_end = (words[0] == "end");
      op.cycle = op.at_end ? -1 : words[0].atoi();
      op.write = (words[1] == "W");
      op.rdata_any = (!op.write && words[3] == "x");
      op.strb = op.write ? 4'hf : 4'h0;
      readable = op.at_end || is_dec(words[0]);
      readable &= words[1] == "W" || words[1] == "R";
      readable &= is_hex(words[2], 12) && (op.rdata_any || is_hex(words[3], 32));
      readable &= is_bit(words[4]);
      readable &= words.size() == 5 || (op.write && is_hex(words[5], 4));
      if (!readable) begin
        setup_fail($sformatf("apb.txt line %0d cannot be read", line_no));
      end
      op.addr  = 12'(hex_value(words[2]));
      op.data  = op.write ? 32'(hex_value(words[3])) : '0;
      op.rdata = (op.write || op.rdata_any) ? '0 : 32'(hex_value(words[3]));
      op.err   = (words[4] == "1");
      if (words.size() == 6) begin
        op.strb = 4'(hex_value(words[5]));
      end
      if (op.write && op.addr == ADDR_CTRL && op.data[0]) begin
        counters_cleared = 1;
      end
      apb.ops.push_back(op);
    end
    $fclose(fd);
    apb.table_first = ADDR_TABLE_FIRST;
    apb.table_last = ADDR_TABLE_LAST;
    apb.table_wait = APB_WAIT_MAX;
    apb.wait_max = APB_WAIT_MAX;
    apb.late_ok = 1;
    apb.reset_ok = 1;
    apb.hold_idle = 1;
  endfunction

  // stimulus, one line per cycle
  function automatic void drive_stim();
    string line;
    int r;
    int valid;
    int last;
    int ready;
    int fields;
    logic [TUSER_IN_W+3:0] user;
    logic [BEAT_W+3:0] data;
    bit flags_ok;
    bit unknown;

    if (stim_done || !next_line(stim_fd, stim_line_no, line)) begin
      if (!stim_done) begin
        stim_done = 1;
        $fclose(stim_fd);
      end
      rst_n <= 1'b1;
      s_tvalid <= 1'b0;
      s_tlast <= 1'b0;
      s_tuser <= '0;
      s_tdata <= '0;
      m_tready <= 1'b1;
      return;
    end

    fields   = $sscanf(line, "%d %d %d %h %h %d", r, valid, last, user, data, ready);
    flags_ok = is_flag(r) && is_flag(valid) && is_flag(last) && is_flag(ready);
    unknown  = $isunknown({user, data});
    if (fields != 6 || !flags_ok || unknown || user[TUSER_IN_W+:4] != 0 || data[BEAT_W+:4] != 0)
    begin
      setup_fail($sformatf("stim.txt line %0d cannot be read", stim_line_no));
    end
    rst_n <= r[0];
    s_tvalid <= valid[0];
    s_tlast <= last[0];
    s_tuser <= user[TUSER_IN_W-1:0];
    s_tdata <= data[BEAT_W-1:0];
    m_tready <= ready[0];
  endfunction

  // beat compare
  function automatic string sym_text(input logic [SYM_PAIR_W-1:0] sym);
    sym_t re;
    sym_t im;
    re = sym[SYM_W-1:0];
    im = sym[SYM_PAIR_W-1:SYM_W];
    return $sformatf("(%0d,%0d)", re, im);
  endfunction

  function automatic void field(input string where, input string label, input logic [63:0] got,
                                input logic [63:0] want);
    if (got !== want) begin
      tb_pkg::error($sformatf("%s: %s got 0x%0h expected 0x%0h", where, label, got, want));
    end
  endfunction

  function automatic void report_beat(input string where, input bit want_last,
                                      input logic [TUSER_OUT_W-1:0] want_user,
                                      input logic [BEAT_W-1:0] want_data);
    tuser_out_raw_t got;
    tuser_out_raw_t want;
    int diffs;
    got  = tuser_out_raw_t'(m_tuser[RAW_W-1:0]);
    want = tuser_out_raw_t'(want_user[RAW_W-1:0]);

    field(where, "tlast", 64'(m_tlast), 64'(want_last));
    field(where, "src", 64'(got.src), 64'(want.src));
    field(where, "seq", 64'(got.seq), 64'(want.seq));
    field(where, "first", 64'(got.first), 64'(want.first));
    field(where, "lanes", 64'(got.lanes), 64'(want.lanes));
    field(where, "est", 64'(got.rec.res.est), 64'(want.rec.res.est));
    field(where, "step", 64'(got.rec.res.step), 64'(want.rec.res.step));
    field(where, "quality", 64'(got.rec.res.quality), 64'(want.rec.res.quality));
    field(where, "fallback", 64'(got.rec.res.fallback), 64'(want.rec.res.fallback));
    field(where, "reason", 64'(got.rec.res.reason), 64'(want.rec.res.reason));
    field(where, "no_stored", 64'(got.rec.res.no_stored), 64'(want.rec.res.no_stored));
    field(where, "found_x", 64'(got.rec.found_x), 64'(want.rec.found_x));
    field(where, "rot_x", 64'(got.rec.rot_x), 64'(want.rec.rot_x));
    field(where, "found_y", 64'(got.rec.found_y), 64'(want.rec.found_y));
    field(where, "rot_y", 64'(got.rec.rot_y), 64'(want.rec.rot_y));
    field(where, "slips", 64'(got.rec.slips), 64'(want.rec.slips));
    field(where, "bad", 64'(got.rec.bad), 64'(want.rec.bad));
    field(where, "bad_trunc", 64'(got.rec.bad_trunc), 64'(want.rec.bad_trunc));
    field(where, "bad_overrun", 64'(got.rec.bad_overrun), 64'(want.rec.bad_overrun));
    field(where, "reserved", 64'(m_tuser >> RAW_W), 64'(want_user >> RAW_W));

    if (m_tdata !== want_data) begin
      diffs = 0;
      for (int i = 0; i < 2 * LANES; i++) begin
        logic [SYM_PAIR_W-1:0] got_sym;
        logic [SYM_PAIR_W-1:0] want_sym;
        got_sym  = m_tdata[i*SYM_PAIR_W+:SYM_PAIR_W];
        want_sym = want_data[i*SYM_PAIR_W+:SYM_PAIR_W];
        if (got_sym !== want_sym) begin
          if (diffs < SYMBOL_REPORTS) begin
            $display("  %s: tdata %s lane %0d got %s expected %s", where, (i < LANES) ? "x" : "y",
                     i % LANES, sym_text(got_sym), sym_text(want_sym));
          end
          diffs++;
        end
      end
      tb_pkg::error($sformatf("%s: tdata differs in %0d of %0d symbols", where, diffs, 2 * LANES));
    end
  endfunction

  function automatic bit beat_equal(input bit want_last, input logic [TUSER_OUT_W-1:0] want_user,
                                    input logic [BEAT_W-1:0] want_data);
    return m_tlast === want_last && m_tuser === want_user && m_tdata === want_data;
  endfunction

  function automatic string beat_where(input int index);
    return $sformatf("cycle %0d segment %0d exp.txt line %0d", cycle, seg, exp_line[index]);
  endfunction

  function automatic void exact_beat();
    int index;
    index = seg_first[seg] + seg_rx;
    tb_pkg::count();
    if (index >= seg_first[seg+1]) begin
      tb_pkg::error($sformatf(
                    "cycle %0d: output beat %0d of segment %0d, only %0d expected",
                    cycle,
                    seg_rx,
                    seg,
                    seg_first[seg+1] - seg_first[seg]
                    ));
    end else if (!beat_equal(exp_last[index], exp_user[index], exp_data[index])) begin
      report_beat(beat_where(index), exp_last[index], exp_user[index], exp_data[index]);
    end
  endfunction

  // expected sideband of a kept beat when beats may be lost
  function automatic logic [TUSER_OUT_W-1:0] kept_user(input int index, input bit first_out,
                                                       input bit lost);
    tuser_out_raw_t user;
    logic [TUSER_OUT_W-1:0] word;
    user = tuser_out_raw_t'(exp_user[index][RAW_W-1:0]);
    user.first = first_out;
    if (lost) begin
      user.rec.bad = 1'b1;
      user.rec.bad_overrun = 1'b1;
    end
    word = exp_user[index];
    word[RAW_W-1:0] = user;
    return word;
  endfunction

  function automatic logic [SEQ_W-1:0] burst_seq(input int burst);
    tuser_out_raw_t user;
    user = tuser_out_raw_t'(exp_user[burst_first[burst]][RAW_W-1:0]);
    return user.seq;
  endfunction

  function automatic void lose_burst(input int burst);
    int last;
    last = (burst_last[burst] >= 0) ? burst_last[burst] : seg_first[seg+1] - 1;
    ov_lost++;
    ov_overrun++;
    ov_dropped += last - burst_first[burst] + 1;
  endfunction

  function automatic void overrun_reset();
    ov_burst = seg_burst[seg];
    ov_open = 0;
    ov_cur = -1;
    ov_lost = 0;
    ov_gap_lost = 0;
    ov_overrun = 0;
    ov_dropped = 0;
  endfunction

  function automatic void overrun_beat();
    tuser_out_raw_t got;
    int found;
    int last;
    got = tuser_out_raw_t'(m_tuser[RAW_W-1:0]);
    tb_pkg::count();

    if (!ov_open) begin
      found = -1;
      for (int b = ov_burst; b < seg_burst[seg+1]; b++) begin
        if (burst_seq(b) == got.seq) begin
          found = b;
          break;
        end
      end
      ov_open = 1;
      ov_first_out = 1;
      ov_cur = found;
      ov_drop = 0;
      if (found < 0) begin
        tb_pkg::error($sformatf(
                      "cycle %0d: output seq %0d is not an expected burst after burst %0d",
                      cycle,
                      got.seq,
                      ov_burst
                      ));
      end else begin
        for (int b = ov_burst; b < found; b++) begin
          lose_burst(b);
          ov_gap_lost++;
        end
        ov_burst = found;
        ov_ptr   = burst_first[found];
      end
    end

    if (ov_cur >= 0) begin
      last = burst_last[ov_cur];
      if (m_tlast) begin
        if (last < 0) begin
          tb_pkg::error(
              $sformatf(
              "cycle %0d: seq %0d ends with tlast, expected burst has none", cycle, got.seq));
        end else begin
          ov_drop += last - ov_ptr;
          if (!beat_equal(1'b1, kept_user(last, ov_first_out, ov_drop > 0), exp_data[last])) begin
            report_beat(beat_where(last), 1'b1, kept_user(last, ov_first_out, ov_drop > 0),
                        exp_data[last]);
          end
        end
      end else begin
        found = -1;
        for (int i = ov_ptr; i < ((last < 0) ? seg_first[seg+1] : last); i++) begin
          if (beat_equal(1'b0, kept_user(i, ov_first_out, 0), exp_data[i])) begin
            found = i;
            break;
          end
        end
        if (found >= 0) begin
          ov_drop += found - ov_ptr;
          ov_ptr = found + 1;
        end else if (ov_ptr < ((last < 0) ? seg_first[seg+1] : last)) begin
          report_beat({beat_where(ov_ptr), " (no later beat of the burst matches)"}, 1'b0,
                      kept_user(ov_ptr, ov_first_out, 0), exp_data[ov_ptr]);
          ov_ptr++;
        end else begin
          tb_pkg::error($sformatf("cycle %0d: seq %0d has more beats than expected", cycle, got.seq
                        ));
        end
      end
    end
    ov_first_out = 0;

    if (m_tlast) begin
      if (ov_cur >= 0) begin
        if (ov_drop > 0) begin
          ov_overrun++;
          ov_dropped += ov_drop;
        end
        ov_burst = ov_cur + 1;
      end
      ov_open = 0;
    end
  endfunction

  function automatic void take_beat();
    $fwrite(out_fd, "%0d %0d %h\n", cycle, m_tlast, m_tuser);
    last_valid_cycle = cycle;
    if (out_done) begin
      tb_pkg::error($sformatf("cycle %0d: output beat after all expected output", cycle));
      return;
    end
    if (overrun_mode) begin
      overrun_beat();
    end else begin
      exact_beat();
    end
    seg_rx++;
  endfunction

  // segments
  function automatic void end_segment();
    if (seg + 2 >= seg_first.size()) begin
      tb_pkg::error($sformatf(
                    "cycle %0d: reset %0d in stim.txt has no R line in exp.txt", cycle, seg + 1));
      return;
    end
    seg++;
    seg_rx = 0;
    overrun_reset();
  endfunction

  function automatic bit last_segment();
    return seg + 2 == seg_first.size();
  endfunction

  function automatic void finish_output();
    out_done   = 1;
    done_cycle = cycle;
    if (overrun_mode) begin
      if (ov_open) begin
        tb_pkg::error($sformatf("seq %0d never delivered its tlast beat", burst_seq(ov_cur)));
        ov_burst = ov_cur + 1;
      end
      for (int b = ov_burst; b < seg_burst[seg+1]; b++) begin
        lose_burst(b);
      end
      $display("overrun: %0d beats out, %0d dropped, %0d bursts overrun, %0d lost", seg_rx,
               ov_dropped, ov_overrun, ov_lost);
      add_counter_read(ADDR_OVERRUN, 32'(ov_overrun));
      add_counter_read(ADDR_DROPPED, 32'(ov_dropped));
      add_counter_read(ADDR_LOST, 32'(ov_lost));
    end
  endfunction

  // every beat of an accepted burst came out or was dropped
  function automatic void check_throughput();
    int bursts_in;
    int beats_in;
    int bursts_out;
    bursts_in  = dut.u_port_checks.accepted_bursts;
    beats_in   = dut.u_port_checks.accepted_beats;
    bursts_out = dut.u_port_checks.out_bursts;
    tb_pkg::count();
    if (dut.u_port_checks.skipped != ov_gap_lost) begin
      tb_pkg::error($sformatf(
                    "%0d sequence numbers skipped at the output, %0d bursts lost between",
                    dut.u_port_checks.skipped,
                    ov_gap_lost
                    ));
    end
    if (bursts_out + ov_lost != bursts_in || seg_rx + ov_dropped != beats_in) begin
      tb_pkg::error($sformatf(
                    "input had %0d bursts and %0d beats, output %0d bursts and %0d beats with %0d lost and %0d dropped",
                    bursts_in,
                    beats_in,
                    bursts_out,
                    seg_rx,
                    ov_lost,
                    ov_dropped
                    ));
    end
  endfunction

  function automatic void check_done();
    if (out_done || !stim_done) begin
      return;
    end
    if (!last_segment()) begin
      tb_pkg::error($sformatf(
                    "exp.txt has %0d R lines, stim.txt had %0d resets", seg_first.size() - 2, seg));
      finished = 1;
      return;
    end
    if (!overrun_mode) begin
      if (seg_rx == seg_first[seg+1] - seg_first[seg]) begin
        finish_output();
      end
    end else if ((!ov_open && ov_burst == seg_burst[seg+1])
                 || (cycle - last_stim_cycle >= OVERRUN_QUIET
                     && cycle - last_valid_cycle >= END_IDLE)) begin
      finish_output();
    end
  endfunction

  // apb requester
  function automatic void add_counter_read(input logic [11:0] addr, input logic [31:0] value);
    apb_op_t op;
    op.cycle = -1;
    op.at_end = 1;
    op.write = 0;
    op.addr = addr;
    op.data = '0;
    op.strb = 4'h0;
    op.err = 0;
    op.rdata_any = 0;
    op.rdata = value;
    op.line = 0;
    apb.ops.push_back(op);
  endfunction

  function automatic void apb_report();
    while (apb.errors.size() > 0) begin
      tb_pkg::error(apb.errors.pop_front());
    end
    tb_pkg::count(apb.checks);
    apb.checks = 0;
  endfunction

  function automatic void apb_sample();
    apb_op_t op;
    apb.sample(cycle, rst_n, pready, prdata, pslverr);
    apb_report();
    if (!apb.done) begin
      return;
    end
    op = apb.done_op;
    if (pslverr === 1'b0 && op.write && op.addr == ADDR_IRQ_EN) begin
      irq_enable = op.data[7:0];
    end
    if (pslverr === 1'b0 && !op.write && op.addr == ADDR_STATUS) begin
      check_irq(prdata[7:0]);
    end
  endfunction

  function automatic void check_irq(input logic [7:0] status);
    tb_pkg::count();
    if (irq !== |(status & irq_enable)) begin
      tb_pkg::error($sformatf(
                    "cycle %0d: o_irq %0b with STATUS 0x%02h and IRQ_EN 0x%02h",
                    cycle,
                    irq,
                    status,
                    irq_enable
                    ));
    end
  endfunction

  function automatic void apb_drive(input int next_cycle);
    apb_req_t req;
    req = apb.drive(next_cycle, rst_n, out_done && next_cycle >= done_cycle + END_IDLE);
    apb_report();
    psel <= req.psel;
    penable <= req.penable;
    pwrite <= req.pwrite;
    paddr <= req.paddr;
    pwdata <= req.pwdata;
    pstrb <= req.pstrb;
    pprot <= req.pprot;
  endfunction

  // Once the first reset has ended, every control output and every flag of o_m_tuser must be
  // known in every cycle, with o_m_tvalid low or high. A netlist that starts from X shows here
  // the registers that its reset leaves unknown.
  function automatic void check_known();
    tuser_out_raw_t user;
    logic [7:0] flags;
    if (!rst_n) begin
      reset_seen = 1;
    end else if (reset_seen) begin
      reset_done = 1;
    end
    if (!x_checks || !reset_done) begin
      return;
    end
    user = tuser_out_raw_t'(m_tuser[RAW_W-1:0]);
    flags = {
      user.first,
      user.rec.res.fallback,
      user.rec.res.no_stored,
      user.rec.found_x,
      user.rec.found_y,
      user.rec.bad,
      user.rec.bad_trunc,
      user.rec.bad_overrun
    };
    tb_pkg::count();
    if ($isunknown({m_tvalid, m_tlast, pready, pslverr, irq, flags})) begin
      tb_pkg::error($sformatf(
                    "cycle %0d: unknown control output: tvalid %b tlast %b pready %b pslverr %b irq %b tuser flags %b",
                    cycle,
                    m_tvalid,
                    m_tlast,
                    pready,
                    pslverr,
                    irq,
                    flags
                    ));
    end
  endfunction

  // latency of the result pushes
  function automatic void check_latency();
    if (lat_idx.size() == 0) begin
      return;
    end
    if (!HAVE_RES_PUSH && skip_latency) begin
      $display("NOTE %s: %0d latency lines not checked, this build has no result queue pushes",
               name, lat_idx.size());
      return;
    end
    if (!HAVE_RES_PUSH) begin
      tb_pkg::error({
                    "bursts.txt has latency lines but dut.res_push and dut.res_push_seq are ",
                    "not in this build (TB_NO_RES_PUSH)"
                    });
      return;
    end
    for (int i = 0; i < push_cycle.size(); i++) begin
      if (push_seq[i] !== SEQ_W'(i)) begin
        tb_pkg::error($sformatf(
                      "push %0d at cycle %0d carries seq %0d, expected %0d",
                      i,
                      push_cycle[i],
                      push_seq[i],
                      i % SEQ_MOD
                      ));
      end
    end
    for (int i = 0; i < lat_idx.size(); i++) begin
      int idx;
      idx = lat_idx[i];
      tb_pkg::count();
      if (idx >= push_cycle.size()) begin
        tb_pkg::error($sformatf(
                      "bursts.txt line %0d: burst %0d never pushed (%0d pushes)",
                      lat_line[i],
                      idx,
                      push_cycle.size()
                      ));
        continue;
      end
      if (push_cycle[idx] > lat_first[i] + DELAY_BEATS - 1) begin
        tb_pkg::error($sformatf(
                      "bursts.txt line %0d: burst %0d pushed at cycle %0d, first beat at %0d, limit %0d",
                      lat_line[i],
                      idx,
                      push_cycle[idx],
                      lat_first[i],
                      lat_first[i] + DELAY_BEATS - 1
                      ));
      end
      if (lat_limit[i] >= 0 && push_cycle[idx] > lat_window[i] + lat_limit[i]) begin
        tb_pkg::error($sformatf(
                      "bursts.txt line %0d: burst %0d pushed %0d cycles after its window, limit %0d",
                      lat_line[i],
                      idx,
                      push_cycle[idx] - lat_window[i],
                      lat_limit[i]
                      ));
      end
    end
  endfunction

  // one clock edge
  function automatic void edge_work();
    if (!rst_n && prev_rst_n) begin
      end_segment();
    end
    prev_rst_n = rst_n;
    check_known();

    if (rst_n && m_tvalid === 1'b1 && m_tready) begin
      take_beat();
    end
    if (!rst_n) begin
      irq_enable = '0;
    end else if (irq_enable == 0 && irq !== 1'b0) begin
      tb_pkg::error($sformatf("cycle %0d: o_irq %0b with IRQ_EN zero", cycle, irq));
    end
    if (rst_n && res_push === 1'b1) begin
      $fwrite(push_fd, "%0d %0d\n", cycle, res_push_seq);
      if (seg == 0) begin
        push_cycle.push_back(cycle);
        push_seq.push_back(res_push_seq);
      end
    end
    apb_sample();

    if (!stim_done) begin
      last_stim_cycle = cycle;
    end
    check_done();

    drive_stim();
    apb_drive(cycle + 1);

    if (!out_done && stim_done && cycle - last_stim_cycle > drain_max) begin
      tb_pkg::error($sformatf(
                    "watchdog: cycle %0d, %0d cycles after the stimulus, %0d of %0d beats of segment %0d received",
                    cycle,
                    cycle - last_stim_cycle,
                    seg_rx,
                    seg_first[seg+1] - seg_first[seg],
                    seg
                    ));
      finished = 1;
    end
    if (out_done && cycle >= done_cycle + END_IDLE && apb.idle()) begin
      finished = 1;
    end
    if (tb_pkg::errors >= tb_pkg::max_errors) begin
      $display("stopped at cycle %0d after %0d errors", cycle, tb_pkg::errors);
      stopped  = 1;
      finished = 1;
    end
  endfunction

  initial begin
    if (!$value$plusargs("name=%s", name)) begin
      name = "unnamed";
    end
    tb_pkg::test_name = name;
    if (!$value$plusargs("build=%s", build)) begin
      setup_fail("no +build=<dir>");
    end
    void'($value$plusargs("max_errors=%d", tb_pkg::max_errors));
    void'($value$plusargs("watchdog=%d", drain_max));
    x_checks = $test$plusargs("x_checks");
    skip_latency = $test$plusargs("skip_latency");

    read_mode();
    read_exp();
    read_bursts();
    read_apb();
    if (overrun_mode && counters_cleared) begin
      setup_fail("overrun mode needs counters that are not cleared through CTRL");
    end
    overrun_reset();
    stim_fd = open_read("stim.txt");
    out_fd  = $fopen({build, "/out.txt"}, "w");
    push_fd = $fopen({build, "/push.txt"}, "w");
    if (out_fd == 0 || push_fd == 0) begin
      setup_fail("cannot write out.txt or push.txt");
    end
    $display("tb: %s, %0d expected beats in %0d segments, %0d apb operations, overrun mode %0b",
             name, exp_data.size(), seg_first.size() - 1, apb.ops.size(), overrun_mode);

    drive_stim();
    apb_drive(0);
    while (!finished) begin
      @(posedge clk);
      edge_work();
      cycle++;
    end

    if (out_done && !stopped) begin
      check_throughput();
    end
    if (!stopped) begin
      check_latency();
    end
    $fclose(out_fd);
    $fclose(push_fd);

    if (tb_pkg::errors == 0 && tb_pkg::checks > 0) begin
      $display("PASS %s checks=%0d", name, tb_pkg::checks);
      $finish;
    end else begin
      if (tb_pkg::errors == 0) begin
        $display("FAIL %s nothing was compared", name);
      end else begin
        $display("FAIL %s errors=%0d checks=%0d first: %s", name, tb_pkg::errors, tb_pkg::checks,
                 tb_pkg::first_error);
      end
      $fatal(1, "test failed");
    end
  end

endmodule
