// ita_l3_model: routing in the reference model (action resolver chapter, rule 5, "Next-hop
// table"; prefix-match chapter, "Keys and prefixes"): the router MAC of each port, the routing
// controls of L3_CTRL and the router addresses, the route tables (ita_route_model) and the
// next-hop table, and the routed decision of a frame. route() returns 0 for a frame that is not
// routed (bridged by the exact-match rules); for a routed frame it decides forward, trap or
// drop with its reason and the next hop, through the resolver model's forward/trap/drop.
typedef class ita_resolver_model;

class ita_l3_model;
  localparam int unsigned NH_DROP = 0;
  localparam int unsigned NH_FORWARD = 1;
  localparam int unsigned NH_TRAP = 2;
  localparam int unsigned NH_GROUP = 3;

  typedef struct {
    int unsigned action;  // NH_DROP, NH_FORWARD, NH_TRAP, NH_GROUP
    int unsigned port;
    logic [47:0] dmac;
    int unsigned group;   // NH_GROUP: the multicast group
  } nexthop_t;

  ita_pkg::ita_cfg_t cfg;
  ita_route_model routes;
  nexthop_t nh[int unsigned];  // written entries; an entry never written is NH_DROP
  logic [47:0] router_mac[ita_pkg::MAX_PORTS + 1];
  bit v4_enable;
  bit v6_enable;
  bit trap_ipv4_options;
  bit trap_router_ipv4;
  bit trap_router_ipv6;
  bit miss_trap;
  bit parse_depth_drop;  // PARSE_CTRL.depth_drop
  logic [31:0] router_ipv4;
  logic [127:0] router_ipv6;
  // A route whose next hop moves between two next hops while frames run: a frame it forwards
  // may take the forward of either (e.alt_dst).
  bit alt_valid;
  bit alt_v6;
  bit [63:0] alt_prefix;
  int unsigned alt_len;
  int unsigned alt_nh[2];
  // ECMP (load-balancing chapter): the hash registers, the members ({enable, port, next hop}
  // by group * members + member; never written: zero) and the buckets (by group * buckets +
  // bucket; a test writes every bucket of a group before it enables a member). While a member
  // entry changes under traffic, ecmp_alt holds the entry's other version (the one not yet in
  // ecmp_member): a frame may take the member of either.
  ita_lb_pkg::ita_hash_cfg_t hash_cfg;
  logic [16:0] ecmp_member[int unsigned];
  int unsigned ecmp_bucket[int unsigned];
  logic [16:0] ecmp_alt[int unsigned];

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg = cfg;
    routes   = new();
    reset();
  endfunction

  // Reset values: routing off, router MACs and addresses zero, tables empty (the next-hop
  // table's clear sweep writes NH_DROP everywhere).
  function void reset();
    routes.clear();
    nh.delete();
    foreach (router_mac[p]) router_mac[p] = '0;
    v4_enable         = 1'b0;
    v6_enable         = 1'b0;
    trap_ipv4_options = 1'b0;
    trap_router_ipv4  = 1'b0;
    trap_router_ipv6  = 1'b0;
    miss_trap         = 1'b0;
    parse_depth_drop  = 1'b0;
    router_ipv4       = '0;
    router_ipv6       = '0;
    alt_valid         = 1'b0;
    ecmp_reset();
  endfunction

  // ECMP reset values: the hash registers' (seed 0, every field), no member written.
  function void ecmp_reset();
    hash_cfg = '{seed: '0, fields: '1, symmetric: 1'b0, lag_disable: '0};
    ecmp_member.delete();
    ecmp_bucket.delete();
    ecmp_alt.delete();
  endfunction

  function logic [16:0] ecmp_entry(int unsigned i, bit alt);
    if (alt && ecmp_alt.exists(i)) return ecmp_alt[i];
    return ecmp_member.exists(i) ? ecmp_member[i] : '0;
  endfunction

  // The index of the member that ECMP group g chooses for a frame of hash h, or -1 when no
  // member is enabled.
  function int ecmp_member_of(int unsigned g, logic [31:0] h, bit alt);
    int unsigned        buckets;
    int unsigned        b;
    logic        [15:0] en;
    buckets = ita_lb_pkg::lb_ecmp_buckets(cfg);
    b       = h & (buckets - 1);
    en      = '0;
    for (int unsigned k = 0; k < cfg.ecmp_members; k++) begin
      en[k] = ecmp_entry(g * cfg.ecmp_members + k, alt) [16];
    end
    return ita_hash_model::choose(
        ecmp_bucket.exists(g * buckets + b) ? ecmp_bucket[g*buckets+b] : 0, en, cfg.ecmp_members
    );
  endfunction

  // The member that ECMP group g chooses for a frame of hash h ("ECMP", member choice), from
  // the entries with (alt) or without the change in progress; 0 when no member is enabled.
  function bit ecmp_choose(int unsigned g, logic [31:0] h, bit alt, output logic [16:0] me);
    int m;
    m = ecmp_member_of(g, h, alt);
    if (m < 0) return 1'b0;
    me = ecmp_entry(g * cfg.ecmp_members + int'(m), alt);
    return 1'b1;
  endfunction

  // Rule 5e2: the routed decision of an ECMP next hop (group g = its index).
  function void ecmp_route(ita_pkg::ita_parse_result_t pr, int unsigned lport, int unsigned g,
                           ita_resolver_model res, ita_expect e);
    logic [31:0] h;
    logic [16:0] me;
    logic [16:0] mo;
    h            = ita_hash_model::hash(pr, res.lookup_vid(pr, lport), hash_cfg);
    // The packet trace's ECMP fields: the group and its chosen member.
    e.ecmp       = 1'b1;
    e.ecmp_group = g;
    if (g < cfg.ecmp_groups) e.ecmp_member = ecmp_member_of(g, h, 1'b0);
    if (g >= cfg.ecmp_groups || !ecmp_choose(g, h, 1'b0, me)) begin
      res.drop(e, ita_pkg::DROP_GROUP_EMPTY);
      return;
    end
    if (me[15:12] == cfg.num_ports) begin
      res.trap(e, ita_pkg::TRAP_NEXTHOP, 0);
      return;
    end
    e.nexthop = me[11:0];
    if (!res.lag_forward(pr, lport, me[15:12], res.queue_of(pr), e)) return;
    e.l3_forward = 1'b1;
    if (res.mc != null) res.mc.mirror_rule(e, lport, 1'b0, res);
    if (ecmp_alt.num() != 0 && ecmp_choose(
            g, h, 1'b1, mo
        ) && mo[15:12] != me[15:12] && mo[15:12] < cfg.num_ports && res.port_enabled(
            mo[15:12]
        )) begin
      e.alt_dst.push_back(mo[15:12]);
      e.alt_nh.push_back(mo[11:0]);
    end
  endfunction

  function void alt_route(bit v6, bit [63:0] prefix, int unsigned len, int unsigned nh0,
                          int unsigned nh1);
    alt_valid  = 1'b1;
    alt_v6     = v6;
    alt_prefix = ita_route_model::mask(v6, prefix, len);
    alt_len    = len;
    alt_nh[0]  = nh0;
    alt_nh[1]  = nh1;
  endfunction

  function void alt_clear();
    alt_valid = 1'b0;
  endfunction

  // L3_CTRL as written by a test.
  function void set_ctrl(logic [31:0] v);
    v4_enable         = v[0];
    v6_enable         = v[1];
    trap_ipv4_options = v[2];
    trap_router_ipv4  = v[3];
    trap_router_ipv6  = v[4];
    miss_trap         = v[5];
  endfunction

  // A frame past the parse depth for the router: dmac is the port's router MAC and either
  // family is enabled (action resolver chapter, rules 3 and 5).
  function bit depth_routed(ita_pkg::ita_parse_result_t pr, int unsigned lport);
    return pr.depth_exceeded && lport <= cfg.num_ports && pr.dmac == router_mac[lport] &&
        (v4_enable || v6_enable);
  endfunction

  // Rule 3's drops of routed frames: past the parse depth under the drop policy, or IPv4 with a
  // bad header checksum. Returns DROP_NONE when neither applies.
  function ita_pkg::ita_drop_reason_e pre_drop(ita_pkg::ita_parse_result_t pr, int unsigned lport);
    if (depth_routed(pr, lport) && parse_depth_drop) return ita_pkg::DROP_PARSE_DEPTH;
    if (lport <= cfg.num_ports && pr.dmac == router_mac[lport] &&
        pr.presence[ita_pkg::PRES_IPV4] && v4_enable && pr.ipv4_cksum_bad)
      return ita_pkg::DROP_IPV4_CHECKSUM;
    return ita_pkg::DROP_NONE;
  endfunction

  function nexthop_t entry(int unsigned i);
    nexthop_t e;
    if (nh.exists(i)) return nh[i];
    e.action = NH_DROP;
    e.port   = 0;
    e.dmac   = '0;
    e.group  = 0;
    return e;
  endfunction

  // The IPv4 header length: from the L3 offset to the L4 header, or to the payload.
  static function int unsigned ipv4_hdr_len(ita_pkg::ita_parse_result_t pr);
    int unsigned o;
    if (pr.presence[ita_pkg::PRES_TCP]) o = pr.hdr_offset[ita_pkg::PRES_TCP];
    else if (pr.presence[ita_pkg::PRES_UDP]) o = pr.hdr_offset[ita_pkg::PRES_UDP];
    else o = pr.payload_offset;
    return o - pr.hdr_offset[ita_pkg::PRES_IPV4];
  endfunction

  // Rule 5 for a frame of logical port lport that passed rules 1 to 4. Returns 1 when the
  // frame is routed (and e holds the decision), 0 when the exact-match rules decide it.
  function bit route(ita_pkg::ita_parse_result_t pr, int unsigned lport, ita_resolver_model res,
                     ita_expect e);
    bit                 v4;
    bit                 v6;
    bit                 hit;
    int unsigned        len;
    int unsigned        nhi;
    bit          [63:0] key;
    nexthop_t           n;
    v4 = pr.presence[ita_pkg::PRES_IPV4] && v4_enable;
    v6 = pr.presence[ita_pkg::PRES_IPV6] && v6_enable;
    if (depth_routed(pr, lport)) begin
      e.routed = 1'b1;
      res.trap(e, ita_pkg::TRAP_PARSE_DEPTH, 0);
      return 1'b1;
    end
    if (lport > cfg.num_ports || pr.dmac != router_mac[lport] || !(v4 || v6)) return 1'b0;
    e.routed = 1'b1;
    // a. addressed to the router
    if ((v4 && trap_router_ipv4 && pr.dst_ip[31:0] == router_ipv4) ||
        (v6 && trap_router_ipv6 && pr.dst_ip == router_ipv6)) begin
      res.trap(e, ita_pkg::TRAP_ROUTER_IP, 0);
      return 1'b1;
    end
    // b. TTL or hop limit expired
    if (pr.ip_ttl <= 8'd1) begin
      res.trap(e, ita_pkg::TRAP_TTL_EXPIRED, 0);
      return 1'b1;
    end
    // c. IPv4 options
    if (v4 && trap_ipv4_options && ipv4_hdr_len(pr) > 20) begin
      res.trap(e, ita_pkg::TRAP_IP_OPTIONS, 0);
      return 1'b1;
    end
    // d. route lookup
    key = v4 ? {32'h0, pr.dst_ip[31:0]} : pr.dst_ip[127:64];
    hit = routes.lookup(v6, key, len, nhi);
    if (!hit) begin
      if (miss_trap) res.trap(e, ita_pkg::TRAP_NO_ROUTE, 0);
      else res.drop(e, ita_pkg::DROP_NO_ROUTE);
      return 1'b1;
    end
    e.nexthop = nhi;
    n         = entry(nhi);
    // e. next-hop action
    if (n.action == NH_TRAP) begin
      res.trap(e, ita_pkg::TRAP_NEXTHOP, 0);
      return 1'b1;
    end
    // An ECMP next hop: the member chosen by the flow hash.
    if (n.action == NH_GROUP && n.dmac[ita_lb_pkg::NH_ECMP_BIT-64]) begin
      ecmp_route(pr, lport, nhi, res, e);
      return 1'b1;
    end
    // NH_GROUP: the group's list decides the ports (no egress-port check); rule 10 may mirror
    // (ingress mirroring only: a next-hop entry has no mirror action).
    if (n.action == NH_GROUP && res.mc != null) begin
      res.mc.set_group(e, n.group, res.queue_of(pr));
      e.l3_forward = 1'b1;
      res.mc.mirror_rule(e, lport, 1'b0, res);
      return 1'b1;
    end
    if (n.action != NH_FORWARD) begin
      res.drop(e, ita_pkg::DROP_NEXTHOP);
      return 1'b1;
    end
    // f. forward to the CPU port or a disabled port
    if (n.port == cfg.num_ports) begin
      res.trap(e, ita_pkg::TRAP_NEXTHOP, 0);
      return 1'b1;
    end
    // g. forward, through the LAG groups; the egress port may be the ingress port
    if (!res.lag_forward(pr, lport, n.port, res.queue_of(pr), e)) return 1'b1;
    e.l3_forward = 1'b1;
    if (res.mc != null) res.mc.mirror_rule(e, lport, 1'b0, res);
    if (alt_valid && alt_v6 == v6 && alt_len == len && alt_prefix == ita_route_model::mask(
            v6, key, len
        )) begin
      foreach (alt_nh[k]) begin
        nexthop_t a;
        a = entry(alt_nh[k]);
        if (a.action == NH_FORWARD && a.port < cfg.num_ports && a.port != n.port &&
            res.port_enabled(
                a.port
            )) begin
          e.alt_dst.push_back(a.port);
          e.alt_nh.push_back(alt_nh[k]);
        end
      end
    end
    return 1'b1;
  endfunction
endclass
