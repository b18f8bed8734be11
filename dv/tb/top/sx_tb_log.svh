// Error and check counts of one run

class sx_tb_log;
  static int errors;
  static int max_printed = 40;
  static int checks[string];

  static function void error(string msg);
    errors++;
    if (errors <= max_printed) $display("ERROR [%0t] %s", $time, msg);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  // Counts one check of a kind and reports it when it fails
  static function void check(string kind, bit ok, string msg);
    if (checks.exists(kind)) checks[kind]++;
    else checks[kind] = 1;
    if (!ok) error({kind, ": ", msg});
  endfunction

  static function int count(string kind);
    return checks.exists(kind) ? checks[kind] : 0;
  endfunction

  static function void summary();
    foreach (checks[kind]) $display("  checks %-28s %0d", kind, checks[kind]);
    $display("  errors %0d", errors);
  endfunction
endclass
