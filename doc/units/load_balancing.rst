Flow hash, ECMP and link aggregation
====================================

Equal-cost multipath (ECMP) spreads routed frames over the members of a next-hop group, and
link aggregation (LAG) spreads frames over the member ports of a port group. Both choose the
member by a per-frame flow hash through a per-group bucket table (resilient hashing), so that
every frame of one flow takes one path and a change of membership moves only the flows of the
member that changed. The logic sits in the action resolver (:doc:`action_resolver`); this
chapter holds its rules, entry layouts and registers.

Files
-----

============================  ============================================================
File                          Contents
============================  ============================================================
``ita_lb_pkg.sv``             sizes, hash key layout, the CRC matrix functions, bucket and
                              member entry records
``ita_flow_hash.sv``          the flow hash: key register, CRC register, delay to the merge
``ita_lb_choice.sv``          the member choice with failover (ECMP and link aggregation)
``ita_lb_select.sv``          one group table and its bucket table: reads, member choice
                              with failover, table access (the ECMP groups)
``ita_lag_select.sv``         the link-aggregation groups: member and bucket flops, their
                              table access, every group's member choice per frame, the
                              per-port destination map
============================  ============================================================

Sizes
-----

===============================  ===========  =======  ==============================
Quantity                         Edge-switch  Lab-min  Name
===============================  ===========  =======  ==============================
ECMP groups                      512          4        ``CFG.ecmp_groups``
ECMP members per group           16           4        ``CFG.ecmp_members``
ECMP buckets per group           64           16       ``4 * CFG.ecmp_members``
LAG groups                       8            2        ``CFG.lag_groups``
LAG member ports per group       8            4        ``CFG.lag_members``
LAG buckets per group            32           16       ``4 * CFG.lag_members``
===============================  ===========  =======  ==============================

Four buckets per member let software give every member of a full group the same share and
move a failed member's buckets to the others in a balanced way.

Flow hash
---------

One 32-bit hash per accepted parse result, ``ita_flow_hash``, computed from the parse result
and the hash registers sampled in the accept cycle (cycle A of :doc:`action_resolver`).

Key: 40 bytes, byte 0 first. Multi-byte fields are in network order (most significant byte
first). A frame is an IP frame when ``presence[PRES_IPV4]`` or ``presence[PRES_IPV6]`` is set.

======  ===========================  ==========================================  =====
Bytes   IP frame                     other frame                                 Mask
======  ===========================  ==========================================  =====
0-15    ``src_ip`` (128-bit field;   bytes 0-9 zero, 10-15 ``smac``              bit 0
        IPv4 in bytes 12-15)
16-31   ``dst_ip``                   bytes 16-25 zero, 26-31 ``dmac``            bit 1
32      ``ip_proto``                 zero                                        bit 2
33-34   ``l4_src_port`` (*)          ``ethertype``                               bit 3
                                                                                 (IP),
                                                                                 bit 7
35-36   ``l4_dst_port`` (*)          zero                                        bit 4
37      ingress port (``src_port``,  zero                                        bit 5
        zero-extended)
38-39   ``vid`` (zero-extended; the  ``vid``                                     bit 6
        frame's VLAN, as "Keys" of
        :doc:`action_resolver`)
======  ===========================  ==========================================  =====

(*) the L4 ports are taken when ``presence[PRES_TCP]`` or ``presence[PRES_UDP]`` is set and
``fragmented`` is clear, otherwise they are zero, so that every fragment of a datagram hashes
alike.

Field select (``HASH_FIELDS``, reset ``0xFF``): a field whose mask bit is clear is zero in the
key; bit 3 selects the L4 source port of an IP frame, bit 7 the EtherType of another frame.

Symmetric option (``HASH_CTRL.symmetric``, reset 0): after the field select, bytes 0-15 take
the XOR of the two address fields and bytes 16-31 are zero; bytes 33-34 take the XOR of the two
port fields and bytes 35-36 are zero. Both directions of a flow then give the same key (with a
field select that treats the source and destination fields alike).

Hash: the CRC-32 of the IEEE 802.3 frame check sequence over the 40 key bytes, with the seed
as its starting value: generator polynomial ``0x04C11DB7``, each byte fed least significant bit
first (reflected form ``0xEDB88320``), the shift register starting at ``HASH_SEED XOR
0xFFFFFFFF`` and the result inverted. With a zero seed this is the frame check sequence of the
key; in general it equals Python's ``zlib.crc32(key, seed)``. Different seeds on different
switches keep the same flows from taking the same member at every hop.

Hardware: the CRC is linear in the key and the starting value, so each hash bit is the XOR of
a constant subset of the 320 key bits and the 32 starting-value bits. ``ita_lb_pkg`` computes
these subsets at elaboration from the polynomial (``lb_crc_data_mask``, ``lb_crc_init_mask``);
the RTL is 32 XOR trees of at most 352 inputs, nine XOR levels. Pipeline:

======  ==============================================================================
Cycle   Work
======  ==============================================================================
A       Key built from the parse result (field multiplexers by frame kind, the field
        select, the symmetric XOR) and registered with the starting value.
A+1     The 32 XOR trees, registered.
A+2..   Delay registers (enabled by the valid bits, in ``ita_lag_select``, which uses the
E       hash from A+2 on) to the bridged merge, cycle E = A+5, where the hash joins the
        packet's context.
======  ==============================================================================

The hash is taken once per packet and carried with it; the routed path uses the same value.

ECMP
----

An ECMP next hop is a next-hop entry with action ``NH_GROUP`` and bit 74 (``ecmp``) set. Its
ECMP group is its own next-hop index ``g``, which must be below ``CFG.ecmp_groups``; the
entry's other fields are unused. A route names the group by naming that next hop. (The
next-hop entry is full, so the group has its own tables; naming the group by the next-hop
index lets the group's reads start with the route response, in parallel with the next-hop
read; the registered member choice adds one cycle to the routed path.)

Bucket index ``b = hash[5:0]`` (Edge-switch) or ``hash[3:0]`` (Lab-min): the low
``log2(buckets)`` bits.

Tables of group ``g``:

* ``TBL_ECMP_BUCKET`` (24), index ``g * buckets + b``, one entry per bucket:

  ===========  ==========  ==========================================================
  Bits         Field       Meaning
  ===========  ==========  ==========================================================
  ``[3:0]``    ``member``  the member this bucket sends to (below ``ecmp_members``)
  ===========  ==========  ==========================================================

* ``TBL_ECMP_GROUP`` (23), index ``g * ecmp_members + m``, one entry per member ``m``:

  ===========  ===========  ==========================================================
  Bits         Field        Meaning
  ===========  ===========  ==========================================================
  ``[11:0]``   ``nexthop``  the member's next hop (its edits: :doc:`packet_editor`)
  ``[15:12]``  ``port``     the member's egress port: the port of that next hop
  ``[16]``     ``enable``   the member may be chosen
  ===========  ===========  ==========================================================

Member choice, with ``E`` the group's enabled members (bit ``m`` set when member ``m`` has
``enable`` set and is not disabled by a register) and ``m`` the bucket's member:

1. ``E`` empty: no member (rule 5e2 drops the frame with ``DROP_GROUP_EMPTY``);
2. ``E[m]`` set: member ``m``;
3. otherwise the first enabled member after ``m`` in the order ``m + 1``, ``m + 2``, ... modulo
   the number of members (failover).

Disabling a member (one table write of its ``enable`` bit) therefore moves only the frames of
the buckets that chose it; every other bucket keeps its member. Software may later rewrite the
failed member's buckets to spread them over the survivors (one write per bucket, each moving
only that bucket). A clear sweep after reset zeroes every member row, one group per cycle in
the cycles without a forwarding read (no member enabled: an ECMP next hop drops until its group
is written); table accesses wait for its end. The bucket table is not cleared: every value
names a member, so software writes a group's buckets before it enables a member.

Routed merge (rule 5e of :doc:`action_resolver`, extended): for a next-hop entry with action
``NH_GROUP`` and ``ecmp`` set:

   e2. group index ``g`` not below ``CFG.ecmp_groups``, or no enabled member: drop,
       ``DROP_GROUP_EMPTY``; the chosen member's port is the CPU port: ``ACT_TRAP``,
       ``TRAP_NEXTHOP``; a disabled egress port: drop, ``DROP_EGRESS_DISABLED``; otherwise
       ``ACT_FORWARD`` to the member's port, queue as in rule 7, ``edit.l3_routed = 1`` and
       ``edit.nexthop`` the member's next hop, ``VLAN_OP_NONE``, ``vlan_vid = 0``,
       ``MPLS_OP_NONE``, ``mpls_label = 0`` (the packet editor reads the member next hop's
       edits by ``edit.nexthop``).

Mirroring is rule 10's ingress mirroring as for every routed forward.

Pipeline and timing: the route response of cycle ``R`` loads, for an index below
``CFG.ecmp_groups``, the address registers of the bucket table (``{g, b}``) and of the member
table (``g``; a row holds every member of the group); both entries are registered in cycle
``R + 3``. The member choice (a 16-bit rotation, a priority encoder and a 16-to-1 multiplexer
of 17 bits, all from registers) fills the choice register in that cycle, so ``ita_lb_select``
gives its result from registers in cycle ``R + 4`` = F. The next-hop table's address register
is loaded from the registered response in cycle ``R + 1``; its entry is registered in cycle
``R + 4`` = F. ``ita_lb_select`` with ``MEMBER_DISABLE`` set (its default) samples the
``i_member_disable`` bits of the read's group with the row, one cycle before its output; the
resolver instantiates it with ``MEMBER_DISABLE`` clear, and no disable multiplexer is built.

Timing (the OpenROAD flow's synthesis, ASAP7 slow corner, before placement, 1,600 ps, 30 % of
the period as input and output delay, Edge-switch): ``make synth UNIT=ita_flow_hash
CONFIG=edge_switch ITA_UNIT_PARAMS="LATENCY 5"`` meets the clock, worst slack +772.8 ps (4,729
cells, 746.1 um2; the worst path from a parse-result input through the field multiplexers into
the key register; the resolver now instantiates it with ``LATENCY`` 2, the same key and CRC
stages with three delay registers fewer). With the registered member choice and the
member-disable multiplexer sampled with the row, ``make synth UNIT=ita_lb_select
CONFIG=edge_switch`` (512 groups, 16 members, 64 buckets, ``MEMBER_DISABLE`` set) meets the
clock alone: worst slack +692.8 ps (23,472 cells, 14,770.2 um2 with the macros), on the path
from the ``i_rd_valid`` input (480 ps input delay) into the table request's pending register;
before those two changes it failed at -415.8 ps (member-disable input through the 512-to-1
multiplexer and the member choice to ``o_payload``). ``make synth UNIT=ita_action_resolver
CONFIG=edge_switch`` with the registered member choice (and the route lookup request's data
register loaded with every accepted frame) meets the clock: worst slack +164.9 ps (79,725
cells, 82,138.8 um2 with the macros; ``u_lag`` 12,989 cells), on the path from the
exact-match response input (480 ps input delay) through the bridged merge and the ACL merge
into the decision FIFO's output register. Before these changes it failed at -615.2 ps, total
-150,351.2 ps (93,696 cells), on 273 endpoints in the decision FIFO's registers, from the ECMP
member table's group register through the 512-to-1 member-disable multiplexer, the member
choice, the LAG map's 16-to-1 selection, the routed merge and the ACL merge. No endpoint inside
``u_lag`` fails. ``make synth UNIT=ita_lag_select CONFIG=edge_switch`` meets the clock: worst
slack +476.1 ps (13,143 cells, 1,606.0 um2), on the path from the member-disable input (480 ps
input delay) through a group's member choice into its chosen-port register. ``make synth
UNIT=ita_action_resolver CONFIG=lab_min`` with the registered member choice meets the clock:
worst slack +176.4 ps (49,878 cells, 8,684.7 um2; ``u_lag`` 2,395 cells; +166.3 ps before),
on the path from the exact-match response input (480 ps input delay) through the bridged
merge and the ACL merge into the decision FIFO's output register.

Timed alone on this chapter's RTL (the same flow and constraints; no failing endpoint in any
run): ``make synth UNIT=ita_flow_hash CONFIG=edge_switch ITA_UNIT_PARAMS="LATENCY 2"`` (the
resolver's instance) +772.8 ps, 4,353 cells, 685.1 um2, from a parse-result input through the
field multiplexers into the key register (the unit has no configuration parameter: the same
logic in Lab-min, not timed there separately); ``make synth UNIT=ita_lb_select
CONFIG=edge_switch`` (512 groups, 16 members, 64 buckets, ``MEMBER_DISABLE`` set) +692.8 ps,
23,530 cells, 14,775.9 um2, from the ``i_rd_valid`` input into the table request's pending
register; the same target with ``CONFIG=lab_min ITA_UNIT_PARAMS="GROUPS 4 MEMBERS 4 BUCKETS
16"`` (Lab-min's ECMP sizes, ``MEMBER_DISABLE`` set) +783.1 ps, 4,180 cells, 596.3 um2, from
the table-request input into the same register; ``make synth UNIT=ita_lag_select
CONFIG=edge_switch`` +465.4 ps, 13,047 cells, 1,595.4 um2, and ``CONFIG=lab_min`` +746.3 ps,
2,389 cells, 311.7 um2, both from the member-disable input through a group's member choice
into its chosen-port register.

With the packet trace's load-balancing tap ("Trace"; the same flow and constraints, no failing
endpoint in any run): ``make synth UNIT=ita_lag_select CONFIG=edge_switch`` +448.4 ps, 13,984
cells, 1,705.2 um2, and ``CONFIG=lab_min`` +744.0 ps, 2,473 cells, 325.2 um2, both from the
member-disable input through a group's member choice into its chosen-port register (the trace
map's member-index registers and multiplexers are off that path). ``make synth
UNIT=ita_action_resolver CONFIG=lab_min`` +230.6 ps, 55,070 cells, 9,529.6 um2, against
+212.7 ps, 50,364 cells, 8,741.8 um2 for the same target on the tree before the tap, both from
the exact-match response input through the bridged merge and the ACL merge into the decision
FIFO's output register; the routed path's stage registers grow from 5,133 to 6,308 flip-flops
there (the trace map, the destination port and the hash carried to stage F). ``make synth
UNIT=ita_action_resolver CONFIG=edge_switch`` +199.0 ps, 90,342 cells, 83,899.8 um2 (``u_route``
54,179 cells, ``u_lag`` 13,502), against +195.9 ps, 80,065 cells, 82,184.5 um2 before the tap
(``u_route`` 44,366, ``u_lag`` 12,924), on the same path; the routed path's stage registers
grow from 8,439 to 11,160 flip-flops. Two earlier forms of the tap lost slack on that path: one
that selected the port's trace-map entry in the merge cycle (a second 16-to-1 multiplexer on
the exact-match response's destination port) +187.5 ps at Lab-min, and one whose first
register took the early-exit select (the decision's own multiplexer select, then driving the
tap's 130 more bits) +154.8 ps at Edge-switch.

Member table storage: one row per group of ``ecmp_members * 17`` bits (272 bits at
Edge-switch, 68 at Lab-min), so that one read gives every member for the failover. Bucket table
storage: words of 32 bits, ``32 / log2(ecmp_members)`` buckets each (8 at Edge-switch: 4,096
words, which the RAM wrapper's least-area tiling puts on two 2048 x 39 one-port macros instead
of 32,768 four-bit entries; 16 at Lab-min, one word per group); the bucket is selected from the
word as it is registered. A table write of one member or bucket reads its row or word and
writes it back with the entry changed (two memory cycles, each taken in a cycle without a
forwarding read); a table read returns the entry (17 bits, or the bucket's member).

Link aggregation
----------------

A link-aggregation group (LAG) bundles up to ``CFG.lag_members`` MAC ports into one logical
port. Every destination that names one of its member ports stands for the whole group: the
frame leaves on one member, chosen by the flow hash through the group's bucket table with the
member choice of ECMP, so that every frame of a flow takes one member and a member that goes
down moves only its own flows.

Membership. ``TBL_LAG_GROUP`` (25) holds ``CFG.lag_members`` entries per group ``k``, index
``k * lag_members + m``:

===========  ==========  ==============================================================
Bits         Field       Meaning
===========  ==========  ==============================================================
``[3:0]``    ``port``    the member's port, a MAC port (below ``NP``)
``[4]``      ``enable``  the entry is a member of the group
===========  ==========  ==============================================================

Port ``p`` is a *member port* of group ``k`` when an entry of group ``k`` has ``enable`` set
and ``port == p`` and ``p`` is a MAC port (an entry naming the CPU port or a port past it is no
member and is never chosen). A port is meant to be a member of one group; if software makes it
a member of several, the lowest group counts. The same port in two entries of one group gives
it two shares. Every entry resets to zero: no group has a member.

A member is *enabled* when its entry has ``enable`` set, names a MAC port, and its bit ``m`` of
``LAG_MEMBER_DISABLE[k]`` is clear. A disabled member (its link down) is still a member port of
its group: it is never chosen, but learning, the same-port rule and flooding treat it as part
of the group.

Buckets. ``TBL_LAG_BUCKET`` (26) holds ``4 * lag_members`` buckets per group, index ``k *
lag_buckets + b``, each ``[2:0]`` ``member`` (Edge-switch; ``[1:0]`` at Lab-min), reset 0. The
bucket of a frame is ``b = hash[16 +: log2(lag_buckets)]`` (``hash[20:16]`` at Edge-switch,
``hash[19:16]`` at Lab-min): bits above the ECMP bucket bits, so that a frame that chose an
ECMP member still spreads over the member's group. The member choice is the one of ECMP
(rules 1 to 3 of "Member choice" with ``E`` the group's enabled members): the bucket's member
when it is enabled, otherwise the first enabled member after it, otherwise none.

Destination ports. A destination port ``p`` given by a MAC entry (rule 6d), by an
``NH_FORWARD`` next hop (rules 5f and 5g) or by the chosen ECMP member (rule 5e2) that is a
member port of group ``k`` names group ``k``. The rules then read, for such a ``p``:

* L1: the ingress port ``src_port`` is a member port of the same group ``k`` (bridged frames
  only, rule 6a): drop, ``DROP_SAME_PORT``;
* L2: group ``k`` has no enabled member: drop, ``DROP_GROUP_EMPTY``;
* L3: otherwise the rule goes on with the chosen member's port in place of ``p``: its egress
  enable is checked (``DROP_EGRESS_DISABLED``) and the frame is forwarded to it.

A port that is no member port is a destination as before. (A group is named by a member port
instead of a port number of its own: the port field is 4 bits wide, and past the CPU port it
has only 7 values at Edge-switch for 8 groups.)

Flooding. A flood without a group (``flood = 1``, rule 6) sends one copy per group: in the
decision's ``flood_ports``, the bit of every member port is cleared except the chosen member's
of each group with an enabled member, and every member port of the ingress port's group is
cleared, so that no copy returns to the group it came in on. A flood or forward with a
multicast group (``mcast = 1``) copies to the group's list (:doc:`multicast_replicator`); its
list nodes name ports, and the one-copy-per-group rule for them is not built (known issues).

Learning. The source lookup's station-move test (rules 6.0 and 8) compares groups: the entry's
port and ``src_port`` are the same station port when they are equal or are member ports of one
group. A station whose frames arrive on several members of its group therefore learns once, on
the member of its first frame; that entry names the group, and frames to the station are
spread over the group's members.

Member disable. ``LAG_MEMBER_DISABLE[k]`` (0x1010 + 4k, bits ``[lag_members-1:0]``, reset 0):
a member's link going down is one register write of its bit. From the frames accepted after
the write reaches the core clock, the buckets that chose that member take the first enabled
member after it; every other bucket keeps its member, so no flow on a surviving member moves.
Frames already queued for the failed member's port stay in its queues. Clearing the bit
restores the member's buckets.

Counters. A member is a port: its frames are counted by its port's counters
(:doc:`statistics`); the group has no counter of its own.

Pipeline (``ita_lag_select``), with the flow hash out of ``ita_flow_hash`` at ``LATENCY`` 2:

======  ==============================================================================
Cycle   Work
======  ==============================================================================
A+2     The hash and ``src_port`` registered. Every group's bucket ``b`` taken out of its
        bucket flops (a ``lag_buckets``-to-1 multiplexer of 3 bits per group).
A+3     Every group's member choice (rotation, priority encoder, member multiplexer) from
        the registered bucket member, the member entries and the disable register; the
        chosen port and "no enabled member" registered per group.
A+4     Per destination port value ``p``: the port it resolves to, its egress enable,
        "empty group", "names the ingress group" and the flood mask bit, from the
        registered per-port group map (recomputed from the member entries every cycle),
        registered.
E       The map meets the bridged merge (cycle A+5) with the hash; the routed path carries
        both to the routed merge F.
======  ==============================================================================

At the merges the LAG adds no logic depth: the destination port's entry of the registered map
is taken by the same 16-to-1 multiplexer that took the egress enable before.

Table access. ``READ`` and ``WRITE`` of ``TBL_LAG_GROUP`` (5-bit entry) and
``TBL_LAG_BUCKET`` (member index); an index past the table is ``TBL_ERR_RANGE``, another
operation ``TBL_ERR_OP``. The tables are flops (Edge-switch 64 x 5 and 256 x 3 bits, Lab-min
8 x 5 and 32 x 2 bits); every access is answered two cycles after its request, writes while
traffic runs. A frame uses the entries of its cycle A+2 (bucket) and A+3 (members); the
per-port group map follows a member write by one cycle.

Trace
-----

For a frame with the trace flag the resolver presents its load-balancing choices to the packet
tracer (:doc:`observability`, "Packet tracer"; record words 0 and 5): a tap of two registers
(``ita_res_route`` ``o_trace_lb``, ``ita_trace_lb_t``), the first loaded in the cycle the
frame's decision is pushed towards the decision FIFO (the early exit at the bridged merge or
stage F), the second one cycle later and valid for one cycle (two cycles after the push), with
the frame's tag and:

* ``hash``: the frame's flow hash, the value carried with the packet from cycle A+2 (every
  frame's, also of a frame that no group balanced);
* ``ecmp``: rule 5e2 was reached (a route hit on an ``NH_GROUP`` next hop with ``ecmp`` set,
  not trapped or dropped before); ``ecmp_group``: that next hop's index ``g`` (the group);
  ``ecmp_chosen``: ``g`` is below ``CFG.ecmp_groups`` and the group has an enabled member;
  ``ecmp_member``: the chosen member ``m`` (rules 1 to 3 of "Member choice"), zero otherwise;
* ``lag``: the destination port ``p`` of the rule that decided the frame is a member port of
  group ``k``, where ``p`` is the MAC entry's port of a unicast destination hit that passed
  rule L1 and the CPU-port rule (rule 6d), the ``NH_FORWARD`` next hop's port that is not the
  CPU port (rules 5f, 5g), or the chosen ECMP member's port that is not the CPU port (rule
  5e2); ``lag_group``: ``k``; ``lag_chosen``: the group has an enabled member (rule L3, else
  rule L2's drop); ``lag_member``: the chosen member ``m`` of group ``k``, zero otherwise. A
  flood, a group forward, a bypass and every other decision have ``lag`` clear: a flood's one
  copy per group is not recorded.

The fields are those of the lookup rules (rules 5 and 6); rule 11 (the ACL) may then turn the
decision into a drop or a trap, and the tap still shows the choice made. The values are the
ones the decision used: the member index of an ECMP group is the one ``ita_lb_select``
registered with its choice, and the LAG group and member come from a trace map that
``ita_lag_select`` registers beside the LAG map in cycle A+4 (``o_trace_map``, one
``ita_lag_trace_entry_t`` per MAC port: ``named``, the port's ``group`` and that group's
chosen ``member``, all zero for a port that is no member port), carried with the frame to the
merge that decides it, so a member write after the frame's cycle A+3 does not change them.

Cost and timing: the trace map is 7 bits per MAC port (56 at Edge-switch, 28 at Lab-min), and
with the bridged LAG choice (8 bits) it is carried through the routed path's ``LONG`` stages;
the LAG choice adds a member-index register per group (cycle A+3) and the trace map a
``lag_groups``-to-1 multiplexer of 3 bits from registers (cycle A+4). The tap register is
tap's first register takes, besides the hash and the ECMP choice (from stage F's registers:
the next-hop entry, the ECMP choice), the destination port whose LAG choice is wanted, its
condition and the frame's trace map and empty flags, from stage F's registers or, at the early
exit, from the bridged merge (the exact-match response's 4-bit destination port and one
condition term, beside the decision that the merge computes anyway); the second takes the
port's entry through a 16-to-1 multiplexer from the first's registers. No decision path passes
through the tap, and the merge gains no multiplexer. A first form that carried the three fields in the LAG map for all 16 port
values (112 bits a stage) added 2,828 flip-flops to the routed path's stage registers at
Lab-min (flip-flops of the ``make synth UNIT=ita_action_resolver CONFIG=lab_min`` netlist,
against the same target before the change): the flow keeps the constant bits of the port
values past the MAC ports.

Registers
---------

Hash registers, ``0x1000``-``0x10FF`` (:doc:`../registers`), written in the control clock and
taken into the core clock as quasi-static configuration; a frame is hashed under the values of
its accept cycle:

==========  ==========================  =====  =====  =====================================
Address     Name                        Type   Reset  Fields
==========  ==========================  =====  =====  =====================================
0x1000      ``HASH_SEED``               RW     0      ``[31:0]`` starting value of the CRC
0x1004      ``HASH_FIELDS``             RW     0xFF   ``[7:0]`` field select, bits as in
                                                      "Flow hash"
0x1008      ``HASH_CTRL``               RW     0      ``[0]`` ``symmetric``
0x1010+4k   ``LAG_MEMBER_DISABLE[k]``   RW     0      ``[lag_members-1:0]``: member ``m``
                                                      of LAG group ``k`` disabled; ``k``
                                                      below ``CFG.lag_groups``
==========  ==========================  =====  =====  =====================================

The LAG member disables are held in the core clock beside the hash registers (the same record,
``ita_hash_cfg_t``), with bits past ``lag_members`` stored as zero. Other addresses of the
range are unmapped (SLVERR).

Assertions
----------

One hash per accepted parse result, valid exactly with the context at the bridged merge; the
member choice returns an enabled member or ``empty``; one table access outstanding; a LAG
group's chosen port is one of its member ports; a resolved destination that names a group is
an enabled member's port; a trace-map entry of a port that is no member port has ``named``,
``group`` and ``member`` zero.
