// ita_ctrl_phase_freeze: phase "counter freeze" of the control testbench.
// FREEZE.frozen and o_frozen against the model of the observability chapter ("Counter
// freeze"): set by FREEZE.freeze and by the capture trigger's freeze input (a one-cycle pulse,
// and while frozen), cleared only by FREEZE.release; release and freeze in one write leave it
// set, and so does a release written while the freeze input is held high; the WO1 bits act
// only with lane 0 strobed, and writes of the read-only bit change nothing. Then random
// writes, strobes and freeze pulses in turn, each read back. The phase leaves the freeze set,
// so that the core reset phase sees it cleared by the reset.
class ita_ctrl_phase_freeze extends ita_ctrl_phase;
  int unsigned rounds = 24;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "counter freeze";
  endfunction

  task automatic check(string what);
    env.rd_check(A_FREEZE, what);
    m.check_outputs(what);
  endtask

  // A FREEZE write (modelled), then the read-back and the outputs.
  task automatic step(logic [31:0] d, logic [3:0] s, string what);
    env.wr_model(A_FREEZE, d, s, what);
    check(what);
  endtask

  task automatic run();
    check("FREEZE before");
    step(32'h2, 4'h1, "released");
    // Writes without effect: the read-only bit, and the WO1 bits with lane 0 not strobed.
    step(32'h1, 4'h1, "frozen bit written");
    step(32'h4, 4'hE, "freeze, lane 0 not strobed");
    // Software freeze and release.
    step(32'h4, 4'h1, "frozen by software");
    step(32'h4, 4'hF, "freeze while frozen");
    step(32'h2, 4'hE, "release, lane 0 not strobed");
    step(32'h2, 4'h1, "released by software");
    // Release and freeze in one write: set.
    step(32'h6, 4'h1, "release and freeze in one write");
    step(32'h2, 4'hF, "released");
    // The capture trigger's freeze input: a pulse sets it, a release clears it.
    env.pulse_freeze_set();
    check("frozen by the trigger input");
    env.pulse_freeze_set();
    check("trigger input while frozen");
    step(32'h2, 4'h1, "released after the trigger");
    // A release written while the freeze input is high: o_frozen stays high in every core
    // cycle of the write (a release winning would clear it for one cycle). The input is
    // raised before the write and dropped after its response, which leaves the core side after
    // the register write.
    begin
      bit          busy;
      int unsigned n_low;
      int unsigned n_seen;
      n_low  = 0;
      n_seen = 0;
      busy   = 1'b1;
      @(negedge vif.core_clk);
      vif.freeze_set = 1'b1;
      @(negedge vif.core_clk);
      fork
        begin
          env.wr(A_FREEZE, 32'h2, 4'h1, OKAY, "release while the trigger input is high");
          repeat (2) @(negedge vif.core_clk);
          busy = 1'b0;
        end
        while (busy) begin
          if (vif.frozen !== 1'b1) n_low++;
          n_seen++;
          @(negedge vif.core_clk);
        end
      join
      vif.freeze_set = 1'b0;
      m.m_frozen     = 1'b1;
      if (n_low != 0)
        ita_ub::fail($sformatf(
                     "release while the trigger input is high: o_frozen low in %0d of %0d cycles",
                     n_low,
                     n_seen
                     ));
    end
    check("release while the trigger input was high");
    // Random writes, strobes and trigger pulses.
    for (int unsigned r = 0; r < rounds; r++) begin
      if ($urandom_range(3) == 0) begin
        env.pulse_freeze_set($urandom_range(3, 1));
      end else begin
        env.wr_model(A_FREEZE, $urandom, 4'($urandom), $sformatf("random write %0d", r));
      end
      check($sformatf("random round %0d", r));
    end
    step(32'h4, 4'h1, "frozen at the end");
  endtask
endclass
