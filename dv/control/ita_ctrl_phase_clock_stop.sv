// ita_ctrl_phase_clock_stop: phase "core clock stopped" of the control testbench.
// The core clock stops during a read and a write in flight: both end with SLVERR from the
// control side after its timeout; then a table access stopped after its request; then the
// clock runs again and the next accesses work.
class ita_ctrl_phase_clock_stop extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "core clock stopped";
  endfunction

  task automatic run();
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    logic        [ 1:0] wresp;
    logic        [31:0] old_scratch;
    logic        [31:0] new_scratch;
    int unsigned        n_before;
    old_scratch = m.m_scratch;
    new_scratch = $urandom;
    drv.random_knobs();
    drv.k_resp_limit = CTRL_TIMEOUT + 64;
    fork
      drv.write(A_SCRATCH, new_scratch, 4'hF, wresp);
      drv.read(A_ID, d, rresp_v);
      begin
        // Stop the clock while both requests are on their way.
        repeat ($urandom_range(1, 4)) @(negedge vif.ctrl_clk);
        vif.core_run = 1'b0;
      end
    join
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("clock stop: write response %0d, expected SLVERR", wresp));
    if (rresp_v !== SLVERR || d !== '0)
      ita_ub::fail($sformatf(
                   "clock stop: read response %0d data %08h, expected SLVERR, 0", rresp_v, d));
    if (drv.last_r_cycles + 8 < CTRL_TIMEOUT || drv.last_r_cycles > CTRL_TIMEOUT + 64)
      ita_ub::fail($sformatf(
                   "clock stop: read answered after %0d control cycles, timeout %0d",
                   drv.last_r_cycles,
                   CTRL_TIMEOUT
                   ));
    // The write may still take effect when the clock runs again.
    m.m_scratch_alt   = new_scratch;
    m.m_stale_scratch = 1'b1;
    repeat (20) @(negedge vif.ctrl_clk);
    vif.core_run = 1'b1;
    // A read and a write issued as the clock runs again: the late responses of the stopped
    // accesses (OKAY, ID) come back first and must not be taken for theirs.
    drv.random_knobs();
    fork
      drv.read(A_CFG_BUFFER, d, rresp_v);
      drv.write(A_PORT_CTRL + 16'(16 * env.na), $urandom, 4'hF, wresp);
    join
    if (rresp_v !== OKAY || d !== env.cfg.buffer_bytes)
      ita_ub::fail($sformatf("after clock stop: CFG_BUFFER read %08h response %0d", d, rresp_v));
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("after clock stop: unmapped write response %0d, expected SLVERR", wresp
                   ));
    repeat (50) @(negedge vif.ctrl_clk);
    env.rd_check(A_ID, "after clock stop");
    env.rd_check(A_SCRATCH, "after clock stop");
    env.wr_model(A_SCRATCH, $urandom, 4'hF, "after clock stop");
    env.rd_check(A_SCRATCH, "after clock stop");
    // A table access whose clock stops after its request went out.
    rsp.k_lat_min = 20;
    rsp.k_lat_max = 40;
    env.wr_model(A_TBL_INDEX, 24'h42, 4'hF, "clock stop table");
    n_before = rsp.req_log.size();
    drv.random_knobs();
    drv.k_resp_limit = CTRL_TIMEOUT + 64;
    fork
      drv.write(A_TBL_CMD, env.cmd_word(TBL_COUNTER, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        while (rsp.req_log.size() == n_before) @(negedge vif.core_clk);
        vif.core_run = 1'b0;
      end
    join
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("clock stop in a table access: response %0d, expected SLVERR", wresp));
    vif.core_run = 1'b1;
    // The engine completes with the owner's answer once the clock runs; that response is late.
    while (!rsp.rsp_sent) @(negedge vif.ctrl_clk);
    repeat (50) @(negedge vif.ctrl_clk);
    m.table_answered(TBL_COUNTER, TBL_OP_READ, rsp.last_rsp);
    env.rd_check(A_TBL_STATUS, "after clock stop in a table access");
    env.rd_check(A_TBL_RDATA0, "after clock stop in a table access");
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 30;
    env.tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'd0, env.rand128(), -1,
                   "table access after clock stop");
    env.check_all("after clock stop");
  endtask
endclass
