// ita_test_base: what every top-level test shares: a name, the environment, the start-up
// sequence (reset, agents running), a cycle watchdog that ends a test that runs past its
// budget, and the final verdict: exactly one line "PASS <name>" or "FAIL <name>: <reason>"
// (non-zero exit). A test derives from it and implements body(); it sets required checks that
// must have run (a check that could not run is a failure).
class ita_test_base;
  string name;
  ita_env env;
  longint unsigned max_core_cycles = 3000000;
  string missing_checks[$];
  string results[$];  // "<figure> <value> <unit> target <t> <PASS|FAIL>" lines

  function new(string name, ita_env env);
    this.name         = name;
    this.env          = env;
    ita_log::run_name = name;
    void'($value$plusargs("max_errors=%d", ita_log::max_errors));
  endfunction

  virtual task body();
    ita_log::error("test has no body");
  endtask

  // A figure for make perf; a figure that could not be measured is passed with ok = 0 and the
  // reason as its value text.
  function void figure(string fig, string value, string unit_s, string target, bit ok);
    string line;
    line =
        $sformatf("FIGURE %s %s %s target %s %s", fig, value, unit_s, target, ok ? "PASS" : "FAIL");
    results.push_back(line);
    $display("%s", line);
    if (!ok) ita_log::error($sformatf("%s %s %s misses its target %s", fig, value, unit_s, target));
  endfunction

  // The admission checker (ita_adm_check) must have judged outcomes, and refusals by the cell
  // rule or for copy descriptors where the test expects them (a check that saw nothing fails).
  function void require_adm_checks(bit refusals, bit desc_refusals);
    ita_log::info($sformatf(
                  {
                    "admission outcomes judged: %0d (%0d kept, %0d refused, ",
                    "%0d refused for descriptors, %0d in the slack), %0d not judged"
                  },
                  ita_probe::n_adm_checked,
                  ita_probe::n_adm_kept,
                  ita_probe::n_adm_refused,
                  ita_probe::n_adm_desc_refused,
                  ita_probe::n_adm_slack,
                  ita_probe::n_adm_skipped
                  ));
    if (ita_probe::n_adm_checked == 0) ita_log::error("admission check did not run: no outcome");
    if (refusals && ita_probe::n_adm_refused == 0)
      ita_log::error("admission check did not run: no refusal by the cell rule judged");
    if (desc_refusals && ita_probe::n_adm_desc_refused == 0)
      ita_log::error("admission check did not run: no descriptor refusal judged");
  endfunction

  // Waits n core-clock periods (a time delay: cheaper than waiting on clock edges).
  task automatic cycles(longint unsigned n);
    #(n * 1600ps);
  endtask

  task automatic watchdog();
    longint unsigned n;
    n = 0;
    while (n < max_core_cycles) begin
      #(1000 * 1600ps);
      n += 1000;
    end
    finish($sformatf("watchdog: test still running after %0d core cycles", max_core_cycles));
  endtask

  task automatic run();
    fork
      watchdog();
    join_none
    env.ctl.core_run = 1'b1;
    env.run();
    env.apply_reset();
    repeat (50) @(posedge env.ctl.ctrl_clk);
    body();
    // The leak check at the end of every test (a test that leaves cells held on purpose says
    // why in env.leak_check_reason, and checks what it holds itself).
    if (env.leak_check_reason == "") ita_drain_check::check(env.regs, env.cfg, "end of test");
    else ita_log::info($sformatf("leak check at the end not run: %s", env.leak_check_reason));
    finish("");
  endtask

  function void finish(string forced);
    if (forced != "") begin
      ita_log::error(forced);
      ita_log::info($sformatf("leak check at the end not run: %s", forced));
    end
    // The ingress ports' checker (ita_ingress_words_check): what it saw.
    ita_log::info($sformatf(
                  "ingress ports: %0d frames checked, %0d overflow drops checked",
                  ita_probe::n_port_frames_checked,
                  ita_probe::n_overflow_checked
                  ));
    // The admission checker (ita_adm_check): what it judged.
    ita_log::info($sformatf(
                  "admission: %0d outcomes judged, %0d refusals, %0d descriptor refusals",
                  ita_probe::n_adm_checked,
                  ita_probe::n_adm_refused,
                  ita_probe::n_adm_desc_refused
                  ));
    foreach (missing_checks[i])
    ita_log::error($sformatf("check did not run: %s", missing_checks[i]));
    // Every packet the parser took is checked against the model (ita_env::check_bus_pkt).
    if (ita_probe::n_bus_sops > 0 && env.n_bus_checked == 0) begin
      ita_log::error("check did not run: no parse result or decision was compared with the model");
    end
    if (ita_probe::n_bus_errors > 0) begin
      ita_log::error($sformatf(
                     "%0d bus words, results or decisions out of order at the parser or resolver",
                     ita_probe::n_bus_errors
                     ));
    end
    if (ita_log::n_errors == 0) begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %s (%0d errors)", name, ita_log::first_error, ita_log::n_errors);
      ita_tb_exit(1);
    end
  endfunction
endclass
