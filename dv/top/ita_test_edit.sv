// ita_test_edit: the packet editor at the top level (packet editor chapter).
// Phase 1, the scapy corpus (dv/tests/cases/edit_corpus.hex, cases marked for the top level):
// in batches of up to four cases, one per egress port 0 to 3 (the case's slot), the test writes
// the case's next-hop entry at index slot + 1, the egress port's EDIT_PORT and PORT_VLAN, and
// for a bridged case the station entry; it sends the input frame on port (slot + 1) mod 4 and
// compares the frame the block sends with the scapy frame byte for byte (the scoreboard checks
// it against the reference model as well). Routes 10.0.s.0/24 and 2001:db8:0:s::/64 lead to
// next hop s + 1; the router MAC of port p is 02:52:00:00:00:1p (the corpus's conventions).
// The corpus's replay cases of the VLAN table (rule 2b) and the DSCP rewrite (rule 7) run the
// same way: ACL rule s matches the ingress port of slot s and takes profile s, which carries the
// DSCP of the slot's case (a plain permit otherwise); the VLAN-table cases run last, with
// VLAN_CTRL enabled, each case's VLAN holding its ingress and egress port (the egress port an
// untagged member or not, as the case says) and, for an untagged frame, the ingress port's
// default VID set to the case's VID. Their expected frames are scapy's as well.
// EDIT_CTRL is one register for all ports: a batch holds cases of one MPLS TTL model, set
// before the batch is sent through the software driver (ita_edit_ctrl_set, read back with
// ita_edit_ctrl_get), in both phases.
// Phase 2, random: next hops 1 to 15 with random VLAN and MPLS operations and fields, random
// untag_default and default VIDs on every port (the CPU port too), the MPLS TTL model at
// random, routed IPv4 and IPv6 frames
// (a few with TTL 0 or 1, trapped unedited) mixed with bridged traffic, frames that grow and
// shrink, egress back-pressure on some ports and pause on one; then new entries and settings,
// and a second round. Every frame against the model, the counters at the end.
class ita_test_edit extends ita_test_l3_base;
  localparam int unsigned SLOTS = 4;
  localparam logic [47:0] ROUTER_MAC_BASE = 48'h02_52_00_00_00_10;

  int unsigned per_port;
  string corpus;
  int unsigned n_v4;  // routes 10.0.k.0/24 -> next hop k + 1, k < n_v4
  int unsigned n_v6;  // routes 2001:db8:0:k::/64 -> next hop k + 1, k < n_v6
  ita_edit_case batch[SLOTS];  // the batch of corpus cases, by slot (or null)
  bit batch_uniform;  // the MPLS TTL model of the batch's cases
  bit batch_empty;
  bit [59:0] stations[$];  // MAC keys installed for bridged cases
  int unsigned n_corpus;  // corpus cases sent
  int unsigned n_corpus_ok;  // corpus cases sent and matched to the scapy frame
  int unsigned n_corpus_cnt;  // top-level cases the corpus holds
  ita_expect late[$];  // corpus frames not delivered within their batch
  ita_edit_case late_case[$];
  ita_acl_cfg acl;
  ita_vlan_cfg vlan;
  int unsigned n_replay_vlan;  // VLAN-table cases matched to the scapy frame
  int unsigned n_replay_dscp;  // DSCP-rewrite cases matched to the scapy frame

  function new(ita_env env, int unsigned per_port);
    super.new("edit", env);
    this.per_port   = per_port;
    max_core_cycles = 12000000;
    acl             = new(env);
    vlan            = new(env);
    if (!$value$plusargs("EDIT_CORPUS=%s", corpus)) corpus = "dv/tests/cases/edit_corpus.hex";
  endfunction

  // ------------------------------------------------------------------------------------------
  // Configuration, kept in step with the model
  // ------------------------------------------------------------------------------------------

  task automatic add_route(bit v6, bit [63:0] key, int unsigned len, int unsigned nh);
    bit          ok;
    int unsigned count;
    insert_route(v6, key, len, nh, ok, count);
  endtask

  static function bit [63:0] v4_key(int unsigned k);
    return {32'h0, 8'd10, 8'd0, 8'(k), 8'd0};
  endfunction

  static function bit [63:0] v6_key(int unsigned k);
    return {16'h2001, 16'h0db8, 16'h0000, 16'(k)};
  endfunction

  task automatic setup_routing();
    wait_l3_ready();
    for (int unsigned p = 0; p <= env.np; p++) set_router_mac(p, ROUTER_MAC_BASE + 48'(p));
    // Both families, no router-address or options trap, a route miss drops.
    configure(32'h3);
    n_v4 = env.cfg.next_hops - 1;
    if (n_v4 > 15) n_v4 = 15;
    if (n_v4 > env.cfg.ipv4_prefixes) n_v4 = env.cfg.ipv4_prefixes;
    n_v6 = n_v4;
    if (n_v6 > env.cfg.ipv6_prefixes - 1) n_v6 = env.cfg.ipv6_prefixes - 1;
    for (int unsigned k = 0; k < n_v4; k++) add_route(1'b0, v4_key(k), 24, k + 1);
    for (int unsigned k = 0; k < n_v6; k++) add_route(1'b1, v6_key(k), 64, k + 1);
  endtask

  // The MPLS TTL model of a pop (EDIT_CTRL) through the driver, read back through the driver.
  task automatic set_ttl_model(bit uniform);
    int    rc;
    int    got;
    string rc_name;
    ita_sw_port::call(env, ita_sw_port::SW_EDIT_CTRL, int'(uniform), 0, 0, 0, 0, rc);
    rc_name = ita_sw_rc_name(rc);
    if (rc != ita_sw_port::ITA_OK)
      ita_log::error($sformatf("ita_edit_ctrl_set(%0d): %s", uniform, rc_name));
    env.model.edit.mpls_ttl_uniform = uniform;
    ita_sw_port::call(env, ita_sw_port::SW_EDIT_CTRL_GET, 0, 0, 0, 0, 0, rc);
    got     = ita_sw_out(0);
    rc_name = ita_sw_rc_name(rc);
    if (rc != ita_sw_port::ITA_OK || got != int'(uniform))
      ita_log::error($sformatf("ita_edit_ctrl_get after %0d: %0d (%s)", uniform, got, rc_name));
  endtask

  // ------------------------------------------------------------------------------------------
  // Phase 1: the scapy corpus
  // ------------------------------------------------------------------------------------------

  // The drop counters that are not zero (for a corpus frame that was not delivered).
  task automatic report_drops();
    string msg;
    msg = "  drop counters:";
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      logic                      [63:0] v;
      ita_pkg::ita_drop_reason_e        dr;
      dr = ita_pkg::ita_drop_reason_e'(r);
      env.regs.counter(1'b0, ita_counter_model::drop_idx(r, 0), v);
      if (v != 0) msg = {msg, $sformatf(" %s %0d", dr.name(), v)};
    end
    ita_log::info(msg);
  endtask

  // Puts a case into its slot of the batch; the batch is sent first when that slot is taken or
  // the case needs the other MPLS TTL model (EDIT_CTRL is one register for all ports).
  task automatic add_case(ita_edit_case c);
    if (batch[c.slot] != null || (!batch_empty && c.uniform != batch_uniform)) run_batch();
    batch[c.slot] = c;
    batch_uniform = c.uniform;
    batch_empty   = 1'b0;
  endtask

  task automatic run_batch();
    int unsigned n0;
    int unsigned n_sent;
    bit          seen   [SLOTS];
    // The batch's settings are written on an idle block (the last batch drained): the port
    // clocks stop meanwhile (the AXI4-Lite master keeps its random delays) and run again for
    // the batch's frames.
    env.port_clocks_stop();
    if (!batch_empty && env.model.edit.mpls_ttl_uniform != batch_uniform)
      set_ttl_model(batch_uniform);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ita_edit_case c;
      c = batch[s];
      if (c == null) continue;
      if (env.model.res.port_cfg[s].default_vid != c.default_vid)
        env.set_port_vid(s, c.default_vid);
      if (env.model.edit.untag_default[s] != c.untag) env.set_edit_port(s, c.untag);
      if (c.edit_idx != 0) nh_write(c.edit_idx, c.nh);
      // Profile s: the case's DSCP rewrite, or a plain permit.
      begin
        bit [13:0] a;
        a = (c.dscp >= 0) ? ita_acl_cfg::dscp_permit(6'(c.dscp)) : '0;
        if (env.model.acl.profile[s] != a) acl.profile(s, a);
      end
    end
    // VLAN-table cases: the VLAN of the ingress and egress port, after the egress settings
    // above (an untagged frame's VLAN is its ingress port's default VID). Cases of one batch
    // may share a VID: its entry holds the ports of all of them.
    begin
      logic [15:0] member  [int unsigned];
      logic [15:0] untagged[int unsigned];
      for (int unsigned s = 0; s < SLOTS; s++) begin
        ita_edit_case c;
        int unsigned  ing;
        c = batch[s];
        if (c == null || !c.vlan_table) continue;
        ing = (s + 1) % SLOTS;
        if (!member.exists(c.vlan_vid)) begin
          member[c.vlan_vid]   = '0;
          untagged[c.vlan_vid] = '0;
        end
        member[c.vlan_vid] |= 16'((1 << s) | (1 << ing));
        if (c.vlan_untagged) untagged[c.vlan_vid] |= 16'(1 << s);
        if (c.in[12] != 8'h81 && !(c.in[12] == 8'h88 && c.in[13] == 8'ha8))
          env.set_port_vid(ing, c.vlan_vid);
      end
      foreach (member[vid]) vlan.write_vlan(vid, member[vid], untagged[vid], 1'b0);
    end
    // Station entries of bridged cases, in the VLAN the ingress port looks them up in.
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ita_pkg::ita_parse_result_t        pr;
      logic                       [11:0] vid;
      bit                         [59:0] k;
      bit                                found;
      ita_pkg::ita_tbl_status_e          st;
      if (batch[s] == null || batch[s].edit_idx != 0) continue;
      pr    = ita_parse_model::parse(batch[s].in, (s + 1) % SLOTS, '0);
      vid   = env.model.res.lookup_vid(pr, (s + 1) % SLOTS);
      k     = ita_mac_table_model::key(vid, pr.dmac);
      found = 1'b0;
      foreach (stations[i]) if (stations[i] == k) found = 1'b1;
      if (found) continue;
      env.mac_insert(vid, pr.dmac, s, 1'b1, st);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("station insert: %s", st.name()));
      stations.push_back(k);
    end
    env.port_clocks_run();
    n0     = env.verdicts.size();
    n_sent = 0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      ita_frame f;
      seen[s] = 1'b0;
      if (batch[s] == null) continue;
      f      = new();
      f.data = batch[s].in;
      f.port = (s + 1) % SLOTS;
      f.desc = batch[s].name;
      env.ports[f.port].send(f);
      n_corpus++;
      n_sent++;
    end
    // The drain ends when nothing is queued and nothing expected is left: wait until the
    // ingress monitors hold every frame of the batch first (a long frame is still arriving
    // when the short ones of its batch have left).
    for (int t = 0; t < 4000 && env.verdicts.size() < n0 + n_sent; t++) cycles(10);
    env.drain(20000, 400000, 1'b0);
    for (int unsigned i = n0; i < env.verdicts.size(); i++) begin
      ita_expect e;
      e = env.verdicts[i];
      for (int unsigned s = 0; s < SLOTS; s++) begin
        ita_edit_case c;
        c = batch[s];
        if (c == null || seen[s] || e.in.port != (s + 1) % SLOTS || !ita_edit_case::same(
                e.in.data, c.in
            ))
          continue;
        seen[s] = 1'b1;
        if (!e.matched || e.out == null) begin
          ita_log::error($sformatf("corpus case %s: no frame matched the model", c.name));
          report_drops();
          late.push_back(e);
          late_case.push_back(c);
        end else if (e.out.port != s || !ita_edit_case::same(e.out.data, c.out)) begin
          ita_log::error($sformatf(
                         "corpus case %s: port %0d sent %s, scapy expects port %0d %s",
                         c.name,
                         e.out.port,
                         ita_edit_case::hex(
                             e.out.data
                         ),
                         s,
                         ita_edit_case::hex(
                             c.out
                         )
                         ));
        end else begin
          n_corpus_ok++;
          if (c.vlan_table) n_replay_vlan++;
          if (c.dscp >= 0) n_replay_dscp++;
        end
      end
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (batch[s] != null && !seen[s])
        ita_log::error($sformatf("corpus case %s: no verdict", batch[s].name));
      batch[s] = null;
    end
    batch_empty = 1'b1;
  endtask

  // ACL rules 0 to 3: rule s matches every frame of slot s's ingress port and takes profile s
  // (a permit until a case asks for its DSCP rewrite).
  task automatic setup_acl();
    acl.wait_ready();
    acl.ctrl(1'b0, 1'b0);
    for (int unsigned s = 0; s < SLOTS; s++) begin
      bit [367:0] v;
      bit [367:0] m;
      v      = '0;
      m      = '0;
      v[3:0] = 4'((s + 1) % SLOTS);
      m[3:0] = 4'hF;
      acl.profile(s, '0);
      acl.rule_write(s, 1'b1, v, m, s);
    end
    acl.wait_ready();
    acl.ctrl(1'b1, 1'b0);
  endtask

  task automatic run_corpus();
    ita_edit_case cases   [$];
    ita_edit_case vt_cases[$];
    string        msg;
    int           count;
    int unsigned  n_vt;
    int unsigned  n_ds;
    n_corpus_cnt  = 0;
    n_replay_vlan = 0;
    n_replay_dscp = 0;
    n_vt          = 0;
    n_ds          = 0;
    foreach (batch[s]) batch[s] = null;
    setup_acl();
    batch_empty = 1'b1;
    count       = ita_edit_case::load(corpus, cases, msg);
    if (count < 0) ita_log::error(msg);
    else if (count != cases.size())
      ita_log::error($sformatf(
                     "editor corpus: %0d cases, its end line says %0d", cases.size(), count));
    foreach (cases[i]) begin
      ita_edit_case c;
      c = cases[i];
      if (!c.top) continue;
      n_corpus_cnt++;
      if (c.dscp >= 0) n_ds++;
      if (c.vlan_table) begin
        n_vt++;
        vt_cases.push_back(c);
        continue;
      end
      if (c.slot >= SLOTS || (c.edit_idx != 0 && (c.edit_idx != c.slot + 1 ||
                                                 c.rmac != ROUTER_MAC_BASE + 48'(c.slot))))
        ita_log::error($sformatf("corpus case %s breaks the slot conventions", c.name));
      add_case(c);
    end
    run_batch();
    // The VLAN-table cases with 802.1Q bridging on.
    vlan.set_enable(1'b1);
    foreach (vt_cases[i]) add_case(vt_cases[i]);
    run_batch();
    vlan.set_enable(1'b0);
    acl.ctrl(1'b0, 1'b0);
    ita_log::info($sformatf(
                  {
                    "corpus: %0d top-level cases, %0d sent, %0d equal to scapy's frame ",
                    "(VLAN table %0d of %0d, DSCP rewrite %0d of %0d)"
                  },
                  n_corpus_cnt,
                  n_corpus,
                  n_corpus_ok,
                  n_replay_vlan,
                  n_vt,
                  n_replay_dscp,
                  n_ds
                  ));
    if (n_corpus_cnt == 0 || n_corpus_ok != n_corpus_cnt)
      ita_log::error("not every top-level corpus case matched its scapy frame");
    if (n_vt == 0 || n_ds == 0)
      ita_log::error("the corpus has no VLAN-table or no DSCP-rewrite case for the top level");
    // Frames of the corpus that left after their batch: when, and whether as scapy's frame.
    foreach (late[i]) begin
      ita_expect e;
      e = late[i];
      if (!e.matched || e.out == null) begin
        ita_log::info($sformatf("  %s: still not sent after the corpus", late_case[i].name));
      end else begin
        ita_log::info($sformatf(
                      "  %s: sent late, %0.1f core cycles after its last ingress beat, %s",
                      late_case[i].name,
                      (e.out.t_first - e.in.t_last) / env.sb.core_period,
                      ita_edit_case::same(
                          e.out.data, late_case[i].out
                      ) ? "as scapy's frame" : "not as scapy's frame"
                      ));
      end
    end
    // The corpus's station entries go, the traffic phase installs its own.
    foreach (stations[i]) begin
      ita_pkg::ita_tbl_status_e st;
      env.regs.mac_delete(stations[i][59:48], stations[i][47:0], st);
      if (st == ita_pkg::TBL_OK) env.model.mac.remove(stations[i][59:48], stations[i][47:0]);
      else ita_log::error($sformatf("station delete: %s", st.name()));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Phase 2: random edits under traffic
  // ------------------------------------------------------------------------------------------

  // A random next-hop entry forwarding to a MAC port: every VLAN and MPLS operation, fields at
  // random, the VID sometimes a default VID (a push that untagging cancels).
  function automatic logic [127:0] random_entry();
    logic [127:0] w;
    w         = {$urandom(), $urandom(), $urandom(), $urandom()};
    w[1:0]    = 2'(ita_l3_model::NH_FORWARD);
    w[7:4]    = 4'($urandom_range(env.np - 1));
    w[111:64] = {8'h0a, 8'($urandom()), $urandom()};
    if ($urandom_range(3) == 0) w[19:8] = ($urandom_range(1) == 0) ? 12'd1 : 12'd100;
    return w;
  endfunction

  task automatic random_settings();
    for (int unsigned i = 1; i <= n_v4; i++) nh_write(i, random_entry());
    for (int unsigned p = 0; p <= env.np; p++) begin
      int unsigned r;
      r = $urandom_range(2);
      env.set_port_vid(p, (r == 0) ? 12'd1 : ((r == 1) ? 12'd100 : 12'($urandom_range(4094, 2))));
      env.set_edit_port(p, $urandom_range(2) != 0);
    end
    set_ttl_model($urandom_range(1) != 0);
  endtask

  // A frame of the port's sequence with an IP header, routed into one of the routes, with a
  // TTL of 2 or more (of 0 or 1 in a few: trapped).
  virtual function ita_frame routed_frame(int unsigned p);
    ita_frame                           f;
    ita_pkg::ita_parse_result_t         pr;
    logic                       [127:0] dst;
    f = env.next_ip_frame(p, pr);
    if (f == null) return null;
    dst = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (pr.presence[ita_pkg::PRES_IPV6]) dst[127:64] = v6_key($urandom_range(n_v6 - 1));
    else dst[31:8] = v4_key($urandom_range(n_v4 - 1)) >> 8;
    env.route_frame(f, pr, p, dst, byte'(($urandom_range(99) < 5) ? $urandom_range(1
                    ) : $urandom_range(255, 2)));
    return f;
  endfunction

  virtual task body();
    int unsigned n_fwd;
    int unsigned n_grow;
    int unsigned n_shrink;
    // The set-up before the corpus runs on an idle block: the port clocks stop (the first
    // batch's frames start them again).
    env.port_clocks_stop();
    sw_init();
    setup_routing();
    if (n_v4 < SLOTS || n_v6 < SLOTS) begin
      ita_log::error("the configuration has too few next hops or routes for the corpus");
      return;
    end
    run_corpus();
    // Phase 2.
    env.install_stations(3, 1);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = 2;
      env.seq[p].pct_runt     = 1;
      env.seq[p].pct_smac_bad = 1;
    end
    random_settings();
    env.ports[0].sink.ready_pct       = 60;
    env.ports[1].sink.ready_pct       = 85;
    env.ports[env.np-1].sink.pause_en = 1'b1;
    traffic(per_port, 60);
    env.drain(40000, 3000000, 1'b0);
    random_settings();
    env.ports[0].sink.ready_pct = 100;
    env.ports[1].sink.pause_en  = 1'b1;
    env.ports[2].sink.ready_pct = 50;
    traffic(per_port, 70);
    env.drain(40000, 3000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    begin
      int unsigned n_missing;
      n_missing = 0;
      foreach (env.verdicts[i]) begin
        if (!env.verdicts[i].missing) continue;
        n_missing++;
        if (n_missing <= 10)
          ita_log::info($sformatf("  not delivered: %s", env.verdicts[i].sprint()));
      end
      if (n_missing != 0) begin
        ita_log::info($sformatf("%0d frames not delivered (timing-dependent drops)", n_missing));
        report_drops();
      end
    end
    n_fwd    = 0;
    n_grow   = 0;
    n_shrink = 0;
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (!e.l3_forward || !e.matched || e.out == null) continue;
      n_fwd++;
      if (e.out.len() > e.in.len()) n_grow++;
      if (e.out.len() < e.in.len()) n_shrink++;
    end
    ita_log::info($sformatf(
                  "%0d frames, %0d routed copies sent (%0d grew, %0d shrank), %0d untagged; %s",
                  env.verdicts.size(),
                  n_fwd,
                  n_grow,
                  n_shrink,
                  env.model.edit.n_untagged,
                  env.summary()
                  ));
    if (n_fwd == 0 || n_grow == 0 || n_shrink == 0 || env.model.edit.n_untagged == 0)
      ita_log::error("the random phase did not edit frames of every kind");
  endtask
endclass
