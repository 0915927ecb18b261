// ita_cc_tb_pkg: shared reporting class of the common-cell testbenches.
// ita_tb_report counts checks and errors and ends a test with exactly one result line,
// "PASS <name>" or "FAIL <name>: <first error>", exiting non-zero on failure. The name comes
// from +test_name=<name> (set by the test runner) or the testbench's default. A test in which
// no check ran fails. Each testbench also calls watchdog() with its cycle budget.
package ita_cc_tb_pkg;

  class ita_tb_report;
    string       name;
    int unsigned checks;
    int unsigned errors;
    string       first_error;
    bit          done;

    function new(string default_name);
      if (!$value$plusargs("test_name=%s", name)) begin
        name = default_name;
      end
      checks      = 0;
      errors      = 0;
      first_error = "";
      done        = 1'b0;
    endfunction

    // Records one check; prints the first few failures with the simulation time.
    function void check(bit ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (errors == 1) begin
          first_error = what;
        end
        if (errors <= 10) begin
          $display("[%0t] ERROR %s", $time, what);
        end
      end
    endfunction

    function void fail(string what);
      check(1'b0, what);
    endfunction

    // Prints the result line and ends the simulation.
    function void finish();
      if (done) begin
        return;
      end
      done = 1'b1;
      if (errors == 0 && checks == 0) begin
        fail("no check ran");
      end
      if (errors == 0) begin
        $display("PASS %s", name);
        $finish;
      end else begin
        $display("FAIL %s: %s (%0d errors in %0d checks)", name, first_error, errors, checks);
        $fatal(1);
      end
    endfunction
  endclass

endpackage
