// ita_test_multicast: multicast groups, flooding and mirroring at the top level against the
// reference model (ita_mcast_model). After reset every group entry and list node must read
// zero (the clear sweep; all of them in Lab-min). Groups of random members (MAC ports and the
// CPU port, random queues, with and without ingress pruning, one empty group, one group index
// past the table) are set up through the table access and read back; group MAC entries, a
// mirrored group entry and a mirrored unicast station are installed. Random mixes of unicast,
// group, broadcast and unknown-unicast frames run on every MAC port with MISS_FLOOD and broadcast
// flooding, under egress back-pressure and pause, with tuser errors on the last beat (group and
// flood frames among them: the buffer manager aborts them after their cells were allocated, and no
// copy may leave) and on earlier beats, through these phases:
//   1. FLOOD_ALL, ingress mirroring of port 1 to a MAC port;
//   2. FLOOD_PORT (flood groups on some ports, the others flood all), mirror to the CPU port
//      (trap header mirror flag, TRAP_MIRROR);
//   3. FLOOD_VLAN (a flood in the members of the frame's VLAN in the VLAN table, 802.1Q
//      bridging off; untagged and tagged frames of several VLANs);
//   4. group changes under traffic: one group rewritten again and again while frames to it
//      run (copies of the old or new list accepted, never a mixture of lists past the write's
//      answer);
//   5. a port disabled and enabled again: its copies are skipped while it is off.
// Every copy must arrive on its port in the order of its packets (per ingress port and queue),
// byte for byte, with the trap header fields for copies to the CPU; the replicator's hand-offs
// and copy counts are checked per packet (ita_rep_check); at the end every counter equals the
// model's counts (timing-dependent drops accounted), the tables read back as written and the
// buffer's free count is back at its reset value.
class ita_test_multicast extends ita_test_base;
  int unsigned frames_per_phase;
  ita_mcast_cfg mcfg;
  logic [47:0] group_mac[$];  // a group MAC entry per installed group (VLAN 1)
  int unsigned group_of_mac[$];
  int unsigned w_unicast = 40;
  int unsigned w_group = 30;
  int unsigned w_bcast = 15;
  int unsigned w_unknown = 15;
  logic [11:0] vlans[$];  // VIDs the frames of phase 3 use

  function new(ita_env env, int unsigned frames_per_phase, string name = "multicast");
    super.new(name, env);
    this.frames_per_phase = frames_per_phase;
    max_core_cycles       = 20000000;
  endfunction

  // One frame of the mix from port p: unicast to a station (or the CPU, or the same port),
  // to a group MAC, to the broadcast address or to an unknown unicast address. The
  // destination MAC is written over the frame's first six bytes (no checksum covers it).
  function ita_frame next(int unsigned p);
    ita_frame           f;
    int unsigned        cat;
    logic        [47:0] da;
    cat = ita_hdr_stack::pick('{w_unicast, w_group, w_bcast, w_unknown});
    f   = env.seq[p].next();
    if (cat == 0 || f.len() < 6) return f;
    if (cat == 1) begin
      int unsigned i;
      i  = $urandom_range(group_mac.size() - 1);
      da = group_mac[i];
    end else if (cat == 2) begin
      da = 48'hFFFF_FFFF_FFFF;
    end else begin
      da = {8'h06, 8'($urandom()), $urandom()};
    end
    for (int unsigned b = 0; b < 6; b++) f.data[b] = da[47-8*b-:8];
    f.desc = {f.desc, " mcast-mix"};
    return f;
  endfunction

  function void send_mix(int unsigned n);
    foreach (env.ports[p]) for (int unsigned i = 0; i < n; i++) env.ports[p].send(next(p));
  endfunction

  // Random members: 1 to NA nodes on distinct random ports (the CPU port among them now and
  // then), random queues. Two copies of one packet on one port in different queues carry the
  // same bytes, so the scoreboard could not tell which queue a copy came from: the random
  // phases keep one copy per port and packet, the directed phase runs them one at a time.
  function void random_members(ref int unsigned ports[$], ref int unsigned queues[$],
                               input int unsigned avoid = 99);
    int unsigned n;
    int unsigned all[$];
    ports.delete();
    queues.delete();
    for (int unsigned p = 0; p < env.np; p++) if (p != avoid) all.push_back(p);
    if ($urandom_range(2) == 0) all.push_back(env.np);
    all.shuffle();
    n = $urandom_range(all.size(), 1);
    for (int unsigned i = 0; i < n; i++) begin
      ports.push_back(all[i]);
      queues.push_back($urandom_range(env.qpp - 1));
    end
  endfunction

  task automatic setup();
    int unsigned ports [$];
    int unsigned queues[$];
    int unsigned ng;
    mcfg = new(env);
    // The set-up runs on an idle block: the port clocks stop meanwhile (the AXI4-Lite master
    // keeps its random delays).
    env.port_clocks_stop();
    mcfg.wait_ready();
    mcfg.check_clear("after reset");
    env.install_stations(3, 1);
    ng = mcfg.mc.n_groups;
    // Groups 0 .. ng-3 random (group ng-2 stays empty); a group MAC entry per group, and one
    // for group ng (past the table: an empty group). Legal and illegal writes are both checked.
    // Group 1 (its MAC entry mirrors) has no member on port 1, the mirror port of phase 1; the
    // groups prune the ingress port, so that a frame of mirrored port 1 has no group copy on
    // port 1 beside its mirror copy (the group-change phase draws pruning at random).
    for (int unsigned g = 0; g + 2 < ng && g < 12; g++) begin
      random_members(ports, queues, (g == 1) ? 1 : 99);
      mcfg.set_group(g, ports, queues, 1'b1);
    end
    mcfg.write_group(ng - 1, 0, mcfg.mc.max_nodes + 1, 1'b0);  // too many nodes: refused
    mcfg.write_group(ng - 1, mcfg.mc.n_nodes - 1, 2, 1'b0);  // past the list: refused
    mcfg.write_node(mcfg.mc.n_nodes, 0, 0, 0);  // past the list: refused
    mcfg.write_node(0, env.np + 1, 0, 0);  // no such port: refused
    for (int unsigned g = 0; g + 2 < ng && g < 12; g++) begin
      logic [47:0] m;
      m = 48'h01_00_5E_00_00_00 | 48'(g);
      mcfg.mac_entry(12'd1, m, g, 0, (g == 1));
      group_mac.push_back(m);
      group_of_mac.push_back(g);
    end
    begin
      logic [47:0] m;
      m = 48'h01_00_5E_00_01_00;
      mcfg.mac_entry(12'd1, m, ng - 2, 0, 1'b0);
      group_mac.push_back(m);
      m = 48'h01_00_5E_00_02_00;
      mcfg.mac_entry(12'd1, m, ng, 0, 1'b0);
      group_mac.push_back(m);
    end
    // A mirrored unicast station on port 2: stations of the sequences include it.
    begin
      ita_station s;
      s = new(12'd1, 48'h02_BB_00_00_00_02, 2);
      mcfg.mac_entry(s.vid, s.mac, -1, s.port, 1'b1);
      foreach (env.seq[p]) env.seq[p].stations.push_back(s);
    end
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    mcfg.check_tables("after set-up");
    env.port_clocks_run();
  endtask

  function void traffic_knobs(bit bp);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err     = 4;
      env.seq[p].pct_err_mid = 2;
      env.seq[p].pct_runt    = 1;
      env.seq[p].w_known     = 80;
      env.seq[p].w_unknown   = 4;
      env.seq[p].w_cpu       = 8;
      env.seq[p].w_same      = 8;
    end
    foreach (env.ports[p]) begin
      env.ports[p].drv.pace_wire  = 1'b1;
      env.ports[p].drv.gap_pct    = 20;
      env.ports[p].sink.ready_pct = bp ? 50 + 15 * (p % 4) : 100;
      env.ports[p].sink.pause_en  = bp && (p % 2 == 1);
    end
    env.cpu.sink.ready_pct = bp ? 70 : 100;
  endfunction

  // Runs n frames per port, then lets everything drain with the sinks ready (the expectations
  // stay open across phases).
  task automatic run_phase(string what, int unsigned n);
    longint unsigned m0;
    m0 = env.sb.n_matched;
    ita_log::info($sformatf("phase %s", what));
    traffic_knobs(1'b1);
    send_mix(n);
    while (env.drivers_pending() > 0) cycles(200);
    traffic_knobs(1'b0);
    env.drain(20000, 4000000, 1'b0);
    ita_log::info($sformatf("phase %s: %0d frames or copies delivered", what, env.sb.n_matched - m0
                  ));
  endtask

  // Phase 4: group 0 rewritten while frames to it run. The versions are drawn first and given
  // to the model; every packet to the group must take exactly one of them: the queues of the
  // copies the replicator sent name it (ita_rep_check), and the delivered copies must be its.
  task automatic group_changes(int unsigned n);
    int unsigned     ports  [6] [$];
    int unsigned     queues [6] [$];
    int unsigned     edits  [6] [$];
    bit              prune  [6];
    longint unsigned taken0;
    w_unicast = 10;
    w_group   = 80;
    w_bcast   = 5;
    w_unknown = 5;
    mcfg.mc.add_version_current(0);
    foreach (ports[k]) begin
      random_members(ports[k], queues[k]);
      prune[k] = $urandom_range(1);
      foreach (ports[k][i]) edits[k].push_back($urandom_range(4095));
      mcfg.mc.add_version(0, prune[k], ports[k], queues[k], edits[k]);
    end
    mcfg.mc.versions_open(0);
    taken0 = env.rep.n_versions_taken;
    traffic_knobs(1'b0);
    send_mix(n);
    foreach (ports[k]) begin
      cycles(1500);
      mcfg.next_edits = edits[k];
      mcfg.set_group(0, ports[k], queues[k], prune[k]);
    end
    while (env.drivers_pending() > 0) cycles(200);
    env.drain(20000, 4000000, 1'b0);
    if (mcfg.mc.check_versions(env.model.res) != 0) begin
      ita_log::error("group change: mixed copy lists");
    end
    // Each packet's version is taken from the queues of the copies the replicator sent.
    if (env.rep.n_versions_taken == taken0) begin
      ita_log::error("check did not run: no packet of the group in change had its copies seen");
    end
    ita_log::info($sformatf(
                  {
                    "group change: %0d packets matched to a version by their copies' queues,",
                    " %0d copies withdrawn, %0d rebound"
                  },
                  env.rep.n_versions_taken - taken0,
                  env.rep.n_withdrawn,
                  mcfg.mc.n_rebound
                  ));
    mcfg.mc.versions_close(0);
    w_unicast = 40;
    w_group   = 30;
    w_bcast   = 15;
    w_unknown = 15;
  endtask

  // Directed: copies of one packet on one port in several queues (a group with two nodes on
  // port 2 in queues 0 and 1 and one on port 0; a mirrored station on port 2 mirrored to port
  // 2), one frame at a time so that the copies cannot be confused; then the same with two
  // nodes on port 2 in one queue.
  task automatic same_port_copies();
    int unsigned g;
    g = 0;
    mcfg.set_group(g, '{2, 2, 0}, '{0, 1, 0}, 1'b0);
    mcfg.set_mirror(1'b1, 2, env.qpp - 1);
    for (int unsigned k = 0; k < 8; k++) begin
      ita_frame        f;
      logic     [47:0] da;
      f  = env.seq[1].next();
      da = (k % 2 == 0) ? group_mac[0] : 48'h02_BB_00_00_00_02;
      for (int unsigned b = 0; b < 6; b++) f.data[b] = da[47-8*b-:8];
      f.err = 1'b0;
      env.ports[1].send(f);
      env.drain(5000, 200000, 1'b0);
      if (k == 3) mcfg.set_group(g, '{2, 2, 0}, '{1, 1, 0}, 1'b0);
    end
    mcfg.set_mirror(1'b0, 0, 0);
    if (env.sb.pending() != 0) ita_log::error("directed same-port copies: not all delivered");
  endtask

  task automatic check_free(string when);
    logic [31:0] v;
    env.regs.rd(ita_reg_addr_pkg::A_FREE_CELLS, v);
    if (v != ita_pkg::ita_num_cells(env.cfg)) begin
      ita_log::error($sformatf(
                     "%s: %0d cells free, reset value %0d", when, v, ita_pkg::ita_num_cells(env.cfg)
                     ));
    end else begin
      ita_log::info($sformatf("%s: all %0d cells free", when, v));
    end
  endtask

  virtual task body();
    int unsigned ng;
    setup();
    ng = mcfg.mc.n_groups;
    same_port_copies();
    // 1. FLOOD_ALL with broadcast flooding; port 1 mirrored to itself (a flood never copies to
    // the ingress port, and group 1 and the mirrored station have no member there), queue 1.
    mcfg.set_flood(ita_pkg::FLOOD_ALL, 1'b1);
    mcfg.set_mirror(1'b1, 1, 1);
    mcfg.set_mirror_ingress(1 << 1);
    run_phase("flood all, ingress mirror to a MAC port", frames_per_phase);
    // 2. FLOOD_PORT: ports 0 and 2 flood to groups; mirror of port 0 and of entries to the CPU.
    mcfg.set_flood(ita_pkg::FLOOD_PORT, 1'b1);
    mcfg.set_flood_group(0, 1'b1, 2);
    mcfg.set_flood_group(2, 1'b1, ng - 2);
    mcfg.set_mirror(1'b1, env.np, 0);
    mcfg.set_mirror_ingress(1 << 0);
    run_phase("flood per port, mirror to the CPU", frames_per_phase);
    // 3. FLOOD_VLAN, broadcasts following MISS_FLOOD; frames of VLANs 1, 2, 3 and ng + 3, whose
    // members are every port, none, ports 0 to 2 and ports 1 and 3.
    begin
      ita_vlan_cfg vcfg;
      vcfg = new(env);
      vcfg.write_vlan(1, '1, '0, 1'b0);
      vcfg.write_vlan(3, 16'b0111, '0, 1'b0);
      vcfg.write_vlan(ng + 3, 16'b1010, '0, 1'b0);
    end
    mcfg.set_flood(ita_pkg::FLOOD_VLAN, 1'b0);
    mcfg.set_mirror(1'b0, 0, 0);
    foreach (env.seq[p]) env.seq[p].default_vid = 12'd1;
    env.set_port_vid(1, 12'd3);
    env.set_port_vid(3, 12'(ng + 3));
    run_phase("flood per VLAN", frames_per_phase);
    env.set_port_vid(1, 12'd1);
    env.set_port_vid(3, 12'd1);
    // 4. Group changes under traffic (no mirror).
    mcfg.set_flood(ita_pkg::FLOOD_ALL, 1'b1);
    ita_log::info("phase group changes under traffic");
    group_changes(frames_per_phase);
    // 5. A port disabled while frames run to groups and floods, then enabled again.
    env.set_port(env.np - 1, 1'b0, 1'b0);
    run_phase("last port disabled", frames_per_phase / 2);
    env.set_port(env.np - 1, 1'b1, 1'b0);
    env.drain();
    env.check_counters(1'b0, 1'b1);
    mcfg.check_tables("at the end");
    check_free("at the end");
    ita_log::info($sformatf(
                  "%0d frames in, %0d replicated (%0d copies, %0d floods, %0d mirrors, %0d empty)",
                  env.n_in,
                  mcfg.mc.n_replicated,
                  mcfg.mc.n_copies,
                  mcfg.mc.n_flooded,
                  mcfg.mc.n_mirrored,
                  mcfg.mc.n_empty
                  ));
    ita_log::info($sformatf(
                  "%0d frames or copies delivered, %0d missing; hand-offs %0d, join drops %0d",
                  env.sb.n_matched,
                  env.sb.missing.size(),
                  env.rep.n_handed,
                  env.rep.n_join_drops
                  ));
    ita_log::info($sformatf("block drops:%s", mcfg.drop_summary()));
    if (mcfg.mc.n_copies == 0 || mcfg.mc.n_flooded == 0 || mcfg.mc.n_mirrored == 0) begin
      ita_log::error("check did not run: no copy, flood or mirror was made");
    end
    if (env.rep.n_counted == 0) ita_log::error("check did not run: no copy count was compared");
  endtask
endclass
