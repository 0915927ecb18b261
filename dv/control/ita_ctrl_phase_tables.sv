// ita_ctrl_phase_tables: phase "table access" of the control testbench.
// Table access through the registers: the local TBL_PORT_CFG table (every port, range and op
// errors), undefined table and operation codes, TBL_MAC through the responder (insert up to
// full, search, read by index, delete, misses, write/read by index with short and long
// latency, range), TBL_COUNTER reads and op error, and the silent table (TBL_ERR_TIMEOUT,
// SLVERR, zero data, interrupt source 0, its clear), then a working access.
class ita_ctrl_phase_tables extends ita_ctrl_phase;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "table access";
  endfunction

  task automatic run();
    logic [127:0] keys[MODEL_MAC_CAP+1];
    logic [127:0] e;
    logic [ 23:0] idx;
    // Local table TBL_PORT_CFG: read and write every port, range and op errors.
    for (int p = 0; p < env.na; p++) begin
      env.tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(p), env.rand128(), TBL_OK, "PORT_CFG read");
      env.tbl_access(TBL_PORT_CFG, TBL_OP_WRITE, 24'(p), env.rand128(), TBL_OK, "PORT_CFG write");
      env.rd_check(A_PORT_CTRL + 16'(16 * p), "PORT_CTRL after PORT_CFG write");
      env.rd_check(A_PORT_CTRL + 16'(16 * p + 4), "PORT_VLAN after PORT_CFG write");
      env.tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(p), env.rand128(), TBL_OK,
                     "PORT_CFG read back");
    end
    env.tbl_access(TBL_PORT_CFG, TBL_OP_READ, 24'(env.na), env.rand128(), TBL_ERR_RANGE,
                   "PORT_CFG range");
    env.tbl_access(TBL_PORT_CFG, TBL_OP_WRITE, 24'($urandom_range(env.na, 24'hFFFFFF)),
                   env.rand128(), TBL_ERR_RANGE, "PORT_CFG range");
    env.tbl_access(TBL_PORT_CFG, TBL_OP_INSERT, 24'd0, env.rand128(), TBL_ERR_OP, "PORT_CFG op");
    // Undefined table and operation codes.
    for (int i = 0; i < 4; i++)
      env.tbl_access(5'($urandom_range(27, 31)), 3'($urandom_range(4)), 24'($urandom),
                     env.rand128(), TBL_ERR_OP, "undefined table");
    for (int op = 5; op < 8; op++)
      env.tbl_access(TBL_MAC, 3'(op), 24'($urandom), env.rand128(), TBL_ERR_OP, "undefined op");
    // TBL_MAC through the responder.
    for (int i = 0; i <= MODEL_MAC_CAP; i++)
      keys[i] = env.mac_entry($urandom_range(1), 12'($urandom), {$urandom, 16'($urandom)},
                              4'($urandom_range(env.np)));
    for (int i = 0; i < MODEL_MAC_CAP; i++)
      env.tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[i], TBL_OK, "MAC insert");
    env.tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[MODEL_MAC_CAP], TBL_ERR_FULL,
                   "MAC insert full");
    env.tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'($urandom), keys[2], TBL_OK, "MAC search");
    idx = m.m_result;
    env.tbl_access(TBL_MAC, TBL_OP_READ, idx, env.rand128(), TBL_OK, "MAC read by index");
    if ({m.m_rdata[2][1:0], m.m_rdata[1], m.m_rdata[0]} !== {1'b1, keys[2][64:0]})
      ita_ub::fail("MAC read by index: entry differs from the inserted key");
    env.tbl_access(TBL_MAC, TBL_OP_DELETE, 24'($urandom), keys[2], TBL_OK, "MAC delete");
    env.tbl_access(TBL_MAC, TBL_OP_DELETE, 24'($urandom), keys[2], TBL_ERR_MISS, "MAC delete miss");
    env.tbl_access(TBL_MAC, TBL_OP_SEARCH, 24'($urandom), keys[2], TBL_ERR_MISS, "MAC search miss");
    env.tbl_access(TBL_MAC, TBL_OP_INSERT, 24'($urandom), keys[MODEL_MAC_CAP], TBL_OK,
                   "MAC insert after delete");
    for (int i = 0; i < 6; i++) begin
      idx           = 24'($urandom_range(env.mac_places - 1));
      e             = env.rand128();
      rsp.k_lat_max = (i % 2 == 0) ? 2 : 200;
      env.tbl_access(TBL_MAC, TBL_OP_WRITE, idx, e, TBL_OK, "MAC write by index");
      env.tbl_access(TBL_MAC, TBL_OP_READ, idx, env.rand128(), TBL_OK, "MAC read by index");
      if ({m.m_rdata[2][1:0], m.m_rdata[1], m.m_rdata[0]} !== e[65:0])
        ita_ub::fail("MAC write/read by index: entry differs");
    end
    rsp.k_lat_max = 30;
    env.tbl_access(TBL_MAC, TBL_OP_READ, 24'(env.mac_places), env.rand128(), TBL_ERR_RANGE,
                   "MAC range");
    // TBL_COUNTER: reads with random latency, op error.
    for (int i = 0; i < 8; i++) begin
      rsp.k_lat_max = (i % 3 == 0) ? 0 : 100;
      env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'($urandom_range(24'hBFF)), env.rand128(), TBL_OK,
                     "counter read");
    end
    rsp.k_lat_max = 30;
    env.tbl_access(TBL_COUNTER, TBL_OP_WRITE, 24'd3, env.rand128(), TBL_ERR_OP, "counter write");
    // The silent table: TBL_ERR_TIMEOUT, SLVERR, zero data, interrupt source 0.
    env.wr_model(A_IRQ_ENABLE, 32'h1, 4'h1, "IRQ_ENABLE");
    env.check_irq("before timeout");
    env.tbl_access(SILENT_TABLE, TBL_OP_READ, 24'($urandom), env.rand128(), TBL_ERR_TIMEOUT,
                   "timeout");
    env.rd_check(A_IRQ_RAW, "IRQ_RAW after timeout");
    env.rd_check(A_IRQ_STATUS, "IRQ_STATUS after timeout");
    env.check_irq("after timeout");
    env.wr_model(A_IRQ_STATUS, 32'h1, 4'h1, "IRQ_STATUS clear");
    env.rd_check(A_IRQ_RAW, "IRQ_RAW after clear");
    env.check_irq("after timeout clear");
    // The next access works: it waits for the silent table's late answer, which tbl_access
    // releases, and sends its request after it.
    env.tbl_access(TBL_COUNTER, TBL_OP_READ, 24'h10, env.rand128(), TBL_OK,
                   "counter after timeout");
  endtask
endclass
