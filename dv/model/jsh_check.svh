// Error counting shared by the model and the testbench

class jsh_check;
  static int errors = 0;
  static int max_reports = 20;

  static function void fail(string text);
    errors++;
    if (errors <= max_reports) $error("%s", text);
    else if (errors == max_reports + 1) $error("further errors are counted but not printed");
  endfunction

  // Ends the run at once, for faults after which nothing further can be checked
  static function void fatal(string text);
    fail(text);
    $display("FAIL: %0d errors", errors);
    $finish;
  endfunction

  static function void expect_equal(longint unsigned seen, longint unsigned want, string what);
    if (seen != want) fail($sformatf("%s is 0x%0h, expected 0x%0h", what, seen, want));
  endfunction
endclass
