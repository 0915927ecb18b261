// ita_ctrl_env: the environment of the control testbench: the AXI4-Lite driver, the register
// model and the table responder on one ita_ctrl_if, and the accesses the phases are made of:
// register writes and reads checked against the model, a table access through the registers
// (its bus request, write response, status, data and result index checked against the
// responder or the model), the event pulses and the status inputs of the core side, the o_irq
// check and a core reset. start() drives every input to its idle value, seeds the random
// generator, starts the responder and releases the resets in a random order.
class ita_ctrl_env;
  virtual ita_ctrl_if vif;
  virtual ita_axil_if axil;
  ita_cfg_t cfg;
  int unsigned np;
  int unsigned na;
  int unsigned num_cells;
  int unsigned mac_places;
  ita_ctrl_axil_drv drv;
  ita_ctrl_reg_model m;
  ita_ctrl_tbl_resp rsp;
  ita_ctrl_fast_model fast;  // the fast-path model, shared by the phases that use it
  int unsigned n_b_held = 0;  // write/read pairs with BREADY held until the read data
  int unsigned n_r_held = 0;  // and with RREADY held until the write response

  function new(virtual ita_ctrl_if vif, virtual ita_axil_if axil, ita_cfg_t cfg);
    this.vif   = vif;
    this.axil  = axil;
    this.cfg   = cfg;
    np         = cfg.num_ports;
    na         = np + 1;
    num_cells  = cfg.buffer_bytes / 64;
    mac_places = cfg.mac_entries + cfg.mac_cam_entries;
    drv        = new(axil);
    m          = new(vif, cfg);
    rsp        = new(vif, mac_places, np, cfg.queues_per_port);
    fast       = new(rsp, m);
  endfunction

  // Every bench-driven signal gets a value before the resets are released; then the seed
  // (ita_ub::start: +SEED=<n>, else +verilator+seed+<n>), the responder and the resets in a
  // random order.
  task automatic start();
    int unsigned seed;
    vif.ctrl_rst_n = 1'b0;
    vif.core_rst_n = 1'b0;
    vif.core_run = 1'b1;
    vif.core_half_ps = CORE_HALF_PS;
    axil.awaddr = '0;
    axil.awprot = '0;
    axil.awvalid = 1'b0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.wvalid = 1'b0;
    axil.bready = 1'b0;
    axil.araddr = '0;
    axil.arprot = '0;
    axil.arvalid = 1'b0;
    axil.rready = 1'b0;
    vif.free_cells = (CELL_PTR_W + 1)'(num_cells);
    vif.insert_fail = 1'b0;
    vif.learn_lost = 1'b0;
    vif.learn_stats = ita_learn_stats_t'({
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom,
      $urandom
    });
    vif.evt_idrop = '0;
    vif.evt_drop = '0;
    vif.snap_done = 1'b0;
    vif.flush_done = 1'b0;
    vif.flush_reject = 1'b0;
    vif.flush_pkts = '0;
    vif.obs_irq = '0;
    vif.freeze_set = 1'b0;
    seed = ita_ub::start("ita_ctrl_tb");
    random_status();
    $display("%s: seed %0d, %0d ports + CPU port, %0d cells", ita_ub::test_name, seed, np,
             num_cells);
    fork
      rsp.run();
    join_none
    repeat (20) @(negedge vif.ctrl_clk);
    // Release the resets in a random order.
    if ($urandom_range(1) == 0) begin
      @(negedge vif.core_clk);
      vif.core_rst_n = 1'b1;
      repeat ($urandom_range(5)) @(negedge vif.ctrl_clk);
      vif.ctrl_rst_n = 1'b1;
    end else begin
      @(negedge vif.ctrl_clk);
      vif.ctrl_rst_n = 1'b1;
      repeat ($urandom_range(15)) @(negedge vif.core_clk);
      vif.core_rst_n = 1'b1;
    end
    repeat (20) @(negedge vif.ctrl_clk);
  endtask

  task automatic wr(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                    input logic [1:0] exp_resp, input string what);
    logic [1:0] resp;
    drv.random_knobs();
    drv.write(a, d, s, resp);
    if (resp !== exp_resp)
      ita_ub::fail(
          $sformatf(
          "%s: write %04h = %08h strb %b: response %0d, expected %0d", what, a, d, s, resp, exp_resp
          ));
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] d, output logic [1:0] resp);
    drv.random_knobs();
    drv.read(a, d, resp);
  endtask

  // Reads a register and compares it with the model.
  task automatic rd_check(input logic [15:0] a, input string what);
    logic [31:0] d;
    logic [ 1:0] resp;
    logic [31:0] exp;
    bit          known;
    rd(a, d, resp);
    if (!m.is_mapped(a)) begin
      if (resp !== SLVERR || d !== '0)
        ita_ub::fail(
            $sformatf(
            "%s: unmapped read %04h: response %0d data %08h, expected SLVERR, 0", what, a, resp, d
            ));
      return;
    end
    exp = m.exp_value(a, known);
    if (resp !== OKAY) ita_ub::fail($sformatf("%s: read %04h: response %0d", what, a, resp));
    else if (known && ((d ^ exp) & m.cmp_mask(a)) != '0)
      ita_ub::fail($sformatf("%s: read %04h = %08h, expected %08h", what, a, d, exp));
    else if (a == A_SCRATCH && m.m_stale_scratch) begin
      if (d !== m.m_scratch && d !== m.m_scratch_alt)
        ita_ub::fail(
            $sformatf(
            "%s: SCRATCH = %08h, expected %08h or %08h", what, d, m.m_scratch, m.m_scratch_alt));
      m.m_scratch       = d;
      m.m_stale_scratch = 1'b0;
    end
  endtask

  // A write that is modelled by model_write (no go bits).
  task automatic wr_model(input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                          input string what);
    wr(a, d, s, m.is_mapped(a) ? OKAY : SLVERR, what);
    if (m.is_mapped(a)) m.write(a, d, s);
    m.check_outputs(what);
  endtask

  task automatic check_all(input string what);
    logic [15:0] order[$];
    order = m.mapped_list;
    order.shuffle();
    foreach (order[i]) rd_check(order[i], what);
  endtask

  task automatic pulse_insert_fail();
    @(negedge vif.core_clk);
    vif.insert_fail = 1'b1;
    @(negedge vif.core_clk);
    vif.insert_fail = 1'b0;
  endtask

  task automatic pulse_evt(input bit join_drop, input ita_drop_reason_e reason);
    ita_stat_evt_t e;
    e        = '0;
    e.valid  = 1'b1;
    e.port   = ita_port_t'($urandom_range(np));
    e.reason = reason;
    e.bytes  = ita_len_t'(60 + $urandom_range(1000));
    @(negedge vif.core_clk);
    if (join_drop) vif.evt_drop = e;
    else vif.evt_idrop = e;
    @(negedge vif.core_clk);
    vif.evt_drop  = '0;
    vif.evt_idrop = '0;
  endtask

  // New random values on the status inputs of the other units' register blocks (levels that
  // their status registers show); the model reads them from the interface.
  function automatic void random_status();
    vif.adm_used          = (CELL_PTR_W + 4)'($urandom);
    vif.adm_cpu_used      = (CELL_PTR_W + 4)'($urandom);
    vif.l3_ready          = 3'($urandom);
    vif.mcast_ready       = 1'($urandom);
    vif.flush_busy        = 1'($urandom);
    vif.cap_status        = ita_obs_pkg::ita_cap_status_t'({$urandom, $urandom, $urandom});
    vif.trace_status      = ita_obs_pkg::ita_trace_status_t'($urandom);
    // Records held: 0 to 4 (observability chapter, "Registers").
    vif.trace_status.held = 3'($urandom_range(4));
  endfunction

  // Changes the status inputs between accesses (none may be outstanding; the core clock
  // runs): just after a falling core clock edge, then four core cycles before the next access.
  task automatic new_status();
    @(negedge vif.core_clk);
    random_status();
    repeat (4) @(negedge vif.core_clk);
  endtask

  // A flush command's completion (pulse with its reject flag and packet count): FLUSH_STATUS
  // and interrupt source 10 in the model.
  task automatic pulse_flush_done(input bit reject, input logic [15:0] pkts);
    @(negedge vif.core_clk);
    vif.flush_done   = 1'b1;
    vif.flush_reject = reject;
    vif.flush_pkts   = pkts;
    @(negedge vif.core_clk);
    vif.flush_done         = 1'b0;
    vif.flush_reject       = 1'($urandom);
    vif.flush_pkts         = 16'($urandom);
    m.m_flush_done         = 1'b1;
    m.m_flush_refused      = reject;
    m.m_flush_pkts         = pkts;
    m.m_irq_raw[IRQ_FLUSH] = 1'b1;
  endtask

  // One cycle of the observability unit's interrupt sources (bits 6 to 8).
  task automatic pulse_obs_irq(input logic [ita_ctrl_pkg::OBS_IRQ_W-1:0] bits);
    @(negedge vif.core_clk);
    vif.obs_irq = bits;
    @(negedge vif.core_clk);
    vif.obs_irq = '0;
    m.m_irq_raw[IRQ_OBS_LSB+:ita_ctrl_pkg::OBS_IRQ_W] |= bits;
  endtask

  // The capture trigger's freeze input high for cycles core cycles: FREEZE.frozen set in the
  // model (observability chapter, "Counter freeze").
  task automatic pulse_freeze_set(input int unsigned cycles = 1);
    @(negedge vif.core_clk);
    vif.freeze_set = 1'b1;
    repeat (cycles) @(negedge vif.core_clk);
    vif.freeze_set = 1'b0;
    m.m_frozen     = 1'b1;
  endtask

  task automatic pulse_snap_done();
    @(negedge vif.core_clk);
    vif.snap_done = 1'b1;
    @(negedge vif.core_clk);
    vif.snap_done = 1'b0;
  endtask

  // o_irq follows IRQ_STATUS four to six control cycles later; checked after ten.
  task automatic check_irq(input string what);
    repeat (10) @(negedge vif.ctrl_clk);
    if (axil.irq !== |(m.m_irq_raw & m.m_irq_en))
      ita_ub::fail($sformatf(
                   "%s: o_irq = %b, expected %b (raw %b enable %b)",
                   what,
                   axil.irq,
                   |(m.m_irq_raw & m.m_irq_en),
                   m.m_irq_raw,
                   m.m_irq_en
                   ));
  endtask

  function automatic logic [1:0] status_resp(logic [2:0] st);
    return (st inside {TBL_OK, TBL_ERR_MISS, TBL_ERR_FULL}) ? OKAY : SLVERR;
  endfunction

  function automatic logic [31:0] cmd_word(logic [4:0] t, logic [2:0] op, bit go);
    return {go, 20'd0, op, 3'd0, t};
  endfunction

  // Loads TBL_INDEX and TBL_WDATA0..3 (in random order) and starts the access with a go write.
  // Checks the bus request, the write response, TBL_STATUS, TBL_RDATA and TBL_RESULT_INDEX.
  // exp_status < 0: the status is the responder's; else the status the caller expects. A bus
  // access to the silent table's owner started while its timed-out request is unanswered
  // releases the late answer 50 to 400 core cycles after the go write starts (before or after
  // the engine has the access): the engine must discard it and only then send the access's
  // request (the responder fails a request to an owner whose request is unanswered). An access
  // to another owner is sent at once and leaves the silent request pending.
  task automatic tbl_access(input logic [4:0] t, input logic [2:0] op, input logic [23:0] index,
                            input logic [127:0] data, input int exp_status, input string what);
    int unsigned        order        [$];
    int unsigned        n_before;
    logic         [1:0] resp;
    logic         [1:0] exp_resp;
    ita_tbl_req_t       q;
    bit                 on_bus;
    bit                 local_port;
    bit                 after_silent;
    int unsigned        n_silent;
    for (int i = 0; i < 5; i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (order[i] == 4) wr_model(A_TBL_INDEX, {8'($urandom), index}, 4'hF, what);
      else wr_model(A_TBL_WDATA0 + 16'(4 * order[i]), data[32*order[i]+:32], 4'hF, what);
    end
    local_port = (t == 5'(TBL_PORT_CFG));
    on_bus = (t >= 5'd1 && t <= 5'd16 && op <= 3'd4);
    n_before = rsp.req_log.size();
    // Only an access to the silent table's owner waits for its late answer.
    after_silent = on_bus && rsp.silent_pending &&
        (ita_ctrl_pkg::tbl_owner(ita_table_e'(t)) == ita_ctrl_pkg::tbl_owner(SILENT_TABLE));
    n_silent = rsp.n_silent_rsp;
    if (after_silent) begin
      fork
        begin
          repeat ($urandom_range(50, 400)) @(negedge vif.core_clk);
          rsp.silent_release = 1'b1;
        end
      join_none
    end
    drv.random_knobs();
    drv.write(A_TBL_CMD, cmd_word(t, op, 1'b1) | {1'b0, 20'($urandom), 3'd0, 3'($urandom), 5'd0},
              4'hF, resp);
    m.m_tbl          = t;
    m.m_op           = op;
    m.m_busy         = 1'b0;
    m.m_done         = 1'b1;
    m.m_rdata_known  = 1'b1;
    m.m_result_known = 1'b1;
    if (after_silent && (rsp.n_silent_rsp != n_silent + 1 || (rsp.req_log.size() > n_before &&
        rsp.req_time <= rsp.silent_rsp_time)))
      ita_ub::fail($sformatf(
                   "%s: the silent table's late answer was not seen before the request", what));
    // Expected status and data.
    if (on_bus) begin
      if (rsp.req_log.size() != n_before + 1) begin
        ita_ub::fail(
            $sformatf(
            "%s: %0d bus requests for one access, expected 1", what, rsp.req_log.size() - n_before
            ));
        m.m_rdata_known  = 1'b0;
        m.m_result_known = 1'b0;
        m.m_status       = 3'(exp_status);
      end else begin
        q = rsp.req_log[$];
        if (q.table_id !== ita_table_e'(t) || q.op !== ita_tbl_op_e'(op) || q.index !== index
            || q.wdata !== data)
          ita_ub::fail($sformatf(
                       "%s: bus request table %0d op %0d index %h wdata %h, expected %0d %s",
                       what,
                       q.table_id,
                       q.op,
                       q.index,
                       q.wdata,
                       t,
                       $sformatf(
                           "%0d %h %h", op, index, data
                       )
                       ));
        if (t == 5'(SILENT_TABLE)) begin
          m.m_status               = TBL_ERR_TIMEOUT;
          m.m_rdata                = '{default: '0};
          m.m_result               = '0;
          m.m_irq_raw[IRQ_TIMEOUT] = 1'b1;
          if (drv.last_b_valid_time < rsp.req_time + 64'(TBL_TIMEOUT * 2 * CORE_HALF_PS))
            ita_ub::fail($sformatf(
                         "%s: timeout answered %0d ps after the request, before %0d cycles",
                         what,
                         drv.last_b_valid_time - rsp.req_time,
                         TBL_TIMEOUT
                         ));
          if (drv.last_b_valid_time > rsp.req_time + 64'((TBL_TIMEOUT + 200) * 2 * CORE_HALF_PS))
            ita_ub::fail($sformatf(
                         "%s: timeout answered %0d ps after the request, expected %0d cycles",
                         what,
                         drv.last_b_valid_time - rsp.req_time,
                         TBL_TIMEOUT
                         ));
        end else if (!rsp.rsp_sent) begin
          ita_ub::fail($sformatf("%s: write response before the table answered", what));
          m.m_status       = TBL_OK;
          m.m_rdata_known  = 1'b0;
          m.m_result_known = 1'b0;
        end else begin
          if (rsp.rsp_time >= drv.last_b_valid_time)
            ita_ub::fail($sformatf(
                         "%s: BVALID at %0d, table response at %0d",
                         what,
                         drv.last_b_valid_time,
                         rsp.rsp_time
                         ));
          m.m_status = rsp.last_rsp.status;
          for (int i = 0; i < 4; i++) m.m_rdata[i] = rsp.last_rsp.rdata[32*i+:32];
          m.m_result = rsp.last_rsp.index;
        end
      end
      if (exp_status >= 0 && m.m_status !== 3'(exp_status))
        ita_ub::fail($sformatf("%s: status %0d, expected %0d", what, m.m_status, exp_status));
    end else begin
      if (rsp.req_log.size() != n_before)
        ita_ub::fail($sformatf("%s: a local or undefined access appeared on the table bus", what));
      m.m_result_known = 1'b0;
      m.m_rdata_known  = 1'b0;
      if (local_port && op inside {3'(TBL_OP_READ), 3'(TBL_OP_WRITE)}) begin
        if (index >= na) m.m_status = TBL_ERR_RANGE;
        else begin
          m.m_status       = TBL_OK;
          m.m_result       = index;
          m.m_result_known = 1'b1;
          if (op == 3'(TBL_OP_READ)) begin
            m.m_rdata = '{default: '0};
            m.m_rdata[0][30:0] = {
              m.m_limit[index], m.m_move[index], m.m_en[index], m.m_vid[index], m.m_learn[index]
            };
            m.m_rdata_known = 1'b1;
          end else begin
            m.m_limit[index] = data[30:15];
            m.m_move[index]  = data[14];
            m.m_en[index]    = data[13];
            m.m_vid[index]   = data[12:1];
            m.m_learn[index] = data[0];
          end
        end
      end else m.m_status = TBL_ERR_OP;
      if (exp_status >= 0 && m.m_status !== 3'(exp_status))
        ita_ub::fail($sformatf("%s: model status %0d, expected %0d", what, m.m_status, exp_status));
    end
    exp_resp = status_resp(m.m_status);
    if (resp !== exp_resp)
      ita_ub::fail($sformatf(
                   "%s: go write (table %0d op %0d index %h) response %0d, expected %0d"
                   , what,
                   t,
                   op,
                   index,
                   resp,
                   exp_resp
                   ));
    m.check_outputs(what);
    rd_check(A_TBL_STATUS, what);
    rd_check(A_TBL_RESULT_INDEX, what);
    for (int i = 0; i < 4; i++) rd_check(A_TBL_RDATA0 + 16'(4 * i), what);
    rd_check(A_TBL_CMD, what);
  endtask

  task automatic core_reset(input int unsigned cycles);
    @(negedge vif.core_clk);
    vif.core_rst_n = 1'b0;
    repeat (cycles) @(negedge vif.core_clk);
    vif.core_rst_n = 1'b1;
  endtask

  function automatic logic [127:0] rand128();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [127:0] mac_entry(bit stat, logic [11:0] vid, logic [47:0] mac,
                                             logic [3:0] port);
    return {62'($urandom), 1'b1, stat, vid, mac, port};
  endfunction

  // TBL_STATUS while an access runs: busy, not done (the status field is left open).
  task automatic check_busy(input string what);
    logic [31:0] d;
    logic [ 1:0] resp;
    rd(A_TBL_STATUS, d, resp);
    if (resp !== OKAY || d[1:0] !== 2'b01)
      ita_ub::fail($sformatf(
                   "%s: TBL_STATUS = %08h (response %0d), expected busy and not done", what, d, resp
                   ));
  endtask
endclass
