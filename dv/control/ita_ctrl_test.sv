// ita_ctrl_test: the sequence of phases of the control testbench, each on the state the one
// before left: reset values, access types, unmapped addresses, FREE_CELLS, table access, busy
// status, late response, write and read in flight, interrupts, status inputs, snapshot,
// counter freeze, core clock stopped, go while busy, core reset; before each phase the status inputs of the other
// units' blocks take new random values (checked wherever a phase reads them). At the end it
// requires that both held-ready modes, a snapshot and a table response were reached, and
// prints the verdict.
class ita_ctrl_test;
  ita_ctrl_env   env;
  ita_ctrl_phase phases[$];

  function new(ita_ctrl_env env);
    ita_ctrl_phase_reset_values  p_reset_values;
    ita_ctrl_phase_access_types  p_access_types;
    ita_ctrl_phase_unmapped      p_unmapped;
    ita_ctrl_phase_free_cells    p_free_cells;
    ita_ctrl_phase_tables        p_tables;
    ita_ctrl_phase_busy_status   p_busy_status;
    ita_ctrl_phase_late_response p_late_response;
    ita_ctrl_phase_concurrent    p_concurrent;
    ita_ctrl_phase_irq           p_irq;
    ita_ctrl_phase_status        p_status;
    ita_ctrl_phase_snapshot      p_snapshot;
    ita_ctrl_phase_freeze        p_freeze;
    ita_ctrl_phase_clock_stop    p_clock_stop;
    ita_ctrl_phase_go_while_busy p_go_while_busy;
    ita_ctrl_phase_core_reset    p_core_reset;
    this.env        = env;
    p_reset_values  = new(env);
    p_access_types  = new(env);
    p_unmapped      = new(env);
    p_free_cells    = new(env);
    p_tables        = new(env);
    p_busy_status   = new(env);
    p_late_response = new(env);
    p_concurrent    = new(env);
    p_irq           = new(env);
    p_status        = new(env);
    p_snapshot      = new(env);
    p_freeze        = new(env);
    p_clock_stop    = new(env);
    p_go_while_busy = new(env);
    p_core_reset    = new(env);
    phases.push_back(p_reset_values);
    phases.push_back(p_access_types);
    phases.push_back(p_unmapped);
    phases.push_back(p_free_cells);
    phases.push_back(p_tables);
    phases.push_back(p_busy_status);
    phases.push_back(p_late_response);
    phases.push_back(p_concurrent);
    phases.push_back(p_irq);
    phases.push_back(p_status);
    phases.push_back(p_snapshot);
    phases.push_back(p_freeze);
    phases.push_back(p_clock_stop);
    phases.push_back(p_go_while_busy);
    phases.push_back(p_core_reset);
  endfunction

  task automatic run();
    env.start();
    foreach (phases[i]) begin
      $display("phase: %s", phases[i].name);
      env.new_status();
      phases[i].run();
    end
    $display("table requests %0d, responses %0d, AXI writes %0d, reads %0d", env.rsp.n_req,
             env.rsp.n_rsp, env.axil.n_b, env.axil.n_r);
    $display("pairs with BREADY held until the read data %0d, RREADY held until B %0d",
             env.n_b_held, env.n_r_held);
    $display("control cycles %0d (cycle watchdog at %0d)", env.axil.cyc, TEST_CYCLES);
    if (env.n_b_held == 0 || env.n_r_held == 0) ita_ub::fail("a held-ready mode was not reached");
    if (env.vif.n_snap_go == 0 || env.rsp.n_rsp == 0)
      ita_ub::fail("no snapshot or no table response in the run");
    ita_ub::verdict();
  endtask
endclass
