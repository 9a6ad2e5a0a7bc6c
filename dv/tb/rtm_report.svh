// Check counters and messages

class rtm_report;
  static int unsigned passed = 0;
  static int unsigned failed = 0;
  static bit verbose = 0;

  // Count one check and print failures
  static function void check(bit ok, string what);
    if (ok) begin
      passed++;
      if (verbose) $display("[%0t] PASS %s", $time, what);
    end else begin
      failed++;
      $display("[%0t] FAIL %s", $time, what);
      $fflush();
    end
  endfunction

  static function void check_eq(logic [63:0] seen, logic [63:0] expected, string what);
    check(seen === expected, $sformatf("%s: seen 0x%0h, expected 0x%0h", what, seen, expected));
  endfunction

  static function void fail(string what);
    check(0, what);
  endfunction

  static function void note(string what);
    $display("[%0t] %s", $time, what);
    $fflush();
  endfunction

  // Print the closing line; a run that checked nothing fails
  static function bit summary();
    if (passed == 0 && failed == 0) begin
      $display("[%0t] FAIL the test made no check", $time);
      failed = 1;
    end
    $display("%0d passed, %0d failed", passed, failed);
    return failed == 0;
  endfunction
endclass
