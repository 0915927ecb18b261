// ita_ctrl_phase_late_response: phase "late response" of the control testbench.
// An owner that answers after the table timeout: the access ends with TBL_ERR_TIMEOUT and
// SLVERR, and the late response that follows changes nothing. Then request tracking per owner
// (control unit chapter, "Request tracking per owner"): while the MAC table's timed-out request
// is unanswered, a counter read (another owner) is sent at once and completes before the late
// answer; a MAC access started then waits for the late response (the responder fails a
// request to an owner whose request is unanswered) and returns its own data; a MAC access
// whose own timeout comes before the late response ends with TBL_ERR_TIMEOUT without a
// request, and the MAC access after it again waits for the late response.
class ita_ctrl_phase_late_response extends ita_ctrl_phase;
  longint unsigned req_mac_time;  // $time of the last timed-out MAC request

  function new(ita_ctrl_env env);
    super.new(env);
    name = "late response";
  endfunction

  task automatic run();
    logic        [1:0] wresp;
    int unsigned       n_before;
    rsp.k_lat_min = TBL_TIMEOUT + 400;
    rsp.k_lat_max = TBL_TIMEOUT + 400;
    env.wr_model(A_TBL_INDEX, 32'h5, 4'hF, "late response");
    drv.random_knobs();
    drv.write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("late response: go response %0d, expected SLVERR", wresp));
    if (rsp.rsp_sent)
      ita_ub::fail("late response: the owner answered before the timeout (bench latency)");
    m.table_timed_out(TBL_MAC, TBL_OP_READ);
    while (!rsp.rsp_sent) @(negedge vif.ctrl_clk);
    repeat (50) @(negedge vif.ctrl_clk);
    env.rd_check(A_TBL_STATUS, "after a late response");
    env.rd_check(A_TBL_RESULT_INDEX, "after a late response");
    for (int i = 0; i < 4; i++) env.rd_check(A_TBL_RDATA0 + 16'(4 * i), "after a late response");
    env.rd_check(A_IRQ_RAW, "after a late response");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "late response: clear");
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 30;
    env.tbl_access(TBL_MAC, TBL_OP_READ, 24'h5, env.rand128(), TBL_OK, "after a late response");
    // Another owner's access while the late response is still to come: not held.
    timed_out_read(TBL_TIMEOUT + 1200, "held access");
    env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h21, env.rand128(), TBL_OK, "other owner");
    if (!rsp.rsp_pending)
      ita_ub::fail("other owner: check did not run (the late answer came before the read ended)");
    if (rsp.req_time <= req_mac_time)
      ita_ub::fail("other owner: the counter read sent no request of its own");
    // The next access to the same owner waits for it.
    env.tbl_access(TBL_MAC, TBL_OP_READ, 24'h5, env.rand128(), TBL_OK, "held access");
    check_waited("held access");
    // Its own timeout comes first: no request, TBL_ERR_TIMEOUT; the access after it waits.
    timed_out_read(2 * TBL_TIMEOUT + 1500, "held access timing out");
    n_before = rsp.req_log.size();
    drv.random_knobs();
    drv.write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("held access timing out: go response %0d, expected SLVERR", wresp));
    if (rsp.req_log.size() != n_before)
      ita_ub::fail("held access timing out: a request while the late one was outstanding");
    // Its timeout runs from its start: the go is answered after TBL_TIMEOUT core cycles plus
    // the crossings (at most 40 control cycles).
    if (drv.last_b_cycles * 2 * CTRL_HALF_PS < longint'(TBL_TIMEOUT) * 2 * CORE_HALF_PS ||
        drv.last_b_cycles * 2 * CTRL_HALF_PS > longint'(TBL_TIMEOUT) * 2 * CORE_HALF_PS +
        40 * 2 * CTRL_HALF_PS)
      ita_ub::fail($sformatf(
                   "held access timing out: answered after %0d control cycles", drv.last_b_cycles));
    if (!rsp.rsp_pending)
      ita_ub::fail("held access timing out: check did not run (late response already given)");
    m.table_timed_out(TBL_MAC, TBL_OP_READ);
    env.rd_check(A_TBL_STATUS, "held access timing out");
    env.rd_check(A_TBL_RESULT_INDEX, "held access timing out");
    for (int i = 0; i < 4; i++) env.rd_check(A_TBL_RDATA0 + 16'(4 * i), "held access timing out");
    env.rd_check(A_IRQ_RAW, "held access timing out");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "held access timing out: clear");
    if (!rsp.rsp_pending)
      ita_ub::fail("after a held timeout: check did not run (late response already given)");
    env.tbl_access(TBL_MAC, TBL_OP_READ, 24'h5, env.rand128(), TBL_OK, "after a held timeout");
    check_waited("after a held timeout");
  endtask

  // The last access (go write, then its request and answer) started before the late answer
  // that came before its own and sent its request only after it.
  function automatic void check_waited(input string what);
    longint unsigned go_time;
    go_time = drv.last_b_valid_time - drv.last_b_cycles * 2 * CTRL_HALF_PS;
    if (go_time >= rsp.prev_rsp_time)
      ita_ub::fail($sformatf(
                   "%s: check did not run: go at %0d ps, late answer at %0d ps",
                   what,
                   go_time,
                   rsp.prev_rsp_time
                   ));
    if (rsp.req_time <= rsp.prev_rsp_time)
      ita_ub::fail($sformatf(
                   "%s: request at %0d ps, before the late answer at %0d ps",
                   what,
                   rsp.req_time,
                   rsp.prev_rsp_time
                   ));
  endfunction

  // A MAC READ answered lat core cycles after its request: SLVERR, TBL_ERR_TIMEOUT; the
  // responder's latency is back to 0 to 30 cycles for the accesses that follow.
  task automatic timed_out_read(input int unsigned lat, input string what);
    logic [1:0] wresp;
    rsp.k_lat_min = lat;
    rsp.k_lat_max = lat;
    drv.random_knobs();
    drv.write(A_TBL_CMD, env.cmd_word(TBL_MAC, TBL_OP_READ, 1'b1), 4'hF, wresp);
    req_mac_time  = rsp.req_time;
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 30;
    if (wresp !== SLVERR)
      ita_ub::fail($sformatf("%s: first go response %0d, expected SLVERR", what, wresp));
    if (!rsp.rsp_pending)
      ita_ub::fail($sformatf("%s: the owner answered before the timeout", what));
    m.table_timed_out(TBL_MAC, TBL_OP_READ);
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'h1, {what, ": clear"});
  endtask
endclass
