// ita_ctrl_phase_go_while_busy: phase "go while busy" of the control testbench.
// Go while busy: with a core clock ten times slower, a silent-table access outlives the
// control-side timeout; a second go is then answered SLVERR and ignored as a whole.
class ita_ctrl_phase_go_while_busy extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "go while busy";
  endfunction

  task automatic run();
    logic        [ 1:0] wresp;
    logic        [31:0] d;
    logic        [ 1:0] rresp_v;
    int unsigned        n_before;
    int unsigned        polls;
    // A silent-table request left by an earlier phase is answered first: the access below
    // must reach the bus (an access to an owner with a request outstanding waits for it).
    if (rsp.silent_pending) begin
      rsp.silent_release = 1'b1;
      while (rsp.silent_pending) @(negedge vif.core_clk);
    end
    vif.core_half_ps = CORE_HALF_PS * 10;
    repeat (20) @(negedge vif.ctrl_clk);
    env.wr_model(A_TBL_INDEX, 24'h7, 4'hF, "go while busy");
    n_before = rsp.req_log.size();
    drv.random_knobs();
    drv.k_resp_limit = CTRL_TIMEOUT + 64;
    drv.write(A_TBL_CMD, env.cmd_word(SILENT_TABLE, TBL_OP_READ, 1'b1), 4'hF, wresp);
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("slow core: go response %0d, expected SLVERR", wresp));
    if (drv.last_b_cycles + 8 < CTRL_TIMEOUT || drv.last_b_cycles > CTRL_TIMEOUT + 64)
      ita_ub::fail($sformatf(
                   "slow core: go answered after %0d control cycles, control timeout %0d",
                   drv.last_b_cycles,
                   CTRL_TIMEOUT
                   ));
    if (rsp.req_log.size() != n_before + 1) ita_ub::fail("slow core: no table request");
    m.m_tbl          = SILENT_TABLE;
    m.m_op           = TBL_OP_READ;
    m.m_busy         = 1'b1;
    m.m_done         = 1'b0;
    m.m_rdata_known  = 1'b0;
    m.m_result_known = 1'b0;
    env.check_busy("go while busy: status");
    env.rd_check(A_TBL_CMD, "go while busy: command");
    // The second go (other table and op) is answered SLVERR and changes nothing.
    n_before = rsp.req_log.size();
    env.wr(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_WRITE, 1'b1), 4'hF, SLVERR, "go while busy");
    env.rd_check(A_TBL_CMD, "go while busy: command kept");
    env.check_busy("go while busy: still busy");
    if (rsp.req_log.size() != n_before) ita_ub::fail("go while busy reached the table bus");
    // Wait for the engine's own timeout.
    polls = 0;
    do begin
      repeat (200) @(negedge vif.ctrl_clk);
      env.rd(A_TBL_STATUS, d, rresp_v);
      polls++;
    end while (d[0] && polls < 200);
    m.table_timed_out(SILENT_TABLE, TBL_OP_READ);
    env.rd_check(A_TBL_STATUS, "go while busy: timed out");
    env.rd_check(A_TBL_RDATA0, "go while busy: timed out");
    env.rd_check(A_TBL_RESULT_INDEX, "go while busy: timed out");
    env.rd_check(A_IRQ_RAW, "go while busy: timed out");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "go while busy: clear");
    vif.core_half_ps = CORE_HALF_PS;
    repeat (20) @(negedge vif.ctrl_clk);
    env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h8, env.rand128(), TBL_OK, "after go while busy");
  endtask
endclass
