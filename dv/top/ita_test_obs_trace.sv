// ita_test_obs_trace: the packet tracer against the reference model. Frames injected from the
// CPU port with the trace flag, one at a time, of every kind of decision the model makes: bridged
// to a known station, routed by an IPv4 route (with its edit), flooded (broadcast), forwarded to
// a multicast group of two ports, mirrored to a third port; trapped (destination miss, an entry
// of the CPU port, a trapping next hop, TTL expired, no route); dropped for every resolver reason
// an injection can meet (invalid source, malformed, ingress or egress port disabled, destination
// miss with the drop policy, sent back to its own port, no route, a dropping next hop, an
// invalid bypass header); and a bypass injection. Each completes a trace: TRACE_STATUS (done
// count, records held, not busy) and interrupt bit 8, then the record (ring of four, number
// modulo four) against the model's expectation (ita_obs_trace_model: every decision and parse
// field, the verdict, the stages and the queue from the switch model; tag, lane, head cell and
// the dequeue's times from the interfaces; other cycle fields at the probes' handshake cycles).
// The model's decision is also checked to be the kind named, so each kind is really exercised.
// From port 0 also: routed to an NH_GROUP next hop; routed through next hops that pop and
// rewrite the VLAN tag, rewrite it to the egress port's untagged VLAN, swap and pop an MPLS
// label (the editor fields); a multicast frame with every copy refused at admission (verdict 5,
// at once) and with one of its two copies refused (verdict 1, the count of refusals). On a
// paused port: a frame held past TRACE_TIMEOUT (verdict 4) with its queue's dynamic threshold
// off, then the buffer filled by frames to that port, a frame that runs out of cells and one
// that finds none (verdict 3). Then: a traced frame held in a paused port's queue while a
// second one arrives (missed), TRACE_CTRL.enable clear (no record), TRACE_CTRL.clear (records
// and counts zero), a snapshot read and a second SNAP_CTRL.go as the next accesses after a go
// (TBL_ERR_BUSY and SLVERR). With the ternary ACL on: a traced frame that matches a permit rule
// (queue and DSCP rewrite), one that matches a deny rule, and one that matches none (the
// record's ACL fields: rule and action against the ACL model). Routing set-up through the
// helpers of the routing test. At the end every counter against the model.
class ita_test_obs_trace extends ita_test_routing;
  ita_obs_model om;
  ita_obs_regs  orr;
  int unsigned  n_checked;
  int unsigned  n_mismatch;  // records that differ from the model, or missing
  int unsigned  n_kind[string];

  localparam logic [31:0] RT_FWD = 32'h0A010000;  // 10.1.0.0/16 -> next hop 0 (forward)
  localparam logic [31:0] RT_TRAP = 32'h0A020000;  // 10.2.0.0/16 -> next hop 1 (trap)
  localparam logic [31:0] RT_DROP = 32'h0A030000;  // 10.3.0.0/16 -> next hop 2 (drop)
  localparam logic [31:0] RT_NONE = 32'h0A090000;  // 10.9.0.0/16: no route
  localparam logic [31:0] RT_PUSH = 32'h0A040000;  // 10.4.0.0/16 -> next hop 3 (push edits)
  localparam logic [31:0] RT_POP = 32'h0A050000;  // 10.5.0.0/16 -> next hop 4 (VLAN pop)
  localparam logic [31:0] RT_REWRITE = 32'h0A060000;  // -> next hop 5 (VLAN rewrite)
  localparam logic [31:0] RT_UNTAG = 32'h0A070000;  // -> next hop 6 (rewrite to the port VLAN)
  localparam logic [31:0] RT_SWAP = 32'h0A080000;  // -> next hop 7 (MPLS swap)
  localparam logic [31:0] RT_MPOP = 32'h0A0A0000;  // -> next hop 8 (MPLS pop)
  localparam logic [31:0] RT_GROUP = 32'h0A0B0000;  // -> next hop 9 (NH_GROUP, group 1)
  localparam logic [31:0] L3_CTRL = 32'h1F;  // both families, options and router-address traps
  localparam logic [31:0] L3_MISS_TRAP = 32'h20;  // route miss: trap (else drop)
  localparam int unsigned GROUP = 1;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_00_00_11;
  ita_mcast_cfg mcfg;

  function new(ita_env env);
    super.new(env, 1);
    name       = "obs_trace";
    om         = env.model.obs;
    orr        = env.obs_regs;
    n_checked  = 0;
    n_mismatch = 0;
  endfunction

  // A valid IPv4/UDP frame of the port's sequence to a known station (not the ingress port).
  function automatic ita_frame plain_frame(int unsigned src);
    ita_frame f;
    env.seq[src].ipv4_udp  = 1'b1;
    env.seq[src].w_known   = 100;
    env.seq[src].w_unknown = 0;
    env.seq[src].w_cpu     = 0;
    env.seq[src].w_same    = 0;
    f                      = env.seq[src].next();
    env.seq[src].ipv4_udp  = 1'b0;
    f.err                  = 1'b0;
    f.err_mid              = 1'b0;
    return f;
  endfunction

  // The frame made a routed one: the router MAC of src, an IPv4 destination in base/16 and
  // TTL ttl.
  function automatic ita_frame routed_to(int unsigned src, logic [31:0] base,
                                         byte unsigned ttl = 8'd64);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    ita_pkg::ita_inject_meta_t  meta;
    f    = plain_frame(src);
    meta = '0;
    pr   = ita_parse_model::parse(f.data, src, meta);
    env.route_frame(f, pr, src, 128'(base | 32'($urandom_range(16'hFFFF))), ttl);
    return f;
  endfunction

  function automatic ita_pkg::ita_inject_hdr_t hdr(int unsigned src, bit bypass, int unsigned dst,
                                                   int unsigned q);
    ita_pkg::ita_inject_hdr_t h;
    h          = '0;
    h.trace    = 1'b1;
    h.bypass   = bypass;
    h.src_port = ita_pkg::ita_port_t'(src);
    h.dst_port = ita_pkg::ita_port_t'(dst);
    h.queue_id = ita_pkg::ita_queue_t'(q);
    return h;
  endfunction

  task automatic trace_status(output logic [31:0] v);
    orr.rd(ita_reg_addr_pkg::A_TRACE_STATUS, v);
  endtask

  task automatic trace_read(input int unsigned rec, output logic [127:0] w[8]);
    for (int unsigned i = 0; i < 8; i++) begin
      ita_pkg::ita_tbl_status_e st;
      orr.tbl_read(ita_obs_regs::TBL_TRACE, rec * 8 + i, st, w[i]);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("trace record %0d word %0d: %s", rec, i, st.name()));
    end
  endtask

  // Waits for TRACE_STATUS.done_count to reach want (modulo 256); 0 on a time-out.
  task automatic wait_done(input int unsigned want, input int unsigned max_polls, output bit ok);
    logic [31:0] v;
    ok = 1'b0;
    for (int unsigned i = 0; i < max_polls; i++) begin
      trace_status(v);
      if (v[15:8] == 8'(want)) begin
        ok = 1'b1;
        return;
      end
      cycles(200);
    end
  endtask

  // Sends one traced injection and checks its record against the model. exp_action and
  // exp_reason (a drop or trap reason, -1 for a forward) and exp_repl (replicated: flood, group
  // or mirror) name the kind: the model's decision must be of it.
  task automatic traced_one(string kind, ita_frame f, ita_pkg::ita_inject_hdr_t h,
                            ita_pkg::ita_action_e exp_action = ita_pkg::ACT_FORWARD,
                            int exp_reason = -1, bit exp_repl = 1'b0);
    int unsigned n0;
    n0 = om.traced.size();
    env.cpu.inject(f, h);
    env.drain(20000, 2000000, 1'b0);
    traced_check(kind, f, n0, exp_action, exp_reason, exp_repl);
  endtask

  // The checks of traced_one for a traced frame f injected when the model had seen n0 traced
  // frames, once the switch has drained.
  task automatic traced_check(string kind, ita_frame f, int unsigned n0,
                              ita_pkg::ita_action_e exp_action = ita_pkg::ACT_FORWARD,
                              int exp_reason = -1, bit exp_repl = 1'b0);
    bit                                 ok;
    logic                       [ 31:0] v;
    logic                       [127:0] w       [8];
    ita_expect                          e;
    ita_bus_pkt                         pkt;
    int unsigned                        verdict;
    ita_obs_trace_model::seen_t         sn;
    ita_obs_trace_model::rec_t          r;
    string                              s;
    ita_pkg::ita_decision_t             md;
    int                                 reason;
    wait_done((om.trace.n_traces + 1) % 256, 100, ok);
    if (!ok) begin
      ita_log::error($sformatf("%s: no trace completed for %s", kind, f.sprint()));
      n_mismatch++;
      return;
    end
    if (om.traced.size() != n0 + 1) begin
      ita_log::error(
          $sformatf(
          "%s: the traced frame reached the decision %0d times", kind, om.traced.size() - n0));
      n_mismatch++;
      return;
    end
    e = om.traced[$];
    pkt = om.traced_pkt[$];
    md = om.model_decision(e, pkt);
    reason = (md.action == ita_pkg::ACT_DROP) ? int'(md.drop_reason) :
        (md.action == ita_pkg::ACT_TRAP) ? int'(md.trap_reason) : -1;
    if (md.action != exp_action || reason != exp_reason || e.replicated != exp_repl) begin
      ita_log::error($sformatf(
                     "%s: set-up: the model decided %s reason %0d replicated %0d for %s",
                     kind,
                     md.action.name(),
                     reason,
                     e.replicated,
                     e.sprint()
                     ));
    end
    verdict = om.trace.verdict_of(e, md);
    sn      = om.trace.seen_of(pkt);
    if (!sn.have_stored) begin
      ita_log::error($sformatf("%s: the probe saw no stored record of the traced frame", kind));
      n_mismatch++;
    end
    if (verdict == ita_obs_trace_model::V_TRANSMITTED && (!sn.have_deq || sn.tx_now < 0)) begin
      ita_log::error($sformatf(
                     "%s: the probes saw no dequeue (%0d) or transmit (%0d) of the traced frame",
                     kind,
                     sn.have_deq,
                     sn.tx_now >= 0
                     ));
      n_mismatch++;
    end
    check_record(kind, om.trace.expect_record(e, pkt, md, verdict, sn));
    trace_status(v);
    if (v[0] != 1'b0 || v[7:4] != 4'((om.trace.n_traces < 4) ? om.trace.n_traces : 4) ||
        v[31:16] != 16'(om.trace.n_missed)) begin
      ita_log::error($sformatf(
                     "%s: TRACE_STATUS %08x: expected idle, %0d held, %0d missed",
                     kind,
                     v,
                     (om.trace.n_traces < 4) ? om.trace.n_traces : 4,
                     om.trace.n_missed
                     ));
    end
    orr.irq_raw(v);
    if (!v[ita_obs_regs::IRQ_TRACE_DONE])
      ita_log::error($sformatf("%s: IRQ_RAW trace_done not set", kind));
    orr.irq_clear(32'h1 << ita_obs_regs::IRQ_TRACE_DONE);
  endtask

  // ACL rule r on the IPv4 key: the ingress port field (key bits 3:0) equal to port, profile
  // prof; valid v. The model follows.
  task automatic acl_rule(int unsigned r, bit v, int unsigned port, int unsigned prof);
    logic                     [  1:0] resp;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    for (int unsigned w = 0; w <= 6; w++) begin
      logic        [127:0] d;
      int unsigned         word;
      word = (w + 1) % 7;  // words 1 to 6 stage the value and mask, word 0 commits
      d    = (word == 1) ? 128'(port) : ((word == 4) ? 128'hF : '0);
      if (word == 0) d = 128'({prof[3:0], 3'b000, v});
      for (int attempt = 0; attempt < 50; attempt++) begin
        env.regs.tbl(ita_pkg::TBL_ACL_RULE, ita_pkg::TBL_OP_WRITE, 24'(r * 8 + word), d, 4, 0, 1'b0,
                     resp, st, ri, rd);
        if (st != ita_pkg::TBL_ERR_BUSY) break;
        cycles(300);
      end
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("ACL rule %0d word %0d: %s", r, word, st.name()));
    end
    env.model.acl.set_rule(r, v, 368'(port), 368'hF, prof);
  endtask

  // Traced frames with the ternary ACL on (IPv4 key): a permit rule with a queue and a DSCP
  // rewrite (profile 9) for port 2, a deny rule (profile 1) for port 1, no rule for port 3.
  task automatic acl_kinds();
    localparam logic [15:0] A_ACL_CTRL = 16'h1100;
    localparam logic [15:0] A_ACL_STATUS = 16'h1104;
    localparam logic [15:0] A_ACL_PROFILE = 16'h1180;
    logic        [31:0] v;
    int unsigned        s_permit;
    int unsigned        s_deny;
    int unsigned        s_none;
    s_permit = 2 % env.np;
    s_deny   = 1 % env.np;
    s_none   = 3 % env.np;
    for (int i = 0; i < 400; i++) begin
      env.regs.rd(A_ACL_STATUS, v);
      if (v[0] && !v[1]) break;
      cycles(200);
    end
    if (!v[0] || v[1]) ita_log::error($sformatf("ACL_STATUS 0x%08x: not ready and idle", v));
    env.regs.wr(A_ACL_PROFILE + 16'(4 * 9), {18'h0, 6'h2E, 1'b1, 3'd1, 1'b1, 1'b0, 2'd0});
    env.model.acl.profile[9] = {6'h2E, 1'b1, 3'd1, 1'b1, 1'b0, 2'd0};
    env.regs.wr(A_ACL_PROFILE + 16'(4 * 1), 32'h1);
    env.model.acl.profile[1] = 14'h1;
    acl_rule(5, 1'b1, s_permit, 9);
    acl_rule(6, 1'b1, s_deny, 1);
    env.regs.wr(A_ACL_CTRL, 32'h1);
    env.model.acl.enable = 1'b1;
    env.model.acl.ipv6   = 1'b0;
    traced_one("acl permit, queue and DSCP", to_station(s_permit, station_on(s_none)), hdr(
               s_permit, 1'b0, 0, 0));
    traced_one("acl deny", to_station(s_deny, station_on(s_none)), hdr(s_deny, 1'b0, 0, 0),
               ita_pkg::ACT_DROP, int'(ita_pkg::DROP_ACL_DENY));
    traced_one("acl no match", to_station(s_none, station_on(s_permit)), hdr(s_none, 1'b0, 0, 0));
    env.regs.wr(A_ACL_CTRL, 32'h0);
    env.model.acl.enable = 1'b0;
    acl_rule(5, 1'b0, 0, 0);
    acl_rule(6, 1'b0, 0, 0);
    orr.irq_clear(32'h1C0);
  endtask

  // The record of the trace just completed against r, counted by kind.
  task automatic check_record(string kind, ita_obs_trace_model::rec_t r);
    logic  [127:0] w [8];
    string         s;
    trace_read(om.trace.n_traces % ita_obs_trace_model::RECORDS, w);
    s = ita_obs_trace_model::diff(r, w);
    if (s != "") begin
      ita_log::error($sformatf("%s: trace record of %s:%s", kind, r.what, s));
      n_mismatch++;
    end
    om.trace.n_traces++;
    n_checked++;
    if (!n_kind.exists(kind)) n_kind[kind] = 0;
    n_kind[kind]++;
  endtask

  // A plain frame from src whose lookup VLAN is 1 (untagged), to the station st of VLAN 1.
  function automatic ita_frame to_station(int unsigned src, ita_station st);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    ita_pkg::ita_inject_meta_t  meta;
    meta = '0;
    do begin
      f  = plain_frame(src);
      pr = ita_parse_model::parse(f.data, src, meta);
    end while (pr.presence[ita_pkg::PRES_VLAN0]);
    for (int b = 0; b < 6; b++) f.data[b] = st.mac[8*(5-b)+:8];
    return f;
  endfunction

  // The station of VLAN 1 on port p.
  function automatic ita_station station_on(int unsigned p);
    foreach (env.stations[k]) begin
      if (env.stations[k].port == p && env.stations[k].vid == 12'd1) return env.stations[k];
    end
    ita_log::error($sformatf("no station of VLAN 1 on port %0d", p));
    return env.stations[0];
  endfunction

  task automatic setup();
    int unsigned np;
    np = env.np;
    wait_l3_ready();
    env.install_stations(3, 1);
    for (int unsigned p = 0; p <= np; p++) begin
      logic [47:0] m;
      m = 48'h02_52_00_00_00_00 | 48'(p + 1) | (48'($urandom_range(255)) << 16);
      rmac.push_back(m);
      env.regs.wr(A_ROUTER_MAC + 16'(8 * p), m[31:0]);
      env.regs.wr(A_ROUTER_MAC + 16'(8 * p + 4), {16'h0, m[47:32]});
      env.model.l3.router_mac[p] = m;
    end
    nexthop_write(0, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_01);
    nexthop_write(1, ita_l3_model::NH_TRAP, 0, 48'h0a_00_00_00_00_02);
    nexthop_write(2, ita_l3_model::NH_DROP, 0, 48'h0a_00_00_00_00_03);
    route_insert(1'b0, 64'(RT_FWD), 16, 0, 1'b0);
    route_insert(1'b0, 64'(RT_TRAP), 16, 1, 1'b0);
    route_insert(1'b0, 64'(RT_DROP), 16, 2, 1'b0);
    configure(L3_CTRL);
    env.set_miss_policy(ita_pkg::MISS_TRAP);
    // Multicast: group 1 of ports 1 and 2 % np (queue 0 and the last queue), its MAC entry;
    // broadcast flooding to every port.
    mcfg = new(env);
    mcfg.wait_ready();
    begin
      int unsigned ports [$];
      int unsigned queues[$];
      ports  = '{1, 2 % np};
      queues = '{0, env.qpp - 1};
      mcfg.set_group(GROUP, ports, queues, 1'b1);
    end
    mcfg.mac_entry(12'd1, GROUP_MAC, GROUP, 0, 1'b0);
    // Groups 2 and 3: port 0 and port np - 1 alone, pruned, so a frame from that port has no
    // copy.
    begin
      int unsigned ports [$];
      int unsigned queues[$];
      queues = '{0};
      ports  = '{0};
      mcfg.set_group(GROUP + 1, ports, queues, 1'b1);
      ports = '{np - 1};
      mcfg.set_group(GROUP + 2, ports, queues, 1'b1);
    end
    mcfg.mac_entry(12'd1, GROUP_MAC + 1, GROUP + 1, 0, 1'b0);
    mcfg.mac_entry(12'd1, GROUP_MAC + 2, GROUP + 2, 0, 1'b0);
    mcfg.set_flood(ita_pkg::FLOOD_ALL, 1'b1);
    // Next hop 3: forward with a VLAN push and a two-label MPLS push, route 10.4.0.0/16.
    begin
      logic [127:0] w;
      w                                = '0;
      w[ita_edit_model::NH_VLAN_OP+:2] = 2'(ita_pkg::VLAN_OP_PUSH);
      w[ita_edit_model::NH_VID+:12]    = 12'd200;
      w[ita_edit_model::NH_MPLS_OP+:2] = 2'(ita_pkg::MPLS_OP_PUSH);
      w[ita_edit_model::NH_MPLS_TWO]   = 1'b1;
      w[ita_edit_model::NH_LABEL0+:20] = 20'h12345;
      w[ita_edit_model::NH_LABEL1+:20] = 20'h00777;
      nexthop_write(3, ita_l3_model::NH_FORWARD, 2 % np, 48'h0a_00_00_00_00_04, w);
      route_insert(1'b0, 64'(RT_PUSH), 16, 3, 1'b0);
    end
    // The source address of port 0's frames is a station of port 0 (a source hit).
    begin
      ita_pkg::ita_tbl_status_e st;
      env.mac_insert(12'd1, env.seq[0].own_mac, 0, 1'b1, st);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("source station insert: %s", st.name()));
    end
    // Admission: alpha 1 on every queue index (the threshold is the free-cell count).
    for (int unsigned k = 0; k < env.qpp; k++) begin
      env.regs.wr(A_ADM_QUEUE + 16'(4 * k), 32'h6);
      om.trace.adm_alpha[k] = 6;
    end
    ita_obs_probe::log_evts = 1'b1;
  endtask

  // ADM_PORT_LIMIT of MAC port p; a limit of zero refuses every packet to the port, which the
  // trace model is told.
  task automatic port_limit(int unsigned p, int unsigned cells);
    env.regs.wr(A_ADM_PORT_LIMIT + 16'(4 * p), 32'(cells));
    om.trace.refused_ports[p] = (cells == 0);
  endtask

  // ADM_QUEUE[k].alpha of every queue index (no guaranteed cells).
  task automatic queue_alpha(int unsigned code);
    for (int unsigned k = 0; k < env.qpp; k++) begin
      env.regs.wr(16'h0240 + 16'(4 * k), 32'(code));
      om.trace.adm_alpha[k] = code;
    end
  endtask

  // An IPv4/UDP frame of MAC port src with nv VLAN tags (outer VID vid) and nm MPLS labels,
  // routed into base/16: the port's router MAC, its own source address.
  function automatic ita_frame stack_routed(int unsigned src, int unsigned nv, logic [11:0] vid,
                                            int unsigned nm, logic [31:0] base);
    ita_hdr_stack               h;
    ita_frame                   f;
    byte unsigned               b  [$];
    ita_pkg::ita_parse_result_t pr;
    h           = new();
    h.l3        = ita_hdr_stack::L3_IPV4;
    h.l4        = ita_hdr_stack::L4_UDP;
    h.mal       = ita_hdr_stack::MAL_NONE;
    h.n_vlan    = nv;
    h.vid0      = vid;
    h.n_mpls    = nm;
    h.dmac      = env.model.l3.router_mac[src];
    h.smac      = env.seq[src].own_mac;
    h.sip       = {96'h0, $urandom()};
    h.frame_len = 200;
    h.build(b);
    f      = new();
    f.data = b;
    f.desc = h.sprint();
    f.port = src;
    pr     = ita_parse_model::parse(f.data, src, '0);
    if (pr.malformed || !pr.presence[ita_pkg::PRES_IPV4] ||
        pr.presence[ita_pkg::PRES_VLAN0] != (nv > 0) ||
        pr.presence[ita_pkg::PRES_MPLS0] != (nm > 0))
      ita_log::error($sformatf("set-up: the stack frame parses as %s", f.desc));
    env.route_frame(f, pr, src, 128'(base | 32'($urandom_range(16'hFFFF))), 8'd64);
    return f;
  endfunction

  // A frame of MAC port s to the multicast group's MAC (VLAN 1).
  function automatic ita_frame to_group(int unsigned s, int unsigned d);
    ita_frame f;
    f = to_station(s, station_on(d));
    for (int b = 0; b < 6; b++) f.data[b] = GROUP_MAC[8*(5-b)+:8];
    return f;
  endfunction

  // The kinds traced from port 0 only: a next hop of a group, the editor's VLAN and MPLS
  // operations other than the pushes, and copies refused at admission.
  task automatic more_kinds();
    int unsigned         np;
    logic        [127:0] w;
    logic        [ 11:0] pvid;
    np = env.np;
    // Next hop 9: the multicast group.
    nexthop_write(9, ita_l3_model::NH_GROUP, 0, 48'(GROUP));
    route_insert(1'b0, 64'(RT_GROUP), 16, 9, 1'b0);
    traced_one("routed to an NH_GROUP next hop", routed_to(0, RT_GROUP), hdr(0, 1'b0, 0, 0),
               ita_pkg::ACT_FORWARD, -1, 1'b1);
    // Next hops 4 to 8 to port 1: VLAN pop, VLAN rewrite, rewrite to port 1's default VLAN
    // with port 1 untagging it, MPLS swap, MPLS pop.
    w                                = '0;
    w[ita_edit_model::NH_VLAN_OP+:2] = 2'(ita_pkg::VLAN_OP_POP);
    nexthop_write(4, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_05, w);
    route_insert(1'b0, 64'(RT_POP), 16, 4, 1'b0);
    w                                = '0;
    w[ita_edit_model::NH_VLAN_OP+:2] = 2'(ita_pkg::VLAN_OP_REWRITE);
    w[ita_edit_model::NH_VID+:12]    = 12'd300;
    w[ita_edit_model::NH_PCP+:3]     = 3'd5;
    nexthop_write(5, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_06, w);
    route_insert(1'b0, 64'(RT_REWRITE), 16, 5, 1'b0);
    pvid                             = env.model.res.port_cfg[1].default_vid;
    w                                = '0;
    w[ita_edit_model::NH_VLAN_OP+:2] = 2'(ita_pkg::VLAN_OP_REWRITE);
    w[ita_edit_model::NH_VID+:12]    = pvid;
    nexthop_write(6, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_07, w);
    route_insert(1'b0, 64'(RT_UNTAG), 16, 6, 1'b0);
    w                                = '0;
    w[ita_edit_model::NH_MPLS_OP+:2] = 2'(ita_pkg::MPLS_OP_SWAP);
    w[ita_edit_model::NH_LABEL0+:20] = 20'h5A5A5;
    nexthop_write(7, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_08, w);
    route_insert(1'b0, 64'(RT_SWAP), 16, 7, 1'b0);
    w                                = '0;
    w[ita_edit_model::NH_MPLS_OP+:2] = 2'(ita_pkg::MPLS_OP_POP);
    nexthop_write(8, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_09, w);
    route_insert(1'b0, 64'(RT_MPOP), 16, 8, 1'b0);
    traced_one("routed with a VLAN pop", stack_routed(0, 1, 12'd5, 0, RT_POP), hdr(0, 1'b0, 0, 0));
    traced_one("routed with a VLAN rewrite", stack_routed(0, 2, 12'd5, 0, RT_REWRITE), hdr(
               0, 1'b0, 0, 0));
    env.set_edit_port(1, 1'b1);
    traced_one("routed and untagged on egress", stack_routed(0, 1, 12'd5, 0, RT_UNTAG), hdr(
               0, 1'b0, 0, 0));
    env.set_edit_port(1, 1'b0);
    traced_one("routed with an MPLS swap", stack_routed(0, 0, 12'd1, 1, RT_SWAP), hdr(0, 1'b0, 0, 0
               ));
    traced_one("routed with an MPLS pop", stack_routed(0, 0, 12'd1, 1, RT_MPOP), hdr(0, 1'b0, 0, 0
               ));
    // Copies refused at admission: both member ports' limits at zero (every copy refused: the
    // trace ends at once, verdict 5), then only the second member's (one copy delivered).
    port_limit(1, 0);
    port_limit(2 % np, 0);
    traced_one("multicast group, every copy refused at admission", to_group(0, 1), hdr(0, 1'b0, 0, 0
               ), ita_pkg::ACT_FORWARD, -1, 1'b1);
    port_limit(1, om.trace.n_cells);
    traced_one("multicast group, one copy refused at admission", to_group(0, 1), hdr(0, 1'b0, 0, 0),
               ita_pkg::ACT_FORWARD, -1, 1'b1);
    port_limit(2 % np, om.trace.n_cells);
  endtask

  // Verdicts 4 and 3 on a paused port d: a traced frame held in its queue past TRACE_TIMEOUT
  // (the queue's dynamic threshold off: ALPHA 15); then, still paused, the buffer filled by
  // frames of 1,024 bytes to d from the other MAC ports until fewer than 17 cells are free, and
  // a traced frame of 1,500 bytes (24 cells), which runs out of cells while it is written; then
  // the free cells taken by one more frame, and a traced frame that finds none.
  task automatic held_and_exhausted();
    int unsigned np;
    int unsigned d;
    int unsigned held;
    ita_frame    f;
    np = env.np;
    d  = 1;
    orr.wr(ita_reg_addr_pkg::A_TRACE_TIMEOUT, 32'd4000);
    queue_alpha(15);
    env.ports[d].sink.force_pause = 1'b1;
    cycles(200);
    om.trace.held = 1'b1;
    f             = to_station(0, station_on(d));
    traced_one("not transmitted within TRACE_TIMEOUT (paused port), threshold off", f, hdr(
               0, 1'b0, 0, 0));
    om.trace.held = 1'b0;
    held          = (f.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
    for (int unsigned k = 0; held + 16 < om.trace.n_cells; k++) begin
      int unsigned src;
      ita_frame    g;
      src                    = (k % (np - 1) + d + 1) % np;
      env.seq[src].fixed_len = 1024;
      g                      = to_station(src, station_on(d));
      env.seq[src].fixed_len = 0;
      env.ports[src].send(g);
      held += (g.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
    end
    while (env.drivers_pending() != 0) cycles(100);
    cycles(3000);
    om.trace.held_cells  = held;
    env.seq[0].fixed_len = 1500;
    f                    = to_station(0, station_on(d));
    env.seq[0].fixed_len = 0;
    traced_one($sformatf("aborted by the buffer (%0d cells free)", om.trace.n_cells - held), f, hdr(
               0, 1'b0, 0, 0));
    // The last free cells taken by one more frame to d, so that the next traced frame finds no
    // cell for its head (DROP_BUFFER_FULL, no cell written).
    begin
      ita_frame g;
      env.seq[2%np].fixed_len = (om.trace.n_cells - held) * ita_pkg::CELL_BYTES;
      g                       = to_station(2 % np, station_on(d));
      env.seq[2%np].fixed_len = 0;
      env.ports[2%np].send(g);
      held += (g.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
    end
    while (env.drivers_pending() != 0) cycles(100);
    cycles(3000);
    om.trace.held_cells = held;
    traced_one("aborted by the buffer (no free cell)", to_station(0, station_on(d)), hdr(
               0, 1'b0, 0, 0));
    om.trace.clear_conditions();
    env.ports[d].sink.force_pause = 1'b0;
    env.drain(20000, 4000000, 1'b0);
    queue_alpha(6);
    orr.wr(ita_reg_addr_pkg::A_TRACE_TIMEOUT, 32'h100000);
  endtask

  // A snapshot read as the next access after SNAP_CTRL.go (TBL_SNAPSHOT, then a snapshot bin
  // of TBL_HIST after a second snapshot) is refused with TBL_ERR_BUSY and SLVERR, as is a second
  // go as the access after it; TBL_INDEX is written before the go, so that the TBL_CMD write
  // follows the go at once.
  task automatic snapshot_busy();
    logic  [31:0] v;
    logic  [ 1:0] resp;
    logic  [ 4:0] table_id;
    logic  [23:0] index;
    string        what;
    for (int i = 0; i < 2; i++) begin
      table_id = (i == 0) ? 5'(ita_pkg::TBL_SNAPSHOT) : 5'(ita_obs_regs::TBL_HIST);
      index    = (i == 0) ? 24'h0 : 24'h1000;
      what     = (i == 0) ? "TBL_SNAPSHOT counter 0" : "TBL_HIST snapshot bin 0 of queue 0";
      env.regs.wr(ita_reg_addr_pkg::A_TBL_INDEX, 32'(index));
      env.regs.m.write(ita_reg_addr_pkg::A_SNAP_CTRL, 32'h1, 4'hF, resp);
      if (resp != ita_reg_addr_pkg::OKAY)
        ita_log::error($sformatf("SNAP_CTRL.go: response %0d", resp));
      env.regs.m.write(ita_reg_addr_pkg::A_TBL_CMD, {
                       1'b1, 20'h0, 3'(ita_pkg::TBL_OP_READ), 3'h0, table_id}, 4'hF, resp);
      if (resp != ita_reg_addr_pkg::SLVERR)
        ita_log::error($sformatf(
                       "%s during a snapshot: TBL_CMD response %0d, not SLVERR", what, resp));
      env.regs.m.write(ita_reg_addr_pkg::A_SNAP_CTRL, 32'h1, 4'hF, resp);
      if (resp != ita_reg_addr_pkg::SLVERR)
        ita_log::error($sformatf("a second SNAP_CTRL.go: response %0d, not SLVERR", resp));
      env.regs.rd(ita_reg_addr_pkg::A_TBL_STATUS, v);
      if (ita_pkg::ita_tbl_status_e'(v[4:2]) != ita_pkg::TBL_ERR_BUSY || v[0] || !v[1])
        ita_log::error(
            $sformatf(
            "%s during a snapshot: TBL_STATUS %08x, expected done with TBL_ERR_BUSY", what, v));
      for (int n = 0; n < 1000; n++) begin
        env.regs.rd(ita_reg_addr_pkg::A_SNAP_CTRL, v);
        if (!v[8]) break;
      end
      if (v[8]) ita_log::error("SNAP_CTRL busy does not clear");
      ita_log::info($sformatf("%s refused during a snapshot, and a second go", what));
    end
    orr.irq_clear(32'h1 << ita_obs_regs::IRQ_SNAP_DONE);
  endtask

  // Every kind of traced frame from MAC port s (its logical port).
  task automatic kinds_from(int unsigned s);
    int unsigned np;
    int unsigned d;
    ita_frame    f;
    np = env.np;
    d  = (s + 1) % np;
    traced_one("bridged", to_station(s, station_on(d)), hdr(s, 1'b0, 0, 0));
    traced_one("routed (edited)", routed_to(s, RT_FWD), hdr(s, 1'b0, 0, 0));
    traced_one("routed with VLAN and MPLS pushes", routed_to(s, RT_PUSH), hdr(s, 1'b0, 0, 0));
    f = to_station(s, station_on(d));
    for (int b = 0; b < 6; b++) f.data[b] = 8'hFF;
    traced_one("flooded (broadcast)", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_FORWARD, -1, 1'b1);
    f = to_station(s, station_on(d));
    for (int b = 0; b < 6; b++) f.data[b] = GROUP_MAC[8*(5-b)+:8];
    traced_one("multicast group", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_FORWARD, -1, 1'b1);
    f = to_station(s, station_on(d));
    for (int b = 0; b < 6; b++) f.data[b] = (GROUP_MAC + ((s == 0) ? 1 : 2)) >> (8 * (5 - b));
    traced_one("multicast group without a copy", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_FORWARD, -1,
               1'b1);
    // Refused at admission: the egress port's limit at zero cells.
    port_limit(d, 0);
    traced_one("refused at admission", to_station(s, station_on(d)), hdr(s, 1'b0, 0, 0));
    port_limit(d, om.trace.n_cells);
    // Ingress mirroring of port s to port (s + 2) % np, queue 1.
    mcfg.set_mirror(1'b1, (s + 2) % np, 1);
    mcfg.set_mirror_ingress((ita_pkg::MAX_PORTS + 1)'(1) << s);
    traced_one("mirrored", to_station(s, station_on(d)), hdr(s, 1'b0, 0, 0), ita_pkg::ACT_FORWARD,
               -1, 1'b1);
    mcfg.set_mirror_ingress('0);
    mcfg.set_mirror(1'b0, 0, 0);
    // Traps.
    f = to_station(s, station_on(d));
    for (int k = 0; k < 6; k++) f.data[k] = 8'(k == 0 ? 8'h02 : 8'h77 + s);
    traced_one("trapped: destination miss", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_TRAP,
               ita_pkg::TRAP_DMAC_MISS);
    traced_one("trapped: entry of the CPU port", to_station(s, station_on(np)), hdr(s, 1'b0, 0, 0),
               ita_pkg::ACT_TRAP, ita_pkg::TRAP_DMAC_CPU);
    traced_one("trapped: next hop", routed_to(s, RT_TRAP), hdr(s, 1'b0, 0, 0), ita_pkg::ACT_TRAP,
               ita_pkg::TRAP_NEXTHOP);
    traced_one("trapped: TTL expired", routed_to(s, RT_FWD, 8'd1), hdr(s, 1'b0, 0, 0),
               ita_pkg::ACT_TRAP, ita_pkg::TRAP_TTL_EXPIRED);
    configure(L3_CTRL | L3_MISS_TRAP);
    traced_one("trapped: no route", routed_to(s, RT_NONE), hdr(s, 1'b0, 0, 0), ita_pkg::ACT_TRAP,
               ita_pkg::TRAP_NO_ROUTE);
    configure(L3_CTRL);
    // Drops.
    f         = to_station(s, station_on(d));
    f.data[6] = 8'h01;  // multicast source address
    traced_one("dropped: invalid source", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_DROP,
               ita_pkg::DROP_SMAC_INVALID);
    f          = to_station(s, station_on(d));
    f.data[14] = 8'h55;  // IP version 5
    traced_one("dropped: malformed", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_DROP,
               ita_pkg::DROP_MALFORMED);
    env.set_port(s, 1'b0, 1'b0);
    traced_one("dropped: ingress port disabled", to_station(s, station_on(d)), hdr(s, 1'b0, 0, 0),
               ita_pkg::ACT_DROP, ita_pkg::DROP_PORT_DISABLED);
    env.set_port(s, 1'b1, 1'b0);
    env.set_port(d, 1'b0, 1'b0);
    traced_one("dropped: egress port disabled", to_station(s, station_on(d)), hdr(s, 1'b0, 0, 0),
               ita_pkg::ACT_DROP, ita_pkg::DROP_EGRESS_DISABLED);
    env.set_port(d, 1'b1, 1'b0);
    env.set_miss_policy(ita_pkg::MISS_DROP);
    f = to_station(s, station_on(d));
    for (int k = 0; k < 6; k++) f.data[k] = 8'(k == 0 ? 8'h02 : 8'h66 + s);
    traced_one("dropped: destination miss", f, hdr(s, 1'b0, 0, 0), ita_pkg::ACT_DROP,
               ita_pkg::DROP_DMAC_MISS);
    env.set_miss_policy(ita_pkg::MISS_TRAP);
    traced_one("dropped: sent to its own port", to_station(s, station_on(s)), hdr(s, 1'b0, 0, 0),
               ita_pkg::ACT_DROP, ita_pkg::DROP_SAME_PORT);
    traced_one("dropped: no route", routed_to(s, RT_NONE), hdr(s, 1'b0, 0, 0), ita_pkg::ACT_DROP,
               ita_pkg::DROP_NO_ROUTE);
    traced_one("dropped: next hop", routed_to(s, RT_DROP), hdr(s, 1'b0, 0, 0), ita_pkg::ACT_DROP,
               ita_pkg::DROP_NEXTHOP);
    traced_one("dropped: invalid bypass header", plain_frame(s), hdr(s, 1'b1, np + 1, 0),
               ita_pkg::ACT_DROP, ita_pkg::DROP_INJECT_INVALID);
    traced_one("bypass", plain_frame(s), hdr(s, 1'b1, d, env.qpp - 1));
  endtask

  // Frame f sent on MAC port 0 with a capture armed whose key is its source MAC and ingress
  // port (until full, trace on): the trigger frame is traced, and its record is checked
  // against the model's (by_trigger set; the capture metadata's fields).
  task automatic trigger_one(string kind, ita_frame f, ita_pkg::ita_action_e exp_action);
    logic                       [511:0] k;
    logic                       [511:0] m;
    logic                       [ 47:0] smac;
    bit                                 ok;
    int                                 at;
    ita_expect                          e;
    ita_bus_pkt                         pkt;
    ita_pkg::ita_decision_t             md;
    ita_obs_trace_model::seen_t         sn;
    int unsigned                        verdict;
    for (int b = 0; b < 6; b++) smac[8*(5-b)+:8] = f.data[6+b];
    k          = '0;
    m          = '0;
    k[95:48]   = smac;
    m[95:48]   = '1;
    k[127:124] = 4'd0;
    m[127:124] = '1;
    orr.cap_key(k, m);
    om.cap.match = k;
    om.cap.mask  = m;
    orr.cap_config(1'b0, 1'b0, 1'b1, 0);
    om.cap.mode_ring = 1'b0;
    om.cap.freeze_en = 1'b0;
    om.cap.trace_en  = 1'b1;
    om.cap.post      = 0;
    orr.cap_arm(1'b0, 1'b0, 1'b1);
    om.cap.arm();
    om.keep_decisions = 1'b1;
    om.by_decision.delete();
    om.by_decision_pkt.delete();
    env.ports[0].send(f);
    env.drain(20000, 2000000, 1'b0);
    wait_done((om.trace.n_traces + 1) % 256, 100, ok);
    om.keep_decisions = 1'b0;
    orr.cap_stop(1'b0, 1'b0, 1'b1);
    om.cap.stop();
    if (!ok || !om.cap.triggered) begin
      ita_log::error($sformatf(
                     "%s: no trace completed (model triggered %0d)", kind, om.cap.triggered));
      n_mismatch++;
      return;
    end
    at = -1;
    foreach (om.by_decision_pkt[i]) if (om.by_decision_pkt[i].tag == om.cap.trigger_tag) at = i;
    if (at < 0) begin
      ita_log::error($sformatf("%s: the trigger frame is not among the decisions", kind));
      n_mismatch++;
      return;
    end
    e   = om.by_decision[at];
    pkt = om.by_decision_pkt[at];
    md  = om.model_decision(e, pkt);
    if (md.action != exp_action)
      ita_log::error($sformatf("%s: set-up: the model decided %s", kind, md.action.name()));
    verdict = om.trace.verdict_of(e, md);
    sn      = om.trace.seen_of(pkt);
    check_record(kind, om.trace.expect_trigger_record(e, pkt.tag, md, verdict, sn));
    orr.irq_clear(32'h1C0);
  endtask

  virtual task body();
    logic        [31:0] v;
    int unsigned        np;
    np = env.np;
    setup();
    orr.irq_clear(32'h1C0);
    kinds_from(0);
    kinds_from(np - 1);
    more_kinds();
    held_and_exhausted();
    // Two traced frames: the first held in the queue of a paused port, so the second arrives
    // while the first is followed and is missed; the first completes after the pause.
    begin
      int unsigned n0;
      n0                            = om.trace.n_traces;
      env.ports[1].sink.force_pause = 1'b1;
      env.cpu.inject(plain_frame(0), hdr(0, 1'b1, 1, 0));
      cycles(1000);
      env.cpu.inject(plain_frame(2 % np), hdr(2 % np, 1'b1, 0, 0));
      cycles(2000);
      trace_status(v);
      if (v[0] != 1'b1 || v[15:8] != 8'(n0) || v[31:16] != 16'(om.trace.n_missed + 1))
        ita_log::error($sformatf(
                       "second traced frame while the first is held: TRACE_STATUS %08x, expected busy, %0d done, %0d missed",
                       v,
                       n0,
                       om.trace.n_missed + 1
                       ));
      env.ports[1].sink.force_pause = 1'b0;
      env.drain(20000, 2000000, 1'b0);
      cycles(2000);
      trace_status(v);
      if (v[0] != 1'b0 || v[15:8] != 8'(n0 + 1))
        ita_log::error(
            $sformatf("after the pause: TRACE_STATUS %08x, expected idle and %0d done", v, n0 + 1));
      om.trace.n_traces++;
      om.trace.n_missed++;
      orr.irq_clear(32'h1 << ita_obs_regs::IRQ_TRACE_DONE);
    end
    // Tracing disabled: no record.
    orr.wr(ita_reg_addr_pkg::A_TRACE_CTRL, 32'h0);
    env.cpu.inject(plain_frame(0), hdr(0, 1'b0, 0, 0));
    env.drain(20000, 2000000, 1'b0);
    cycles(2000);
    trace_status(v);
    if (v[15:8] != 8'(om.trace.n_traces))
      ita_log::error($sformatf(
                     "tracing disabled: done count %0d, expected %0d", v[15:8], om.trace.n_traces));
    // Clear: records and counts zero.
    orr.wr(ita_reg_addr_pkg::A_TRACE_CTRL, 32'h3);
    om.trace.reset();
    trace_status(v);
    if (v != 32'h0)
      ita_log::error($sformatf("after TRACE_CTRL.clear: TRACE_STATUS %08x, expected 0", v));
    traced_one("bridged after clear", to_station(2 % np, station_on(3 % np)), hdr(2 % np, 1'b0, 0, 0
               ));
    orr.irq_clear(32'h1C0);
    acl_kinds();
    snapshot_busy();
    // The capture trigger frame traced (CAP_CTRL.trace): a bridged frame from MAC port 0, then
    // one dropped for its source address.
    begin
      ita_frame f;
      f = to_station(0, station_on(1 % np));
      for (int b = 6; b < 12; b++) f.data[b] = 8'h02 + 8'(b);
      trigger_one("capture trigger, bridged", f, ita_pkg::ACT_FORWARD);
      f         = to_station(0, station_on(1 % np));
      f.data[6] = 8'h01;
      for (int b = 7; b < 12; b++) f.data[b] = 8'h03 + 8'(b);
      trigger_one("capture trigger, dropped", f, ita_pkg::ACT_DROP);
    end
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    foreach (n_kind[k]) ita_log::info($sformatf("trace records checked: %0d %s", n_kind[k], k));
    // Twenty-three kinds from each of two ports, eight more from port 0, three on a paused
    // port, one after the clear, three with the ACL, two capture triggers.
    if (n_checked != 63)
      ita_log::error($sformatf("%0d trace records were checked, not 63", n_checked));
    figure("trace_record_mismatches", $sformatf("%0d", n_mismatch), "records", "0",
           n_mismatch == 0);
  endtask
endclass
