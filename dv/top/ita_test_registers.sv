// ita_test_registers: every register of the register description, from the table generated
// from it (dv/tests/cases/ita_reg_table.svh, one entry per register with its address, reset
// value and per-bit access masks), then the layouts of the specification (interfaces chapter,
// "Registers") checked independently against the configuration record.
// Table pass, on the idle switch right after reset: every register reads its reset value
// (status bits included) with unimplemented bits zero and OKAY; then RO bits ignore writes,
// RW bits hold what was written (all ones, all zeros, a random pattern), W1C bits stay clear,
// byte strobes are honoured per byte lane, write-to-act bits are never written with 1; every
// word address of 0x0000-0x0FFF that the table does not list, and a sample above, answers
// SLVERR with read data zero on read and SLVERR on write. Without the table the test fails.
class ita_test_registers extends ita_test_base;
  function new(ita_env env);
    super.new("registers", env);
  endfunction

  task automatic expect_rd(logic [15:0] addr, logic [31:0] exp_v, logic [31:0] mask, string what);
    logic [31:0] v;
    env.regs.rd(addr, v);
    if ((v & mask) !== (exp_v & mask)) begin
      ita_log::error(
          $sformatf(
          "%s (0x%04x): read 0x%08x, expected 0x%08x (mask 0x%08x)", what, addr, v, exp_v, mask));
    end
  endtask

  task automatic check_ro(logic [15:0] addr, logic [31:0] exp_v, string what);
    logic [1:0] resp;
    expect_rd(addr, exp_v, 32'hFFFF_FFFF, {what, " reset"});
    env.axil.write(addr, ~exp_v, 4'hF, resp);
    expect_rd(addr, exp_v, 32'hFFFF_FFFF, {what, " after write"});
  endtask

  task automatic check_rw(logic [15:0] addr, logic [31:0] reset_v, logic [31:0] impl, string what);
    logic [31:0] pat;
    expect_rd(addr, reset_v, 32'hFFFF_FFFF, {what, " reset"});
    for (int i = 0; i < 3; i++) begin
      pat = (i == 0) ? 32'hFFFF_FFFF : ((i == 1) ? 32'h0 : $urandom());
      env.regs.wr(addr, pat);
      expect_rd(addr, pat & impl, 32'hFFFF_FFFF, {what, " readback"});
    end
    env.regs.wr(addr, reset_v);
  endtask

  // The snapshot window, 0x8000 - 0xDFFF: mapped, not a register.
  static function automatic bit in_window(logic [15:0] a);
    return a >= 16'h8000 && a <= 16'hDFFF;
  endfunction

  task automatic check_unmapped(logic [15:0] addr);
    logic [31:0] v;
    logic [ 1:0] resp;
    env.axil.read(addr, v, resp);
    if (resp !== ita_reg_addr_pkg::SLVERR || v !== 32'h0) begin
      ita_log::error($sformatf("unmapped read 0x%04x: response %0d data 0x%08x", addr, resp, v));
    end
    env.axil.write(addr, $urandom(), 4'hF, resp);
    if (resp !== ita_reg_addr_pkg::SLVERR) begin
      ita_log::error($sformatf("unmapped write 0x%04x: response %0d", addr, resp));
    end
  endtask

`ifdef ITA_REG_TABLE
  // Reset values of every register, read before anything is written.
  task automatic table_reset_pass(ref ita_reg_desc_t t[$]);
    foreach (t[i]) begin
      logic [31:0] v;
      logic [ 1:0] resp;
      env.axil.read(t[i].addr, v, resp);
      if (resp !== ita_reg_addr_pkg::OKAY) begin
        ita_log::error($sformatf("%s (0x%04x): read response %0d", t[i].name, t[i].addr, resp));
      end
      if ((v & ~t[i].impl) !== 32'h0) begin
        ita_log::error(
            $sformatf(
            "%s (0x%04x): unimplemented bits read 0x%08x", t[i].name, t[i].addr, v & ~t[i].impl));
      end
      // Status bits that the hardware sets on its own after reset (FREE_CELLS, L3_STATUS) are
      // checked by the directed part.
      if ((v & t[i].impl & ~t[i].hw) !== (t[i].reset & t[i].impl & ~t[i].hw)) begin
        ita_log::error($sformatf(
                       "%s (0x%04x): reset value 0x%08x, table 0x%08x",
                       t[i].name,
                       t[i].addr,
                       v & t[i].impl,
                       t[i].reset & t[i].impl
                       ));
      end
    end
  endtask

  // Access types of one register: writes of patterns (never a 1 to a write-to-act bit),
  // checked through the bits whose value the write fully determines, then the reset value of
  // the RW bits restored.
  task automatic table_access(ita_reg_desc_t d);
    logic [31:0] cur_v;
    logic [31:0] v;
    logic [31:0] pat;
    logic [31:0] expv;
    logic [31:0] chk;
    logic [31:0] strb_mask;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    env.regs.rd(d.addr, cur_v);
    // Compared bits: RO and RW bits the hardware does not change on an idle switch.
    chk = (d.ro | d.rw | d.w1c) & d.impl & ~d.hw;
    for (int k = 0; k < 3; k++) begin
      pat = (k == 0) ? 32'hFFFF_FFFF : ((k == 1) ? 32'h0 : $urandom());
      pat &= ~d.wo1;
      env.axil.write(d.addr, pat, 4'hF, resp);
      if (resp !== ita_reg_addr_pkg::OKAY) begin
        ita_log::error($sformatf("%s (0x%04x): write response %0d", d.name, d.addr, resp));
      end
      env.regs.rd(d.addr, v);
      // RW bits read the pattern, RO bits keep their value, W1C bits stay clear.
      expv = (pat & d.rw) | (cur_v & d.ro) | (cur_v & d.w1c & ~pat);
      if ((v & chk) !== (expv & chk) || (v & ~d.impl) !== 32'h0) begin
        ita_log::error($sformatf(
                       {
                         "%s (0x%04x): wrote 0x%08x, read 0x%08x, expected 0x%08x ", "(mask 0x%08x)"
                       },
                       d.name,
                       d.addr,
                       pat,
                       v,
                       expv,
                       chk
                       ));
      end
      cur_v = (v & ~d.hw) | (cur_v & d.hw);
    end
    // Byte strobes: only the strobed lanes of the RW bits change.
    if ((d.rw & d.impl) != 0) begin
      env.regs.wr(d.addr, d.rw & ~d.wo1);
      strb      = 4'($urandom_range(14, 1));
      strb_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      env.regs.wr(d.addr, 32'h0, ita_reg_addr_pkg::OKAY, strb);
      env.regs.rd(d.addr, v);
      expv = d.rw & ~strb_mask;
      if ((v & d.rw & ~d.hw) !== (expv & ~d.hw)) begin
        ita_log::error($sformatf(
                       "%s (0x%04x): strobes %04b cleared 0x%08x, expected 0x%08x",
                       d.name,
                       d.addr,
                       strb,
                       d.rw & ~v,
                       d.rw & strb_mask
                       ));
      end
      env.regs.wr(d.addr, d.reset & d.rw & ~d.wo1);
    end
  endtask

  task automatic table_pass();
    ita_reg_desc_t t     [$];
    bit            listed[int unsigned];
    ita_reg_table_get(env.cfg.num_ports != 8, t);
    if (t.size() == 0) begin
      ita_log::error("register table empty for this configuration");
      return;
    end
    table_reset_pass(t);
    foreach (t[i]) begin
      listed[t[i].addr>>2] = 1'b1;
      table_access(t[i]);
    end
    for (int unsigned w = 0; w < 16'h1000 / 4; w++) begin
      if (!listed.exists(w)) check_unmapped(16'(4 * w));
    end
    for (int i = 0; i < 16; i++) begin
      logic [15:0] a;
      a = 16'h1000 + (16'($urandom_range(16'hEFFF)) & 16'hFFFC);
      if (!listed.exists(a >> 2) && !in_window(a)) check_unmapped(a);
    end
    ita_log::info($sformatf(
                  "register table: %0d registers, %0d unmapped word addresses checked",
                  t.size(),
                  16'h1000 / 4 - listed.num() + 16
                  ));
  endtask
`endif

  // No traffic: the port clocks stop for the whole test (the AXI4-Lite master keeps its random
  // delays).
  virtual task body();
    env.port_clocks_stop();
`ifdef ITA_REG_TABLE
    table_pass();
`else
    ita_log::error("register table dv/tests/cases/ita_reg_table.svh not built in: check not run");
`endif
    spec_pass();
    env.port_clocks_run();
  endtask

  task automatic spec_pass();
    ita_pkg::ita_cfg_t        c;
    logic              [31:0] v;
    int unsigned              np;
    c  = env.cfg;
    np = env.np;
    // Identification and configuration.
    check_ro(16'h0000, 32'h4954_4153, "ID");
    check_ro(16'h0004, 32'h0001_0000, "VERSION");
    check_ro(16'h0008, {16'(c.core_bytes * 8), 8'(c.queues_per_port), 8'(c.num_ports)},
             "CFG_PORTS");
    check_ro(16'h000C, c.buffer_bytes, "CFG_BUFFER");
    check_ro(16'h0010, {8'(c.mac_cam_entries), 24'(c.mac_entries)}, "CFG_MAC");
    check_ro(16'h0014, {16'(c.ipv6_prefixes), 16'(c.ipv4_prefixes)}, "CFG_ROUTES");
    check_ro(16'h0018, {16'(c.mcast_groups), 16'(c.next_hops)}, "CFG_TABLES");
    check_ro(16'h001C, c.capture_entries, "CFG_CAPTURE");
    // SCRATCH: RW with byte strobes.
    env.regs.wr(16'h0020, 32'h0);
    env.regs.wr(16'h0020, 32'hA1B2_C3D4, ita_reg_addr_pkg::OKAY, 4'b0101);
    expect_rd(16'h0020, 32'h00B2_00D4, 32'hFFFF_FFFF, "SCRATCH strobes 0101");
    env.regs.wr(16'h0020, 32'h5566_7788, ita_reg_addr_pkg::OKAY, 4'b1000);
    expect_rd(16'h0020, 32'h55B2_00D4, 32'hFFFF_FFFF, "SCRATCH strobes 1000");
    env.regs.wr(16'h0020, 32'hFFFF_FFFF);
    expect_rd(16'h0020, 32'hFFFF_FFFF, 32'hFFFF_FFFF, "SCRATCH full");
    // Interrupts: bits 0 to 5 and bit 10 (queue_flush) exist.
    expect_rd(16'h0100, 32'h0, 32'hFFFF_FFFF, "IRQ_STATUS reset");
    check_rw(16'h0104, 32'h0, 32'h0000_05FF, "IRQ_ENABLE");
    expect_rd(16'h0108, 32'h0, 32'hFFFF_FFFF, "IRQ_RAW reset");
    // Learning and aging.
    check_rw(16'h0300, 32'h0, 32'h1, "AGE_CTRL");
    check_rw(16'h0304, 32'd183105, 32'hFFFF_FFFF, "AGE_TIME");
    for (int i = 0; i < 9; i++) begin
      check_ro(16'h0308 + 16'(i == 0 ? 0 : 4 + 4 * i), 32'h0, "AGE_STATUS and learn counters");
    end
    // Global control.
    check_rw(16'h0200, 32'(ita_pkg::MISS_TRAP), 32'h3, "MISS_POLICY");
    expect_rd(16'h0208, 32'(c.buffer_bytes / ita_pkg::CELL_BYTES), 32'hFFFF_FFFF,
              "PORT_CELL_LIMIT reset");
    expect_rd(16'h0204, 32'(c.buffer_bytes / ita_pkg::CELL_BYTES), 32'hFFFF_FFFF,
              "FREE_CELLS reset");
    // Routing: the route and next-hop tables finish their clear sweep after reset.
    begin
      logic        [31:0] l3_status;
      int unsigned        polls;
      polls = 0;
      do begin
        env.regs.rd(16'h05A0, l3_status);
        polls++;
      end while (l3_status[2:0] != 3'b111 && polls < 2000);
      if (l3_status !== 32'h7) begin
        ita_log::error($sformatf("L3_STATUS 0x%08x after %0d reads, expected 0x7", l3_status, polls
                       ));
      end
    end
    // Queue stop and flush (registers chapter, "Queue stop and flush"): QUEUE_STOP RW; the
    // queue field of FLUSH_CTRL RW through byte lane 0 (go, in lane 3, is never written here);
    // FLUSH_STATUS reads 0 after reset.
    expect_rd(16'h0D14, 32'h0, 32'hFFFF_FFFF, "FLUSH_STATUS reset");
    for (int i = 0; i < 3; i++) begin
      check_rw(16'h0D00 + 16'(4 * i), 32'h0, 32'hFFFF_FFFF, "QUEUE_STOP");
      env.regs.wr(16'h0D00 + 16'(4 * i), 32'h0);
    end
    expect_rd(16'h0D10, 32'h0, 32'hFFFF_FFFF, "FLUSH_CTRL reset");
    env.regs.wr(16'h0D10, 32'hFFFF_FFDA, ita_reg_addr_pkg::OKAY, 4'b0001);
    expect_rd(16'h0D10, 32'h0000_005A, 32'hFFFF_FFFF, "FLUSH_CTRL queue");
    env.regs.wr(16'h0D10, 32'h0, ita_reg_addr_pkg::OKAY, 4'b0001);
    // Per-port registers, CPU port last.
    for (int unsigned p = 0; p <= np; p++) begin
      check_rw(ita_regs::port_ctrl_addr(p), 32'h1, 32'h7, $sformatf("PORT_CTRL[%0d]", p));
      // Learn limit RW; the learned entries above it read 0 on the idle switch.
      check_rw(ita_reg_addr_pkg::A_PORT_LEARN_LIMIT + 16'(16 * p), 32'hFFFF, 32'hFFFF, $sformatf(
               "PORT_LEARN_LIMIT[%0d]", p));
      check_rw(ita_regs::port_vlan_addr(p), 32'h1, 32'hFFF, $sformatf("PORT_VLAN[%0d]", p));
    end
    // Table access registers.
    check_rw(16'h0804, 32'h0, 32'h00FF_FFFF, "TBL_INDEX");
    for (int i = 0; i < 4; i++)
      check_rw(16'h0810 + 16'(4 * i), 32'h0, 32'hFFFF_FFFF, $sformatf("TBL_WDATA%0d", i));
    expect_rd(16'h0830, 32'h0, 32'h0000_0001, "TBL_STATUS busy at reset");
    expect_rd(16'h0900, 32'h0, 32'h0000_0100, "SNAP_CTRL busy at reset");
    // Unmapped addresses.
    check_unmapped(16'h0024);
    check_unmapped(16'h00FC);
    check_unmapped(16'h010C);
    check_unmapped(16'h02FC);
    check_unmapped(16'h030C);
    check_unmapped(16'h0330);
    check_unmapped(16'h03FC);
    check_unmapped(16'h040C);
    check_unmapped(16'h0218);
    check_unmapped(ita_regs::port_ctrl_addr(np + 1));
    check_unmapped(ita_regs::port_vlan_addr(np + 1));
    check_unmapped(16'h0808);
    check_unmapped(16'h080C);
    check_unmapped(16'h0838);
    check_unmapped(16'h0904);
    check_unmapped(16'h100C);
    check_unmapped(16'hE000);
    check_unmapped(16'hFFFC);
    for (int i = 0; i < 8; i++) begin
      logic [15:0] a;
      a = 16'h1000 + 16'($urandom_range(16'hEFFC) & 16'hFFFC);
      if (!in_window(a) && !(a >= 16'h1200 && a < 16'h1220) && !(a >= 16'h1000 && a < 16'h100C))
        check_unmapped(a);
    end
    // The snapshot window (register reference, "Snapshot window"): before any snapshot every
    // counter reads zero, OKAY; a write answers SLVERR; past the counters it is unmapped.
    begin
      logic [31:0] wv;
      logic [ 1:0] wresp;
      for (int i = 0; i < 8; i++) begin
        logic [15:0] a;
        a = 16'h8000 + 16'(8 * (8 * $urandom_range(env.np) + $urandom_range(5)) + 4 * (i % 2));
        expect_rd(a, 32'h0, 32'hFFFF_FFFF, "snapshot window before a snapshot");
      end
      env.axil.write(16'h8000, $urandom(), 4'hF, wresp);
      if (wresp !== ita_reg_addr_pkg::SLVERR)
        ita_log::error($sformatf("snapshot window write: response %0d, expected SLVERR", wresp));
      env.axil.read(16'hDFFC, wv, wresp);
      if (wresp !== ita_reg_addr_pkg::SLVERR)
        ita_log::error(
            $sformatf("snapshot window 0xDFFC (counter 0xBFF, out of range): response %0d", wresp));
    end
  endtask
endclass
