module tb;
  import bcr_pkg::*;
  import bcr_tr_pkg::*;

  localparam int WATCHDOG_MARGIN = 100;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // unit
  logic                        valid;
  beat_t                       beat;
  tr_side_t                    side;
  logic                        m_tvalid;
  logic       [    BEAT_W-1:0] m_tdata;
  logic       [TUSER_IN_W-1:0] m_tuser;
  logic                        m_tlast;
  logic                        srec_valid;
  logic       [ TR_SREC_W-1:0] srec;
  logic                        erec_valid;
  logic       [ TR_EREC_W-1:0] erec;
  tr_events_t                  events;

  bcr_tr_egress u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_valid     (valid),
      .i_beat      (beat),
      .i_side      (side),
      .o_m_tvalid  (m_tvalid),
      .o_m_tdata   (m_tdata),
      .o_m_tuser   (m_tuser),
      .o_m_tlast   (m_tlast),
      .o_srec_valid(srec_valid),
      .o_srec      (srec),
      .o_erec_valid(erec_valid),
      .o_erec      (erec),
      .o_events    (events)
  );

  string name;
  string build;
  int    fd;
  int    cycle;
  int    checks;
  int    errors;
  int    watchdog;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (watchdog > 0 && cycle > watchdog) begin
      $display("FAIL %s watchdog at cycle %0d", name, cycle);
      $finish;
    end
  end

  function automatic void check(input logic ok, input string message);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) begin
        $display("FAIL %s cycle %0d: %s", name, cycle, message);
      end
    end
  endfunction

  task automatic run();
    int lanes;
    int srec_bits;
    int erec_bits;
    int ncycles;
    int code;
    logic in_rst_n;
    logic in_valid;
    logic in_first;
    logic in_last;
    logic [31:0] in_lanes;
    logic [31:0] in_src;
    tr_srec_t in_srec;
    tr_erec_t in_erec;
    beat_t in_beat;
    int chk;
    int want_tvalid;
    logic [BEAT_W-1:0] want_tdata;
    logic [TUSER_IN_W-1:0] want_tuser;
    int want_tlast;
    int want_sv;
    logic [TR_SREC_W-1:0] want_srec;
    int want_ev;
    logic [TR_EREC_W-1:0] want_erec;
    logic [31:0] want_events;

    code = $fscanf(fd, "%d %d %d %d\n", lanes, srec_bits, erec_bits, ncycles);
    if (code != 4 || lanes != LANES || srec_bits != $bits(
            tr_srec_t
        ) || erec_bits != $bits(
            tr_erec_t
        )) begin
      $display("FAIL %s vectors for LANES %0d records %0d %0d, build has %0d %0d %0d", name, lanes,
               srec_bits, erec_bits, LANES, $bits(tr_srec_t), $bits(tr_erec_t));
      $finish;
    end
    watchdog = cycle + ncycles + WATCHDOG_MARGIN;

    for (int step = 0; step < ncycles; step++) begin
      code = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %d %d %h %h %d %d %h %d %h %h\n",
          in_rst_n,
          in_valid,
          in_first,
          in_last,
          in_lanes,
          in_src,
          in_srec,
          in_erec,
          in_beat,
          chk,
          want_tvalid,
          want_tdata,
          want_tuser,
          want_tlast,
          want_sv,
          want_srec,
          want_ev,
          want_erec,
          want_events
      );
      if (code != 19) begin
        $display("FAIL %s vector line %0d unreadable", name, step + 2);
        $finish;
      end

      // inputs a tenth of a cycle after the edge, outputs checked shortly before the next
      rst_n = in_rst_n;
      valid = in_valid;
      beat = in_beat;
      side.first = in_first;
      side.last = in_last;
      side.lanes = LANE_CNT_W'(in_lanes);
      side.src = SRC_W'(in_src);
      side.srec = in_srec;
      side.erec = in_erec;
      #7;

      if (chk != 0) begin
        check(m_tvalid === want_tvalid[0], $sformatf(
              "tvalid %b, expected %0d", m_tvalid, want_tvalid));
        check(m_tdata === want_tdata, "tdata differs");
        check(m_tuser === want_tuser, $sformatf("tuser %h, expected %h", m_tuser, want_tuser));
        check(m_tlast === want_tlast[0], $sformatf("tlast %b, expected %0d", m_tlast, want_tlast));
        check(srec_valid === want_sv[0], $sformatf(
              "srec_valid %b, expected %0d", srec_valid, want_sv));
        check(srec === want_srec, $sformatf("srec %h, expected %h", srec, want_srec));
        check(erec_valid === want_ev[0], $sformatf(
              "erec_valid %b, expected %0d", erec_valid, want_ev));
        check(erec === want_erec, $sformatf("erec %h, expected %h", erec, want_erec));
        check(events === tr_events_t'(want_events), $sformatf(
              "events %h, expected %h", events, want_events));
      end
      @(posedge clk);
      #1;
    end
  endtask

  initial begin
    cycle = 0;
    checks = 0;
    errors = 0;
    watchdog = 0;
    rst_n = 1'b0;
    valid = 1'b0;
    beat = '0;
    side = '0;
    if (!$value$plusargs("name=%s", name)) begin
      name = "egress";
    end
    if (!$value$plusargs("build=%s", build)) begin
      build = ".";
    end
    fd = $fopen({build, "/vectors.txt"}, "r");
    if (fd == 0) begin
      $display("FAIL %s cannot open %s/vectors.txt", name, build);
      $finish;
    end
    @(posedge clk);
    #1;
    run();
    $fclose(fd);
    if (checks == 0) begin
      $display("FAIL %s nothing checked", name);
    end else if (errors > 0) begin
      $display("FAIL %s %0d errors in %0d checks", name, errors, checks);
    end else begin
      $display("PASS %s checks=%0d", name, checks);
    end
    $finish;
  end

endmodule
