// ita_res_pkg: constants and types of the action resolver: the decision FIFO depth, the
// outcome of the rules that need no lookup, and the per-packet context carried from the
// parse result to the merge with the lookup response (with the configuration it is decided
// under, sampled when the parse result is taken).
// No logic, no latency, no handshake.
package ita_res_pkg;

  // Cycles from an exact-match request to its response: the exact-match engine's
  // EM_LATENCY, repeated here so that the resolver compiles on its own; an assertion checks
  // every response against the context delay line.
  localparam int unsigned RES_EM_LATENCY = 4;

  // Decision FIFO entries. The credit loop of a routed frame (accept, the routed path, the push
  // register, the FIFO's RAM path, pop, credit back) is at most LPM_LATENCY + 10 cycles, 41 at
  // Edge-switch, so 64 entries (the next power of two, which the ACL merge needs) sustain one
  // packet per cycle with a ready consumer.
  localparam int unsigned DEC_FIFO_DEPTH = 64;

  // A packet's lookup commits (ita_res_commit_hold), issued after its end on the core bus and
  // dropped for a packet cut by a port reset: the learn request, the source entry's hit bit and
  // the ACL rule's hit with the frame's bytes, each with its valid bit.
  typedef struct packed {
    logic                               learn;
    ita_pkg::ita_learn_req_t            learn_req;
    logic                               hit;
    logic [ita_pkg::MAC_INDEX_W-1:0]    hit_index;
    logic                               acl;
    logic [ita_acl_pkg::ACL_RULE_W-1:0] acl_rule;
    ita_pkg::ita_len_t                  acl_bytes;
  } ita_res_commit_t;

  // Next-hop entry (TBL_NEXTHOP data bits 127:0, action in the low bits). The routing rules
  // use action and port (NH_GROUP: the group, in the low bits of dmac); the packet editor uses
  // the VLAN, MPLS and MAC fields. A group next hop's copies take their edits from the
  // replication-list nodes, so its dmac field is free to name the group.
  typedef enum logic [1:0] {
    NH_DROP    = 2'd0,  // drop with DROP_NEXTHOP (the value after reset)
    NH_FORWARD = 2'd1,  // route to port
    NH_TRAP    = 2'd2,  // trap to the CPU with TRAP_NEXTHOP
    NH_GROUP   = 2'd3   // route to the members of multicast group `group`
  } ita_nh_action_e;

  typedef struct packed {
    logic [7:0]                       mpls_ttl;      // 127:120 TTL of pushed labels (ttl_set)
    logic                             mpls_ttl_set;  // 119 pushed labels take mpls_ttl
    logic [2:0]                       mpls_tc;       // 118:116 TC of pushed labels
    logic                             vlan_dei;      // 115 DEI of a pushed tag
    logic [2:0]                       vlan_pcp;      // 114:112 PCP of a push or rewrite
    ita_pkg::ita_mac_t                dmac;          // 111:64 destination MAC of the routed frame
    logic [ita_pkg::MPLS_LABEL_W-1:0] label1;        // 63:44 second label of a two-label push
    logic [ita_pkg::MPLS_LABEL_W-1:0] label0;        // 43:24 first (or swap) label
    logic                             vlan_tpid;     // 23 TPID of a push: 0 0x8100, 1 0x88A8
    logic                             mpls_two;      // 22 push two labels
    ita_pkg::ita_mpls_op_e            mpls_op;       // 21:20
    ita_pkg::ita_vid_t                vlan_vid;      // 19:8
    ita_pkg::ita_port_t               port;          // 7:4 egress port
    ita_pkg::ita_vlan_op_e            vlan_op;       // 3:2
    ita_nh_action_e                   action;        // 1:0
  } ita_nexthop_t;


  // Outcome of the rules evaluated before the lookup.
  typedef enum logic [1:0] {
    RES_PRE_LOOKUP = 2'd0,  // decided by the destination lookup
    RES_PRE_BYPASS = 2'd1,  // CPU inject bypass: forward to the header's port and queue
    RES_PRE_DROP   = 2'd2   // dropped before the lookup with pre_drop
  } res_pre_e;

  // Routing outcome of stage A for a routed frame.
  typedef struct packed {
    logic                      routed;     // rule 5 decides this frame
    ita_pkg::ita_trap_reason_e trap;       // rules 5a to 5c (TRAP_NONE: look the route up)
    logic                      miss_trap;  // a route miss traps (L3 configuration)
  } res_route_ctx_t;

  // The LAG choice of a decision for the packet trace (load-balancing chapter, "Trace"): the
  // deciding rule's destination port named group lag_group, whose chosen member is lag_member
  // (lag_chosen clear: the group had no enabled member).
  typedef struct packed {
    logic                                   lag;
    logic                                   lag_chosen;
    logic [ita_pkg::TRACE_LAG_GROUP_W-1:0]  lag_group;
    logic [ita_pkg::TRACE_LAG_MEMBER_W-1:0] lag_member;
  } res_lag_trace_t;

  // The destination port of the rule that decided a frame, for the packet trace's LAG choice:
  // named when the rule resolved it through the LAG groups (load-balancing chapter, "Trace").
  typedef struct packed {
    logic               named;
    ita_pkg::ita_port_t port;
  } res_lag_dst_t;

  /* verilator lint_off UNUSEDSIGNAL */
  // The LAG choice of a destination port, from its trace-map entry and the map's empty flag,
  // when the deciding rule named the port (named): its group and the group's chosen member
  // (none if the group is empty).
  function automatic res_lag_trace_t res_lag_trace(ita_lb_pkg::ita_lag_trace_entry_t ent,
                                                   logic empty, logic named);
    res_lag_trace_t t;
    t            = '0;
    t.lag        = named && ent.named;
    t.lag_chosen = t.lag && !empty;
    if (t.lag) t.lag_group = ent.group;
    if (t.lag_chosen) t.lag_member = ent.member;
    return t;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Mirror settings of a packet, sampled at its accept (rule 10).
  typedef struct packed {
    logic               ok;       // mirroring enabled and the mirror port enabled
    logic               ingress;  // ingress mirroring of the packet's port
    ita_pkg::ita_port_t port;     // mirror destination
  } res_mirror_ctx_t;

  // Flood target of a packet (broadcast or unknown destination), sampled at its accept.
  typedef struct packed {
    logic                              miss_flood;  // a miss floods (policy, or broadcast)
    logic                              mcast;       // through group `group`, else every port
    logic [ita_pkg::MCAST_GROUP_W-1:0] group;
    logic                              vlan;        // a flood without a group: the VLAN's members
  } res_flood_ctx_t;

  // What the merge stage needs of a parse result.
  typedef struct packed {
    ita_pkg::ita_port_t                src_port;
    ita_pkg::ita_len_t                 frame_len;
    logic                              trace;
    res_pre_e                          pre;
    ita_pkg::ita_drop_reason_e         pre_drop;       // DROP_NONE unless pre is RES_PRE_DROP
    ita_pkg::ita_port_t                bypass_port;
    ita_pkg::ita_queue_t               bypass_queue;
    ita_pkg::ita_queue_t               vlan_queue;     // queue from the outer tag's PCP
    logic                              learn_enable;   // looked up, and learning on for the port
    logic                              move_trap;      // trap a station move (port configuration)
    logic                              miss_trap;      // miss policy at the accept: trap to the CPU
    logic [(1 << ita_pkg::PORT_W)-1:0] egress_enable;  // port enables at the accept (zero
                                                       // past the CPU port)
    ita_pkg::ita_mac_key_t             learn_key;      // {VID, source MAC}
    logic [ita_pkg::PRES_W-1:0]        presence;
    ita_pkg::ita_offset_t              off_l3;
    ita_pkg::ita_offset_t              off_after_l2;
    ita_pkg::ita_pkt_tag_t             tag;
    res_route_ctx_t                    route;
    res_flood_ctx_t                    flood;
    res_mirror_ctx_t                   mirror;
    logic                              vlan_enable;    // 802.1Q bridging (VLAN_CTRL.enable)
  } res_ctx_t;

  // Decision builders: forward to a port and queue, trap to the CPU port's queue 0, or drop
  // (port and queue 0); each sets its own reason and clears the other.
  function automatic ita_pkg::ita_decision_t res_forward(
      ita_pkg::ita_decision_t dec, ita_pkg::ita_port_t port, ita_pkg::ita_queue_t queue);
    ita_pkg::ita_decision_t result;
    result             = dec;
    result.action      = ita_pkg::ACT_FORWARD;
    result.dst_port    = port;
    result.queue_id    = queue;
    result.drop_reason = ita_pkg::DROP_NONE;
    result.trap_reason = ita_pkg::TRAP_NONE;
    return result;
  endfunction

  function automatic ita_pkg::ita_decision_t res_trap(
      ita_pkg::ita_decision_t dec, ita_pkg::ita_trap_reason_e reason, ita_pkg::ita_port_t cpu);
    ita_pkg::ita_decision_t result;
    result             = dec;
    result.action      = ita_pkg::ACT_TRAP;
    result.dst_port    = cpu;
    result.queue_id    = '0;
    result.drop_reason = ita_pkg::DROP_NONE;
    result.trap_reason = reason;
    return result;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Forward to the members of a group (dst_port 0; the replicator finds the ports).
  function automatic ita_pkg::ita_decision_t res_group(ita_pkg::ita_decision_t dec,
                                                       logic [ita_pkg::MCAST_GROUP_W-1:0] group,
                                                       ita_pkg::ita_queue_t queue);
    ita_pkg::ita_decision_t result;
    result             = res_forward(dec, '0, queue);
    result.mcast       = 1'b1;
    result.mcast_group = group;
    return result;
  endfunction

  // Flood: through the packet's flood group, or to every enabled MAC port but the ingress port.
  function automatic ita_pkg::ita_decision_t res_flood(
      ita_pkg::ita_decision_t dec, res_flood_ctx_t flood, ita_pkg::ita_queue_t queue);
    ita_pkg::ita_decision_t result;
    if (flood.mcast) begin
      result = res_group(dec, flood.group, queue);
    end else begin
      result       = res_forward(dec, '0, queue);
      result.flood = 1'b1;
    end
    return result;
  endfunction

  // Rule 10: one mirror copy added to a forward; a mirror to the CPU port carries TRAP_MIRROR.
  function automatic ita_pkg::ita_decision_t res_mirror(
      ita_pkg::ita_decision_t dec, logic want, res_mirror_ctx_t mirror, ita_pkg::ita_port_t cpu);
    ita_pkg::ita_decision_t result;
    result = dec;
    if (want && mirror.ok && (dec.action == ita_pkg::ACT_FORWARD)) begin
      result.mirror      = 1'b1;
      result.mirror_port = mirror.port;
      if (mirror.port == cpu) begin
        result.trap_reason = ita_pkg::TRAP_MIRROR;
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ita_pkg::ita_decision_t res_drop(ita_pkg::ita_decision_t dec,
                                                      ita_pkg::ita_drop_reason_e reason);
    ita_pkg::ita_decision_t result;
    result             = dec;
    result.action      = ita_pkg::ACT_DROP;
    result.dst_port    = '0;
    result.queue_id    = '0;
    result.drop_reason = reason;
    result.trap_reason = ita_pkg::TRAP_NONE;
    return result;
  endfunction

endpackage
