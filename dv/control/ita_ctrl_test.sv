// ita_ctrl_test: the sequence of phases of the control testbench, each on the state the one
// before left: reset values, access types, unmapped addresses, FREE_CELLS, table access, busy
// status, late response, write and read in flight, interrupts, status inputs, snapshot,
// counter freeze, core clock stopped, go while busy, core reset; with +ctrl_phases=new instead
// fast table reads, snapshot window, accesses in flight. Before each phase the status inputs
// of the other units' blocks take new random values (checked wherever a phase reads them). At
// the end it requires that a snapshot and a table response were reached (and both held-ready
// modes, in the first list), and prints the verdict.
class ita_ctrl_test;
  ita_ctrl_env   env;
  ita_ctrl_phase phases    [$];
  bit            new_phases     = 1'b0;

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
    ita_ctrl_phase_fast          p_fast;
    ita_ctrl_phase_window        p_window;
    ita_ctrl_phase_inflight      p_inflight;
    ita_ctrl_phase_fast_miss     p_fast_miss;
    string                       sel;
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
    p_fast          = new(env);
    p_window        = new(env);
    p_inflight      = new(env);
    p_fast_miss     = new(env);
    // +ctrl_phases=new: the fast table reads, the snapshot window and the accesses in flight
    // only (a line of their own in the test list); else the other phases.
    if ($value$plusargs("ctrl_phases=%s", sel) && sel == "new") begin
      new_phases = 1'b1;
      phases.push_back(p_fast);
      phases.push_back(p_window);
      phases.push_back(p_inflight);
      return;
    end
    // +ctrl_phases=miss: the fast reads that end TBL_ERR_MISS or TBL_ERR_FULL.
    if ($value$plusargs("ctrl_phases=%s", sel) && sel == "miss") begin
      new_phases = 1'b1;
      phases.push_back(p_fast_miss);
      return;
    end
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
    $display("table aborts %0d (answered %0d), decoy responses %0d", env.rsp.n_abort,
             env.rsp.n_abort_rsp, env.rsp.n_decoy);
    if (!new_phases && (env.n_b_held == 0 || env.n_r_held == 0))
      ita_ub::fail("a held-ready mode was not reached");
    if ((env.vif.n_snap_go == 0 && phases.size() > 1) || env.rsp.n_rsp == 0)
      ita_ub::fail("no snapshot or no table response in the run");
    ita_ub::verdict();
  endtask
endclass
