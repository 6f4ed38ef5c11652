module tb;
  import bcr_pkg::*;

  localparam int WATCHDOG_CYCLES = 200000;
  localparam int LAT_MAX = 32;
  localparam int FILL_W = 128;

  typedef struct {
    pipe_side_t side;
    int         cycle;
  } sent_t;

  logic                    clk;
  logic                    rst_n;
  logic       [   L_W-1:0] cpe_l;
  logic                    in_valid;
  beat_t                   in_data;
  pipe_side_t              in_side;
  logic                    out_valid;
  beat_t                   out_data;
  pipe_side_t              out_side;
  logic                    ev_slips_valid;
  logic       [SLIP_W-1:0] ev_slips;

  bcr_cpe u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_cpe_l         (cpe_l),
      .i_valid         (in_valid),
      .i_data          (in_data),
      .i_side          (in_side),
      .o_valid         (out_valid),
      .o_data          (out_data),
      .o_side          (out_side),
      .o_ev_slips_valid(ev_slips_valid),
      .o_ev_slips      (ev_slips)
  );

  string name;
  string build;
  int    stim_fd;
  int    expect_fd;
  int    checks;
  int    errors;
  int    cycle;
  int    latency;
  int    beats_out;
  int    bursts_out;
  int    slips_total;
  bit    stim_done;
  sent_t sent_queue[$];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic void fail(input string message);
    $error("FAIL %s %s", name, message);
    errors++;
  endfunction

  function automatic void open_files();
    string tag;
    int    lanes;
    stim_fd   = $fopen({build, "/cpe_stim.txt"}, "r");
    expect_fd = $fopen({build, "/cpe_expect.txt"}, "r");
    if (stim_fd == 0 || expect_fd == 0) begin
      $error("FAIL %s cannot open the vectors in %s", name, build);
      $fatal(1);
    end
    if ($fscanf(stim_fd, "%s %d\n", tag, lanes) != 2 || lanes != LANES) begin
      $error("FAIL %s stimulus is for %0d lanes, the build has %0d", name, lanes, LANES);
      $fatal(1);
    end
    if ($fscanf(expect_fd, "%s %d\n", tag, lanes) != 2 || lanes != LANES) begin
      $error("FAIL %s expected output is for %0d lanes, the build has %0d", name, lanes, LANES);
      $fatal(1);
    end
  endfunction

  // one stimulus line per cycle
  task automatic drive_cycle();
    int                     valid;
    int                     l_value;
    int                     first;
    int                     last;
    logic  [LANE_CNT_W-1:0] lanes;
    logic  [    FILL_W-1:0] fill;
    logic  [    BEAT_W-1:0] data;
    sent_t                  sent;
    @(negedge clk);
    if (stim_done || $fscanf(
            stim_fd, "%d %d %d %d %h %h %h\n", valid, l_value, first, last, lanes, fill, data
        ) != 7) begin
      stim_done = 1'b1;
      in_valid  = 1'b0;
      return;
    end
    in_valid           = (valid != 0);
    cpe_l              = L_W'(l_value);
    in_data            = beat_t'(data);
    in_side            = pipe_side_t'(fill[$bits(pipe_side_t)-1:0]);
    in_side.side.first = 1'(first);
    in_side.side.last  = 1'(last);
    in_side.side.lanes = lanes;
    if (in_valid) begin
      sent.side  = in_side;
      sent.cycle = cycle;
      sent_queue.push_back(sent);
    end
  endtask

  // every output beat against the model
  task automatic check_output();
    sent_t                   sent;
    pipe_side_t              expected_side;
    int                      slips;
    logic       [BEAT_W-1:0] data;
    beat_t                   expected;
    if (sent_queue.size() == 0 || $fscanf(expect_fd, "%d %h\n", slips, data) != 2) begin
      fail($sformatf("output beat with nothing expected at cycle %0d", cycle));
      return;
    end
    sent     = sent_queue.pop_front();
    expected = beat_t'(data);
    beats_out++;
    if (latency < 0) begin
      latency = cycle - sent.cycle;
    end
    if (cycle - sent.cycle != latency || latency > LAT_MAX) begin
      fail($sformatf("latency %0d, first beat had %0d", cycle - sent.cycle, latency));
    end
    expected_side = sent.side;
    if (sent.side.side.last) begin
      expected_side.rec.slips = SLIP_W'(slips);
      bursts_out++;
      slips_total += slips;
    end
    checks++;
    if (out_side != expected_side) begin
      fail($sformatf(
           "sideband of beat %0d: got %h expected %h", beats_out - 1, out_side, expected_side));
    end
    checks++;
    if (ev_slips_valid != sent.side.side.last ||
        (sent.side.side.last && ev_slips != SLIP_W'(slips))) begin
      fail($sformatf(
           "slip event of beat %0d: valid %b count %0d, expected %b %0d",
           beats_out - 1,
           ev_slips_valid,
           ev_slips,
           sent.side.side.last,
           slips
           ));
    end
    for (int lane = 0; lane < LANES; lane++) begin
      checks += 2;
      if (out_data.x[lane] != expected.x[lane] || out_data.y[lane] != expected.y[lane]) begin
        fail($sformatf(
             "beat %0d lane %0d: got x %h y %h expected x %h y %h",
             beats_out - 1,
             lane,
             out_data.x[lane],
             out_data.y[lane],
             expected.x[lane],
             expected.y[lane]
             ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid) begin
        check_output();
      end else if (ev_slips_valid) begin
        fail($sformatf("slip event without an output beat at cycle %0d", cycle));
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $error("FAIL %s watchdog at cycle %0d", name, cycle);
      $fatal(1);
    end
  end

  initial begin
    if (!$value$plusargs("name=%s", name)) name = "cpe";
    if (!$value$plusargs("build=%s", build)) build = ".";
    cycle       = 0;
    checks      = 0;
    errors      = 0;
    latency     = -1;
    beats_out   = 0;
    bursts_out  = 0;
    slips_total = 0;
    stim_done   = 1'b0;
    rst_n       = 1'b0;
    in_valid    = 1'b0;
    in_data     = '0;
    in_side     = '0;
    cpe_l       = L_W'(L_RESET);
    open_files();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    while (!stim_done) begin
      drive_cycle();
    end
    repeat (LAT_MAX + 4) @(negedge clk);
    finish_test();
  end

  task automatic finish_test();
    int                slips;
    logic [BEAT_W-1:0] data;
    if (sent_queue.size() != 0) begin
      fail($sformatf("%0d beats never left", sent_queue.size()));
    end
    if ($fscanf(expect_fd, "%d %h\n", slips, data) == 2) begin
      fail("expected beats left over");
    end
    if (errors == 0 && checks > 0 && beats_out > 0) begin
      $display("PASS %s checks=%0d beats=%0d bursts=%0d slips=%0d latency=%0d", name, checks,
               beats_out, bursts_out, slips_total, latency);
    end else begin
      $display("FAIL %s errors=%0d checks=%0d", name, errors, checks);
      $fatal(1);
    end
    $finish;
  endtask

endmodule
