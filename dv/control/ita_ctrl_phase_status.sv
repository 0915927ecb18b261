// ita_ctrl_phase_status: phase "status inputs" of the control testbench.
// The status registers of the other units' blocks (ADM_USED_CELLS, ADM_TRAP_CELLS, L3_STATUS,
// MCAST_STATUS, CAP_STATUS, CAP_INDEX, CAP_MATCHES, TRACE_STATUS, FLUSH_STATUS) show the status
// inputs in the register reference's layout: rounds of new random input values, each register
// read and compared with the model; every value of the three L3 ready bits; writes to them
// change nothing. A flush completion (with and without reject) sets FLUSH_STATUS and interrupt
// source 10; each of the observability unit's sources sets its bit 6 to 8.
class ita_ctrl_phase_status extends ita_ctrl_phase;
  int unsigned rounds = 8;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "status inputs";
  endfunction

  task automatic run();
    logic [15:0] regs [$];
    logic [15:0] order[$];
    regs = '{
        A_ADM_USED_CELLS,
        A_ADM_TRAP_CELLS,
        A_L3_STATUS,
        A_MCAST_STATUS,
        A_CAP_STATUS,
        A_CAP_INDEX,
        A_CAP_MATCHES,
        A_TRACE_STATUS,
        A_FLUSH_STATUS
    };
    for (int unsigned r = 0; r < rounds; r++) begin
      env.new_status();
      order = regs;
      order.shuffle();
      foreach (order[i]) env.rd_check(order[i], $sformatf("status round %0d", r));
    end
    // Each value of the route and next-hop ready bits, and the multicast ready bit both ways.
    for (int v = 0; v < 8; v++) begin
      @(negedge vif.core_clk);
      vif.l3_ready    = 3'(v);
      vif.mcast_ready = v[0];
      repeat (4) @(negedge vif.core_clk);
      env.rd_check(A_L3_STATUS, $sformatf("L3_STATUS ready %03b", v));
      env.rd_check(A_MCAST_STATUS, $sformatf("MCAST_STATUS ready %0d", v[0]));
    end
    // The status registers are read only.
    foreach (regs[i]) begin
      env.wr_model(regs[i], $urandom, 4'hF, "status register write");
      env.rd_check(regs[i], "status register after a write");
    end
    // Flush completions: FLUSH_STATUS done, refused and packets, interrupt source 10.
    env.wr_model(A_IRQ_ENABLE, 32'(1) << IRQ_FLUSH, 4'hF, "irq enable queue_flush");
    for (int k = 0; k < 2; k++) begin
      env.pulse_flush_done(k == 1, 16'($urandom));
      env.check_irq("flush done");
      env.rd_check(A_FLUSH_STATUS, "FLUSH_STATUS after done");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW after flush done");
      env.wr_model(A_IRQ_STATUS, 32'(1) << IRQ_FLUSH, 4'h2, "clear queue_flush");
      env.check_irq("queue_flush cleared");
    end
    // The observability unit's sources, one at a time.
    env.wr_model(A_IRQ_ENABLE, 32'h7 << IRQ_OBS_LSB, 4'hF, "irq enable observability");
    for (int b = 0; b < int'(ita_ctrl_pkg::OBS_IRQ_W); b++) begin
      env.pulse_obs_irq(ita_ctrl_pkg::OBS_IRQ_W'(1 << b));
      env.check_irq("observability source");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW after an observability source");
      env.wr_model(A_IRQ_STATUS, 32'(1) << (IRQ_OBS_LSB + b), 4'hF, "clear observability source");
      env.check_irq("observability source cleared");
    end
    env.wr_model(A_IRQ_ENABLE, 32'h0, 4'hF, "irq enable none");
  endtask
endclass
