// ita_ctrl_log: error count and verdict of one run of the control testbench. fail() counts
// an error (the first 40 are printed); finish_fail() ends the run at once with its FAIL line;
// verdict() prints PASS <name> or FAIL <name>: <n> errors and ends the run with its exit code.
class ita_ctrl_log;
  static string test_name = "ita_ctrl_tb";
  static int    errors    = 0;

  static function void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR %0t: %s", $time, msg);
  endfunction

  static function void finish_fail(string msg);
    $display("ERROR %0t: %s", $time, msg);
    $display("FAIL %s: %s (%0d errors before)", test_name, msg, errors);
    ita_tb_exit(1);
  endfunction

  static function void verdict();
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $display("PASS %s", test_name);
    ita_tb_exit(0);
  endfunction
endclass
