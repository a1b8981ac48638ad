// =============================================================================
// pmt_tb_log.svh : error counting and reporting
// =============================================================================

class pmt_tb_log;
  static int unsigned errors;
  static int unsigned error_limit = 400;
  static int unsigned repeats[string];

  static int unsigned printed;

  static function void error(string source, string message);
    errors++;
    printed++;
    if (printed <= error_limit) begin
      $display("%t ERROR %s: %s", $time, source, message);
      $fflush();
    end
    if (printed == error_limit) begin
      $display("%t ERROR log: error limit reached, later errors are counted only", $time);
    end
  endfunction

  // For a check that can fail in every cycle: every failure counts, the first
  // three of each message are printed
  static function void error_repeated(string source, string message);
    if (!repeats.exists(message)) repeats[message] = 0;
    repeats[message]++;
    if (repeats[message] <= 3) error(source, message);
    else errors++;
  endfunction

  static function void summary();
    foreach (repeats[message]) begin
      if (repeats[message] > 3) $display("ERROR summary: %0d times: %s", repeats[message], message);
    end
  endfunction

  static function void note(string source, string message);
    $display("%t %s: %s", $time, source, message);
    $fflush();
  endfunction
endclass
