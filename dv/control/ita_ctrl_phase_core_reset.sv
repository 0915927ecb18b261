// ita_ctrl_phase_core_reset: phase "core reset" of the control testbench.
// A core reset during a register read, a register write and a table access: SLVERR, the
// registers back to their reset values, and the next accesses work. Then a core reset while
// a timed-out request is outstanding (the silent table's): the reset clears it, so the next
// access sends its request at once and is answered.
class ita_ctrl_phase_core_reset extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "core reset";
  endfunction

  task automatic run();
    logic        [ 1:0] wresp;
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    int unsigned        n_before;
    // Non-reset values first, so that the reset is visible.
    env.wr_model(A_SCRATCH, $urandom, 4'hF, "before core reset");
    env.wr_model(A_PORT_CTRL, 32'h2, 4'hF, "before core reset");
    env.wr_model(A_MISS_POLICY, 32'h1, 4'hF, "before core reset");
    rsp.k_lat_min = 300;
    rsp.k_lat_max = 400;
    n_before      = rsp.req_log.size();
    drv.random_knobs();
    // The go write is answered by the control-side timeout (interfaces chapter, "Clocks and
    // resets").
    drv.k_resp_limit = CTRL_TIMEOUT + 64;
    fork
      drv.write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        while (rsp.req_log.size() == n_before) @(negedge vif.core_clk);
        repeat ($urandom_range(1, 100)) @(negedge vif.core_clk);
        env.core_reset(20 + $urandom_range(40));
      end
    join
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("core reset in a table access: response %0d, expected SLVERR", wresp));
    m.reset();
    m.m_free      = vif.free_cells[14:0];
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 30;
    m.check_outputs("after core reset");
    // A read and a write while the core is held in reset (answered by the control-side
    // timeout, as above).
    drv.k_resp_limit = CTRL_TIMEOUT + 64;
    fork
      env.core_reset(200);
      begin
        repeat (4) @(negedge vif.ctrl_clk);
        fork
          drv.read(A_ID, d, rresp_v);
          drv.write(A_SCRATCH, 32'h5A5A_A5A5, 4'hF, wresp);
        join
      end
    join
    if (rresp_v !== SLVERR || d !== '0)
      ita_ub::fail($sformatf(
                   "read in core reset: response %0d data %08h, expected SLVERR, 0", rresp_v, d));
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("write in core reset: response %0d, expected SLVERR", wresp));
    repeat (50) @(negedge vif.ctrl_clk);
    env.check_all("after core reset");
    env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h3, env.rand128(), TBL_OK, "after core reset");
    env.tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(env.np), env.rand128(), TBL_OK,
                   "after core reset");
    // A timed-out request outstanding, then a core reset.
    env.tbl_access(SILENT_TABLE, TBL_OP_READ, 24'($urandom), env.rand128(), TBL_ERR_TIMEOUT,
                   "timeout before core reset");
    if (!rsp.silent_pending) ita_ub::fail("timeout before core reset: no silent request pending");
    env.core_reset(20 + $urandom_range(40));
    m.reset();
    m.m_free = vif.free_cells[14:0];
    repeat (50) @(negedge vif.ctrl_clk);
    if (rsp.silent_pending) ita_ub::fail("core reset: the silent request still pending");
    env.check_all("after core reset with a request outstanding");
    env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h4, env.rand128(), TBL_OK,
                   "after core reset with a request outstanding");
  endtask
endclass
