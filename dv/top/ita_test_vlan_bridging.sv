// ita_test_vlan_bridging: 802.1Q bridging at the top level against the reference model (action
// resolver chapter, "802.1Q bridging"; packet editor chapter, rule 2b). Three VLANs A, B, C
// (VIDs 5, 6 and 7, inside Lab-min's 16 entries) on access ports (untagged members, the
// VLAN as default VID) and trunk ports (tagged members of A and B): ports 0 and 4 access A,
// port 1 and 6 access B, ports 2, 3 and 5 trunks, port 7 access C (the ports a configuration
// lacks are left out). VLAN B has learning off. First the scapy cases of the configuration
// (dv/tests/cases/vlan_bridging.hex, written by dv/corpus/gen_vlan_cases.py for this set-up):
// access to trunk, trunk to access, trunk to trunk, floods, group copies and ingress-filter
// drops; each case's copies must go to the ports scapy's case names (the model's decision too)
// and leave byte for byte as scapy's frames, and a filtered case must be dropped
// (DROP_VLAN_FILTER in the model) with no copy. Then directed frames, one batch per kind:
//   1. known unicast access to trunk (leaves tagged), trunk to access (leaves untagged), trunk
//      to trunk (unchanged);
//   2. broadcast and unknown unicast, flooded in the VLAN's members only, tagged per port;
//   3. ingress filtering: a tagged frame of a VLAN without members, and of a VLAN the trunk or
//      access port is not a member of (DROP_VLAN_FILTER), counted;
//   4. a group MAC entry of VLAN A (members on an access port, a trunk and the CPU port, nodes
//      of edit index 0): copies tagged per port by the VLAN table;
//   5. learning: sources learned in VLAN A, none in VLAN B.
// Every frame or copy must leave byte for byte as the model edits it; then counters, the
// learned entries and the buffer's free count are checked, and every kind must have happened.
class ita_test_vlan_bridging extends ita_test_base;
  localparam logic [11:0] VID_A = 12'd5;
  localparam logic [11:0] VID_B = 12'd6;
  localparam logic [11:0] VID_C = 12'd7;
  localparam logic [11:0] VID_NONE = 12'd9;
  localparam logic [15:0] ETYPE_L2 = 16'h88B5;

  int unsigned reps;
  ita_vlan_cfg vcfg;
  ita_mcast_cfg mcfg;
  logic [11:0] pvid[int unsigned];  // access ports and their VLAN
  int unsigned trunks[$];
  logic [47:0] station_mac[int unsigned];  // one static station per port, in its VLAN(s)
  longint unsigned serial;
  string cases_path;  // the scapy cases (+VLAN_CASES=)

  function new(ita_env env, int unsigned reps, string name = "vlan_bridging");
    super.new(name, env);
    this.reps       = reps;
    max_core_cycles = 20000000;
    serial          = 0;
    if (!$value$plusargs("VLAN_CASES=%s", cases_path))
      cases_path = "dv/tests/cases/vlan_bridging.hex";
  endfunction

  // The ports a verdict sends copies to (every copy of a replicated one), and the frame each
  // sent there (null: none matched).
  function void sent_copies(ita_expect e, ref int unsigned ports[$], ref ita_frame outs[$]);
    ports.delete();
    outs.delete();
    if (!e.deliver) return;
    if (!e.replicated) begin
      ports.push_back(e.dst_port);
      outs.push_back(e.matched ? e.out : null);
      return;
    end
    foreach (e.copies[i]) begin
      ports.push_back(e.copies[i].dst_port);
      outs.push_back(e.copies[i].matched ? e.copies[i].out : null);
    end
  endfunction

  // The scapy cases of this configuration, sent together, then each case's verdict against
  // scapy's copies, and the editor's extra slots against the rule.
  task automatic run_scapy_cases();
    ita_vlan_case    cases      [$];
    ita_vlan_case    mine       [$];
    string           msg;
    int              count;
    int unsigned     n0;
    int unsigned     n_copies;
    int unsigned     n_filtered;
    int unsigned     n_want;
    longint unsigned extra0;
    longint unsigned slots0;
    longint unsigned extra_want;
    longint unsigned slots_seen;
    count = ita_vlan_case::load(cases_path, cases, msg);
    if (count < 0) ita_log::error(msg);
    else if (count != cases.size())
      ita_log::error($sformatf("VLAN cases: %0d read, the end line says %0d", cases.size(), count));
    foreach (cases[i]) if (cases[i].ports == env.np) mine.push_back(cases[i]);
    n0         = env.verdicts.size();
    extra0     = ita_probe::n_edit_extra;
    slots0     = ita_probe::n_edit_slots;
    extra_want = 0;
    foreach (mine[i]) begin
      ita_frame f;
      foreach (mine[i].out[k]) begin
        extra_want += ita_edit_model::extra_slots(ita_pkg::ita_core_bits(env.cfg) / 8,
                                                  mine[i].in.size(), mine[i].out[k].data.size());
      end
      f      = new();
      f.data = mine[i].in;
      f.port = mine[i].in_port;
      f.desc = mine[i].name;
      env.ports[f.port].send(f);
    end
    for (int t = 0; t < 4000 && env.verdicts.size() < n0 + mine.size(); t++) cycles(10);
    run_kind("scapy cases");
    slots_seen = ita_probe::n_edit_slots - slots0;
    ita_log::info($sformatf(
                  "scapy cases: %0d editor slots, %0d extra, %0d by the rule",
                  slots_seen,
                  ita_probe::n_edit_extra - extra0,
                  extra_want
                  ));
    if (slots_seen == 0) ita_log::error("scapy cases: the slot probe saw no editor slot");
    if (ita_probe::n_edit_extra - extra0 != extra_want)
      ita_log::error($sformatf(
                     "scapy cases: %0d extra editor slots, the rule gives %0d",
                     ita_probe::n_edit_extra - extra0,
                     extra_want
                     ));
    n_copies   = 0;
    n_filtered = 0;
    n_want     = 0;
    foreach (mine[i]) begin
      ita_vlan_case c;
      ita_expect    e;
      int unsigned  ports[$];
      ita_frame     outs [$];
      c = mine[i];
      e = null;
      for (int unsigned j = n0; j < env.verdicts.size(); j++) begin
        if (env.verdicts[j].in.port == c.in_port && ita_edit_case::same(
                env.verdicts[j].in.data, c.in
            ))
          e = env.verdicts[j];
      end
      if (e == null) begin
        ita_log::error($sformatf("scapy case %s: no verdict", c.name));
        continue;
      end
      sent_copies(e, ports, outs);
      n_want += (c.out.size() == 0) ? 1 : c.out.size();
      if (c.out.size() == 0) begin
        if (e.deliver || e.drop_reason != ita_pkg::DROP_VLAN_FILTER)
          ita_log::error(
              $sformatf("scapy case %s: filtered by scapy's case, the model: %s", c.name, e.sprint()
              ));
        else n_filtered++;
        continue;
      end
      if (ports.size() != c.out.size())
        ita_log::error($sformatf(
                       "scapy case %s: %0d copies in scapy's case, the model: %s",
                       c.name,
                       c.out.size(),
                       e.sprint()
                       ));
      foreach (c.out[k]) begin
        int at;
        at = -1;
        foreach (ports[m]) if (ports[m] == c.out_port[k]) at = m;
        if (at < 0) begin
          ita_log::error($sformatf(
                         "scapy case %s: no copy to port %0d in the model: %s",
                         c.name,
                         c.out_port[k],
                         e.sprint()
                         ));
        end else if (outs[at] == null) begin
          ita_log::error($sformatf("scapy case %s: port %0d sent no copy", c.name, c.out_port[k]));
        end else if (!ita_edit_case::same(outs[at].data, c.out[k].data)) begin
          ita_log::error($sformatf(
                         "scapy case %s: port %0d sent %s, scapy expects %s",
                         c.name,
                         c.out_port[k],
                         ita_edit_case::hex(
                             outs[at].data
                         ),
                         ita_edit_case::hex(
                             c.out[k].data
                         )
                         ));
        end else begin
          n_copies++;
        end
      end
    end
    ita_log::info($sformatf(
                  "scapy cases: %0d of this configuration, %0d copies as scapy's, %0d filtered",
                  mine.size(),
                  n_copies,
                  n_filtered
                  ));
    if (n_copies + n_filtered != n_want)
      ita_log::error($sformatf(
                     "scapy cases: %0d of %0d copies and drops differ from scapy's",
                     n_want - n_copies - n_filtered,
                     n_want
                     ));
    if (mine.size() == 0 || n_copies == 0 || n_filtered == 0)
      ita_log::error(
          "scapy cases did not run: no case, copy or filtered frame of this configuration");
  endtask

  // A frame from port p: DA, SA, an optional 802.1Q tag, an L2 ethertype and a counted payload.
  function ita_frame frame(int unsigned p, logic [47:0] da, logic [47:0] sa, bit with_tag,
                           logic [11:0] vid, int unsigned len, string what);
    ita_frame f;
    f = new();
    for (int i = 5; i >= 0; i--) f.data.push_back(da[8*i+:8]);
    for (int i = 5; i >= 0; i--) f.data.push_back(sa[8*i+:8]);
    if (with_tag) begin
      f.data.push_back(8'h81);
      f.data.push_back(8'h00);
      f.data.push_back({4'h0, vid[11:8]});
      f.data.push_back(vid[7:0]);
    end
    f.data.push_back(ETYPE_L2[15:8]);
    f.data.push_back(ETYPE_L2[7:0]);
    while (f.data.size() < len) f.data.push_back(8'(serial + f.data.size()));
    serial++;
    f.port = p;
    f.desc = what;
    return f;
  endfunction

  function bit is_trunk(int unsigned p);
    foreach (trunks[i]) if (trunks[i] == p) return 1'b1;
    return 1'b0;
  endfunction

  function logic [47:0] src_mac(int unsigned p, int unsigned k);
    return {8'h02, 8'hCC, 8'(p), 8'(k >> 8), 8'(k), 8'h01};
  endfunction

  task automatic setup();
    logic [15:0] mem_a, mem_b, mem_c, unt_a, unt_b, unt_c;
    ita_pkg::ita_tbl_status_e st;
    vcfg = new(env);
    mcfg = new(env);
    mcfg.wait_ready();
    // Port roles of the configuration.
    pvid[0] = VID_A;
    pvid[1] = VID_B;
    trunks  = '{2, 3};
    if (env.np > 4) begin
      pvid[4] = VID_A;
      pvid[6] = VID_B;
      pvid[7] = VID_C;
      trunks.push_back(5);
    end
    mem_a = '0;
    mem_b = '0;
    mem_c = '0;
    unt_a = '0;
    unt_b = '0;
    unt_c = '0;
    foreach (pvid[p]) begin
      if (pvid[p] == VID_A) begin
        mem_a[p] = 1'b1;
        unt_a[p] = 1'b1;
      end else if (pvid[p] == VID_B) begin
        mem_b[p] = 1'b1;
        unt_b[p] = 1'b1;
      end else begin
        mem_c[p] = 1'b1;
        unt_c[p] = 1'b1;
      end
      env.set_port_vid(p, pvid[p]);
    end
    foreach (trunks[i]) begin
      mem_a[trunks[i]] = 1'b1;
      mem_b[trunks[i]] = 1'b1;
    end
    // The CPU port: a tagged member of A (group copies), untagged member of C.
    mem_a[env.np] = 1'b1;
    mem_c[env.np] = 1'b1;
    unt_c[env.np] = 1'b1;
    vcfg.write_vlan(VID_A, mem_a, unt_a, 1'b1);
    vcfg.write_vlan(VID_B, mem_b, unt_b, 1'b0);
    vcfg.write_vlan(VID_C, mem_c, unt_c, 1'b1);
    vcfg.write_vlan(env.cfg.vlans, '1, '0, 1'b1);  // past the table: refused
    vcfg.set_enable(1'b1);
    // Learning on every MAC port; unknown destinations flood.
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1);
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    mcfg.set_flood(ita_pkg::FLOOD_ALL, 1'b1);
    // One static station per MAC port in every VLAN the port is a member of.
    for (int unsigned p = 0; p < env.np; p++) begin
      station_mac[p] = {8'h02, 8'hAA, 24'h0, 8'(p)};
      if (pvid.exists(p)) begin
        env.mac_insert(pvid[p], station_mac[p], p, 1'b1, st);
      end else begin
        env.mac_insert(VID_A, station_mac[p], p, 1'b1, st);
        env.mac_insert(VID_B, station_mac[p], p, 1'b1, st);
      end
    end
    // A group of VLAN A on port 0 (access), the first trunk and the CPU port. Its nodes have
    // edit index 0: the copies are bridged, tagged or untagged by the VLAN table (a node with
    // an edit index makes a routed copy, edited by that next hop).
    mcfg.next_edits = '{0, 0, 0};
    mcfg.set_group(0, '{0, trunks[0], env.np}, '{0, 0, 0}, 1'b1);
    mcfg.mac_entry(VID_A, 48'h01_00_5E_00_00_05, 0, 0, 1'b0);
  endtask

  // A frame of VLAN vid from port p (tagged on a trunk, untagged on an access port).
  function ita_frame vlan_frame(int unsigned p, logic [11:0] vid, logic [47:0] da, int unsigned k,
                                int unsigned len, string what);
    return frame(p, da, src_mac(p, k), is_trunk(p), vid, len, what);
  endfunction

  task automatic run_kind(string what);
    while (env.drivers_pending() > 0) cycles(200);
    env.drain(20000, 4000000, 1'b0);
    ita_log::info($sformatf("%s: %0d frames or copies delivered so far", what, env.sb.n_matched));
  endtask

  virtual task body();
    int unsigned     k;
    int unsigned     len;
    longint unsigned filtered;
    setup();
    run_scapy_cases();
    k = 0;
    // 1. Known unicast between stations of one VLAN.
    for (int unsigned r = 0; r < reps; r++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        for (int unsigned q = 0; q < env.np; q++) begin
          logic [11:0] vid;
          if (p == q) continue;
          if (pvid.exists(p) && pvid.exists(q) && pvid[p] != pvid[q]) continue;
          if (pvid.exists(p) && pvid[p] == VID_C) continue;
          vid = pvid.exists(p) ? pvid[p] : (pvid.exists(q) ? pvid[q] : ((r % 2) ? VID_B : VID_A));
          if (vid == VID_C) continue;
          len = 60 + ((k * 37) % 140);
          env.ports[p].send(vlan_frame(p, vid, station_mac[q], k++, len, "vlan unicast"));
        end
      end
    end
    run_kind("known unicast");
    // 2. Broadcast and unknown unicast of every VLAN from every member port.
    for (int unsigned r = 0; r < reps; r++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        logic [11:0] vid;
        vid = pvid.exists(p) ? pvid[p] : ((r % 2) ? VID_B : VID_A);
        len = 60 + ((k * 53) % 200);
        env.ports[p].send(vlan_frame(p, vid, 48'hFFFF_FFFF_FFFF, k++, len, "vlan broadcast"));
        env.ports[p].send(
            vlan_frame(p, vid, {8'h02, 8'hEE, 24'(k), 8'(p)}, k++, len + 3, "vlan unknown unicast"
            ));
      end
    end
    run_kind("flooding");
    // 3. Ingress filtering: a VLAN with no members; a trunk's frame of VLAN C; an access
    // port's tagged frame of another VLAN.
    for (int unsigned r = 0; r < reps; r++) begin
      foreach (trunks[i]) begin
        env.ports[trunks[i]].send(frame(
                                  trunks[i],
                                  station_mac[0],
                                  src_mac(
                                      trunks[i], k++
                                  ),
                                  1'b1,
                                  VID_NONE,
                                  64,
                                  "vlan filtered, no members"
                                  ));
        env.ports[trunks[i]].send(frame(
                                  trunks[i],
                                  station_mac[0],
                                  src_mac(
                                      trunks[i], k++
                                  ),
                                  1'b1,
                                  VID_C,
                                  64,
                                  "vlan filtered, not a member"
                                  ));
      end
      env.ports[0].send(
          frame(0, station_mac[2], src_mac(0, k++), 1'b1, VID_B, 70, "vlan filtered, access port"));
    end
    run_kind("ingress filtering");
    // 4. The group of VLAN A from port 0 and from a trunk.
    for (int unsigned r = 0; r < reps; r++) begin
      env.ports[0].send(vlan_frame(0, VID_A, 48'h01_00_5E_00_00_05, k++, 64 + r, "vlan group"));
      env.ports[trunks[1]].send(
          vlan_frame(trunks[1], VID_A, 48'h01_00_5E_00_00_05, k++, 100 + r, "vlan group"));
    end
    run_kind("group copies");
    env.drain();
    env.check_counters(1'b0, 1'b1);
    env.check_learning("at the end");
    filtered = env.drop_count(ita_pkg::DROP_VLAN_FILTER);
    ita_log::info($sformatf(
                  "%0d frames in; %0d tags pushed, %0d removed; %0d filtered; %0d copies, %0d floods",
                  env.n_in,
                  env.model.edit.n_vlan_pushed,
                  env.model.edit.n_untagged,
                  filtered,
                  mcfg.mc.n_copies,
                  mcfg.mc.n_flooded
                  ));
    if (env.model.edit.n_vlan_pushed == 0 || env.model.edit.n_untagged == 0 || filtered == 0
        || mcfg.mc.n_flooded == 0 || mcfg.mc.n_copies == 0 || env.model.n_learn_new == 0) begin
      ita_log::error("check did not run: a kind of frame was not seen");
    end
    if (env.sb.pending() != 0) ita_log::error("frames or copies still pending at the end");
  endtask
endclass
