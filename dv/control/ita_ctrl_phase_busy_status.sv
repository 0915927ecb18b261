// ita_ctrl_phase_busy_status: phase "busy status" of the control testbench.
// A table access with a long answer, and TBL_STATUS read while it runs (busy, not done).
class ita_ctrl_phase_busy_status extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "busy status";
  endfunction

  task automatic run();
    logic        [31:0] d;
    logic        [ 1:0] resp;
    logic        [ 1:0] wresp;
    int unsigned        n_before;
    rsp.k_lat_min = 400;
    rsp.k_lat_max = 600;
    env.wr_model(A_TBL_INDEX, 24'h21, 4'hF, "busy status");
    n_before = rsp.req_log.size();
    drv.random_knobs();
    fork
      drv.write(A_TBL_CMD, env.cmd_word(TBL_COUNTER, TBL_OP_READ, 1'b1), 4'hF, wresp);
      begin
        // Wait for the bus request, then read TBL_STATUS and SCRATCH while the go write waits.
        while (rsp.req_log.size() == n_before) @(negedge vif.ctrl_clk);
        drv.read(A_TBL_STATUS, d, resp);
        if (resp !== OKAY || d[1:0] !== 2'b01)
          ita_ub::fail($sformatf(
                       "TBL_STATUS during an access = %08h (response %0d), expected busy", d, resp
                       ));
        if (rsp.rsp_sent)
          ita_ub::fail("busy status: the table answered before the status read (latency)");
        drv.read(A_SCRATCH, d, resp);
        if (resp !== OKAY || (d !== m.m_scratch && !m.m_stale_scratch))
          ita_ub::fail($sformatf("SCRATCH during an access = %08h, expected %08h", d, m.m_scratch));
      end
    join
    if (wresp !== OKAY) ita_ub::fail($sformatf("busy status: go response %0d", wresp));
    if (!rsp.rsp_sent || rsp.rsp_time >= drv.last_b_valid_time)
      ita_ub::fail("busy status: write response before the table answered");
    m.table_answered(TBL_COUNTER, TBL_OP_READ, rsp.last_rsp);
    env.rd_check(A_TBL_STATUS, "busy status after");
    env.rd_check(A_TBL_RDATA0, "busy status after");
    env.rd_check(A_TBL_RDATA0 + 16'd4, "busy status after");
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 30;
  endtask
endclass
