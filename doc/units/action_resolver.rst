Action resolver
===============

The action resolver (``ita_action_resolver``, ``rtl/resolver``) turns every parse result into
one forwarding decision (``ita_decision_t``), in packet order, one packet per core cycle. It
builds the exact-match keys and the route lookup key, issues both lookups, reads the next-hop
table for routed frames, applies the forward, trap, mirror and drop priority rules, assigns
exactly one drop or trap reason to every dropped or trapped frame, and issues hardware learn
requests. Its interfaces are in :doc:`../interfaces`, sections "Parse results", "Exact-match
lookup" and "Forwarding decisions"; the route lookup is in :doc:`prefix_match`, "Lookup
pipeline".

Files
-----

============================  ============================================================
File                          Contents
============================  ============================================================
``ita_res_pkg.sv``            decision FIFO depth, pre-lookup outcome, context records,
                              next-hop entry record
``ita_res_l3.sv``             stage-A routing checks: router MAC, family, router address,
                              TTL, IPv4 options, route lookup key
``ita_res_route.sv``          routed path: delay line from the bridged merge, next-hop read,
                              routed merge, early exit of bridged frames
``ita_res_table2.sv``         a table held in two one-port RAM copies (forwarding read and
                              editor read), its table access and clear sweep
``ita_nexthop_table.sv``      the next-hop table on ``ita_res_table2``
``ita_vlan_table.sv``         the 802.1Q VLAN table on ``ita_res_table2``, VIDs past the
                              table read as the zero entry,
``ita_res_acl_merge.sv``      rule 11: the ternary ACL result applied to the decision
``ita_res_commit_hold.sv``    learn, source hit and ACL hit of a packet held until its end on
                              the bus, dropped for a packet cut by a port reset (see
                              "Learning")
``ita_action_resolver.sv``    key building, rules, delay line, merge, learn, FIFO, credits
``ita_lb_pkg.sv``,            the flow hash, the ECMP group tables, read with the
``ita_flow_hash.sv``,         next-hop table, and the link-aggregation groups, whose
``ita_lb_choice.sv``,         destination map meets the bridged merge (:doc:`load_balancing`)
``ita_lb_select.sv``,
``ita_lag_select.sv``
============================  ============================================================

Pipeline
--------

======  =====================================================================================
Cycle   Work
======  =====================================================================================
A       Accept (``i_parse_valid && o_parse_ready``); take one credit. Build the keys,
        evaluate rules 1 to 4 and the routing checks of rule 5 (``ita_res_l3``), the PCP
        queue and the edit offsets, sample the configuration. Register the exact-match
        request (for a packet that reaches rule 5 or 6), the route lookup request (for a
        routed frame that passed rules 5a to 5c) and the context.
A+1     Exact-match stages 0 to 3; context delay-line stages 0 to 3 (the line has
to A+4  ``EM_LATENCY + 1 = 5`` stages); route lookup from A+1. The VLAN table's ingress
        copy is read by the frame's ``vid`` ("Keys"): address register at A, entry
        registered at A+3, then two registers (enabled by the delay line's valid bits) to
        the merge. The read adds no cycle.
E=A+5   Bridged merge: the response and the VLAN entry meet context stage 4. Rule 4a,
        rule 6 (and the bridged fields of rules 7 and 8) give the bridged decision; the learn request is registered. The
        decision goes into the FIFO here (early exit) when the packet is not routed and no
        packet is in the routed path; otherwise it enters the routed path. The decision
        taken here or at stage F goes into the FIFO in the same cycle: an empty FIFO takes
        it into its output register, otherwise into the write register of its RAM
        (``ita_fifo_sync`` with ``WR_REG``), so every macro pin comes from a register.
A+5     Routed path (``ita_res_route``): ``LONG = LPM_LATENCY`` stages carrying the
to F-1  bridged decision and the routing context. The route response arrives at
        A+1+``LPM_LATENCY``; its next-hop index and the flow hash's bucket go to the ECMP
        tables' address registers at that cycle's edge (rows registered two cycles later,
        the member choice registered one cycle after that), and the response's register
        goes to the next-hop table's address register one cycle later (entry registered two
        cycles after that), so both meet stage F from registers.
F       Routed merge, F = A+5+``LPM_LATENCY`` (A+36 at Edge-switch, A+24 at Lab-min): rules
        5d to 5g for a routed frame; a bridged frame that took the routed path keeps its
        bridged decision. The decision goes into the FIFO.
E or F  Trace taps: for a frame with the trace flag, the load-balancing tap
+1, +2  (``o_trace_lb``: flow hash, ECMP and LAG groups and chosen members,
        :doc:`load_balancing`, "Trace") is registered with the decision's push (E for the
        early exit, F otherwise) and its LAG choice selected one cycle later, beside the
        exact-match tap (E) and the prefix-match tap (F).
======  =====================================================================================

Latency: 6 cycles from the parse-result transfer to ``o_dec_valid`` (empty FIFO, ready
consumer) for a frame that exits early: every bridged or early-dropped frame on an idle
switch, and every such frame at line rate that no routed frame precedes by fewer than
``LONG`` cycles. ``LPM_LATENCY + 6`` cycles (37 at Edge-switch, 25 at Lab-min) for a routed
frame and for a frame behind one. A decision that finds older ones in the FIFO takes the RAM
path (write register, RAM, output buffer) behind them. Nothing inside stalls: the only back-pressure is the credit.

Order: a frame exits early only when every routed-path stage is empty, so every older frame has
already written its decision; the two FIFO writes (early exit at E, routed merge at F) never
fall in the same cycle, because a valid stage F blocks the early exit.

Timing at 625 MHz, by construction: cycle A holds the 9-to-1 multiplexer of the ingress port's
configuration, the VID multiplexer and the rule chain of four conditions (the widest is the
48-bit zero test of the source MAC) into the request and context registers; the routing checks
in parallel with them hold the 9-to-1 router-MAC multiplexer and a 48-bit compare, the 128-bit
router-address compare, an 8-bit subtraction and compare for the IPv4 header length, and the
TTL compare. The bridged merge holds two 4-bit compares, a 16-to-1 enable multiplexer and the
decision multiplexer; the early-exit condition is the OR of ``LONG`` valid registers. The
routed merge holds the next-hop entry's action decode, a 4-bit compare, a 16-to-1 enable
multiplexer and the decision multiplexer, all from registers; the ECMP member choice (the
member-disable multiplexer is not built for ECMP, the rotation, the priority encoder and the
payload multiplexer) ends in its own register one cycle before it. The route lookup request's
data register loads with every accepted frame (its valid alone waits for the routing checks),
so the routing checks feed one register bit. The exact-match and route
requests leave registers and their responses arrive from the engines' output registers;
the commits (``o_learn_valid``, ``o_learn``, ``o_hit_set_*``, ``o_acl_hit_*``) are registers
too, so no combinational path crosses the boundary. A one-off synthesis of the resolver
with the exact-match engine before routing (Yosys and ABC onto the ASAP7 slow-corner cells,
OpenSTA at 1.6 ns before placement, outside any make target; see the exact-match chapter) met
the clock on every register endpoint. With groups, flooding, mirroring and the two trace taps
(each tap a register loaded from the exact-match response input or from the routed path's
registered route response and next-hop entry), ``make synth UNIT=ita_action_resolver
CONFIG=edge_switch`` and ``CONFIG=lab_min`` (the OpenROAD flow's synthesis, ASAP7 slow corner,
before placement, 625 MHz, 30 % of the period as input and output delay) meet timing with no
failing endpoint: worst slack +409.0 ps in Edge-switch (30,294 cells, 48,625.7 um2 with the
next-hop table's macros) and +420.5 ps in Lab-min (20,454 cells, 3,998.0 um2), both on the
path from a parse-result input through the routing checks into the route lookup request
register. Before the taps the same target gave +409.0 ps (25,248 cells) and +270.1 ps (19,490
cells). The tap registers themselves have +949.7 ps (exact-match tap) and +1,165.2 ps
(prefix-match tap) at Edge-switch, +951.4 ps and +1,143.8 ps at Lab-min (read from the same
netlists with OpenROAD's ``report_checks``, outside the make target). With the VLAN table
(its two copies, the ingress read in cycle A and the entry's two delay registers to the
merge, the filter, learning and flood-domain terms at the merge), the same target gives +308.3 ps in Edge-switch (32,037
cells, 62,332.9 um2 with the macros) and +366.1 ps in Lab-min (23,902 cells), both still on the
path from a parse-result input through the routing checks into the route lookup request
register; ``make synth UNIT=ita_vlan_table`` alone: +885.6 ps in Edge-switch (1,096 cells) and
+852.8 ps in Lab-min (2,733 cells).

With the ACL merge (rule 11) in front of the decision register, ``make synth
UNIT=ita_action_resolver CONFIG=edge_switch`` gives worst slack +347.2 ps (32,884 cells,
48,970.5 um2; the merge block 2,590 cells), on the path from the exact-match response input
(480 ps input delay) through the bridged merge and the ACL merge into the decision register;
``CONFIG=lab_min`` +372.6 ps (22,701 cells, 4,308.4 um2; the merge block 2,373 cells) on the
same path.

With the commit hold (``ita_res_commit_hold``: the learn, the source hit and the ACL hit in
output registers, "Learning") and rule 2's ``inject.src_port_invalid`` term in cycle A, ``make
synth UNIT=ita_action_resolver CONFIG=edge_switch`` gives no failing endpoint, worst slack
+132.6 ps (80,279 cells, 82,205.2 um2 with the macros; the hold 1,286 cells), below the design
margin of 160 ps, and ``CONFIG=lab_min`` +212.7 ps (50,364 cells, 8,741.8 um2). The worst path
of both is the one of the runs above: from the exact-match response input through the bridged
merge and the ACL merge into the decision FIFO's output register. Alone the unit gives that
input 480 ps of input delay (30 % of the period, ``syn/ita_unit.sdc``); at the top level the
response comes from the exact-match engine's stage-4 output register. The same unit varies by
about 100 ps between runs of a changed tree: each change alone gave +238.4 ps (the hold) and
+164.7 ps (the rule-2 term) in Edge-switch.

Inputs from the parser. The parse result's fields that the parser's last stage writes (the TCP
and UDP presence bits and offsets, ``payload_offset``, ``malformed``, the L4 ports) leave the
parser after its L4 decode; every other field comes from a register through a 2:1 select
(:doc:`../integration`, "Timing between units"). Cycle A budgets for both: from ``make synth
UNIT=ita_action_resolver CONFIG=edge_switch`` on this chapter's tree (read from its netlist
with OpenROAD's timer, outside the make target; 1,120 ps less the slack of the worst path from
each input), the L4 fields' deepest logic is the IPv4 options check of rule 5c (the presence
bits, the TCP or UDP offset or ``payload_offset`` select, the 8-bit subtract and compare, the
trap priority) into the route context register: 563.3 ps from ``presence``, 541.6 ps from
``hdr_offset``, 514.1 ps from ``payload_offset``; ``malformed`` into the route request's valid
276.6 ps. The other fields' deepest is the routing checks from ``src_port`` (the router-MAC
select and its 48-bit compare, the port-enable select and the rule chain) into the route
request's valid, 879.0 ps, and from ``dmac`` 745.7 ps; the flow hash's key register takes the
L4 ports with 132 ps or less.

Groups, floods and mirrors need no memory read in the resolver: a group is named by the
destination entry at the bridged merge or by the next-hop entry at the routed merge, the flood
group and the mirror settings are registers sampled in cycle A, and the multicast replicator
reads the group itself (:doc:`multicast_replicator`).

Keys
----

``vid`` is ``vlan[0].vid`` of the parse result when ``presence[PRES_VLAN0]`` is set (the outer
tag, 0x8100 or 0x88A8), else ``i_port_cfg[src_port].default_vid``. The destination key is
``{vid, dmac}``, the source key ``{vid, smac}``; the request's ``src_port`` is the parse
result's ``src_port``. All rules use the parse result's ``src_port`` as the ingress port. The
route lookup request is ``{ipv6, key}``: ``ipv6 = 0`` and ``key = {32'd0, dst_ip[31:0]}`` for
IPv4, ``ipv6 = 1`` and ``key = dst_ip[127:64]`` for IPv6.

Configuration
-------------

``i_port_cfg``, ``i_miss_policy``, ``i_mcast_cfg``, ``i_router_mac`` and ``i_l3_cfg`` are
sampled in cycle A: a
packet is decided under the configuration of the cycle its parse result is taken, including the
egress port's enable and the miss policies applied at the merges. A port index past the CPU port
(``NA - 1``) reads as a disabled port with learning off and router MAC zero. The next-hop entry
is the one the table holds when the routed frame reads it (cycle F-2).

Multicast configuration (``ita_mcast_cfg_t``, registers ``0x0700``-``0x07FF``,
:doc:`../registers`): ``flood_mode`` and ``bcast_flood`` (``FLOOD_CTRL``), ``flood_group[p]``
(``FLOOD_GROUP[p]``: enable and group, ``p`` from 0 to ``NP``), ``mirror_ingress`` (one bit per
port, ``MIRROR_INGRESS``), ``mirror_enable``, ``mirror_port`` and ``mirror_queue``
(``MIRROR_CTRL``; the queue is the replicator's). Every field resets to 0: no flooding, no
mirroring, broadcast follows the miss policy.

Destination entries (``ita_mac_entry_t``, :doc:`exact_match`) carry ``mcast`` and ``group``
(the entry names a group instead of a port) and ``mirror``; the exact-match response returns
them for the destination key (``dst_mcast``, ``dst_group``, ``dst_mirror``).

Routing configuration (``ita_l3_cfg_t``, registers ``0x0500``-``0x05FF``, :doc:`../registers`):
``v4_enable`` and ``v6_enable`` (route IPv4 or IPv6 frames), ``trap_ipv4_options``,
``trap_router_ipv4`` and ``trap_router_ipv6`` (trap frames addressed to ``router_ipv4`` or
``router_ipv6``), ``miss_trap`` (a route miss traps instead of dropping), ``router_ipv4``
(32 bits), ``router_ipv6`` (128 bits), and one router MAC per port, ``i_router_mac[p]`` for
``p`` from 0 to ``NP`` (the CPU port last). Every enable resets to 0, so the block bridges
only until software enables routing.

Priority rules
--------------

The rules are applied in this order; the first that applies decides. ``CPU`` is the CPU
port index ``CFG.num_ports``; ``QPP`` is ``CFG.queues_per_port``.

1. ``inject.injected`` and ``inject.bypass`` set: if ``inject.dst_port > CPU`` or
   ``inject.queue_id >= QPP``, drop with ``DROP_INJECT_INVALID``; otherwise ``ACT_FORWARD``
   to ``inject.dst_port``, queue ``inject.queue_id`` (the CPU port is a legal destination).
   No lookup, no learning. The inject fields of a frame that did not come from the CPU port
   are ignored.
2. Ingress port disabled (``i_port_cfg[src_port].enable == 0``, or
   ``inject.src_port_invalid``: a pipeline injection that named a port past the CPU port,
   carried on the CPU port): drop, ``DROP_PORT_DISABLED``.

   2a. ``rx_error`` set (the frame ended with a tuser error): drop, ``DROP_RX_ERROR``, with no
   lookup, so that an errored frame neither learns nor sets a hit bit. The buffer manager
   aborts the same frame and the join drops it for the abort reason first, so the decision's
   reason is never counted (see :doc:`exact_match`, "Hardware learning").
3. ``malformed`` set: drop, ``DROP_MALFORMED``. A frame past the parse depth
   (``depth_exceeded``, :doc:`header_parser`, "Result rules") is not malformed: it is bridged
   on its L2 header by rule 6, unless it is for the router: ``dmac == i_router_mac[src_port]``
   with ``v4_enable`` or ``v6_enable`` set. Such a frame is dropped here with
   ``DROP_PARSE_DEPTH`` when ``PARSE_CTRL.depth_drop`` is set, and otherwise is a routed frame
   trapped by rule 5 with ``TRAP_PARSE_DEPTH``. A routed IPv4 frame (rule 5's condition) with
   ``ipv4_cksum_bad`` is dropped here with ``DROP_IPV4_CHECKSUM``; a bridged one is
   forwarded unchanged.
4. Source MAC invalid: its group bit (bit 40 of the 48-bit MAC, the least significant bit of
   the first byte) set, or all zero: drop, ``DROP_SMAC_INVALID``.

   4a. 802.1Q ingress filter (``VLAN_CTRL.enable`` set): the ingress port's bit in the member
   set of the frame's VLAN (``vid`` as in "Keys"; a VID of ``CFG.vlans`` or more has no
   member) is clear: drop, ``DROP_VLAN_FILTER``. It is decided at the bridged merge with the
   VLAN entry; a routed frame that it drops keeps the drop at the routed merge (its route
   lookup was issued and is ignored). The exact-match lookup of a filtered frame was issued in
   cycle A (a source hit commits its hit bit, see "Learning"); it learns nothing.
5. Routed frame: ``dmac == i_router_mac[src_port]`` and either ``presence[PRES_IPV4]`` with
   ``v4_enable``, or ``presence[PRES_IPV6]`` with ``v6_enable``, or ``depth_exceeded`` with
   either enable (the frame is a routed frame for the rest of this rule, whatever it decides):

   0. ``depth_exceeded``: ``ACT_TRAP``, ``TRAP_PARSE_DEPTH`` (the drop policy took it in
      rule 3);

   a. addressed to the router: IPv4 with ``trap_router_ipv4`` and ``dst_ip[31:0] ==
      router_ipv4``, or IPv6 with ``trap_router_ipv6`` and ``dst_ip == router_ipv6``:
      ``ACT_TRAP``, ``TRAP_ROUTER_IP``;
   b. ``ip_ttl`` (IPv4 TTL or IPv6 hop limit) 0 or 1: ``ACT_TRAP``, ``TRAP_TTL_EXPIRED``;
   c. IPv4 with options (header length over 20 bytes) and ``trap_ipv4_options``:
      ``ACT_TRAP``, ``TRAP_IP_OPTIONS``. The header length is ``o - hdr_offset[PRES_IPV4]``,
      where ``o`` is ``hdr_offset[PRES_TCP]`` or ``hdr_offset[PRES_UDP]`` when one of them is
      present, else ``payload_offset``;
   d. route lookup of the destination (IPv4: ``dst_ip[31:0]``; IPv6: ``dst_ip[127:64]``) in
      the family's table (:doc:`prefix_match`; the default route is an ordinary route of
      length 0): on a miss, ``ACT_TRAP`` with ``TRAP_NO_ROUTE`` when ``miss_trap``, else drop
      with ``DROP_NO_ROUTE``;
   e. the hit's next-hop entry (below) has action ``NH_DROP``: drop, ``DROP_NEXTHOP``; action
      ``NH_TRAP``: ``ACT_TRAP``, ``TRAP_NEXTHOP``; action ``NH_GROUP``: ``ACT_FORWARD`` with
      ``mcast = 1`` and ``mcast_group`` the entry's ``group`` (the copies' ports, queues and
      edits come from the group's list; no egress-port check), queue as in rule 7, with the
      routed edit fields of rule 9;
      An ``NH_GROUP`` entry with bit 74 (``ecmp``) set is an ECMP next hop instead: rule 5e2
      of :doc:`load_balancing` chooses one member by the flow hash and forwards to it (or
      drops with ``DROP_GROUP_EMPTY``);
   f. action ``NH_FORWARD`` to the CPU port: ``ACT_TRAP``, ``TRAP_NEXTHOP``; to a disabled
      egress port (``enable == 0``, or ``port > CPU``): drop, ``DROP_EGRESS_DISABLED``;
   g. otherwise ``ACT_FORWARD`` to the entry's port, queue as in rule 7, with the routed
      edit fields of rule 9. The egress port may equal the ingress port (routing between
      VLANs on one port).

6. Destination lookup (every packet that reaches rule 5 issues the exact-match lookup, routed
   or not; only a frame that is not routed is decided here):

   * **0.** station move with the trap configured: the source lookup hit an entry (static or
     not) whose port differs from ``src_port``, and ``i_port_cfg[src_port].move_trap`` is set:
     ``ACT_TRAP``, ``TRAP_STATION_MOVE`` (the learn of rule 7 is still issued);
   * **g0.** hit on a group entry (``mcast`` set in the entry): ``ACT_FORWARD`` with
     ``mcast = 1`` and ``mcast_group`` the entry's ``group``, ``dst_port = 0``, queue as in
     rule 7. No same-port or egress-port check: the group's list and its ``prune_ingress``
     flag decide the ports (:doc:`multicast_replicator`);
   * **a.** hit with ``dst_port == src_port``: drop, ``DROP_SAME_PORT`` (checked before the CPU
     port, so that a frame the CPU port sends to one of its own addresses is not trapped back);
   * **b.** hit with ``dst_port == CPU``: ``ACT_TRAP``, ``TRAP_DMAC_CPU``;
   * **c.** hit with a disabled egress port (``enable == 0``, or ``dst_port > CPU``): drop,
     ``DROP_EGRESS_DISABLED``;
   * **d.** other hit: ``ACT_FORWARD`` to ``dst_port``;
   * **b0.** miss of the broadcast address (``dmac`` all ones) with ``FLOOD_CTRL.bcast_flood``
     set: flood (below), whatever the miss policy;
   * **e.** miss with ``MISS_TRAP``: ``ACT_TRAP``, ``TRAP_DMAC_MISS``;
   * **f.** miss with ``MISS_DROP`` (or the undefined value 3): drop, ``DROP_DMAC_MISS``;
   * **g.** miss with ``MISS_FLOOD``: flood.

   A ``dst_port`` that is a member port of a link-aggregation group names the group: rules L1
   to L3 of :doc:`load_balancing`, "Link aggregation", replace it by the group's chosen member
   (or drop the frame) before rules 6a to 6d, and a flood leaves one copy per group. The same
   holds for the port of rules 5e2, 5f and 5g.

   Flood, by ``FLOOD_CTRL.mode`` (``ita_flood_mode_e``): ``FLOOD_ALL`` (0, and the undefined
   value 3): ``ACT_FORWARD`` with ``flood = 1``, ``dst_port = 0``: the replicator copies the
   frame to every enabled MAC port but the ingress port. ``FLOOD_PORT`` (1): when
   ``FLOOD_GROUP[src_port].enable`` is set, ``ACT_FORWARD`` with ``mcast = 1`` and
   ``mcast_group = FLOOD_GROUP[src_port].group``; otherwise as ``FLOOD_ALL``. ``FLOOD_VLAN``
   (2): ``ACT_FORWARD`` with ``flood = 1``, ``dst_port = 0``, to the VLAN table's member set
   of the frame's VLAN (``vid`` as in "Keys"; "Flood domain" below). A flood's queue is as in
   rule 7. A multicast destination address (group bit set) that misses is an unknown
   destination like any other and follows the miss policy.

   Flood domain: a flood without a group (``flood = 1``) carries ``flood_ports``, the ports
   it may copy to. With ``VLAN_CTRL.enable`` set, or in ``FLOOD_VLAN`` mode, it is the member
   set of the frame's VLAN from the VLAN table; otherwise all ones. The replicator copies a
   flood to every enabled MAC port of ``flood_ports`` but the ingress port
   (:doc:`multicast_replicator`). ``FLOOD_VLAN`` (2) is therefore ``FLOOD_ALL`` confined to the
   VLAN's members; ``FLOOD_PORT`` with an enabled flood group keeps the group.

   A frame whose destination MAC is a router MAC but which is not routed (not IPv4 or IPv6,
   or its family not enabled: ARP, for one) is bridged by this rule; software installs the
   router MAC as a static MAC entry of the CPU port to receive such frames.
7. Queue: a forward decided by rule 5 or 6 (a group or a flood too) uses ``queue_id = vlan[0].pcp >> (3 -
   log2(QPP))`` when the outer tag is present, else 0 (Edge-switch: the PCP; Lab-min: PCP /
   2). A trap goes to the CPU port, queue 0. A bypass uses ``inject.queue_id``.
8. Learning (see below), for routed and bridged frames alike.
9. Fields of every decision: ``tag``, ``src_port`` and ``frame_len`` from the parse result;
   ``trace = inject.trace``; ``mcast``, ``mcast_group`` and ``flood`` as rules 5e and 6 set
   them, else 0; ``mirror`` and ``mirror_port`` as rule 10 sets them, else 0;
   ``edit.presence = presence``, ``edit.off_l3 = hdr_offset[PRES_IPV4]``
   if IPv4 is present, else ``hdr_offset[PRES_IPV6]`` if IPv6 is present, else 0;
   ``edit.off_after_l2 = 14 + 4 * (presence[PRES_VLAN0] + presence[PRES_VLAN1])``.
   A forward by rule 5g has ``edit.l3_routed = 1``, ``edit.nexthop`` the next-hop index,
   ``edit.vlan_op``, ``edit.vlan_vid``, ``edit.mpls_op`` and ``edit.mpls_label`` (the first
   label) from the next-hop entry. A forward by ``NH_GROUP`` (rule 5e) has ``edit.l3_routed =
   1`` and ``edit.nexthop`` the next-hop index only: its copies take their edits from the
   group's list nodes, so it carries ``VLAN_OP_NONE``, ``vlan_vid = 0``, ``MPLS_OP_NONE`` and
   ``mpls_label = 0``. Every other decision has ``l3_routed = 0``, ``nexthop = 0``,
   ``VLAN_OP_NONE``, ``vlan_vid = 0``, ``MPLS_OP_NONE``, ``mpls_label = 0``.
   Every ``ACT_FORWARD`` decided by rule 6 (unicast, group or flood) has ``edit.bridged = 1``
   and ``edit.vlan_vid`` the frame's ``vid``: the queue manager keeps the VID with the packet
   and the packet editor tags each copy by the VLAN table (:doc:`packet_editor`, rule 2b).
   Every other decision has ``bridged = 0``; ``flood_ports`` is zero but on a flood.
   ``dst_port``: the egress port of a unicast forward, 0 for a group or a flood, ``CPU`` for a
   trap, 0 for a drop; ``queue_id`` 0 for a drop. ``drop_reason`` is ``DROP_NONE`` unless the
   action is ``ACT_DROP``; ``trap_reason`` is ``TRAP_NONE`` unless the action is ``ACT_TRAP``,
   or ``TRAP_MIRROR`` on a forward that rule 10 mirrors to the CPU port.
10. Mirror: a decision that rule 5 or 6 made ``ACT_FORWARD`` (unicast, group or flood) gets
    ``mirror = 1`` and ``mirror_port = MIRROR_CTRL.port`` when ``MIRROR_CTRL.enable`` is set,
    the mirror port is enabled (``i_port_cfg[MIRROR_CTRL.port].enable``, and
    ``MIRROR_CTRL.port <= CPU``), and one of these holds: ``MIRROR_INGRESS[src_port]`` is set
    (ingress mirroring); a bridged forward (rule 6d or 6g0) hit a destination entry with its
    ``mirror`` bit set. A next-hop entry has no mirror action: its 128 bits are taken by the
    forwarding and editing fields, so routed frames are mirrored by ingress mirroring only. When ``mirror_port`` is the CPU port, the decision's ``trap_reason`` is
    ``TRAP_MIRROR`` (its action stays ``ACT_FORWARD``): the mirror copy reaches the CPU with the
    trap header's ``mirror`` flag set and trap reason ``TRAP_MIRROR``. The mirror destination
    may be the ingress port.

11. Ternary ACL (:doc:`acl`, "Priority rules"): the ACL result of the same packet, which
    arrives at the bridged merge (cycle E) and waits in a flop FIFO of ``DEC_FIFO_DEPTH``
    entries (one per credit) until the packet's decision passes, changes a decision of rules 5
    and 6 between the merge that makes it and the decision register: a deny drops with
    ``DROP_ACL_DENY``; a trap turns a forward or a drop into ``ACT_TRAP`` with ``TRAP_ACL`` (a
    trap keeps its reason); a permit gives a forward the profile's queue, mirror copy and DSCP
    rewrite (``edit.dscp`` of the decision, applied by the packet editor's rule 7). A
    decision of rules 1 to 4 (recognized by its drop reason; a bypass is never looked up) is
    unchanged. No cycle is added: the merge is combinational in front of the decision register
    (assertion: the result and the decision carry the same tag).

Priority of forward, trap, mirror and drop: rules 1 to 6 choose exactly one of forward, trap
and drop, the first rule that applies deciding; mirroring (rule 10) only adds one copy to a
forward. A trapped frame is not mirrored (its trap copy already reaches the CPU), and a dropped
frame is not mirrored: it is counted once, under its drop reason. A bypassed frame (rule 1) is
never mirrored. The queue manager hands every forward with ``mcast``, ``flood`` or ``mirror``
to the multicast replicator, which makes the copies; each copy is then counted on its own: an
enqueued copy (the mirror copy included) as an enqueue of its queue and a transmission of its
port, a copy refused at admission as one drop of the ingress port under its own reason
(``DROP_ADMISSION``, ``DROP_TRAP_OVERFLOW`` or ``DROP_BUFFER_FULL``) with its queue, and a
packet left with no copy as one ``DROP_MCAST_EMPTY`` drop.

Every dropped decision carries exactly one drop reason and every trapped decision exactly one
trap reason; a forward carries no reason but ``TRAP_MIRROR`` with a mirror to the CPU
(assertion).

Next-hop table
--------------

``ita_nexthop_table``: ``CFG.next_hops`` entries (4,096 at Edge-switch, 16 at Lab-min) of
``ita_nexthop_t`` (128 bits), held twice: one ``ita_ram_1p`` copy for the routed read (one read
per routed frame that hit a route) and one for the packet editor's read (one per dequeued copy,
:doc:`packet_editor`), each 512 Kbit on one-port SRAM macros at Edge-switch and flops at
Lab-min. Address, enable and data come from registers; the read data is registered. The clear
sweep after reset and every table write update both copies in one cycle, taken when neither
copy is read; a table read returns the routed copy. A clear sweep after reset writes every entry
to zero (``NH_DROP``), one per cycle; routed and editor reads during the sweep read a dropped
entry, and a table request is answered after it (``L3_STATUS`` bit 2 shows the end). Editor
read: ``i_ed_rd_valid`` and ``i_ed_rd_index`` in cycle ``X`` (the dequeue descriptor as it
arrives) load the editor copy's address register at that edge; ``o_ed_entry`` holds the entry
in cycle ``X + 3``.

Entry (``TBL_NEXTHOP`` ``wdata``/``rdata`` bit positions):

==============  ================  ===========================================================
Bits            Field             Meaning
==============  ================  ===========================================================
``[1:0]``       ``action``        ``NH_DROP`` 0, ``NH_FORWARD`` 1, ``NH_TRAP`` 2, ``NH_GROUP`` 3
``[3:2]``       ``vlan_op``       ``ita_vlan_op_e`` for the egress tag
``[7:4]``       ``port``          egress port
``[19:8]``      ``vlan_vid``      egress VID (push or rewrite)
``[21:20]``     ``mpls_op``       ``ita_mpls_op_e``
``[22]``        ``mpls_two``      push two labels (``label0`` outer, ``label1`` inner)
``[23]``        ``vlan_tpid``     TPID of a pushed tag: 0 ``0x8100``, 1 ``0x88A8``
``[43:24]``     ``label0``        first (or swap) label
``[63:44]``     ``label1``        second label of a two-label push
``[111:64]``    ``dmac``          destination MAC of the routed frame; with ``NH_GROUP``
                                  bits ``[73:64]`` name the multicast group (the copies
                                  of a group take their edits from its list nodes)
``[114:112]``   ``vlan_pcp``      PCP of a pushed tag or of a rewrite
``[115]``       ``vlan_dei``      DEI of a pushed tag
``[118:116]``   ``mpls_tc``       TC of pushed labels
``[119]``       ``mpls_ttl_set``  pushed labels take ``mpls_ttl`` (else the IP TTL)
``[127:120]``   ``mpls_ttl``      TTL of pushed labels with ``mpls_ttl_set``
==============  ================  ===========================================================

``READ`` and ``WRITE`` by index; an index of ``CFG.next_hops`` or more is ``TBL_ERR_RANGE`` and
any other operation ``TBL_ERR_OP``, both answered two cycles after the request (a well-formed
access three cycles after the cycle it gets the memory port); every response echoes the
request's tag. The packet editor takes every edit field of a copy from this table by the copy's
``edit_idx`` through the editor copy, and the source MAC from ``i_router_mac`` of the egress
port (:doc:`packet_editor`).

Learning
--------

A packet that reached rule 5 (not bypassed, not dropped by rules 2 to 4a, whatever rules 5 and 6
decide), on a port with ``i_port_cfg[src_port].learn_enable`` set, and, with ``VLAN_CTRL.enable``,
in a VLAN whose entry has ``learn`` set, asks to learn when its source lookup missed, or hit a
non-static entry whose port differs from ``src_port``. The learn request is ``{key = {vid, smac},
port = src_port}``; it is offered after the packet's end (below) as an ``o_learn_valid`` pulse,
every time: the exact-match engine takes every pulse and counts the learns it filters as duplicates
or loses at a full queue (see :doc:`exact_match`, "Hardware learning"); static entries are never
changed there. A frame with ``rx_error`` is dropped by rule 2a and never learns.

Commits after the packet's end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A packet's lookups change tables and counters in three ways, and all three are commits that
the resolver issues after the packet's end (``ita_res_commit_hold``), never the lookups
themselves:

* the learn request above (``o_learn_valid``, ``o_learn``), to the exact-match engine's learn
  input;
* the source hit (``o_hit_set_valid``, ``o_hit_set_index``): a packet whose exact-match
  response has ``src_hit`` sends the response's ``src_index``; the engine sets that entry's hit
  bit (:doc:`exact_match`, "Hit bits");
* the ACL hit (``o_acl_hit_valid``, ``o_acl_hit_rule``, ``o_acl_hit_bytes``): a packet whose
  ACL result has ``hit`` sends the result's rule and its parse result's ``frame_len``; the ACL
  adds one frame and those bytes to the rule's counters (:doc:`acl`, "Hit counters").

A packet whose FIFO read side is reset while the ingress aggregator reads it is cut: it ends
with ``eop_err = 1`` although its ``sop_err`` was 0 (ingress aggregator chapter, "Reset"), and
its head has usually passed the parser and the lookups by then. Its words after the cut are
not its bytes, and the buffer manager aborts it, so none of its lookups may change a table or a
counter. The resolver therefore keeps one verdict per packet, taken at the parser's input when
the packet's last word is taken: cut (``eop_err`` set, ``sop_err`` of its first word clear) or
not, in a first-in first-out queue of ``RES_VERDICT_DEPTH`` (32) entries in bus order. A packet
whose error was known at its start (``sop_err``, rule 2a) is not cut: it issues no exact-match
lookup, and its ACL hit is counted like that of every other frame rules 2 to 4 drop. Each
packet at the merge takes the verdict at the queue's head (the packets merge in bus order, one
per parse result, so the head is its own; an assertion compares the tags):

* the verdict is there (the packet ended before its merge: every frame of up to one parse
  window and every packet behind a backlog): the packet's commits leave one cycle after the
  merge, and none when it was cut;
* the queue is empty (the packet is still being taken from the bus): the packet's commits (the
  learn request, the source index and the ACL rule and bytes, each with its valid bit) wait in
  a one-entry hold register until the packet's verdict arrives, and leave, or are dropped, one
  cycle after that. The next packet cannot reach the merge before the held one ended (its words
  follow the held packet's last word on the bus), so one register is enough (assertion
  ``a_hold_alone``).

One packet merges per cycle and the held packet is released only in a cycle without a merge,
so the commits of at most one packet leave per cycle, every packet's exactly once, in packet
order; the three outputs are registers loaded in the same cycle. The queue holds the packets
that have ended at the parser's input and not yet merged: at most those inside the parser (its
latency in words, the input buffer and the result queue) and in the resolver's delay line; the
depth is checked at elaboration against that sum and the push against the room (assertion
``a_verdict_room``). A commit is never delayed by more than the packet's remaining words on
the bus plus one cycle after the merge. The hold adds no cycle to a lookup or a decision: the
responses meet the merge as before, and the decision does not wait for the verdict.

No copy of a cut packet leaves: the buffer manager aborts the packet with every copy, mirror
and trap included, and counts it once as a drop. Because a bypassed or early-dropped packet
issues no exact-match lookup, it sets no hit bit; a bypassed one is not looked up by the ACL
either.

Credits and the decision FIFO
-----------------------------

Decisions wait in an ``ita_fifo_sync`` of ``DEC_FIFO_DEPTH = 64`` entries. An
``ita_credit_counter`` starts at ``DEC_FIFO_DEPTH``; a credit is taken at every accept and
returned at every decision transfer (``o_dec_valid && i_dec_ready``). ``o_parse_ready`` is the
counter's registered ``credits != 0``. The credits held equal the packets in the delay lines
and the decisions in the FIFO (assertion), so the FIFO never overflows and the pipeline never
stalls. The loop from a credit taken to the same credit usable again is at most
``LPM_LATENCY + 10`` cycles for a routed frame (accept, the routed path, the FIFO's write
register and RAM path of up to four cycles, the pop, the counter's register): 41 at
Edge-switch (``LPM_LATENCY`` 31), so 64 entries (a power of two, which the ACL merge of the
same depth needs) sustain one packet per cycle with a ready consumer, routed or bridged. The
parameter check requires ``DEC_FIFO_DEPTH >= LPM_LATENCY + 10``.

The delay line uses ``RES_EM_LATENCY = 4`` (``ita_res_pkg``), equal to the engine's
``EM_LATENCY``, and the routed path ``ita_lpm_pkg::lpm_latency(CFG)``; assertions check that
every exact-match response arrives with the context of the packet that issued it, and every
route response and next-hop entry with its routed frame at stage F.

Assertions
----------

Responses aligned with the delay line and the routed path; one decision per parse result
(credits used equal packets in flight); credit never negative and never above the depth; early
exit and routed merge never in one cycle; exactly one reason per drop or trap; ``l3_routed``
only on a forward; parse result and decision held stable while stalled; ingress port within the
ports. Commit hold (``ita_res_commit_hold``): ``a_verdict_room`` (no verdict pushed into a full
queue), ``a_hold_alone`` (no packet merges while another waits for its end), ``a_hold_open`` (a
packet that waits is the one open on the bus), ``a_verdict_order`` (the verdict taken is the
packet's own, by tag), ``a_acl_order`` (the ACL result at the merge is the packet's own, by
tag).

802.1Q bridging
---------------

The VLAN table (``ita_vlan_table``, ``TBL_VLAN`` = 20) has ``CFG.vlans`` entries, 4,096 in
Edge-switch and 16 in Lab-min, indexed by VID, each an ``ita_vlan_entry_t``:

=============  ============  ===============================================================
Bits           Field         Meaning
=============  ============  ===============================================================
``[8:0]``      ``member``    member ports, bit ``p`` for port ``p``, bit ``NP`` the CPU port:
                             the ingress filter (rule 4a) and the flood domain
``[17:9]``     ``untagged``  ports that send the VLAN untagged; the others send it tagged
                             (:doc:`packet_editor`, rule 2b)
``[18]``       ``learn``     hardware learning of the VLAN's frames (rule 8)
=============  ============  ===============================================================

Port bits past the CPU port are stored as zero and read as zero. ``READ`` and ``WRITE`` by
index (the VID); an index of ``CFG.vlans`` or more is ``TBL_ERR_RANGE``, any other operation
``TBL_ERR_OP``, both answered two cycles after the request; a well-formed access is answered
three cycles after the cycle it gets the memory, a cycle in which neither copy is read (reads
have priority: at line rate every other cycle or so is free). Like the next-hop table the
entries are held twice (``ita_res_table2``): the ingress copy, read once per parse result in
cycle A, and the egress copy, read by the packet editor once per dequeued copy (three cycles
after the descriptor, with the next-hop read); a write updates both in one cycle, a read
returns the ingress copy. A clear sweep after reset zeroes every entry (no member, nothing
untagged, no learning), one per cycle (4,096 cycles in Edge-switch); reads during it see the
zero entry and a table access waits for its end. A VID of ``CFG.vlans`` or more reads as the
zero entry (a VLAN with no member).

``VLAN_CTRL`` (0x0E00, :doc:`../registers`) bit 0 ``enable``, reset 0, turns on, for frames
accepted from then on: the ingress filter (rule 4a), per-VLAN learning (rule 8), the flood
domain of every flood without a group (rule 6) and the packet editor's tagging by the table
(rule 2b). With ``enable`` clear the block bridges as before the table existed, except that
``FLOOD_VLAN`` floods to the VLAN's members. The frame's VLAN is ``vid`` of "Keys": the outer
tag's VID (a priority tag, VID 0, is VLAN 0) or the ingress port's ``default_vid``.

Memories: Edge-switch 2 x 4,096 x 19 bits in ``ita_ram_1p`` on one-port macros; Lab-min 2 x 16
x 19 bits in flops. Timed alone (``make synth UNIT=ita_vlan_table CONFIG=edge_switch``, the
OpenROAD flow's synthesis, ASAP7 slow corner, 1,600 ps, before placement): worst slack +885.6
ps, 1,096 cells, 13,569.8 um2 with the macros.

Known limitations
-----------------

* A priority-tagged frame (VID 0) is classified in VLAN 0, not in the port's default VLAN.
* No per-VLAN spanning-tree state, no egress filtering beyond the member set of a flood, and no
  per-VLAN router MAC.
* Only ingress mirroring and mirror actions of entries; no egress mirroring, one mirror
  destination.
* Router MACs are per port only (no per-VLAN router MAC).
* Learns that find the learn queue full are lost (counted by the exact-match engine), not
  retried: the station's next frame asks again.
