// ri_log: error and message counter shared by every environment class. A test's final
// RESULT line is taken from here: PASS only when no error was reported.
class ri_log;
  static int    n_err;
  static int    n_warn;
  static string first_err = "";
  static int    max_print = 20;

  static function void error(string msg);
    n_err++;
    if (first_err == "") first_err = msg;
    if (n_err <= max_print) $display("[%0t] ERROR: %s", $time, msg);
  endfunction

  static function void warn(string msg);
    n_warn++;
    $display("[%0t] WARNING: %s", $time, msg);
  endfunction

  static function void info(string msg);
    $display("[%0t] %s", $time, msg);
  endfunction

  // Prints the final line and ends the simulation.
  static function void finish();
    if (n_err == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL %0d errors, first: %s", n_err, first_err);
    $finish;
  endfunction
endclass
