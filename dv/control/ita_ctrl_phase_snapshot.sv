// ita_ctrl_phase_snapshot: phase "snapshot" of the control testbench.
// SNAP_CTRL go: one o_snap_go pulse with o_snap_clear, busy until i_snap_done, source 4; a go
// while busy answers SLVERR and sends no pulse.
class ita_ctrl_phase_snapshot extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "snapshot";
  endfunction

  task automatic run();
    int unsigned n0;
    bit          clr;
    for (int i = 0; i < 3; i++) begin
      clr = $urandom_range(1);
      n0  = vif.n_snap_go;
      env.wr(A_SNAP_CTRL, {30'd0, clr, 1'b1}, 4'h1, OKAY, "snapshot go");
      m.m_snap_clear = clr;
      m.m_snap_busy  = 1'b1;
      repeat (4) @(negedge vif.ctrl_clk);
      if (vif.n_snap_go != n0 + 1)
        ita_ub::fail($sformatf("snapshot go: %0d o_snap_go pulses", vif.n_snap_go - n0));
      else if (vif.last_snap_clear !== clr)
        ita_ub::fail($sformatf("snapshot go: o_snap_clear %b, expected %b", vif.last_snap_clear, clr
                     ));
      env.rd_check(A_SNAP_CTRL, "SNAP_CTRL busy");
      // A go while busy is refused with SLVERR and starts nothing (observability chapter).
      env.wr(A_SNAP_CTRL, {30'd0, clr, 1'b1}, 4'h1, SLVERR, "snapshot go while busy");
      repeat (4) @(negedge vif.ctrl_clk);
      if (vif.n_snap_go != n0 + 1) ita_ub::fail("snapshot go while busy sent a pulse");
      repeat ($urandom_range(20)) @(negedge vif.core_clk);
      env.pulse_snap_done();
      m.m_snap_busy              = 1'b0;
      m.m_irq_raw[IRQ_SNAP_DONE] = 1'b1;
      env.rd_check(A_SNAP_CTRL, "SNAP_CTRL done");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW snapshot");
      env.check_irq("snapshot");
      env.wr_model(A_IRQ_STATUS, 32'h10, 4'hF, "clear snap_done");
    end
  endtask
endclass
