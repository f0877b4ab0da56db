class gq_log;
  static virtual gq_tb_if vif;
  static int errors;
  static int notes;
  static int error_limit = 40;
  static bit verbose;

  static function longint now();
    return vif == null ? 0 : vif.cycle;
  endfunction

  static function void error(string message);
    errors++;
    if (errors <= error_limit) $display("ERROR cycle %0d: %s", now(), message);
    else if (errors == error_limit + 1)
      $display("ERROR cycle %0d: further errors not shown", now());
  endfunction

  static function void info(string message);
    $display("INFO cycle %0d: %s", now(), message);
  endfunction

  // A check that could not decide, kept out of the error count
  static function void note(string message);
    notes++;
    if (verbose || notes <= 20) $display("NOTE cycle %0d: %s", now(), message);
  endfunction

  static function void debug(string message);
    if (verbose) $display("DEBUG cycle %0d: %s", now(), message);
  endfunction

  static function void fatal(string message);
    errors++;
    $display("ERROR cycle %0d: %s", now(), message);
    $fatal(1, message);
  endfunction
endclass
