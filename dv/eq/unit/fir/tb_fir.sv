module tb;
  import bcr_pkg::*;
  import bcr_eq_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int RESET_CYCLES = 5;

  logic                        clk;
  logic                        rst_n;
  logic                        dl_valid;
  beat_t                       dl_data;
  eq_side_t                    dl_side;
  logic                        set_valid;
  tap_set_t                    set_taps;
  eq_record_t                  set_rec;
  logic                        m_tvalid;
  logic       [    BEAT_W-1:0] m_tdata;
  logic       [TUSER_IN_W-1:0] m_tuser;
  logic                        m_tlast;
  logic                        rec_valid;
  eq_record_t                  rec;

  bcr_eq_fir u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_dl_valid (dl_valid),
      .i_dl_data  (dl_data),
      .i_dl_side  (dl_side),
      .i_set_valid(set_valid),
      .i_set      (set_taps),
      .i_set_rec  (set_rec),
      .o_m_tvalid (m_tvalid),
      .o_m_tdata  (m_tdata),
      .o_m_tuser  (m_tuser),
      .o_m_tlast  (m_tlast),
      .o_rec_valid(rec_valid),
      .o_rec      (rec)
  );

  string name;
  string build;
  int    stim_fd;
  int    expect_fd;
  int    cycles;
  int    now;
  int    checks;
  int    errors;
  int    beats_seen;
  int    bursts_seen;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string message);
    errors++;
    $display("FAIL %s cycle %0d: %s", name, now, message);
  endfunction

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) fail(message);
  endfunction

  function automatic void open_files();
    string tag_lanes;
    string tag_ntaps;
    string tag_cycles;
    int    lanes;
    int    ntaps;
    int    count;
    stim_fd   = $fopen({build, "/fir_stim.txt"}, "r");
    expect_fd = $fopen({build, "/fir_expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $display("FAIL %s cannot open the vectors in %s", name, build);
      $fatal(1);
    end
    count = $fscanf(stim_fd, "%s %d %s %d %s %d\n", tag_lanes, lanes, tag_ntaps, ntaps,
                    tag_cycles, cycles);
    if (count != 6 || lanes != LANES || ntaps != NTAPS) begin
      $display("FAIL %s stimulus is for %0d lanes and %0d taps, the build has %0d and %0d", name,
               lanes, ntaps, LANES, NTAPS);
      $fatal(1);
    end
    count = $fscanf(expect_fd, "%s %d %s %d %s %d\n", tag_lanes, lanes, tag_ntaps, ntaps,
                    tag_cycles, cycles);
    if (count != 6 || lanes != LANES || ntaps != NTAPS) begin
      $display("FAIL %s expected output does not match the build", name);
      $fatal(1);
    end
  endfunction

  // one line of stimulus, driven after the clock edge
  task automatic drive_line();
    logic [63:0] side_word;
    logic [BEAT_W-1:0] data_word;
    logic [SET_W-1:0] set_word;
    logic [EQ_REC_W-1:0] rec_word;
    int valid;
    int set_on;
    if ($fscanf(stim_fd, "%d %h %h %d %h %h\n", valid, side_word, data_word, set_on, set_word,
                rec_word) != 6) begin
      fail("stimulus line not understood");
      $fatal(1);
    end
    dl_valid  = valid[0];
    dl_side   = eq_side_t'(side_word[$bits(eq_side_t)-1:0]);
    dl_data   = beat_t'(data_word);
    set_valid = set_on[0];
    set_taps  = tap_set_t'(set_word);
    set_rec   = eq_record_t'(rec_word[$bits(eq_record_t)-1:0]);
  endtask

  // outputs of this cycle against the model
  task automatic compare_line();
    logic [31:0] tuser_word;
    logic [EQ_REC_W-1:0] rec_word;
    logic [BEAT_W-1:0] data_word;
    int valid;
    int last;
    int rec_on;
    if ($fscanf(expect_fd, "%d %h %d %d %h %h\n", valid, tuser_word, last, rec_on, rec_word,
                data_word) != 6) begin
      fail("expected line not understood");
      $fatal(1);
    end
    check(m_tvalid == valid[0], $sformatf("tvalid %0d, expected %0d", m_tvalid, valid));
    check(m_tlast == last[0], $sformatf("tlast %0d, expected %0d", m_tlast, last));
    check(m_tuser == tuser_word[TUSER_IN_W-1:0], $sformatf(
          "tuser %h, expected %h", m_tuser, tuser_word[TUSER_IN_W-1:0]));
    check(rec_valid == rec_on[0], $sformatf("rec_valid %0d, expected %0d", rec_valid, rec_on));
    check(rec == eq_record_t'(rec_word[$bits(eq_record_t)-1:0]), $sformatf(
          "record %h, expected %h", rec, rec_word));
    if (m_tdata !== data_word) begin
      beat_t got;
      beat_t want;
      got  = beat_t'(m_tdata);
      want = beat_t'(data_word);
      for (int lane = 0; lane < LANES; lane++) begin
        if (got.x[lane] !== want.x[lane] || got.y[lane] !== want.y[lane]) begin
          fail($sformatf("lane %0d: x %0d %0d y %0d %0d, expected x %0d %0d y %0d %0d", lane,
                         got.x[lane].i, got.x[lane].q, got.y[lane].i, got.y[lane].q,
                         want.x[lane].i, want.x[lane].q, want.y[lane].i, want.y[lane].q));
          break;
        end
      end
    end
    checks++;
    if (valid[0]) beats_seen++;
    if (rec_on[0]) bursts_seen++;
  endtask

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "fir";
    if (!$value$plusargs("build=%s", build)) build = ".";
    checks = 0;
    errors = 0;
    beats_seen = 0;
    bursts_seen = 0;
    now = -RESET_CYCLES;
    open_files();
    rst_n = 1'b0;
    dl_valid = 1'b0;
    dl_data = '0;
    dl_side = '0;
    set_valid = 1'b0;
    set_taps = '0;
    set_rec = '0;
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      #0.1;
      check(!m_tvalid && !rec_valid && m_tdata == '0, "output active in reset");
      now++;
    end
    rst_n = 1'b1;
    for (now = 0; now < cycles; now++) begin
      drive_line();
      #0.5;
      compare_line();
      @(posedge clk);
      #0.1;
      if (errors > 20) break;
    end
    if (errors == 0 && beats_seen > 0) begin
      $display("PASS %s checks=%0d beats=%0d bursts=%0d", name, checks, beats_seen, bursts_seen);
    end else begin
      $display("FAIL %s %0d errors, %0d beats seen", name, errors, beats_seen);
      $error("FAIL %s", name);
    end
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %s watchdog after %0d cycles", name, WATCHDOG_CYCLES);
    $fatal(1);
  end

endmodule
