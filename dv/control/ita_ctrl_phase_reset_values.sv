// ita_ctrl_phase_reset_values: phase "reset values" of the control testbench.
// Register reset values and the configuration outputs right after reset; address bits 1:0
// ignored. The registers of other units read their reset values of the register table
// (implemented bits that the hardware does not update).
class ita_ctrl_phase_reset_values extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "reset values";
  endfunction

  task automatic run();
    // Register reset values and the configuration outputs right after reset.
    m.check_outputs("reset");
    env.check_all("reset value");
    // Address bits 1:0 are ignored.
    for (int i = 1; i < 4; i++) env.rd_check(A_ID + 16'(i), "address bits 1:0");
    env.rd_check(A_CFG_PORTS + 16'd3, "address bits 1:0");
    // The registers of other units (not modelled here): the reset values of the register table
    // in every bit that the hardware does not update (bits that do not exist read 0).
    foreach (m.regs[i]) begin
      bit          known;
      logic [31:0] d;
      logic [ 1:0] resp;
      logic [31:0] care;
      void'(m.exp_value(m.regs[i].addr, known));
      if (known && (m.cmp_mask(m.regs[i].addr) == '1)) continue;
      care = ~m.regs[i].hw;
      env.rd(m.regs[i].addr, d, resp);
      if (resp !== OKAY || (d & care) !== (m.regs[i].reset & m.regs[i].impl & care))
        ita_ub::fail($sformatf(
                     "reset value: %s (%04h) = %08h response %0d, table reset %08h hw %08h",
                     m.regs[i].name,
                     m.regs[i].addr,
                     d,
                     resp,
                     m.regs[i].reset,
                     m.regs[i].hw
                     ));
    end
  endtask
endclass
