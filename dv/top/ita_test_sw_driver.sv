// ita_test_sw_driver: the block driven by the software driver (sw/ita_driver.c) through DPI-C.
// Every driver call runs on a worker thread of dv/top/ita_sw_dpi.c whose register accessors
// hand each access to this test, which runs it on the AXI4-Lite master (random channel delays
// and ready) and hands the response back; the driver code itself is unchanged.
// Checked against the specification and the reference model: ita_init reads the ID and the
// configuration record's ports and queues; MAC entries inserted through the indirect table
// access answer distinct indices inside the table (bucket entries plus CAM), a second insert
// of a key updates it in place, a read by index and a search by key return the entry written,
// a write by index replaces it, a deleted key then misses; after random traffic the snapshot
// port counters equal the model's counts (transmitted ones: the egress monitors' counts) and
// the live counters; all cells are free when the switch is idle; an access to a table with no
// owner ends at once with TBL_ERR_OP and zero data (no timeout), and inserts into the full
// table end with TBL_ERR_FULL; the interrupt service reads exactly the pending enabled sources
// (snap_done, insert_fail; tbl_timeout stays clear), clears them, and o_irq follows. Lab-min's
// table is filled whole; Edge-switch's, too large for that, is filled in one pair of buckets
// and the CAM (fill_pair).

class ita_test_sw_driver extends ita_test_base;
  // Driver return codes (ita_driver.h).
  // Table status codes of the driver (ita_driver.h): ITA_ERR_TBL_BASE - status.
  localparam int ITA_ERR_TBL_FULL = -12;
  localparam int ITA_ERR_TBL_MISS = -13;
  localparam int ITA_ERR_TBL_OP = -14;
  // Interrupt bits (registers chapter, "Interrupts").
  localparam int unsigned IRQ_TBL_TIMEOUT = 32'h01;
  localparam int unsigned IRQ_INSERT_FAIL = 32'h02;
  localparam int unsigned IRQ_SNAP_DONE = 32'h10;
  localparam int unsigned IRQ_DET = IRQ_TBL_TIMEOUT | IRQ_INSERT_FAIL | IRQ_SNAP_DONE;
  // Tables up to this many places are filled whole with sequential keys.
  localparam int unsigned FULL_FILL_MAX = 1024;


  function new(ita_env env);
    super.new("sw_driver", env);
    // The cycle watchdog: Edge-switch's run took 86,524 core cycles.
    max_core_cycles = 400000;
  endfunction

  // Runs one driver call to completion (ita_sw_port); returns the driver's return code.
  task automatic drv(input int fn, input int a0 = 0, input int a1 = 0, input int a2 = 0,
                     input int a3 = 0, input longint a64 = 0, output int rc);
    ita_sw_port::call(env, fn, a0, a1, a2, a3, a64, rc);
  endtask

  function void expect_eq(string what, longint got, longint exp_v);
    if (got != exp_v)
      ita_log::error($sformatf("%s: driver gave %0d, expected %0d", what, got, exp_v));
  endfunction

  // The entry fields of the last MAC read or search against the expected entry.
  function void expect_entry(string what, logic [11:0] vid, logic [47:0] mac, int unsigned port,
                             bit is_static);
    expect_eq({what, " valid"}, ita_sw_out(2), 1);
    expect_eq({what, " static"}, ita_sw_out(3), is_static);
    expect_eq({what, " vid"}, ita_sw_out(4), vid);
    expect_eq({what, " port"}, ita_sw_out(5), port);
    expect_eq({what, " mac"}, ita_sw_out64(), mac);
  endfunction

  task automatic irq_service(string what, int unsigned exp_pending);
    int rc;
    drv(ita_sw_port::SW_IRQ_SERVICE, .rc(rc));
    expect_eq({what, ": ita_irq_service rc"}, rc, ita_sw_port::ITA_OK);
    expect_eq({what, ": pending sources"}, ita_sw_out(0), exp_pending);
  endtask

  task automatic expect_irq_line(string what, bit level);
    // o_irq follows IRQ_STATUS within four to six control cycles.
    repeat (8) @(posedge env.ctl.ctrl_clk);
    if (env.axil.vif.irq !== level) begin
      ita_log::error($sformatf("%s: o_irq %b, expected %b", what, env.axil.vif.irq, level));
    end
  endtask

  virtual task body();
    int                 rc;
    int unsigned        cap;
    int unsigned        used;
    logic        [11:0] vids   [4];
    logic        [47:0] macs   [4];
    int unsigned        ports  [4];
    bit                 statics[4];
    int unsigned        idx    [4];
    cap = env.cfg.mac_entries + env.cfg.mac_cam_entries;

    // Initialisation: ID and configuration.
    drv(ita_sw_port::SW_INIT, .rc(rc));
    expect_eq("ita_init rc", rc, ita_sw_port::ITA_OK);
    expect_eq("ita_init num_ports", ita_sw_out(0), env.cfg.num_ports);
    expect_eq("ita_init queues_per_port", ita_sw_out(1), env.cfg.queues_per_port);

    // Stations for the traffic, through the environment (the model keeps in step).
    env.install_stations(2, 1);
    used = 4 * env.np + 1;

    // MAC entries through the driver, in VLANs the traffic does not use.
    for (int i = 0; i < 4; i++) begin
      vids[i]    = 12'(300 + 7 * i);
      macs[i]    = 48'h02_5E_00_00_00_00 | 48'($urandom()) & 48'h0000_FFFF_FFFF;
      ports[i]   = $urandom_range(env.np);
      statics[i] = (i % 2 == 0);
      drv(ita_sw_port::SW_MAC_INSERT, {1'b1, statics[i]}, vids[i], ports[i], 0, macs[i], rc);
      expect_eq($sformatf("insert %0d rc", i), rc, ita_sw_port::ITA_OK);
      expect_eq($sformatf("insert %0d status", i), ita_sw_out(1), ita_pkg::TBL_OK);
      idx[i] = ita_sw_out(0);
      if (idx[i] >= cap)
        ita_log::error($sformatf("insert %0d: index %0d outside the table", i, idx[i]));
      for (int j = 0; j < i; j++) begin
        if (idx[j] == idx[i]) ita_log::error($sformatf("inserts %0d and %0d: same index", j, i));
      end
      if (rc == ita_sw_port::ITA_OK) env.model.mac.insert(vids[i], macs[i], ports[i], statics[i]);
    end
    used += 4;
    // Same key again with another port: updated in place.
    ports[1] = (ports[1] + 1) % (env.np + 1);
    drv(ita_sw_port::SW_MAC_INSERT, {1'b1, statics[1]}, vids[1], ports[1], 0, macs[1], rc);
    expect_eq("re-insert rc", rc, ita_sw_port::ITA_OK);
    expect_eq("re-insert index (in place)", ita_sw_out(0), idx[1]);
    env.model.mac.insert(vids[1], macs[1], ports[1], statics[1]);
    // Write by index: entry 2 at its own index with another port.
    ports[2] = (ports[2] + 2) % (env.np + 1);
    drv(ita_sw_port::SW_MAC_WRITE, {1'b1, statics[2]}, vids[2], ports[2], idx[2], macs[2], rc);
    expect_eq("write by index rc", rc, ita_sw_port::ITA_OK);
    expect_eq("write by index status", ita_sw_out(1), ita_pkg::TBL_OK);
    env.model.mac.insert(vids[2], macs[2], ports[2], statics[2]);
    // Read back by index and by key.
    for (int i = 0; i < 4; i++) begin
      drv(ita_sw_port::SW_MAC_READ, .a3(idx[i]), .rc(rc));
      expect_eq($sformatf("read %0d rc", i), rc, ita_sw_port::ITA_OK);
      expect_eq($sformatf("read %0d status", i), ita_sw_out(1), ita_pkg::TBL_OK);
      expect_entry($sformatf("read of entry %0d", i), vids[i], macs[i], ports[i], statics[i]);
      drv(ita_sw_port::SW_MAC_SEARCH, .a1(vids[i]), .a64(macs[i]), .rc(rc));
      expect_eq($sformatf("search %0d rc", i), rc, ita_sw_port::ITA_OK);
      expect_eq($sformatf("search %0d status", i), ita_sw_out(1), ita_pkg::TBL_OK);
      expect_eq($sformatf("search %0d index", i), ita_sw_out(0), idx[i]);
      expect_entry($sformatf("search of entry %0d", i), vids[i], macs[i], ports[i], statics[i]);
    end
    // Delete one; its search then misses (the driver reports a table error).
    drv(ita_sw_port::SW_MAC_DELETE, .a1(vids[3]), .a64(macs[3]), .rc(rc));
    expect_eq("delete rc", rc, ita_sw_port::ITA_OK);
    env.model.mac.remove(vids[3], macs[3]);
    used -= 1;
    drv(ita_sw_port::SW_MAC_SEARCH, .a1(vids[3]), .a64(macs[3]), .rc(rc));
    expect_eq("search of deleted key rc", rc, ITA_ERR_TBL_MISS);
    expect_eq("search of deleted key status", ita_sw_out(1), ita_pkg::TBL_ERR_MISS);

    // Traffic, then a counter snapshot through the driver against the model.
    foreach (env.ports[p]) env.send_random(p, 25);
    env.drain();
    drv(ita_sw_port::SW_SNAPSHOT, 0, 200, .rc(rc));
    expect_eq("ita_counter_snapshot rc", rc, ita_sw_port::ITA_OK);
    check_port_counters();
    drv(ita_sw_port::SW_FREE_CELLS, .rc(rc));
    expect_eq("ita_free_cells rc", rc, ita_sw_port::ITA_OK);
    expect_eq("free cells on the idle switch", ita_sw_out(0),
              env.cfg.buffer_bytes / ita_pkg::CELL_BYTES);

    // A table code without an owner (31, undefined) ends at once with TBL_ERR_OP.
    drv(ita_sw_port::SW_TBL_READ, 31, 5, .rc(rc));
    expect_eq("access to an unowned table rc", rc, ITA_ERR_TBL_OP);
    expect_eq("access to an unowned table status", ita_sw_out(1), ita_pkg::TBL_ERR_OP);
    for (int k = 0; k < 4; k++) begin
      expect_eq($sformatf("rdata%0d after an operation error", k), ita_sw_out(2 + k), 0);
    end
    // Nothing enabled: the service finds nothing, the raw sources are set.
    irq_service("nothing enabled", 0);
    drv(ita_sw_port::SW_REG_READ, A_IRQ_RAW, .rc(rc));
    expect_eq("IRQ_RAW snap_done, tbl_timeout, insert_fail", ita_sw_out(0) & IRQ_DET,
              IRQ_SNAP_DONE);
    expect_irq_line("nothing enabled", 1'b0);
    drv(ita_sw_port::SW_IRQ_ENABLE, IRQ_DET, .rc(rc));
    expect_eq("ita_irq_enable rc", rc, ita_sw_port::ITA_OK);
    expect_irq_line("snapshot pending and enabled", 1'b1);
    irq_service("snapshot", IRQ_SNAP_DONE);
    expect_irq_line("after the service", 1'b0);
    irq_service("after the service", 0);

    // Insert failure: keys until the table is full (a large table: one pair of buckets and the
    // CAM, see fill_pair).
    if (cap > FULL_FILL_MAX) fill_pair();
    else fill_table(cap, used);
    expect_irq_line("insert failure pending", 1'b1);
    irq_service("insert failure", IRQ_INSERT_FAIL);
    expect_irq_line("after the insert-failure service", 1'b0);
    drv(ita_sw_port::SW_REG_READ, A_IRQ_RAW, .rc(rc));
    expect_eq("IRQ_RAW after the services", ita_sw_out(0) & IRQ_DET, 0);
    ita_log::info(
        $sformatf(
        "%0d driver calls, %0d register accesses", ita_sw_port::n_calls, ita_sw_port::n_accesses));
  endtask

  // Reads the port counters of the last snapshot and the live ones through the driver; both
  // must equal the model's counts for the traffic since reset (no frame may be missing).
  task automatic check_port_counters();
    ita_counter_model exp;
    int               rc;
    int unsigned      n_missing;
    exp       = new();
    n_missing = 0;
    foreach (env.verdicts[i]) begin
      env.model.count(exp, env.verdicts[i], env.verdicts[i].missing);
      if (env.verdicts[i].missing) n_missing++;
    end
    if (n_missing != 0) ita_log::error($sformatf("%0d frames not delivered", n_missing));
    for (int unsigned p = 0; p <= env.np; p++) begin
      for (int unsigned k = 0; k < 6; k++) begin
        int unsigned ci;
        longint      snap_v;
        longint      exp_v;
        ci = ita_counter_model::port_idx(p, k);
        // Transmitted frames and bytes: what the egress monitors saw (as ita_env does).
        if (k == 2) exp_v = (p < env.np) ? env.ports[p].tx_mon.frames : env.cpu.tx_mon.frames;
        else if (k == 3) exp_v = (p < env.np) ? env.ports[p].tx_mon.bytes : env.cpu.tx_mon.bytes;
        else exp_v = exp.get(ci);
        drv(ita_sw_port::SW_COUNTER_READ, 1, ci, .rc(rc));
        snap_v = ita_sw_out64();
        expect_eq($sformatf("snapshot counter 0x%03x rc", ci), rc, ita_sw_port::ITA_OK);
        expect_eq($sformatf("snapshot counter 0x%03x (port %0d k %0d)", ci, p, k), snap_v, exp_v);
        drv(ita_sw_port::SW_COUNTER_READ, 0, ci, .rc(rc));
        expect_eq($sformatf("live counter 0x%03x rc", ci), rc, ita_sw_port::ITA_OK);
        expect_eq($sformatf("live counter 0x%03x on the idle switch", ci), ita_sw_out64(), snap_v);
      end
    end
    if (exp.get(ita_counter_model::port_idx(0, 0)) == 0 || env.ports[0].tx_mon.frames == 0) begin
      ita_log::error("no frames received or sent on port 0: the counter check compared zeros");
    end
  endtask

  // A table of more than FULL_FILL_MAX places (Edge-switch: 16,416) is not filled whole: the
  // driver fills two buckets that hold no entry and the CAM with keys that select those two
  // buckets (the exact-match chapter's hash functions, ita_em_hash_model). The places are read
  // by index first (registers chapter, TBL_MAC index layout): exactly the eight ways and the
  // free CAM entries take the keys, and the next insert ends with TBL_ERR_FULL.
  task automatic fill_pair();
    ita_em_hash_model      hm;
    ita_pkg::ita_mac_key_t base;
    ita_pkg::ita_mac_key_t k;
    bit                    pair_used[ita_pkg::ita_mac_key_t];
    int                    rc;
    int unsigned           b        [                     2];
    int unsigned           n_busy;
    int unsigned           cam_free;
    int unsigned           exp_n;
    int unsigned           n_ok;
    int unsigned           tries;
    bit                    full;
    hm = new(env.cfg);
    env.bulk_begin();
    cam_free = 0;
    for (int unsigned c = 0; c < env.cfg.mac_cam_entries; c++) begin
      drv(ita_sw_port::SW_MAC_READ, .a3(env.cfg.mac_entries + c), .rc(rc));
      expect_eq($sformatf("CAM entry %0d read rc", c), rc, ita_sw_port::ITA_OK);
      if (ita_sw_out(2) == 0) cam_free++;
    end
    tries = 0;
    do begin
      base     = '0;
      base.vid = 12'd900 + 12'($urandom_range(63));
      base.mac = {$urandom(), 16'($urandom())} & ~48'h01_00_00_00_00_00;
      b[0]     = hm.bucket_of(base, 0);
      b[1]     = hm.bucket_of(base, 1);
      n_busy   = 0;
      for (int unsigned s = 0; s < 2; s++) begin
        for (int unsigned w = 0; w < 4; w++) begin
          drv(ita_sw_port::SW_MAC_READ, .a3(hm.place_index(s, b[s], w)), .rc(rc));
          expect_eq("bucket place read rc", rc, ita_sw_port::ITA_OK);
          if (ita_sw_out(2) != 0) n_busy++;
        end
      end
      tries++;
    end while (n_busy != 0 && tries < 16);
    if (n_busy != 0) ita_log::error("no pair of empty buckets found in 16 tries");
    exp_n        = 8 + cam_free;
    n_ok         = 0;
    full         = 1'b0;
    k            = base;
    pair_used[k] = 1'b1;
    for (int unsigned i = 0; i <= exp_n && !full; i++) begin
      fill_insert("pair", i, k.vid, k.mac, full);
      if (!full) begin
        n_ok++;
        do k = hm.same_buckets(base); while (pair_used.exists(k));
        pair_used[k] = 1'b1;
      end
    end
    env.bulk_end();
    if (!full || n_ok != exp_n) begin
      ita_log::error($sformatf(
                     "bucket pair %0d, %0d: %0d inserts before TBL_ERR_FULL (%s), expected %0d",
                     b[0],
                     b[1],
                     n_ok,
                     full ? "seen" : "not seen",
                     exp_n
                     ));
    end
    ita_log::info($sformatf(
                  "buckets %0d and %0d and %0d free CAM entries full after %0d inserts",
                  b[0],
                  b[1],
                  cam_free,
                  n_ok
                  ));
  endtask

  // One insert of a static entry for port 0 while filling the table: TBL_ERR_FULL (full) or
  // TBL_OK with an index inside the table.
  task automatic fill_insert(input string what, input int unsigned i, input logic [11:0] vid,
                             input logic [47:0] mac, output bit full);
    int rc;
    drv(ita_sw_port::SW_MAC_INSERT, 2'b11, vid, 0, 0, mac, rc);
    full = ita_sw_out(1) == ita_pkg::TBL_ERR_FULL;
    if (full) begin
      expect_eq($sformatf("%s insert %0d into the full table rc", what, i), rc, ITA_ERR_TBL_FULL);
    end else begin
      expect_eq($sformatf("%s insert %0d rc", what, i), rc, ita_sw_port::ITA_OK);
      expect_eq($sformatf("%s insert %0d status", what, i), ita_sw_out(1), ita_pkg::TBL_OK);
      if (ita_sw_out(0) >= env.cfg.mac_entries + env.cfg.mac_cam_entries)
        ita_log::error($sformatf("%s insert %0d: index outside", what, i));
    end
  endtask

  task automatic fill_table(int unsigned cap, int unsigned used);
    int          rc;
    int unsigned n_ok;
    bit          full;
    n_ok = 0;
    full = 1'b0;
    // The block is idle: its port clocks stop meanwhile (ita_env::bulk_begin).
    env.bulk_begin();
    for (int unsigned i = 0; i < cap + 1 && !full; i++) begin
      logic [47:0] mac;
      mac = 48'h02_77_00_00_00_00 | 48'(i);
      fill_insert("fill", i, 12'd900 + 12'(i % 64), mac, full);
      if (!full) n_ok++;
    end
    env.bulk_end();
    if (!full) ita_log::error($sformatf("%0d inserts and no TBL_ERR_FULL", cap + 1));
    if (n_ok > cap - used) begin
      ita_log::error($sformatf("%0d fill inserts succeeded, room for %0d", n_ok, cap - used));
    end
    ita_log::info($sformatf(
                  "table full after %0d more inserts (%0d of %0d in use before)", n_ok, used, cap));
  endtask
endclass
