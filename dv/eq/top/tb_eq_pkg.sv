package tb_eq_pkg;

  int unsigned errors = 0;
  int unsigned checks = 0;
  string first_error = "";
  string test_name = "";
  int unsigned max_errors = 20;

  function automatic void error(input string msg);
    if (errors == 0) begin
      first_error = msg;
    end
    errors++;
    if (errors <= max_errors) begin
      $display("ERROR %s %s", test_name, msg);
    end
  endfunction

  function automatic void count(input int unsigned n = 1);
    checks += n;
  endfunction

  // lines of the equalizer's vector files, split into words
  typedef struct {
    logic rst_n;
    logic valid;
    logic last;
    logic [bcr_pkg::TUSER_IN_W-1:0] user;
    logic [bcr_pkg::BEAT_W-1:0] data;
  } stim_t;

  typedef struct {
    logic last;
    logic [bcr_pkg::TUSER_IN_W-1:0] user;
    logic [bcr_pkg::BEAT_W-1:0] data;
  } beat_want_t;

  // stim.txt: rst_n tvalid tlast tuser tdata
  function automatic bit read_stim(input string words[$], output stim_t stim);
    logic [tb_common_pkg::HEX_W-1:0] data;
    stim = '{default: '0};
    if (!(words.size() == 5 && tb_common_pkg::is_bit(
            words[0]
        ) && tb_common_pkg::is_bit(
            words[1]
        ) && tb_common_pkg::is_bit(
            words[2]
        ) && tb_common_pkg::is_hex(
            words[3], bcr_pkg::TUSER_IN_W
        ) && tb_common_pkg::is_hex(
            words[4], bcr_pkg::BEAT_W
        ))) begin
      return 0;
    end
    data = tb_common_pkg::hex_value(words[4]);
    stim.rst_n = words[0] == "1";
    stim.valid = words[1] == "1";
    stim.last = words[2] == "1";
    stim.user = bcr_pkg::TUSER_IN_W'(tb_common_pkg::hex_value(words[3]));
    stim.data = data[bcr_pkg::BEAT_W-1:0];
    return 1;
  endfunction

  // exp_out.txt: cycle tlast tuser tdata
  function automatic bit read_out(input string words[$], output beat_want_t beat);
    logic [tb_common_pkg::HEX_W-1:0] data;
    beat = '{default: '0};
    if (!(words.size() == 4 && tb_common_pkg::is_bit(
            words[1]
        ) && tb_common_pkg::is_hex(
            words[2], bcr_pkg::TUSER_IN_W
        ) && tb_common_pkg::is_hex(
            words[3], bcr_pkg::BEAT_W
        ))) begin
      return 0;
    end
    data = tb_common_pkg::hex_value(words[3]);
    beat.last = words[1] == "1";
    beat.user = bcr_pkg::TUSER_IN_W'(tb_common_pkg::hex_value(words[2]));
    beat.data = data[bcr_pkg::BEAT_W-1:0];
    return 1;
  endfunction

  // exp_rec.txt: cycle record
  function automatic bit read_rec(input string words[$],
                                  output logic [bcr_eq_pkg::EQ_REC_W-1:0] record);
    record = '0;
    if (!(words.size() == 2 && tb_common_pkg::is_hex(words[1], bcr_eq_pkg::EQ_REC_W))) begin
      return 0;
    end
    record = bcr_eq_pkg::EQ_REC_W'(tb_common_pkg::hex_value(words[1]));
    return 1;
  endfunction

endpackage
