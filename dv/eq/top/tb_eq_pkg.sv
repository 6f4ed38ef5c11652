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

endpackage
