// ita_mcast_cfg: multicast, flooding and mirroring set-up for the top-level tests, through the
// AXI4-Lite agent (registers 0x0700 - 0x07FF, the indirect table access to TBL_MCAST,
// TBL_MCAST_LIST, TBL_MAC and TBL_NEXTHOP), keeping the reference model (ita_mcast_model,
// the MAC table and next-hop models) in step with every write the block took. Every table
// write's status is checked against the legality rules of the multicast replicator chapter
// ("Table access rules"). Groups are built from free list nodes (a bump allocator over the
// list memory with a free list) so that a group can be rewritten the way the chapter gives
// for traffic: new nodes first, then the group entry, then the old nodes released.
class ita_mcast_cfg;

  ita_env env;
  ita_mcast_model mc;
  int unsigned free_nodes[$];
  int unsigned group_nodes[int unsigned][$];  // nodes held by each group built here
  int unsigned next_edits[$];  // edit indices of the next set_group's nodes

  function new(ita_env env);
    this.env = env;
    mc       = env.model.mc;
    reset();
  endfunction

  // After a reset of the block: every node free.
  function void reset();
    free_nodes.delete();
    group_nodes.delete();
    for (int unsigned n = 0; n < mc.n_nodes; n++) free_nodes.push_back(n);
  endfunction

  // Waits for the end of the tables' clear sweep (MCAST_STATUS.ready) and checks MCAST_INFO.
  // The sweep visits every list node, one per core cycle (9,216 in Edge-switch): up to 2,000
  // status reads of at least a few core cycles each cover it whatever the bus's speed.
  task automatic wait_ready();
    logic [31:0] v;
    for (int i = 0; i < 2000; i++) begin
      env.regs.rd(A_MCAST_STATUS, v);
      if (v[0]) break;
    end
    if (!v[0]) ita_log::error("MCAST_STATUS.ready never set after reset");
    env.regs.rd(A_MCAST_INFO, v);
    if (v[15:0] != mc.n_nodes || v[19:16] != mc.max_nodes) begin
      ita_log::error(
          $sformatf(
          "MCAST_INFO %08x, expected %0d nodes, %0d per group", v, mc.n_nodes, mc.max_nodes));
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------

  task automatic set_flood(ita_pkg::ita_flood_mode_e mode, bit bcast);
    env.regs.wr(A_FLOOD_CTRL, {27'h0, bcast, 2'b00, 2'(mode)});
    mc.flood_mode  = mode;
    mc.bcast_flood = bcast;
  endtask

  task automatic set_flood_group(int unsigned p, bit enable, int unsigned g);
    env.regs.wr(A_FLOOD_GROUP + 16'(4 * p), {15'h0, enable, 6'h0, 10'(g)});
    mc.flood_grp_en[p] = enable;
    mc.flood_grp[p]    = g;
  endtask

  task automatic set_mirror(bit enable, int unsigned port, int unsigned queue);
    env.regs.wr(A_MIRROR_CTRL, {23'h0, enable, 1'b0, 3'(queue), 4'(port)});
    mc.mirror_enable = enable;
    mc.mirror_port   = port;
    mc.mirror_queue  = queue;
  endtask

  task automatic set_mirror_ingress(logic [ita_pkg::MAX_PORTS:0] ports);
    env.regs.wr(A_MIRROR_INGRESS, 32'(ports));
    foreach (mc.mirror_ingress[p]) mc.mirror_ingress[p] = ports[p];
  endtask

  // ---------------------------------------------------------------------------------------
  // Tables
  // ---------------------------------------------------------------------------------------

  task automatic tbl_write(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] w, bit legal,
                           output bit ok);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    env.regs.tbl(t, ita_pkg::TBL_OP_WRITE, 24'(index), w, 4, 0, 1'b0, resp, st, idx, rd);
    ok = (st == ita_pkg::TBL_OK);
    if (st != (legal ? ita_pkg::TBL_OK : ita_pkg::TBL_ERR_RANGE)) begin
      ita_log::error($sformatf(
                     "%s write of %0d (data %05x): status %s, expected %s",
                     t.name(),
                     index,
                     w[31:0],
                     st.name(),
                     legal ? "TBL_OK" : "TBL_ERR_RANGE"
                     ));
    end
  endtask

  task automatic tbl_read(ita_pkg::ita_table_e t, int unsigned index, output logic [31:0] v,
                          output ita_pkg::ita_tbl_status_e st);
    logic [  1:0] resp;
    logic [ 23:0] idx;
    logic [127:0] rd;
    env.regs.tbl(t, ita_pkg::TBL_OP_READ, 24'(index), '0, 0, 1, 1'b0, resp, st, idx, rd);
    v = rd[31:0];
  endtask

  task automatic write_group(int unsigned g, int unsigned base, int unsigned count, bit prune);
    bit ok;
    tbl_write(ita_pkg::TBL_MCAST, g, {109'h0, prune, 4'(count), 14'(base)}, mc.group_legal(
              g, base, count), ok);
    if (ok) mc.write_group(g, base, count, prune);
  endtask

  task automatic write_node(int unsigned n, int unsigned port, int unsigned queue,
                            int unsigned edit_idx);
    bit ok;
    tbl_write(ita_pkg::TBL_MCAST_LIST, n, {109'h0, 12'(edit_idx), 3'(queue), 4'(port)},
              mc.node_legal(n, port, queue), ok);
    if (ok) mc.write_node(n, port, queue, edit_idx);
  endtask

  // The clear sweep after reset (multicast replicator chapter): every group entry and every
  // list node reads zero. All of them in Lab-min; past 256 entries the first and the last 64
  // of each table, where a sweep that starts or stops early leaves an entry behind. Bulk reads
  // (ita_env::bulk_begin: the port clocks stop on an idle block).
  task automatic check_clear(string when);
    logic                     [31:0] v;
    ita_pkg::ita_tbl_status_e        st;
    env.bulk_begin();
    for (int unsigned t = 0; t < 2; t++) begin
      ita_pkg::ita_table_e table_id;
      int unsigned         n;
      table_id = (t == 0) ? ita_pkg::TBL_MCAST : ita_pkg::TBL_MCAST_LIST;
      n        = (t == 0) ? mc.n_groups : mc.n_nodes;
      for (int unsigned i = 0; i < n; i++) begin
        if (n > 256 && i >= 64 && i + 64 < n) continue;
        tbl_read(table_id, i, v, st);
        if (st != ita_pkg::TBL_OK || v != 0) begin
          ita_log::error($sformatf(
                         "%s: %s entry %0d reads %08x (%s)", when, table_id.name(), i, v, st.name()
                         ));
        end
      end
    end
    env.bulk_end();
  endtask

  // Group g as the software driver wrote it (the driver picks the list nodes), checked through
  // the table access against the members it was given, in list order (port, queue and, where
  // edits is not empty, edit index) and the prune flag, then taken into the model.
  task automatic load_checked(int unsigned g, int unsigned ports[$], int unsigned queues[$],
                              int unsigned edits[$], bit prune);
    logic                     [31:0] v;
    ita_pkg::ita_tbl_status_e        st;
    int unsigned                     base;
    int unsigned                     count;
    tbl_read(ita_pkg::TBL_MCAST, g, v, st);
    base  = v[13:0];
    count = v[17:14];
    if (st != ita_pkg::TBL_OK || count != ports.size() || v[18] != prune) begin
      ita_log::error($sformatf(
                     "group %0d entry %08x (%s): expected %0d members, prune %0d",
                     g,
                     v,
                     st.name(),
                     ports.size(),
                     prune
                     ));
      return;
    end
    mc.write_group(g, base, count, v[18]);
    for (int unsigned i = 0; i < count; i++) begin
      tbl_read(ita_pkg::TBL_MCAST_LIST, base + i, v, st);
      if (st != ita_pkg::TBL_OK || v[3:0] != ports[i] || v[6:4] != queues[i] ||
          (edits.size() > i && v[18:7] != edits[i])) begin
        ita_log::error($sformatf(
                       "group %0d node %0d (index %0d) %08x: expected port %0d queue %0d edit %0d",
                       g,
                       i,
                       base + i,
                       v,
                       ports[i],
                       queues[i],
                       (edits.size() > i) ? edits[i] : 0
                       ));
      end
      mc.write_node(base + i, v[3:0], v[6:4], v[18:7]);
    end
  endtask

  // Every group and node the model holds, read back through the table access (bulk reads).
  task automatic check_tables(string when);
    logic                     [31:0] v;
    ita_pkg::ita_tbl_status_e        st;
    env.bulk_begin();
    for (int unsigned g = 0; g < mc.n_groups; g++) begin
      ita_mcast_model::group_t e;
      if (!mc.groups.exists(g)) continue;
      e = mc.groups[g];
      tbl_read(ita_pkg::TBL_MCAST, g, v, st);
      if (st != ita_pkg::TBL_OK || v != {13'h0, e.prune, 4'(e.count), 14'(e.base)}) begin
        ita_log::error($sformatf("%s: group %0d reads %08x (%s)", when, g, v, st.name()));
      end
    end
    foreach (mc.nodes[n]) begin
      ita_mcast_model::node_t e;
      e = mc.nodes[n];
      tbl_read(ita_pkg::TBL_MCAST_LIST, n, v, st);
      if (st != ita_pkg::TBL_OK || v != {13'h0, 12'(e.edit_idx), 3'(e.queue), 4'(e.port)}) begin
        ita_log::error($sformatf("%s: node %0d reads %08x (%s)", when, n, v, st.name()));
      end
    end
    env.bulk_end();
  endtask

  // Builds (or rebuilds) group g from (port, queue) members: new nodes first, then the group
  // entry, then the old nodes back to the free list. Frames in flight while it runs need the
  // group's versions in the model (ita_mcast_model::versions_open).
  task automatic set_group(int unsigned g, int unsigned ports[$], int unsigned queues[$],
                           bit prune);
    int unsigned nodes[$];
    if (ports.size() > free_nodes.size() || ports.size() > mc.max_nodes) begin
      ita_log::error($sformatf("group %0d: %0d members do not fit", g, ports.size()));
      return;
    end
    // Consecutive free nodes: take the run from the lowest free node that is long enough.
    free_nodes.sort();
    begin
      int at;
      at = -1;
      for (int i = 0; i + int'(ports.size()) <= free_nodes.size(); i++) begin
        if (ports.size() == 0 ||
            free_nodes[i+ports.size()-1] == free_nodes[i] + ports.size() - 1) begin
          at = i;
          break;
        end
      end
      if (at < 0) begin
        ita_log::error($sformatf("group %0d: no run of %0d free nodes", g, ports.size()));
        return;
      end
      for (int i = 0; i < ports.size(); i++) nodes.push_back(free_nodes[at+i]);
      for (int i = 0; i < ports.size(); i++) free_nodes.delete(at);
    end
    begin
      string m;
      m = "";
      foreach (ports[i]) m = {m, $sformatf(" %0d/%0d", ports[i], queues[i])};
      ita_log::info($sformatf(
                    "group %0d: nodes from %0d, prune %0d, members%s",
                    g,
                    (nodes.size() > 0) ? nodes[0] : 0,
                    prune,
                    m
                    ));
    end
    // The nodes' edit indices: next_edits when the test has drawn them (a group in change,
    // whose versions the model holds), else random.
    foreach (ports[i]) begin
      write_node(nodes[i], ports[i], queues[i],
                 (i < next_edits.size()) ? next_edits[i] : $urandom_range(4095));
    end
    next_edits.delete();
    write_group(g, (nodes.size() > 0) ? nodes[0] : 0, ports.size(), prune);
    if (group_nodes.exists(g)) begin
      foreach (group_nodes[g][i]) free_nodes.push_back(group_nodes[g][i]);
    end
    group_nodes[g] = nodes;
  endtask

  // Group g of one node on each of the first n MAC ports (queue p mod the queues per port, no
  // pruning), named by the static VLAN 1 MAC entry of address mac.
  task automatic group_every_port(int unsigned g, logic [47:0] mac, int unsigned n);
    int unsigned ports [$];
    int unsigned queues[$];
    for (int unsigned p = 0; p < n; p++) begin
      ports.push_back(p);
      queues.push_back(p % env.qpp);
    end
    set_group(g, ports, queues, 1'b0);
    mac_entry(12'd1, mac, g, 0, 1'b0);
  endtask

  // n frames of port src's sequence, each to the group address mac.
  function void send_to_group(int unsigned src, logic [47:0] mac, int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame f;
      f = env.seq[src].next();
      for (int unsigned b = 0; b < 6; b++) f.data[b] = mac[47-8*b-:8];
      env.ports[src].send(f);
    end
  endfunction

  // A MAC entry naming group g (or port port when g < 0), with the entry's mirror bit.
  task automatic mac_entry(logic [11:0] vid, logic [47:0] mac, int g, int unsigned port,
                           bit mirror);
    logic                     [127:0] w;
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    ita_pkg::ita_mac_entry_t          e;
    e           = '0;
    e.mirror    = mirror;
    e.group     = (g >= 0) ? 10'(g) : 10'h0;
    e.mcast     = (g >= 0);
    e.valid     = 1'b1;
    e.is_static = 1'b1;
    e.key.vid   = vid;
    e.key.mac   = mac;
    e.port      = ita_pkg::ita_port_t'(port);
    w           = 128'(e);
    env.regs.tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_INSERT, 24'h0, w, 4, 0, 1'b1, resp, st, idx, rd);
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("MAC insert of %h/%0d: %s", mac, vid, st.name()));
      return;
    end
    env.model.mac.entries[ita_mac_table_model::key(vid, mac)] = e;
    env.model.mac.index[ita_mac_table_model::key(vid, mac)]   = int'(idx);
  endtask

  // The block's drop counters of the last counter check, by reason (a log line).
  function string drop_summary();
    string d;
    d = "";
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      if (env.last_dut.exists(
              ita_counter_model::drop_idx(r, 0)
          ) && env.last_dut[ita_counter_model::drop_idx(
              r, 0
          )] != 0) begin
        d = {
          d,
          $sformatf(
              " %s %0d",
              ita_pkg::ita_drop_reason_e'(r),
              env.last_dut[ita_counter_model::drop_idx(
                  r, 0
              )]
          )
        };
      end
    end
    return d;
  endfunction
endclass
