// ita_ctrl_phase_access_types: phase "access types" of the control testbench.
// Access types and byte strobes of every mapped register (rounds times in random order, random
// data and strobes, go bits only where their lane is not strobed), SCRATCH lane by lane, every
// port's registers and o_port_cfg, aging and learning registers and counters, every MISS_POLICY
// code, the admission limit; no write starts a table access or a snapshot.
class ita_ctrl_phase_access_types extends ita_ctrl_phase;
  int unsigned rounds = 2;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "access types";
  endfunction

  task automatic run();
    logic [15:0] order[$];
    logic [31:0] d;
    logic [ 3:0] s;
    for (int unsigned r = 0; r < rounds; r++) begin
      order = m.mapped_list;
      order.shuffle();
      foreach (order[i]) begin
        d = $urandom;
        s = ($urandom_range(2) == 0) ? 4'($urandom) : 4'hF;
        // A go bit (write 1 to act, register table) only where its lane is not strobed (it has
        // no effect there): TBL_CMD bit 31, SNAP_CTRL bit 0 and the go bits of other units.
        d = d & ~(m.desc(order[i]).wo1 & m.strb_mask(s));
        env.wr_model(order[i], d, s, $sformatf("access type %04h", order[i]));
        env.rd_check(order[i], $sformatf("access type %04h", order[i]));
      end
    end
    // SCRATCH byte strobes, lane by lane.
    for (int i = 0; i < 16; i++) begin
      env.wr_model(A_SCRATCH, $urandom, 4'(i), "SCRATCH strobes");
      env.rd_check(A_SCRATCH, "SCRATCH strobes");
    end
    // Every port, CPU port included: PORT_CTRL/PORT_VLAN and o_port_cfg.
    for (int p = 0; p < env.na; p++) begin
      env.wr_model(A_PORT_CTRL + 16'(16 * p), $urandom, 4'hF, "PORT_CTRL");
      env.wr_model(A_PORT_CTRL + 16'(16 * p + 4), $urandom, 4'($urandom), "PORT_VLAN");
      env.rd_check(A_PORT_CTRL + 16'(16 * p), "PORT_CTRL");
      env.rd_check(A_PORT_CTRL + 16'(16 * p + 4), "PORT_VLAN");
      env.wr_model(A_PORT_CTRL + 16'(16 * p + 8), $urandom, 4'($urandom), "PORT_LEARN_LIMIT");
      env.rd_check(A_PORT_CTRL + 16'(16 * p + 8), "PORT_LEARN_LIMIT");
    end
    // Learning and aging: AGE_CTRL, AGE_TIME with strobes, AGE_STATUS and the event counters
    // (the engine's values, driven here).
    for (int i = 0; i < 4; i++) begin
      env.wr_model(A_AGE_CTRL, $urandom, 4'($urandom), "AGE_CTRL");
      env.rd_check(A_AGE_CTRL, "AGE_CTRL");
      env.wr_model(A_AGE_TIME, $urandom, 4'($urandom), "AGE_TIME");
      env.rd_check(A_AGE_TIME, "AGE_TIME");
    end
    env.rd_check(A_AGE_STATUS, "AGE_STATUS");
    for (logic [15:0] a = A_LEARN_EVT; a <= A_LEARN_EVT_LAST; a += 4)
      env.rd_check(a, "learn counter");
    // MISS_POLICY: every code, including the reserved one, reaches the output unchanged.
    for (int i = 0; i < 4; i++) begin
      env.wr_model(A_MISS_POLICY, ($urandom & ~32'h3) | 32'(i), 4'h1, "MISS_POLICY");
      env.rd_check(A_MISS_POLICY, "MISS_POLICY");
    end
    env.wr_model(A_ADM_GLOBAL_LIMIT, $urandom, 4'hF, "PORT_CELL_LIMIT");
    env.rd_check(A_ADM_GLOBAL_LIMIT, "PORT_CELL_LIMIT");
    // No write above started a table access or a snapshot.
    if (rsp.req_log.size() != 0)
      ita_ub::fail("a write without a strobed go bit started a table access");
    if (vif.n_snap_go != 0) ita_ub::fail("a write without a strobed go bit started a snapshot");
  endtask
endclass
