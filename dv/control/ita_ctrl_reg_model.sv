// ita_ctrl_reg_model: register model of the control testbench, written from the register
// reference: the value of every register of the control unit's own blocks (identification,
// interrupts, admission limit, aging, ports, table access, snapshot), the model of a plain
// write (byte strobes, W1C, read-only bits) and the check of the configuration outputs; the
// status registers of the other units' blocks (admission, routing, multicast, capture, tracer,
// queue flush) from the status inputs that the bench drives, in the register reference's bit
// layout; FREEZE.frozen from the FREEZE writes and the capture trigger's freeze input that the
// bench drives (observability chapter, "Counter freeze"). Which addresses are mapped comes
// from the generated register table (ita_reg_table.svh, from the register description), so
// that registers added there need no edit here; registers of other units read OKAY with a
// value that is not modelled (their reset values are checked against the table). new() checks that the table holds every register modelled here at the address
// used here.
class ita_ctrl_reg_model;
  virtual ita_ctrl_if vif;
  ita_cfg_t cfg;
  int unsigned np;
  int unsigned na;
  int unsigned num_cells;
  ita_reg_desc_t regs[$];  // the register table of this configuration
  int unsigned reg_at[int unsigned];  // word address -> index in regs
  logic [15:0] mapped_list[$];  // every mapped word address, for sweeps
  logic [10:0] irq_bits;  // the defined interrupt bits (register table, IRQ_ENABLE)

  logic [31:0] m_scratch;
  logic [10:0] m_irq_raw;
  logic [10:0] m_irq_en;
  logic m_move[MAX_PORTS+1];
  logic [15:0] m_limit[MAX_PORTS+1];
  logic m_age_en;
  logic [31:0] m_age_time;
  logic [1:0] m_miss;
  logic [14:0] m_free;
  logic [14:0] m_cell_limit;
  logic m_en[MAX_PORTS+1];
  logic m_learn[MAX_PORTS+1];
  logic [11:0] m_vid[MAX_PORTS+1];
  logic [4:0] m_tbl;
  logic [2:0] m_op;
  logic [23:0] m_index;
  logic [31:0] m_wdata[4];
  logic [31:0] m_rdata[4];
  bit m_rdata_known;
  logic [2:0] m_status;
  bit m_done;
  bit m_busy;
  logic [23:0] m_result;
  bit m_result_known;
  bit m_snap_clear;
  bit m_snap_busy;
  bit m_stale_scratch;  // a write answered by the control-side timeout may land later
  logic [31:0] m_scratch_alt;
  logic [31:0] m_other[logic [15:0]];  // RW bits of the other units' registers
  bit m_flush_done;  // FLUSH_STATUS: the last flush command's completion
  bit m_flush_refused;
  logic [15:0] m_flush_pkts;
  bit m_frozen;  // FREEZE.frozen (observability chapter, "Counter freeze")

  function new(virtual ita_ctrl_if vif, ita_cfg_t cfg);
    ita_reg_desc_t irq_desc;
    this.vif  = vif;
    this.cfg  = cfg;
    np        = cfg.num_ports;
    na        = np + 1;
    num_cells = cfg.buffer_bytes / 64;
    ita_reg_table_get(cfg.num_ports != MAX_PORTS, regs);
    // The fast-path registers read the owners' tables (their row reads are checked at the top
    // level, against the owners' real answers): this bench leaves them out.
    regs = regs.find(r) with (!is_fast(r.addr));
    foreach (regs[i]) begin
      reg_at[regs[i].addr] = i;
      mapped_list.push_back(regs[i].addr);
    end
    check_table();
    irq_desc = desc(A_IRQ_ENABLE);
    irq_bits = irq_desc.rw[IRQ_W-1:0];
    reset();
    m_free = 15'(num_cells);
  endfunction

  // The registers modelled here, by their names in the register table.
  function automatic void check_table();
    logic [15:0] at[string];
    foreach (regs[i]) at[regs[i].name] = regs[i].addr;
    expect_reg(at, "ID", A_ID);
    expect_reg(at, "VERSION", A_VERSION);
    expect_reg(at, "CFG_PORTS", A_CFG_PORTS);
    expect_reg(at, "CFG_BUFFER", A_CFG_BUFFER);
    expect_reg(at, "CFG_MAC", A_CFG_MAC);
    expect_reg(at, "CFG_ROUTES", A_CFG_ROUTES);
    expect_reg(at, "CFG_TABLES", A_CFG_TABLES);
    expect_reg(at, "CFG_CAPTURE", A_CFG_CAPTURE);
    expect_reg(at, "SCRATCH", A_SCRATCH);
    expect_reg(at, "IRQ_STATUS", A_IRQ_STATUS);
    expect_reg(at, "IRQ_ENABLE", A_IRQ_ENABLE);
    expect_reg(at, "IRQ_RAW", A_IRQ_RAW);
    expect_reg(at, "MISS_POLICY", A_MISS_POLICY);
    expect_reg(at, "FREE_CELLS", A_FREE_CELLS);
    expect_reg(at, "ADM_GLOBAL_LIMIT", A_ADM_GLOBAL_LIMIT);
    expect_reg(at, "AGE_CTRL", A_AGE_CTRL);
    expect_reg(at, "AGE_TIME", A_AGE_TIME);
    expect_reg(at, "AGE_STATUS", A_AGE_STATUS);
    expect_reg(at, "LEARN_NEW", A_LEARN_EVT);
    expect_reg(at, "AGE_SWEEPS", A_LEARN_EVT_LAST);
    for (int p = 0; p < na; p++) begin
      expect_reg(at, $sformatf("PORT[%0d].PORT_CTRL", p), A_PORT_CTRL + 16'(16 * p));
      expect_reg(at, $sformatf("PORT[%0d].PORT_VLAN", p), A_PORT_CTRL + 16'(16 * p + 4));
      expect_reg(at, $sformatf("PORT[%0d].PORT_LEARN_LIMIT", p), A_PORT_CTRL + 16'(16 * p + 8));
    end
    expect_reg(at, "TBL_CMD", A_TBL_CMD);
    expect_reg(at, "TBL_INDEX", A_TBL_INDEX);
    for (int i = 0; i < 4; i++) begin
      expect_reg(at, $sformatf("TBL_WDATA[%0d]", i), A_TBL_WDATA0 + 16'(4 * i));
      expect_reg(at, $sformatf("TBL_RDATA[%0d]", i), A_TBL_RDATA0 + 16'(4 * i));
    end
    expect_reg(at, "TBL_STATUS", A_TBL_STATUS);
    expect_reg(at, "TBL_RESULT_INDEX", A_TBL_RESULT_INDEX);
    expect_reg(at, "SNAP_CTRL", A_SNAP_CTRL);
    expect_reg(at, "ADM_USED_CELLS", A_ADM_USED_CELLS);
    expect_reg(at, "ADM_TRAP_CELLS", A_ADM_TRAP_CELLS);
    expect_reg(at, "L3_STATUS", A_L3_STATUS);
    expect_reg(at, "MCAST_STATUS", A_MCAST_STATUS);
    expect_reg(at, "CAP_STATUS", A_CAP_STATUS);
    expect_reg(at, "CAP_INDEX", A_CAP_INDEX);
    expect_reg(at, "CAP_MATCHES", A_CAP_MATCHES);
    expect_reg(at, "TRACE_STATUS", A_TRACE_STATUS);
    expect_reg(at, "FLUSH_STATUS", A_FLUSH_STATUS);
    expect_reg(at, "FREEZE", A_FREEZE);
    foreach (regs[i]) begin
      if (regs[i].addr inside {A_IRQ_STATUS, A_IRQ_ENABLE, A_IRQ_RAW}
          && regs[i].impl[31:IRQ_W] != 0)
        ita_ub::fail($sformatf("register table: %s has bits above %0d", regs[i].name, IRQ_W - 1));
    end
    if (!is_mapped(A_LEARN_EVT + 16'h4) || !is_mapped(A_LEARN_EVT_LAST - 16'h4))
      ita_ub::fail("register table: learn and age counters not contiguous");
  endfunction

  function automatic void expect_reg(logic [15:0] at[string], string name, logic [15:0] a);
    if (!at.exists(name)) ita_ub::fail($sformatf("register table: no register %s", name));
    else if (at[name] !== a)
      ita_ub::fail($sformatf(
                   "register table: %s at %04h, the bench models it at %04h", name, at[name], a));
  endfunction

  function automatic bit is_mapped(logic [15:0] a);
    return reg_at.exists({a[15:2], 2'b00}) || is_fast(a);
  endfunction

  // Fast table reads (0x1200 - 0x12FF) and the snapshot window (0x8000 - 0xDFFF).
  static function automatic bit is_fast(logic [15:0] a);
    return (a >= 16'h1200 && a <= 16'h12FF) || (a >= 16'h8000 && a <= 16'hDFFF);
  endfunction

  // The table entry of a mapped address.
  function automatic ita_reg_desc_t desc(logic [15:0] a);
    return regs[reg_at[{a[15:2], 2'b00}]];
  endfunction

  function automatic void reset();
    m_other.delete();
    m_scratch    = '0;
    m_irq_raw    = '0;
    m_irq_en     = '0;
    m_miss       = 2'd0;
    m_cell_limit = 15'(num_cells);
    for (int p = 0; p < na; p++) begin
      m_en[p]    = 1'b1;
      m_learn[p] = 1'b0;
      m_vid[p]   = 12'd1;
      m_move[p]  = 1'b0;
      m_limit[p] = 16'hFFFF;
    end
    m_age_en   = 1'b0;
    m_age_time = 32'd183105;
    m_tbl      = '0;
    m_op       = '0;
    m_index    = '0;
    for (int i = 0; i < 4; i++) begin
      m_wdata[i] = '0;
      m_rdata[i] = '0;
    end
    m_rdata_known   = 1'b1;
    m_status        = '0;
    m_done          = 1'b0;
    m_busy          = 1'b0;
    m_result        = '0;
    m_result_known  = 1'b1;
    m_snap_clear    = 1'b0;
    m_snap_busy     = 1'b0;
    m_stale_scratch = 1'b0;
    m_flush_done    = 1'b0;
    m_flush_refused = 1'b0;
    m_flush_pkts    = '0;
    m_frozen        = 1'b0;
  endfunction

  // A status register of another unit's block: its value from the status inputs (register
  // reference; observability chapter, "Registers"); is_status = 0 for any other address.
  function automatic logic [31:0] status_value(logic [15:0] w, output bit is_status);
    is_status = 1'b1;
    case (w)
      A_ADM_USED_CELLS: return 32'(vif.adm_used);
      A_ADM_TRAP_CELLS: return 32'(vif.adm_cpu_used);
      A_L3_STATUS: return {29'd0, vif.l3_ready};
      A_MCAST_STATUS: return {31'd0, vif.mcast_ready};
      A_CAP_STATUS:
      return {
        6'd0,
        10'(vif.cap_status.count),
        12'd0,
        vif.cap_status.wrapped,
        vif.cap_status.done,
        vif.cap_status.triggered,
        vif.cap_status.running
      };
      A_CAP_INDEX: return {7'd0, 9'(vif.cap_status.trig_index), 7'd0, 9'(vif.cap_status.wr_index)};
      A_CAP_MATCHES: return vif.cap_status.match_count;
      A_TRACE_STATUS:
      return {
        vif.trace_status.missed,
        vif.trace_status.done_count,
        4'(vif.trace_status.held),
        3'd0,
        vif.trace_status.busy
      };
      A_FLUSH_STATUS: return {m_flush_pkts, 13'd0, m_flush_refused, m_flush_done, vif.flush_busy};
      default: begin
        is_status = 1'b0;
        return '0;
      end
    endcase
  endfunction

  function automatic bit is_port_reg(logic [15:0] w, output int unsigned p);
    p = int'(w[11:4]) - int'(A_PORT_CTRL[11:4]);
    return w >= A_PORT_CTRL && w < A_PORT_CTRL + 16'(16 * na) && w[3:0] inside {4'h0, 4'h4, 4'h8};
  endfunction

  // Expected read value; known = 0 where the specification leaves the value open.
  function automatic logic [31:0] exp_value(logic [15:0] a, output bit known);
    logic        [15:0] w;
    int unsigned        p;
    w     = {a[15:2], 2'b00};
    known = 1'b1;
    if (is_port_reg(w, p)) begin
      if (w[3:0] == 4'h0) return {29'd0, m_move[p], m_learn[p], m_en[p]};
      if (w[3:0] == 4'h8) return {vif.learn_stats.learned[p], m_limit[p]};
      return {20'd0, m_vid[p]};
    end
    if (w >= A_LEARN_EVT && w <= A_LEARN_EVT_LAST)
      return vif.learn_stats.events[(w-A_LEARN_EVT)>>2];
    if (w >= A_TBL_WDATA0 && w < A_TBL_WDATA0 + 16'h10) return m_wdata[w[3:2]];
    if (w >= A_TBL_RDATA0 && w < A_TBL_RDATA0 + 16'h10) begin
      known = m_rdata_known;
      return m_rdata[w[3:2]];
    end
    case (w)
      A_ID: return ID_VALUE;
      A_VERSION: return VERSION_VALUE;
      A_CFG_PORTS: return {16'(cfg.core_bytes * 8), 8'(cfg.queues_per_port), 8'(cfg.num_ports)};
      A_CFG_BUFFER: return cfg.buffer_bytes;
      A_CFG_MAC: return {8'(cfg.mac_cam_entries), 24'(cfg.mac_entries)};
      A_CFG_ROUTES: return {16'(cfg.ipv6_prefixes), 16'(cfg.ipv4_prefixes)};
      A_CFG_TABLES: return {16'(cfg.mcast_groups), 16'(cfg.next_hops)};
      A_CFG_CAPTURE: return cfg.capture_entries;
      A_SCRATCH: begin
        known = !m_stale_scratch;
        return m_scratch;
      end
      A_IRQ_STATUS: return {21'd0, m_irq_raw & m_irq_en};
      A_IRQ_ENABLE: return {21'd0, m_irq_en};
      A_IRQ_RAW: return {21'd0, m_irq_raw};
      A_AGE_CTRL: return {31'd0, m_age_en};
      A_AGE_TIME: return m_age_time;
      A_AGE_STATUS: return {31'd0, vif.learn_stats.age_busy};
      A_MISS_POLICY: return {30'd0, m_miss};
      A_FREE_CELLS: return {17'd0, m_free};
      A_ADM_GLOBAL_LIMIT: return {17'd0, m_cell_limit};
      A_TBL_CMD: return {21'd0, m_op, 3'd0, m_tbl};
      A_TBL_INDEX: return {8'd0, m_index};
      A_TBL_STATUS: return {27'd0, m_status, m_done, m_busy};
      A_TBL_RESULT_INDEX: begin
        known = m_result_known;
        return {8'd0, m_result};
      end
      A_SNAP_CTRL: return {23'd0, m_snap_busy, 6'd0, m_snap_clear, 1'b0};
      // FREEZE: frozen; release and freeze are WO1 and read 0.
      A_FREEZE: return {31'd0, m_frozen};
      // Registers of the other units (register table): their status registers from the
      // status inputs, else their RW bits that hardware does not change, from the reset value
      // and the writes (cmp_mask); unmapped: zero.
      default: begin
        bit          is_status;
        logic [31:0] v;
        v = status_value(w, is_status);
        if (is_status) return v;
        known = !is_mapped(w) || (other_mask(w) != '0);
        return is_mapped(w) ? other_value(w) : '0;
      end
    endcase
  endfunction

  function automatic logic [31:0] other_mask(logic [15:0] w);
    ita_reg_desc_t d;
    d = desc(w);
    return d.rw & ~d.hw & ~d.wo1 & ~d.w1c;
  endfunction

  function automatic logic [31:0] other_value(logic [15:0] w);
    return m_other.exists(w) ? m_other[w] : (desc(w).reset & other_mask(w));
  endfunction

  // Bits of a read that exp_value predicts: all of them, but the RW bits alone of the
  // registers of the other units.
  function automatic logic [31:0] cmp_mask(logic [15:0] a);
    logic        [15:0] w;
    int unsigned        p;
    w = {a[15:2], 2'b00};
    if (!is_mapped(w) || is_port_reg(w, p)) return '1;
    if (w >= A_LEARN_EVT && w <= A_LEARN_EVT_LAST) return '1;
    if (w >= A_TBL_WDATA0 && w < A_TBL_RDATA0 + 16'h10) return '1;
    case (w)
      A_ID, A_VERSION, A_CFG_PORTS, A_CFG_BUFFER, A_CFG_MAC, A_CFG_ROUTES, A_CFG_TABLES,
          A_CFG_CAPTURE, A_SCRATCH, A_IRQ_STATUS, A_IRQ_ENABLE, A_IRQ_RAW, A_AGE_CTRL,
          A_AGE_TIME, A_AGE_STATUS, A_MISS_POLICY, A_FREE_CELLS, A_ADM_GLOBAL_LIMIT, A_TBL_CMD,
          A_TBL_INDEX, A_TBL_STATUS, A_TBL_RESULT_INDEX, A_SNAP_CTRL, A_ADM_USED_CELLS,
          A_ADM_TRAP_CELLS, A_L3_STATUS, A_MCAST_STATUS, A_CAP_STATUS, A_CAP_INDEX,
          A_CAP_MATCHES, A_TRACE_STATUS, A_FLUSH_STATUS, A_FREEZE:
      return '1;
      default: return other_mask(w);
    endcase
  endfunction

  function automatic logic [31:0] strb_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    return (old & ~strb_mask(strb)) | (data & strb_mask(strb));
  endfunction

  // Model of a write that does not start a table access or a snapshot.
  function automatic void write(logic [15:0] a, logic [31:0] d, logic [3:0] s);
    logic        [15:0] w;
    int unsigned        p;
    logic        [31:0] v;
    w = {a[15:2], 2'b00};
    if (is_port_reg(w, p)) begin
      if (w[3:0] == 4'h0) begin
        v          = merge({29'd0, m_move[p], m_learn[p], m_en[p]}, d, s);
        m_en[p]    = v[0];
        m_learn[p] = v[1];
        m_move[p]  = v[2];
      end else if (w[3:0] == 4'h8) begin
        v          = merge({16'd0, m_limit[p]}, d, s);
        m_limit[p] = v[15:0];
      end else begin
        v        = merge({20'd0, m_vid[p]}, d, s);
        m_vid[p] = v[11:0];
      end
      return;
    end
    if (w >= A_TBL_WDATA0 && w < A_TBL_WDATA0 + 16'h10) begin
      m_wdata[w[3:2]] = merge(m_wdata[w[3:2]], d, s);
      return;
    end
    case (w)
      A_SCRATCH: begin
        m_scratch       = merge(m_scratch, d, s);
        m_stale_scratch = 1'b0;
      end
      A_IRQ_STATUS: begin
        v         = d & strb_mask(s);
        m_irq_raw = m_irq_raw & ~v[10:0];
      end
      A_IRQ_ENABLE: begin
        v        = merge({21'd0, m_irq_en}, d, s);
        m_irq_en = v[10:0] & irq_bits;
      end
      A_AGE_CTRL: begin
        v        = merge({31'd0, m_age_en}, d, s);
        m_age_en = v[0];
      end
      A_AGE_TIME: m_age_time = merge(m_age_time, d, s);
      A_MISS_POLICY: begin
        v      = merge({30'd0, m_miss}, d, s);
        m_miss = v[1:0];
      end
      A_ADM_GLOBAL_LIMIT: begin
        v            = merge({17'd0, m_cell_limit}, d, s);
        m_cell_limit = v[14:0];
      end
      A_TBL_CMD: begin
        v     = merge({21'd0, m_op, 3'd0, m_tbl}, d, s);
        m_tbl = v[4:0];
        m_op  = v[10:8];
      end
      A_TBL_INDEX: begin
        v       = merge({8'd0, m_index}, d, s);
        m_index = v[23:0];
      end
      A_SNAP_CTRL: begin
        v            = merge({30'd0, m_snap_clear, 1'b0}, d, s);
        m_snap_clear = v[1];
      end
      // FREEZE: release (bit 1) and freeze (bit 2) act with lane 0 strobed; both in one write
      // leave it set (a set wins over a release in the same cycle).
      A_FREEZE: begin
        v = d & strb_mask(s);
        if (v[1]) m_frozen = 1'b0;
        if (v[2]) m_frozen = 1'b1;
      end
      default:    if (is_mapped(w)) m_other[w] = merge(other_value(w), d, s) & other_mask(w);
    endcase
  endfunction

  // Configuration outputs against the model (they are registers of the core clock, written
  // before the write response leaves the core side).
  function automatic void check_outputs(string where);
    for (int p = 0; p < na; p++) begin
      if (vif.port_cfg[p] !== {m_limit[p], m_move[p], m_en[p], m_vid[p], m_learn[p]})
        ita_ub::fail($sformatf(
                     "%s: o_port_cfg[%0d] = %h, expected enable %0d vid %0d learn %0d",
                     where,
                     p,
                     vif.port_cfg[p],
                     m_en[p],
                     m_vid[p],
                     m_learn[p]
                     ));
    end
    if (vif.age_cfg !== {m_age_en, m_age_time})
      ita_ub::fail($sformatf(
                   "%s: o_age_cfg = %h, expected enable %0d time %0d",
                   where,
                   vif.age_cfg,
                   m_age_en,
                   m_age_time
                   ));
    if (2'(vif.miss_policy) !== m_miss)
      ita_ub::fail($sformatf("%s: o_miss_policy = %0d, expected %0d", where, vif.miss_policy, m_miss
                   ));
    if (vif.frozen !== m_frozen)
      ita_ub::fail($sformatf("%s: o_frozen = %b, expected %b", where, vif.frozen, m_frozen));
    if (vif.adm_cfg.global_limit !== m_cell_limit)
      ita_ub::fail($sformatf(
                   "%s: o_adm_cfg.global_limit = %0d, expected %0d",
                   where,
                   vif.adm_cfg.global_limit,
                   m_cell_limit
                   ));
  endfunction

  // A table access (table t, operation op) that ended with the owner's response r.
  function automatic void table_answered(logic [4:0] t, logic [2:0] op, ita_tbl_rsp_t r);
    m_tbl    = t;
    m_op     = op;
    m_busy   = 1'b0;
    m_done   = 1'b1;
    m_status = r.status;
    for (int i = 0; i < 4; i++) m_rdata[i] = r.rdata[32*i+:32];
    m_rdata_known  = 1'b1;
    m_result       = r.index;
    m_result_known = 1'b1;
  endfunction

  // A table access that ended with the table-access timeout: zero data, interrupt source 0.
  function automatic void table_timed_out(logic [4:0] t, logic [2:0] op);
    m_tbl                  = t;
    m_op                   = op;
    m_busy                 = 1'b0;
    m_done                 = 1'b1;
    m_status               = TBL_ERR_TIMEOUT;
    m_rdata                = '{default: '0};
    m_rdata_known          = 1'b1;
    m_result               = '0;
    m_result_known         = 1'b1;
    m_irq_raw[IRQ_TIMEOUT] = 1'b1;
  endfunction
endclass
