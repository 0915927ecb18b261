// ita_resolver_model: the action resolver of the reference model: builds the lookup keys,
// looks them up in the model's MAC table and applies the priority rules of the specification
// (action resolver chapter) to decide forward, trap or drop, the destination port and queue,
// and exactly one drop or trap reason. Learning requests (exact-match chapter, "Hardware
// learning") are returned to the switch model in learn_valid/learn_vid/learn_mac/learn_port;
// the station-move trap is decided here. Group entries, floods and mirrors (rules 6g0, 6b0,
// 6g and 10) are decided with the multicast model (mc; null: none of them). 802.1Q bridging
// (action resolver chapter, "802.1Q bridging"): VLAN_CTRL.enable and the VLAN table as written
// through TBL_VLAN (an entry never written is zero: no member).
class ita_resolver_model;
  // VLAN table entry as the chapter gives it (port sets, bit p = port p, CPU port last).
  typedef struct {
    bit [15:0] member;
    bit [15:0] untagged;
    bit        learn;
  } vlan_entry_t;
  ita_pkg::ita_cfg_t cfg;
  ita_pkg::ita_port_cfg_t port_cfg[ita_pkg::MAX_PORTS + 1];
  ita_pkg::ita_miss_policy_e miss_policy;
  ita_mac_table_model mac;
  ita_l3_model l3;  // routing (rule 5); null: every frame bridged
  ita_mcast_model mc;  // groups, floods and mirrors; null: none
  ita_lag_model lag;  // link-aggregation groups; null: none
  bit vlan_enable;  // VLAN_CTRL.enable
  vlan_entry_t vlan_tbl[int unsigned];  // written VLAN entries, by VID
  // Keys whose entry is being rewritten: the other port a frame may also take.
  int unsigned alt_port[bit [59:0]];
  // Keys whose entry may move between ports (a learned station move in flight): a frame to
  // the key may take any port of the set, whichever the entry names.
  bit [15:0] alt_ports[bit [59:0]];
  bit [59:0] cur_key;
  // Learn request of the last resolve().
  bit learn_valid;
  logic [11:0] learn_vid;
  logic [47:0] learn_mac;
  int unsigned learn_port;

  function new(ita_pkg::ita_cfg_t cfg, ita_mac_table_model mac);
    this.cfg = cfg;
    this.mac = mac;
    reset();
  endfunction

  // Reset values of the configuration registers.
  function void reset();
    foreach (port_cfg[p]) begin
      port_cfg[p].enable       = 1'b1;
      port_cfg[p].default_vid  = 12'd1;
      port_cfg[p].learn_enable = 1'b0;
      port_cfg[p].move_trap    = 1'b0;
      port_cfg[p].learn_limit  = 16'hFFFF;
    end
    miss_policy = ita_pkg::MISS_TRAP;
    vlan_enable = 1'b0;
    vlan_tbl.delete();
  endfunction

  // The VLAN entry of a VID: zero when never written or past the table.
  function vlan_entry_t vlan_of(logic [11:0] vid);
    vlan_entry_t z;
    z = '{member: '0, untagged: '0, learn: 1'b0};
    if (int'(vid) >= cfg.vlans || !vlan_tbl.exists(int'(vid))) return z;
    return vlan_tbl[int'(vid)];
  endfunction

  // Fields of a VID's entry (vlan_of).
  function bit vlan_member(logic [11:0] vid, int unsigned port);
    vlan_entry_t v;
    v = vlan_of(vid);
    return v.member[port];
  endfunction

  function bit vlan_learn(logic [11:0] vid);
    vlan_entry_t v;
    v = vlan_of(vid);
    return v.learn;
  endfunction

  function bit vlan_untagged(logic [11:0] vid, int unsigned port);
    vlan_entry_t v;
    v = vlan_of(vid);
    return v.untagged[port];
  endfunction

  // A TBL_VLAN write: the port sets up to the CPU port and the learn bit (chapter layout).
  function void write_vlan(int unsigned vid, logic [31:0] data);
    vlan_entry_t        en;
    bit          [15:0] ports;
    ports       = 16'((1 << (cpu_port() + 1)) - 1);
    en.member   = 16'(data[8:0]) & ports;
    en.untagged = 16'(data[17:9]) & ports;
    en.learn    = data[18];
    if (vid < cfg.vlans) vlan_tbl[vid] = en;
  endfunction

  function int unsigned cpu_port();
    return cfg.num_ports;
  endfunction

  // Lookup VLAN: the outer tag's VID, or the ingress port's default VID when untagged.
  function logic [11:0] lookup_vid(ita_pkg::ita_parse_result_t pr, int unsigned port);
    if (pr.presence[ita_pkg::PRES_VLAN0]) return pr.vlan[0].vid;
    return port_cfg[port].default_vid;
  endfunction

  // Egress queue of a forward decided by the lookup: the outer tag's PCP scaled to the
  // queues of a port (action resolver chapter, rule 6), 0 when untagged.
  function int unsigned queue_of(ita_pkg::ita_parse_result_t pr);
    int unsigned shift;
    if (!pr.presence[ita_pkg::PRES_VLAN0]) return 0;
    shift = 3 - $clog2(cfg.queues_per_port);
    return int'(pr.vlan[0].pcp) >> shift;
  endfunction

  // A port index past the CPU port reads as a disabled port.
  function bit port_enabled(int unsigned p);
    if (p > cpu_port()) return 1'b0;
    return port_cfg[p].enable;
  endfunction

  function void resolve(ita_pkg::ita_parse_result_t pr, ita_expect e);
    int unsigned                    lport;
    ita_pkg::ita_mac_entry_t        ent;
    bit                             hit;
    logic                    [11:0] vid;
    ita_pkg::ita_mac_entry_t        src;
    bit                             src_hit;
    lport         = e.logical_port;
    e.queue_id    = 0;
    learn_valid   = 1'b0;
    // Every frame's flow hash (the packet trace records it); no load-balancing choice yet.
    e.flow_hash   = flow_hash(pr, lport);
    e.ecmp        = 1'b0;
    e.ecmp_member = -1;
    e.lag         = 1'b0;
    e.lag_member  = -1;
    // Bypassed injections skip the lookup.
    if (pr.inject.injected && pr.inject.bypass) begin
      if (pr.inject.dst_port > cpu_port() || pr.inject.queue_id >= cfg.queues_per_port) begin
        drop(e, ita_pkg::DROP_INJECT_INVALID);
        return;
      end
      forward(e, pr.inject.dst_port, pr.inject.queue_id);
      return;
    end
    // An injection that named a port past the CPU port arrives on the CPU port, marked.
    if (!port_enabled(lport) || pr.inject.src_port_invalid) begin
      drop(e, ita_pkg::DROP_PORT_DISABLED);
      return;
    end
    // Rule 2a: a frame that ended with a tuser error is dropped without a lookup.
    if (pr.rx_error) begin
      drop(e, ita_pkg::DROP_RX_ERROR);
      return;
    end
    if (pr.malformed) begin
      drop(e, ita_pkg::DROP_MALFORMED);
      return;
    end
    // Rule 3: routed frames past the parse depth (drop policy) or with a bad IPv4 checksum.
    if (l3 != null && l3.pre_drop(pr, lport) != ita_pkg::DROP_NONE) begin
      drop(e, l3.pre_drop(pr, lport));
      return;
    end
    if (pr.smac[40] || pr.smac == 48'h0) begin
      drop(e, ita_pkg::DROP_SMAC_INVALID);
      return;
    end
    vid = lookup_vid(pr, lport);
    // 802.1Q ingress filter: the ingress port is not a member of the frame's VLAN. It comes
    // before the routing rules and learns nothing.
    if (vlan_enable && !vlan_member(vid, lport)) begin
      drop(e, ita_pkg::DROP_VLAN_FILTER);
      return;
    end
    if (l3 != null && l3.route(pr, lport, this, e)) return;
    // A forward of the bridging rules carries its VLAN (trap() and drop() clear it).
    e.bridged_vid = int'(vid);
    // Learning: a source miss, or a non-static entry of another port (a station move); the
    // member ports of one LAG group are one port.
    src_hit       = mac.lookup(vid, pr.smac, src);
    if (port_cfg[lport].learn_enable && (!vlan_enable || vlan_learn(
            vid
        )) && (!src_hit || (!src.is_static && !same_port(
            src.port, lport
        )))) begin
      learn_valid = 1'b1;
      learn_vid   = vid;
      learn_mac   = pr.smac;
      learn_port  = lport;
    end
    // Station-move trap: the source is in the table on another port, static or not.
    if (src_hit && !same_port(src.port, lport) && port_cfg[lport].move_trap) begin
      trap(e, ita_pkg::TRAP_STATION_MOVE, 0);
      return;
    end
    cur_key = ita_mac_table_model::key(vid, pr.dmac);
    hit     = mac.lookup(vid, pr.dmac, ent);
    // Rule 6g0: a group entry forwards to its group, before the same-port and egress checks.
    if (hit && mc != null && ent.mcast) begin
      mc.set_group(e, ent.group, queue_of(pr));
      mc.mirror_rule(e, lport, ent.mirror, this);
      return;
    end
    // A miss: the broadcast address floods with bcast_flood (rule 6b0); otherwise MISS_TRAP
    // traps (queue 0 of the CPU port), MISS_FLOOD floods, MISS_DROP and the undefined value
    // drop.
    if (!hit) begin
      if (mc != null && pr.dmac == 48'hFFFF_FFFF_FFFF && mc.bcast_flood) begin
        flood(e, vid, lport, queue_of(pr));
      end else if (miss_policy == ita_pkg::MISS_TRAP) begin
        trap(e, ita_pkg::TRAP_DMAC_MISS, 0);
      end else if (miss_policy == ita_pkg::MISS_FLOOD && mc != null) begin
        flood(e, vid, lport, queue_of(pr));
      end else begin
        drop(e, ita_pkg::DROP_DMAC_MISS);
      end
      return;
    end
    if (same_port(ent.port, lport)) begin
      drop(e, ita_pkg::DROP_SAME_PORT);
      return;
    end
    if (ent.port == cpu_port()) begin
      trap(e, ita_pkg::TRAP_DMAC_CPU, 0);
      return;
    end
    if (!lag_forward(pr, lport, ent.port, queue_of(pr), e)) return;
    if (mc != null) mc.mirror_rule(e, lport, ent.mirror, this);
    if (alt_port.exists(cur_key) && alt_port[cur_key] != ent.port) begin
      e.alt_dst.push_back(alt_port[cur_key]);
    end
    if (alt_ports.exists(cur_key)) begin
      for (int unsigned p = 0; p < 16; p++) begin
        if (alt_ports[cur_key][p] && p != ent.port) e.alt_dst.push_back(p);
      end
    end
  endfunction

  // A flood (rules 6b0 and 6g) with its mirror; a flood without a group stays in the VLAN's
  // members with 802.1Q bridging on, and always in FLOOD_VLAN mode, and sends one copy per LAG
  // group, none to the ingress port's group.
  function void flood(ita_expect e, logic [11:0] vid, int unsigned lport, int unsigned queue);
    mc.flood(e, vid, lport, queue);
    e.flood_ports = '1;
    if (e.flood && (vlan_enable || mc.flood_mode == ita_pkg::FLOOD_VLAN)) begin
      vlan_entry_t v;
      v             = vlan_of(vid);
      e.flood_ports = v.member;
    end
    if (e.flood && lag != null) e.flood_ports &= lag.flood_mask(flow_hash(e.pr, lport), lport);
    mc.mirror_rule(e, lport, 1'b0, this);
  endfunction

  // Two ports are one station port (load-balancing chapter, "Learning").
  function bit same_port(int unsigned a, int unsigned b);
    if (lag == null) return a == b;
    return lag.same_port(a, b);
  endfunction

  // The frame's flow hash under the hash registers (load-balancing chapter, "Flow hash").
  function logic [31:0] flow_hash(ita_pkg::ita_parse_result_t pr, int unsigned lport);
    ita_lb_pkg::ita_hash_cfg_t hc;
    hc = '{seed: '0, fields: '1, symmetric: 1'b0, lag_disable: '0};
    if (l3 != null) hc = l3.hash_cfg;
    return ita_hash_model::hash(pr, lookup_vid(pr, lport), hc);
  endfunction

  // A forward to destination port p through the LAG groups (rules L2 and L3 of the
  // load-balancing chapter, then the egress enable); 0 when it dropped the frame. A member in
  // change gives the other member as an alternative port.
  function bit lag_forward(ita_pkg::ita_parse_result_t pr, int unsigned lport, int unsigned p,
                           int unsigned queue, ita_expect e);
    int          q;
    int          qa;
    logic [31:0] h;
    q  = int'(p);
    qa = int'(p);
    if (lag != null) begin
      int g;
      h  = flow_hash(pr, lport);
      q  = lag.resolve(p, h, 1'b0);
      qa = lag.resolve(p, h, 1'b1);
      // The packet trace's LAG fields: the group p names and its chosen member.
      g  = lag.group_of(p);
      if (g >= 0) begin
        e.lag        = 1'b1;
        e.lag_group  = g;
        e.lag_member = lag.choose_member(g, h, 1'b0);
      end
    end
    if (q < 0) begin
      drop(e, ita_pkg::DROP_GROUP_EMPTY);
      return 1'b0;
    end
    if (!port_enabled(q)) begin
      drop(e, ita_pkg::DROP_EGRESS_DISABLED);
      return 1'b0;
    end
    forward(e, q, queue);
    if (qa >= 0 && qa != q && port_enabled(qa)) begin
      e.alt_dst.push_back(qa);
      e.alt_nh.push_back(e.nexthop);
    end
    return 1'b1;
  endfunction

  function void drop(ita_expect e, ita_pkg::ita_drop_reason_e reason);
    e.bridged_vid = -1;
    e.deliver     = 1'b0;
    e.drop_reason = reason;
    e.has_qid     = 1'b0;
  endfunction

  function void forward(ita_expect e, int unsigned port, int unsigned queue);
    e.deliver     = 1'b1;
    e.dst_port    = port;
    e.queue_id    = queue;
    e.qid         = port * cfg.queues_per_port + queue;
    e.has_qid     = 1'b1;
    // A forward to the CPU port (a bypassed injection) leaves with the trap header but no trap
    // reason (action resolver chapter, rule 8: TRAP_NONE unless the action is a trap).
    e.trap        = (port == cpu_port());
    e.trap_reason = ita_pkg::TRAP_NONE;
  endfunction

  function void trap(ita_expect e, ita_pkg::ita_trap_reason_e reason, int unsigned queue);
    e.bridged_vid = -1;
    e.deliver     = 1'b1;
    e.dst_port    = cpu_port();
    e.queue_id    = queue;
    e.qid         = cpu_port() * cfg.queues_per_port + queue;
    e.has_qid     = 1'b1;
    e.trap        = 1'b1;
    e.trap_reason = reason;
  endfunction
endclass
