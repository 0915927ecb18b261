// ita_ctrl_phase_irq: phase "interrupts" of the control testbench.
// Interrupt sources, enables, W1C with strobes and o_irq.
class ita_ctrl_phase_irq extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "interrupts";
  endfunction

  task automatic run();
    ita_drop_reason_e other;
    for (int round = 0; round < 6; round++) begin
      env.wr_model(A_IRQ_ENABLE, 32'($urandom_range(63)), 4'hF, "irq enable");
      env.check_irq("enable");
      case ($urandom_range(
          4
      ))
        4: begin
          @(negedge vif.core_clk);
          vif.learn_lost = 1'b1;
          @(negedge vif.core_clk);
          vif.learn_lost              = 1'b0;
          m.m_irq_raw[IRQ_LEARN_LOST] = 1'b1;
        end
        0: begin
          env.pulse_insert_fail();
          m.m_irq_raw[IRQ_INSERT_FAIL] = 1'b1;
        end
        1: begin
          env.pulse_evt(1'b0, DROP_INGRESS_OVERFLOW);
          m.m_irq_raw[IRQ_INGRESS_OVERFLOW] = 1'b1;
        end
        2: begin
          env.pulse_evt(1'b1, ($urandom_range(1) == 0) ? DROP_BUFFER_FULL : DROP_ABORT_EXHAUSTED);
          m.m_irq_raw[IRQ_BUFFER_EXHAUSTED] = 1'b1;
        end
        default: begin
          // Drop reasons that are not interrupt sources, on both event inputs.
          other = ita_drop_reason_e'($urandom_range(2, 10));
          env.pulse_evt(1'b0, other);
          env.pulse_evt(1'b1, DROP_ADMISSION);
          env.pulse_evt(1'b1, DROP_INGRESS_OVERFLOW);
          env.pulse_evt(1'b0, DROP_BUFFER_FULL);
        end
      endcase
      env.check_irq("event");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW");
      env.rd_check(A_IRQ_STATUS, "IRQ_STATUS");
      // A clear with the lane not strobed has no effect; then a strobed random clear.
      env.wr_model(A_IRQ_STATUS, 32'h3F, 4'hE, "IRQ_STATUS clear unstrobed");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW after unstrobed clear");
      env.wr_model(A_IRQ_STATUS, 32'($urandom_range(63)), 4'hF, "IRQ_STATUS clear");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW after clear");
      env.rd_check(A_IRQ_STATUS, "IRQ_STATUS after clear");
      env.check_irq("clear");
      // Writes to IRQ_RAW are ignored.
      env.wr_model(A_IRQ_RAW, 32'h3F, 4'hF, "IRQ_RAW write");
      env.rd_check(A_IRQ_RAW, "IRQ_RAW after write");
    end
    // Both events pending and enabled, cleared one by one.
    env.wr_model(A_IRQ_ENABLE, 32'h1F, 4'hF, "irq enable all");
    env.pulse_insert_fail();
    env.pulse_evt(1'b1, DROP_BUFFER_FULL);
    m.m_irq_raw[IRQ_INSERT_FAIL]      = 1'b1;
    m.m_irq_raw[IRQ_BUFFER_EXHAUSTED] = 1'b1;
    env.check_irq("two sources");
    env.wr_model(A_IRQ_STATUS, 32'h2, 4'hF, "clear insert_fail");
    env.check_irq("one source left");
    env.wr_model(A_IRQ_STATUS, 32'h8, 4'hF, "clear buffer_exhausted");
    env.check_irq("none left");
    env.rd_check(A_IRQ_RAW, "IRQ_RAW end");
  endtask
endclass
