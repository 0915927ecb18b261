// ita_ctrl_phase_late_response: phase "late response" of the control testbench.
// An owner that answers after the table timeout: the access ends with TBL_ERR_TIMEOUT and
// SLVERR, and the late response that follows changes nothing.
class ita_ctrl_phase_late_response extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "late response";
  endfunction

  task automatic run();
    logic [1:0] wresp;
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
  endtask
endclass
