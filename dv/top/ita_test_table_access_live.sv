// ita_test_table_access_live: the indirect table access to every table while line-rate unicast
// runs on every MAC port (60-byte frames at 25G wire timing, port p to the stations of port
// p + 1; Lab-min, whose buffer filled under four such ports (DROP_BUFFER_FULL), sends 30 % to
// unknown destinations, dropped; interfaces chapter, "Table access"). Checked:
// - every defined table answers a READ of entry 0 with TBL_OK (never TBL_ERR_TIMEOUT), rounds
//   of all tables repeated under the traffic; the owner latency of every table (the TBL_CMD
//   write's duration beyond a plain register write, control cycles) is printed, worst of the
//   rounds, and must stay below the table-access timeout;
// - table codes without an owner (25 to 31) and operation codes (5 to 7) end with TBL_ERR_OP
//   within the latency of a plain register access (no owner is waited for);
// - TBL_PORT_CFG: every port's entry equals its PORT_CTRL, PORT_VLAN and PORT_LEARN_LIMIT
//   registers; a WRITE of the CPU port's learn limit shows in PORT_LEARN_LIMIT; index NA + 1
//   ends with TBL_ERR_RANGE, INSERT with TBL_ERR_OP;
// - TBL_MAC and TBL_MAC_HIT (exact-match chapter, "Hit bits"): a SEARCH of every station
//   answers its index and entry; entries for the ports' own source MACs read 1 after their
//   insert (a placement sets the bit), 0 on a second read (a read clears it) and 1 under the
//   traffic (source hits), 0 on a second read once drained; an entry that is never a source
//   reads 1 after its insert and 0 after the traffic;
// - every frame against the reference model and every counter strictly (the accesses change
//   nothing the traffic sees).
class ita_test_table_access_live extends ita_test_base;
  int unsigned rounds;
  int unsigned top_up;
  int unsigned known_pct;  // frames to known stations; the others miss and are dropped
  longint owner_cycles[ita_pkg::ita_table_e];  // worst owner latency per table

  function new(ita_env env, int unsigned rounds, int unsigned top_up, int unsigned known_pct);
    super.new("table_access_live", env);
    this.rounds     = rounds;
    this.top_up     = top_up;
    this.known_pct  = known_pct;
    max_core_cycles = 20000000;
  endfunction

  function void keep_traffic();
    foreach (env.ports[p]) begin
      if (env.ports[p].drv.pending() < top_up) env.send_random(p, top_up);
    end
  endfunction

  // Line-rate unicast of 60-byte frames, port p to the stations of port p + 1, known_pct % to
  // known stations (the others miss and are dropped); the drivers topped up.
  task automatic start_traffic();
    env.line_rate_unicast(60);
    env.next_port_destinations();
    if (known_pct < 100) begin
      env.set_miss_policy(ita_pkg::MISS_DROP);
      foreach (env.seq[p]) begin
        env.seq[p].w_known   = known_pct;
        env.seq[p].w_unknown = 100 - known_pct;
      end
    end
    keep_traffic();
  endtask

  // One access like ita_regs::tbl, with the TBL_CMD write timed against a plain write of
  // TBL_INDEX; returns the owner's latency in control cycles (beyond the plain write).
  task automatic timed_access(input ita_pkg::ita_table_e table_id, input ita_pkg::ita_tbl_op_e op,
                              input logic [23:0] index, input logic [127:0] wdata,
                              input int unsigned n_wdata, output ita_pkg::ita_tbl_status_e status,
                              output logic [127:0] rdata, output longint owner);
    logic        [31:0] v;
    logic        [ 1:0] resp;
    longint             t0;
    longint             t_plain;
    longint             t_cmd;
    int unsigned        delay;
    int unsigned        ready;
    // No random channel delays or ready for the two timed writes.
    delay                = env.regs.m.max_delay;
    ready                = env.regs.m.ready_pct;
    env.regs.m.max_delay = 0;
    env.regs.m.ready_pct = 100;
    t0                   = longint'($time);
    env.regs.wr(ita_reg_addr_pkg::A_TBL_INDEX, 32'(index));
    t_plain = longint'($time) - t0;
    for (int unsigned i = 0; i < n_wdata; i++) begin
      env.regs.wr(ita_reg_addr_pkg::A_TBL_WDATA0 + 16'(4 * i), wdata[32*i+:32]);
    end
    t0 = longint'($time);
    env.regs.m.write(ita_reg_addr_pkg::A_TBL_CMD, {1'b1, 20'h0, 3'(op), 3'h0, 5'(table_id)}, 4'hF,
                     resp);
    t_cmd                = longint'($time) - t0;
    owner                = (t_cmd - t_plain) / 5000;  // control clock period, ps
    env.regs.m.max_delay = delay;
    env.regs.m.ready_pct = ready;
    env.regs.rd(ita_reg_addr_pkg::A_TBL_STATUS, v);
    status = ita_pkg::ita_tbl_status_e'(v[4:2]);
    if ((resp == ita_reg_addr_pkg::OKAY) !=
        (status inside {ita_pkg::TBL_OK, ita_pkg::TBL_ERR_MISS, ita_pkg::TBL_ERR_FULL}))
      ita_log::error(
          $sformatf(
          "table %0d op %0d: response %0d with status %s", table_id, op, resp, status.name()));
    rdata = '0;
    for (int unsigned i = 0; i < 4; i++) begin
      env.regs.rd(ita_reg_addr_pkg::A_TBL_RDATA0 + 16'(4 * i), v);
      rdata[32*i+:32] = v;
    end
  endtask

  // A READ of entry 0 of every defined table.
  task automatic all_tables(int unsigned round);
    for (int t = 0; t <= int'(ita_pkg::TBL_VLAN); t++) begin
      ita_pkg::ita_table_e              tid;
      ita_pkg::ita_tbl_status_e         st;
      logic                     [127:0] rd;
      longint                           lat;
      tid = ita_pkg::ita_table_e'(t);
      keep_traffic();
      timed_access(tid, ita_pkg::TBL_OP_READ, 24'h0, '0, 0, st, rd, lat);
      if (st != ita_pkg::TBL_OK)
        ita_log::error(
            $sformatf(
            "round %0d: READ of %s entry 0 under traffic: %s", round, tid.name(), st.name()));
      if (!owner_cycles.exists(tid) || lat > owner_cycles[tid]) owner_cycles[tid] = lat;
    end
  endtask

  task automatic undefined_codes();
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] rd;
    longint                           lat;
    for (int t = int'(ita_pkg::TBL_VLAN) + 1; t < 32; t++) begin
      // The ternary ACL's, the ECMP and the link-aggregation tables have their owner in this
      // design.
      if (t inside {int'(ita_pkg::TBL_ACL_RULE), int'(ita_pkg::TBL_ACL_COUNTER),
                    int'(ita_pkg::TBL_ECMP_GROUP), int'(ita_pkg::TBL_ECMP_BUCKET),
                    int'(ita_pkg::TBL_LAG_GROUP), int'(ita_pkg::TBL_LAG_BUCKET)})
        continue;
      timed_access(ita_pkg::ita_table_e'(t), ita_pkg::TBL_OP_READ, 24'h0, '0, 0, st, rd, lat);
      if (st != ita_pkg::TBL_ERR_OP || rd != '0 || lat > 4)
        ita_log::error(
            $sformatf(
            "table code %0d: %s, data %h, %0d cycles past a plain write", t, st.name(), rd, lat));
    end
    for (int op = 5; op < 8; op++) begin
      timed_access(ita_pkg::TBL_MAC, ita_pkg::ita_tbl_op_e'(op), 24'h0, '0, 0, st, rd, lat);
      if (st != ita_pkg::TBL_ERR_OP || lat > 4)
        ita_log::error(
            $sformatf("operation code %0d: %s, %0d cycles past a plain write", op, st.name(), lat));
    end
  endtask

  // TBL_PORT_CFG against the per-port registers, a WRITE of the CPU port's entry, the errors.
  task automatic port_cfg();
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] rd;
    longint                           lat;
    logic                     [ 31:0] ctrl;
    logic                     [ 31:0] vlan;
    logic                     [ 31:0] lim;
    ita_pkg::ita_port_cfg_t           c;
    for (int unsigned p = 0; p <= env.np; p++) begin
      timed_access(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_READ, 24'(p), '0, 0, st, rd, lat);
      env.regs.rd(ita_reg_addr_pkg::A_PORT_CTRL + 16'(ita_reg_addr_pkg::PORT_STRIDE * p), ctrl);
      env.regs.rd(ita_reg_addr_pkg::A_PORT_VLAN + 16'(ita_reg_addr_pkg::PORT_STRIDE * p), vlan);
      env.regs.rd(ita_reg_addr_pkg::A_PORT_LEARN_LIMIT + 16'(ita_reg_addr_pkg::PORT_STRIDE * p),
                  lim);
      c = ita_pkg::ita_port_cfg_t'(rd[$bits(ita_pkg::ita_port_cfg_t)-1:0]);
      if (st != ita_pkg::TBL_OK || rd[127:$bits(
              ita_pkg::ita_port_cfg_t
          )] != '0 || c.enable != ctrl[0] || c.learn_enable != ctrl[1] || c.move_trap != ctrl[2] ||
              c.default_vid != vlan[11:0] || c.learn_limit != lim[15:0])
        ita_log::error($sformatf(
                       "TBL_PORT_CFG[%0d] %s %h against PORT_CTRL %h PORT_VLAN %h",
                       p,
                       st.name(),
                       rd[31:0],
                       ctrl,
                       vlan
                       ));
    end
    // The CPU port's learn limit through the table, read back through its register.
    c             = ita_pkg::ita_port_cfg_t'(rd[$bits(ita_pkg::ita_port_cfg_t)-1:0]);
    c.learn_limit = 16'h1234 ^ c.learn_limit;
    timed_access(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_WRITE, 24'(env.np), 128'(c), 1, st, rd,
                 lat);
    env.regs.rd(ita_reg_addr_pkg::A_PORT_LEARN_LIMIT + 16'(ita_reg_addr_pkg::PORT_STRIDE * env.np),
                lim);
    if (st != ita_pkg::TBL_OK || lim[15:0] != c.learn_limit)
      ita_log::error($sformatf(
                     "TBL_PORT_CFG write: %s, PORT_LEARN_LIMIT %h, expected limit %h",
                     st.name(),
                     lim,
                     c.learn_limit
                     ));
    c.learn_limit = 16'h1234 ^ c.learn_limit;
    timed_access(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_WRITE, 24'(env.np), 128'(c), 1, st, rd,
                 lat);
    timed_access(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_READ, 24'(env.np + 1), '0, 0, st, rd, lat);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf("TBL_PORT_CFG index %0d: %s", env.np + 1, st.name()));
    timed_access(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_INSERT, 24'h0, '0, 0, st, rd, lat);
    if (st != ita_pkg::TBL_ERR_OP) ita_log::error($sformatf("TBL_PORT_CFG INSERT: %s", st.name()));
  endtask

  // Hit bits of the stations (index by SEARCH), counting the set ones.
  task automatic hit_bits(input logic [23:0] index[$], output int unsigned n_set,
                          output bit hit[$]);
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] rd;
    longint                           lat;
    n_set = 0;
    hit.delete();
    foreach (index[i]) begin
      timed_access(ita_pkg::TBL_MAC_HIT, ita_pkg::TBL_OP_READ, index[i], '0, 0, st, rd, lat);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("TBL_MAC_HIT[%0d]: %s", index[i], st.name()));
      if (rd[127:1] != '0) ita_log::error($sformatf("TBL_MAC_HIT[%0d]: data %h", index[i], rd));
      hit.push_back(rd[0]);
      if (rd[0]) n_set++;
    end
  endtask

  virtual task body();
    logic                     [23:0] index       [$];
    logic                     [23:0] src_index   [$];
    logic                     [23:0] silent_index[$];
    bit                              hit         [$];
    int unsigned                     n_set;
    ita_pkg::ita_tbl_status_e        st;
    ita_pkg::ita_mac_entry_t         e;
    logic                     [23:0] ix;
    env.install_stations(2, 1);
    // An entry whose MAC is never a source, and entries for the source MAC of every port
    // (VLAN 1), which are no frame's destination.
    env.regs.mac_insert(12'd1, 48'h02_DD_00_00_00_01, 0, 1'b1, st, ix);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("insert of the silent entry: %s", st.name()));
    env.model.mac.insert(12'd1, 48'h02_DD_00_00_00_01, 0, 1'b1);
    silent_index.push_back(ix);
    for (int unsigned p = 0; p < env.np; p++) begin
      env.regs.mac_insert(12'd1, env.seq[p].own_mac, p, 1'b1, st, ix);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("insert of port %0d's source entry: %s", p, st.name()));
      env.model.mac.insert(12'd1, env.seq[p].own_mac, p, 1'b1);
      src_index.push_back(ix);
    end
    // A placement sets the bit, a read clears it.
    hit_bits(src_index, n_set, hit);
    if (n_set != env.np)
      ita_log::error($sformatf("%0d of %0d hit bits set after the inserts", n_set, env.np));
    hit_bits(src_index, n_set, hit);
    if (n_set != 0) ita_log::error($sformatf("%0d hit bits set on a second read", n_set));
    hit_bits(silent_index, n_set, hit);
    if (n_set != 1) ita_log::error("hit bit of the silent entry clear after its insert");
    start_traffic();
    cycles(2000);
    foreach (env.stations[i]) begin
      env.regs.mac_search(env.stations[i].vid, env.stations[i].mac, st, ix, e);
      if (st != ita_pkg::TBL_OK || e.key.mac != env.stations[i].mac
          || e.key.vid != env.stations[i].vid
          || e.port != ita_pkg::ita_port_t'(env.stations[i].port))
        ita_log::error($sformatf(
                       "SEARCH of station %0d under traffic: %s, entry %p", i, st.name(), e));
      index.push_back(ix);
    end
    for (int unsigned r = 0; r < rounds; r++) all_tables(r);
    undefined_codes();
    port_cfg();
    // Source hits under traffic.
    hit_bits(src_index, n_set, hit);
    if (n_set != env.np)
      ita_log::error($sformatf("%0d of %0d source entries hit under traffic", n_set, env.np));
    foreach (owner_cycles[t])
      ita_log::info(
          $sformatf(
          "%s: owner latency at most %0d control cycles under traffic", t.name(), owner_cycles[t]));
    env.drain();
    // Quiet: the second read of every source entry's bit is clear; the silent entry's is clear.
    hit_bits(src_index, n_set, hit);
    hit_bits(src_index, n_set, hit);
    if (n_set != 0) ita_log::error($sformatf("%0d hit bits still set on a second read", n_set));
    hit_bits(silent_index, n_set, hit);
    if (n_set != 0) ita_log::error("hit bit of an entry that is never a source is set");
    env.check_counters(1'b1, 1'b1);
  endtask
endclass
