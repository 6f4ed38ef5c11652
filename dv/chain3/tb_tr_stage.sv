module tb_tr_stage
  import bcr_pkg::*;
  import bcr_tr_pkg::*;
  import tb_common_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_m_tvalid,
    output logic [    BEAT_W-1:0] o_m_tdata,
    output logic [TUSER_IN_W-1:0] o_m_tuser,
    output logic                  o_m_tlast
);

  localparam int ERRORS_SHOWN = 20;

  typedef struct {
    int cycle;
    logic last;
    logic [TUSER_IN_W-1:0] user;
    logic [BEAT_W-1:0] data;
  } out_want_t;

  typedef struct {
    int cycle;
    bit write;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0] strb;
    bit err;
    bit range;
    logic [31:0] a;
    logic [31:0] b;
  } apb_want_t;

  logic s_tvalid = 0;
  tr_beat_t s_tdata = '0;
  logic g_tvalid = 0;
  logic [TR_GRANT_W-1:0] g_tdata = '0;
  logic g_tready;
  logic srec_valid;
  logic [TR_SREC_W-1:0] srec;
  logic erec_valid;
  logic [TR_EREC_W-1:0] erec;
  apb_req_t req = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;
  logic irq;

  bcr_tr_top u_tr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_s_tvalid  (s_tvalid),
      .i_s_tdata   (s_tdata),
      .i_g_tvalid  (g_tvalid),
      .i_g_tdata   (g_tdata),
      .o_g_tready  (g_tready),
      .o_m_tvalid  (o_m_tvalid),
      .o_m_tdata   (o_m_tdata),
      .o_m_tuser   (o_m_tuser),
      .o_m_tlast   (o_m_tlast),
      .o_srec_valid(srec_valid),
      .o_srec      (srec),
      .o_erec_valid(erec_valid),
      .o_erec      (erec),
      .i_psel      (req.psel),
      .i_penable   (req.penable),
      .i_pwrite    (req.pwrite),
      .i_paddr     (req.paddr),
      .i_pwdata    (req.pwdata),
      .i_pstrb     (req.pstrb),
      .i_pprot     (req.pprot),
      .o_pready    (pready),
      .o_prdata    (prdata),
      .o_pslverr   (pslverr),
      .o_irq       (irq)
  );

  string name;
  string build;
  int errors = 0;
  int checks = 0;
  string first_error = "";
  int out_count = 0;
  int rec_count = 0;
  int apb_count = 0;

  int stim_fd;
  int stim_line = 0;
  bit stim_more = 1;
  int ctl_fd;
  int ctl_line = 0;
  bit ctl_more = 1;
  out_want_t outs[$];
  int rec_cycle[2][$];
  logic [TR_SREC_W-1:0] rec_value[2][$];
  apb_want_t apbs[$];
  int apb_next = 0;

  function automatic void error(input int cycle, input string msg);
    if (errors == 0) first_error = $sformatf("timing recovery cycle %0d: %s", cycle, msg);
    errors++;
    if (errors <= ERRORS_SHOWN) $display("ERROR %s tr cycle %0d: %s", name, cycle, msg);
  endfunction

  // vector files, in the model's cycles, which begin with the reset
  function automatic void setup(input string test_name, input string build_dir);
    int fd;
    int line_no;
    string words[$];
    out_want_t o;
    apb_want_t a;
    int kind;
    name = test_name;
    build = build_dir;

    fd = vector_open(name, build, "tr/exp_out.txt");
    line_no = 0;
    while (next_words(fd, line_no, words)) begin
      if (words.size() != 4 || !is_dec(words[0]) || !is_bit(words[1]) || !is_hex(words[2], TUSER_IN_W)
          || !is_hex(words[3], BEAT_W)) begin
        vector_fail(name, $sformatf("tr/exp_out.txt line %0d cannot be read", line_no));
      end
      o.cycle = words[0].atoi();
      o.last = words[1] == "1";
      o.user = TUSER_IN_W'(hex_value(words[2]));
      o.data = BEAT_W'(hex_value(words[3]));
      outs.push_back(o);
    end
    $fclose(fd);

    fd = vector_open(name, build, "tr/exp_rec.txt");
    line_no = 0;
    while (next_words(fd, line_no, words)) begin
      if (words.size() != 3 || !is_dec(words[0]) || !is_bit(words[1]) || !is_hex(words[2], TR_SREC_W)) begin
        vector_fail(name, $sformatf("tr/exp_rec.txt line %0d cannot be read", line_no));
      end
      kind = words[1].atoi();
      rec_cycle[kind].push_back(words[0].atoi());
      rec_value[kind].push_back(TR_SREC_W'(hex_value(words[2])));
    end
    $fclose(fd);

    fd = vector_open(name, build, "tr/apb.txt");
    line_no = 0;
    while (next_words(fd, line_no, words)) begin
      if (words.size() != 9 || !is_dec(words[0]) || !is_bit(words[1]) || !is_hex(words[2], 12)
          || !is_hex(words[3], 32) || !is_hex(words[4], 4) || !is_bit(words[5]) || !is_bit(words[6])
          || !is_hex(words[7], 32) || !is_hex(words[8], 32)) begin
        vector_fail(name, $sformatf("tr/apb.txt line %0d cannot be read", line_no));
      end
      a.cycle = words[0].atoi();
      a.write = words[1] == "1";
      a.addr = 12'(hex_value(words[2]));
      a.data = 32'(hex_value(words[3]));
      a.strb = 4'(hex_value(words[4]));
      a.err = words[5] == "1";
      a.range = words[6] == "1";
      a.a = 32'(hex_value(words[7]));
      a.b = 32'(hex_value(words[8]));
      apbs.push_back(a);
    end
    $fclose(fd);

    stim_fd = vector_open(name, build, "tr/stim.txt");
    ctl_fd = vector_open(name, build, "tr/exp_ctl.txt");
  endfunction

  // inputs of the coming cycle; returns the reset level of its stimulus line, or 1 past the end
  function automatic bit drive(input int cycle);
    string words[$];
    logic [TR_BEAT_W-1:0] beat;
    if (stim_more) stim_more = next_words(stim_fd, stim_line, words);
    if (!stim_more) begin
      s_tvalid <= 1'b0;
      s_tdata <= '0;
      g_tvalid <= 1'b0;
      g_tdata <= '0;
      drive_apb(cycle);
      return 1'b1;
    end
    if (words.size() != 5 || !is_bit(words[0]) || !is_bit(words[1]) || !is_bit(words[2])
        || !is_hex(words[3], TR_GRANT_W) || !is_hex(words[4], TR_BEAT_W)) begin
      vector_fail(name, $sformatf("tr/stim.txt line %0d cannot be read", stim_line));
    end
    s_tvalid <= words[1] == "1";
    // an input beat is twice as wide as the package's hex reader
    beat = '0;
    void'($sscanf(words[4], "%h", beat));
    s_tdata <= beat;
    g_tvalid <= words[2] == "1";
    g_tdata <= TR_GRANT_W'(hex_value(words[3]));
    drive_apb(cycle);
    return words[0] == "1";
  endfunction

  function automatic void drive_apb(input int cycle);
    apb_want_t a;
    apb_req_t next;
    next = '0;
    if (apb_next < apbs.size()) begin
      a = apbs[apb_next];
      if (cycle == a.cycle || cycle == a.cycle + 1) begin
        next.psel = 1'b1;
        next.penable = cycle == a.cycle + 1;
        next.pwrite = a.write;
        next.paddr = a.addr;
        next.pwdata = a.write ? a.data : '0;
        next.pstrb = a.write ? a.strb : '0;
      end
    end
    req <= next;
  endfunction

  // outputs of the cycle that just ended
  function automatic void check(input int cycle);
    string words[$];
    bit checked;
    logic [TR_SREC_W-1:0] want_rec[2];
    bit rec_due[2];
    logic rec_valid[2];
    logic [TR_SREC_W-1:0] rec_seen[2];
    checked = 1;
    if (ctl_more) begin
      ctl_more = next_words(ctl_fd, ctl_line, words);
      if (ctl_more && (words.size() != 3 || !is_bit(words[0]) || !(is_bit(words[1]) || words[1] == "x")
                       || !(is_bit(words[2]) || words[2] == "x"))) begin
        vector_fail(name, $sformatf("tr/exp_ctl.txt line %0d cannot be read", ctl_line));
      end
    end
    if (ctl_more) checked = words[0] == "1";

    // beats and records due this cycle are taken whether or not it is checked
    rec_valid[0] = srec_valid;
    rec_valid[1] = erec_valid;
    rec_seen[0] = srec;
    rec_seen[1] = TR_SREC_W'(erec);
    for (int k = 0; k < 2; k++) begin
      rec_due[k] = rec_cycle[k].size() > 0 && rec_cycle[k][0] == cycle;
      want_rec[k] = '0;
      if (rec_due[k]) begin
        want_rec[k] = rec_value[k][0];
        void'(rec_cycle[k].pop_front());
        void'(rec_value[k].pop_front());
      end
    end
    if (!checked) begin
      if (outs.size() > 0 && outs[0].cycle == cycle) void'(outs.pop_front());
      return;
    end

    if (ctl_more && words[1] != "x") begin
      checks++;
      if (g_tready !== (words[1] == "1")) error(cycle, $sformatf("o_g_tready %b, expected %s", g_tready, words[1]));
    end
    if (ctl_more && words[2] != "x") begin
      checks++;
      if (irq !== (words[2] == "1")) error(cycle, $sformatf("o_irq %b, expected %s", irq, words[2]));
    end

    checks++;
    if (outs.size() > 0 && outs[0].cycle == cycle) begin
      out_want_t o;
      o = outs.pop_front();
      out_count++;
      if (o_m_tvalid !== 1'b1) begin
        error(cycle, "o_m_tvalid low, expected a beat");
      end else begin
        if (o_m_tuser !== o.user) error(cycle, $sformatf("o_m_tuser %h, expected %h", o_m_tuser, o.user));
        if (o_m_tlast !== o.last) error(cycle, $sformatf("o_m_tlast %b, expected %b", o_m_tlast, o.last));
        if (o_m_tdata !== o.data) data_error(cycle, o.data);
      end
    end else if (o_m_tvalid !== 1'b0 || o_m_tdata !== '0 || o_m_tuser !== '0 || o_m_tlast !== 1'b0) begin
      error(cycle, $sformatf("output not idle: tvalid %b tuser %h tlast %b", o_m_tvalid, o_m_tuser,
                             o_m_tlast));
    end

    for (int k = 0; k < 2; k++) begin
      checks++;
      rec_count += int'(rec_due[k]);
      if (rec_valid[k] !== rec_due[k]) begin
        error(cycle, $sformatf("%s record valid %b, expected %b", k ? "end" : "start", rec_valid[k],
                               rec_due[k]));
      end else if (rec_seen[k] !== want_rec[k]) begin
        error(cycle, $sformatf("%s record %h, expected %h", k ? "end" : "start", rec_seen[k], want_rec[k]));
      end
    end

    check_apb(cycle);
  endfunction

  function automatic void data_error(input int cycle, input logic [BEAT_W-1:0] want);
    int first_lane;
    int diffs;
    first_lane = -1;
    diffs = 0;
    for (int lane = 0; lane < 2 * LANES; lane++) begin
      if (o_m_tdata[lane*2*SYM_W+:2*SYM_W] !== want[lane*2*SYM_W+:2*SYM_W]) begin
        if (first_lane < 0) first_lane = lane;
        diffs++;
      end
    end
    error(cycle, $sformatf("o_m_tdata differs in %0d of %0d symbols, first at %s lane %0d: %h, expected %h",
                           diffs, 2 * LANES, first_lane >= LANES ? "Y" : "X", first_lane % LANES,
                           o_m_tdata[first_lane*2*SYM_W+:2*SYM_W], want[first_lane*2*SYM_W+:2*SYM_W]));
  endfunction

  function automatic void check_apb(input int cycle);
    apb_want_t a;
    string what;
    if (apb_next >= apbs.size()) return;
    a = apbs[apb_next];
    if (cycle != a.cycle + 1) return;
    apb_next++;
    apb_count++;
    checks++;
    what = $sformatf("APB %s 0x%03h", a.write ? "write" : "read", a.addr);
    if (pready !== 1'b1) begin
      error(cycle, $sformatf("%s: o_pready low in the access phase", what));
      return;
    end
    if (pslverr !== a.err) error(cycle, $sformatf("%s: o_pslverr %b, expected %b", what, pslverr, a.err));
    if (a.write) return;
    checks++;
    if (a.range) begin
      if ($isunknown(prdata) || prdata < a.a || prdata > a.b) begin
        error(cycle, $sformatf("%s: %0d, expected %0d to %0d", what, prdata, a.a, a.b));
      end
    end else if ($isunknown(prdata & a.b) || (prdata & a.b) !== (a.a & a.b)) begin
      error(cycle, $sformatf("%s: 0x%08h, expected 0x%08h under mask 0x%08h", what, prdata, a.a, a.b));
    end
  endfunction

  function automatic void leftovers();
    if (outs.size() != 0) error(-1, $sformatf("%0d output beats never reached", outs.size()));
    if (rec_cycle[0].size() + rec_cycle[1].size() != 0) error(-1, "records never reached");
    if (apb_next != apbs.size()) error(-1, $sformatf("%0d APB accesses left", apbs.size() - apb_next));
  endfunction

endmodule
