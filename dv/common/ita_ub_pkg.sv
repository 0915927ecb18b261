// ita_ub_pkg: the harness shared by the unit testbenches: the verdict line that
// dv/run_tests.sh reads (PASS <name> / FAIL <name>: <reason>, with the exit code), the error
// count, the seed and the simulation time limit. A bench calls ita_ub::start(<module name>)
// first (it takes +test_name=<name> and the seed, +SEED=<n> else +verilator+seed+<n>, else 1,
// and seeds the calling process), ita_ub::fail() for each error (the first max_print are
// printed; +max_errors=<n> ends the run at the n-th: make mutants gives 1, so that a mutant's
// run ends at its first error), ita_ub::finish_fail() to end at once, and ita_ub::verdict() at
// the end; its time limit is ita_ub::time_limit(<time>) in an initial block of its own, its
// cycle watchdog ita_ub::cycle_limit(<cycles>, <limit>, <clock name>) on every edge of the
// bench's clock. The clock generator is the module ita_ub_clock.
package ita_ub_pkg;
  import "DPI-C" function void ita_tb_exit(int code);

  class ita_ub;
    static string       test_name  = "unit_tb";
    static int unsigned errors     = 0;
    static int unsigned max_print  = 25;  // errors printed; the rest are only counted
    static int unsigned max_errors = 0;  // the run ends at this error (0: at none)

    // Takes the verdict name and the seed; returns the seed.
    static function int unsigned start(string default_name);
      int unsigned seed;
      test_name = default_name;
      void'($value$plusargs("test_name=%s", test_name));
      void'($value$plusargs("max_errors=%d", max_errors));
      if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed))
        seed = 1;
      void'($urandom(seed));
      return seed;
    endfunction

    static function void fail(string msg);
      errors++;
      if (errors <= max_print) $display("ERROR %0t: %s", $time, msg);
      if (errors == max_errors) begin
        $display("FAIL %s: %s (error limit of %0d reached)", test_name, msg, max_errors);
        ita_tb_exit(1);
      end
    endfunction

    // Ends the run at once with the FAIL line.
    static function void finish_fail(string msg);
      $display("ERROR %0t: %s", $time, msg);
      $display("FAIL %s: %s (%0d errors before)", test_name, msg, errors);
      ita_tb_exit(1);
    endfunction

    // The verdict line and the exit code: PASS without errors, else FAIL with their count.
    static function void verdict();
      if (errors != 0) begin
        $display("FAIL %s: %0d errors", test_name, errors);
        ita_tb_exit(1);
      end
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    endfunction

    // Cycle watchdog: fails the run when it is still going after limit cycles of a clock
    // (cycles counts them); called on each edge of that clock.
    static function void cycle_limit(longint unsigned cycles, longint unsigned limit, string clock);
      if (cycles > limit)
        finish_fail($sformatf("cycle watchdog: test still running after %0d %s cycles", limit, clock
                    ));
    endfunction

    // Fails the run when it is still going after limit of simulation time.
    static task time_limit(time limit);
      #(limit);
      $display("FAIL %s: simulation time limit", test_name);
      ita_tb_exit(1);
    endtask
  endclass
endpackage
