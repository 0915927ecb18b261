Action resolver
===============

The action resolver (``ita_action_resolver``, ``rtl/resolver``) turns every parse result into
one forwarding decision (``ita_decision_t``), in packet order, one packet per core cycle. It
builds the exact-match keys, issues the lookup, applies the forward, trap, mirror and drop
priority rules, assigns exactly one drop reason to a dropped frame, and issues hardware learn
requests. Its interfaces are in :doc:`../interfaces`, sections "Parse results", "Exact-match
lookup" and "Forwarding decisions".

Files
-----

============================  ============================================================
File                          Contents
============================  ============================================================
``ita_res_pkg.sv``            decision FIFO depth, pre-lookup outcome, context record
``ita_action_resolver.sv``    key building, rules, delay line, merge, learn, FIFO, credits
============================  ============================================================

Pipeline
--------

======  =====================================================================================
Cycle   Work
======  =====================================================================================
A       Accept (``i_parse_valid && o_parse_ready``); take one credit. Build the keys,
        evaluate rules 1 to 4, the PCP queue and the edit offsets, sample the
        configuration. Register the exact-match request (only for a packet that reaches
        rule 5) and the context.
A+1     Exact-match stages 0 to 3; context delay-line stages 0 to 3 (the line has
to A+4  ``EM_LATENCY + 1 = 5`` stages).
A+5     Merge: the response meets context stage 4. Rules 5 to 8, the decision is written
        into the decision FIFO; the learn request is registered.
A+6     ``o_dec_valid`` (empty FIFO); ``o_learn_valid``.
======  =====================================================================================

Latency: 6 cycles from the parse-result transfer to ``o_dec_valid`` when the FIFO is empty and
``i_dec_ready`` is high. Nothing inside stalls: the only back-pressure is the credit.

Timing at 625 MHz, by construction: cycle A holds the 9-to-1 multiplexer of the ingress port's
configuration, the VID multiplexer and the rule chain of four conditions (the widest is the
48-bit zero test of the source MAC) into the request and context registers; the merge holds two
4-bit compares, a 16-to-1 enable multiplexer and the decision multiplexer into the FIFO's
storage. The exact-match request leaves a register and the response arrives from the engine's
output registers; ``o_learn_valid`` and ``o_learn`` are registers too, so no combinational
path crosses the boundary. A one-off
synthesis of the resolver with the exact-match engine (Yosys and ABC onto the ASAP7 slow-corner
cells, OpenSTA at 1.6 ns before placement, outside any make target; see the exact-match
chapter) met the clock on every register endpoint.

Later merges slot in between the response and the merge stage: the prefix-match lookup runs in
parallel with the exact match from cycle A+1 (its key is built in cycle A), the next-hop and
multicast-group reads follow it, and the context delay line is lengthened to the longest of
them. The merge stage stays the single place where the priority rules are applied; the new
outcomes (route, TTL expiry, next-hop rewrite, multicast group, mirror) become further
inputs of its priority chain, and the credit check below grows with the latency.

Keys
----

``vid`` is ``vlan[0].vid`` of the parse result when ``presence[PRES_VLAN0]`` is set (the outer
tag, 0x8100 or 0x88A8), else ``i_port_cfg[src_port].default_vid``. The destination key is
``{vid, dmac}``, the source key ``{vid, smac}``; the request's ``src_port`` is the parse
result's ``src_port``. All rules use the parse result's ``src_port`` as the ingress port.

Configuration
-------------

``i_port_cfg`` and ``i_miss_policy`` are sampled in cycle A: a packet is decided under the
configuration of the cycle its parse result is taken, including the egress port's enable
and the miss policy applied at the merge. A port index past the CPU port (``NA - 1``) reads
as a disabled port with learning off.

Priority rules
--------------

The rules are applied in this order; the first that applies decides. ``CPU`` is the CPU
port index ``CFG.num_ports``; ``QPP`` is ``CFG.queues_per_port``.

1. ``inject.injected`` and ``inject.bypass`` set: if ``inject.dst_port > CPU`` or
   ``inject.queue_id >= QPP``, drop with ``DROP_INJECT_INVALID``; otherwise ``ACT_FORWARD``
   to ``inject.dst_port``, queue ``inject.queue_id`` (the CPU port is a legal destination).
   No lookup, no learning. The inject fields of a frame that did not come from the CPU port
   are ignored.
2. Ingress port disabled (``i_port_cfg[src_port].enable == 0``): drop, ``DROP_PORT_DISABLED``.

   2a. ``rx_error`` set (the frame ended with a tuser error): drop, ``DROP_RX_ERROR``, with no
   lookup, so that an errored frame neither learns nor sets a hit bit. The buffer manager
   aborts the same frame and the join drops it for the abort reason first, so the decision's
   reason is never counted (see :doc:`exact_match`, "Hardware learning").
3. ``malformed`` set: drop, ``DROP_MALFORMED``.
4. Source MAC invalid: its group bit (bit 40 of the 48-bit MAC, the least significant bit of
   the first byte) set, or all zero: drop, ``DROP_SMAC_INVALID``.
5. Destination lookup (only packets that reach this rule issue a lookup):

   0. station move with the trap configured: the source lookup hit an entry (static or not)
      whose port differs from ``src_port``, and ``i_port_cfg[src_port].move_trap`` is set:
      ``ACT_TRAP``, ``TRAP_STATION_MOVE`` (the learn of rule 7 is still issued);
   a. hit with ``dst_port == src_port``: drop, ``DROP_SAME_PORT`` (checked before the CPU
      port, so that a frame the CPU port sends to one of its own addresses is not trapped back);
   b. hit with ``dst_port == CPU``: ``ACT_TRAP``, ``TRAP_DMAC_CPU``;
   c. hit with a disabled egress port (``enable == 0``, or ``dst_port > CPU``): drop,
      ``DROP_EGRESS_DISABLED``;
   d. other hit: ``ACT_FORWARD`` to ``dst_port``;
   e. miss with ``MISS_TRAP``: ``ACT_TRAP``, ``TRAP_DMAC_MISS``;
   f. miss with ``MISS_DROP``: drop, ``DROP_DMAC_MISS``;
   g. miss with ``MISS_FLOOD`` (or the undefined value 3): as ``MISS_DROP``, drop with
      ``DROP_DMAC_MISS``, until multicast flooding exists.

6. Queue: a forward decided by rule 5 uses ``queue_id = vlan[0].pcp >> (3 - log2(QPP))`` when
   the outer tag is present, else 0 (Edge-switch: the PCP; Lab-min: PCP / 2). A trap goes to
   the CPU port, queue 0. A bypass uses ``inject.queue_id``.
7. Learning (see below).
8. Fields of every decision: ``src_port`` and ``frame_len`` from the parse result; ``trace =
   inject.trace``; ``mcast = 0``, ``mcast_group = 0``, ``mirror = 0``, ``mirror_port = 0``;
   ``edit.presence = presence``, ``edit.off_l3 = hdr_offset[PRES_IPV4]`` if IPv4 is present,
   else ``hdr_offset[PRES_IPV6]`` if IPv6 is present, else 0; ``edit.off_after_l2 = 14 + 4 *
   (presence[PRES_VLAN0] + presence[PRES_VLAN1])``; every other edit field 0 (``VLAN_OP_NONE``,
   ``MPLS_OP_NONE``). ``dst_port``: the egress port of a forward, ``CPU`` for a trap, 0 for a
   drop; ``queue_id`` 0 for a drop. ``drop_reason`` is ``DROP_NONE`` unless the action is
   ``ACT_DROP``; ``trap_reason`` is ``TRAP_NONE`` unless the action is ``ACT_TRAP``.

Every dropped decision carries exactly one drop reason and every trapped decision exactly one
trap reason (assertion).

Learning
--------

A packet that reached rule 5 (not bypassed, not dropped by rules 2 to 4, whatever rule 5
decides), on a port with ``i_port_cfg[src_port].learn_enable`` set, asks to learn when its
source lookup missed, or hit a non-static entry whose port differs from ``src_port``. The learn
request is ``{key = {vid, smac}, port = src_port}``; it is offered one cycle after the merge
as an ``o_learn_valid`` pulse, every time: the exact-match engine takes every pulse and counts
the learns it filters as duplicates or loses at a full queue (see :doc:`exact_match`,
"Hardware learning"); static entries are never changed there. A frame with ``rx_error`` is
dropped by rule 2a and never learns.

Because a bypassed or early-dropped packet issues no lookup, it does not set a hit bit either.

Credits and the decision FIFO
-----------------------------

Decisions wait in an ``ita_fifo_sync`` of ``DEC_FIFO_DEPTH = 8`` entries. An
``ita_credit_counter`` starts at ``DEC_FIFO_DEPTH``; a credit is taken at every accept and
returned at every decision transfer (``o_dec_valid && i_dec_ready``). ``o_parse_ready`` is the
counter's registered ``credits != 0``. The credits held equal the packets in the delay line
plus the decisions in the FIFO (assertion), so the FIFO never overflows and the pipeline never
stalls. The loop from a credit taken to the same credit usable again is 7 cycles (accept, 5
cycles to the merge, the FIFO's registered output, the pop, the counter's register), so 8
entries sustain one packet per cycle while the queue manager is ready; more entries only add
slack for queue-manager stalls. The parameter check requires ``DEC_FIFO_DEPTH >= EM_LATENCY +
3``.

The delay line uses ``RES_EM_LATENCY = 4`` (``ita_res_pkg``), equal to the engine's
``EM_LATENCY``; an assertion checks that every response arrives with the context of the packet
that issued it.

Assertions
----------

Response aligned with the delay line; one decision per parse result (credits used equal
packets in flight); credit never negative and never above the depth; exactly one reason per
drop or trap; parse result and decision held stable while stalled; ingress port within the
ports.

Known limitations
-----------------

* ``MISS_FLOOD`` drops like ``MISS_DROP`` (``DROP_DMAC_MISS``) until multicast flooding exists.
* Mirror, multicast, prefix-match and next-hop fields are zero until those units exist.
* Learns that find the learn queue full are lost (counted by the exact-match engine), not
  retried: the station's next frame asks again.
