Multicast replicator
====================

The multicast replicator (``rtl/replicator``, top module ``ita_replicator``) turns every packet
that the queue manager hands off on ``o_rep`` (a group member list, a flood, or a unicast copy
with a mirror copy) into the packet's copies on the queue manager's copy port ``i_cpy``. It
holds the multicast group table and the replication-list memory, walks a group's list one
node per core cycle, and creates the copies by reference: the stored packet stays where the
buffer manager wrote it, the first copy carries the packet's number of copies N (the buffer
manager's reference count, set by the queue manager), and every copy takes its own per-copy
descriptor in the queue manager. Interfaces: :doc:`../interfaces`, "Multicast copies"; what
the queue manager does with a copy: :doc:`queue_manager`; the decisions that name groups,
floods and mirrors: :doc:`action_resolver`.

Files
-----

============================  ============================================================
File                          Contents
============================  ============================================================
``ita_rep_pkg.sv``            sizes, group entry, list node, copy slot records
``ita_rep_tables.sv``         group RAM and list RAM, clear sweep, table access, port
                              arbitration between the walk and the table access
``ita_rep_walk.sv``           request input, group read, list walk, node checks, gather
                              buffers
``ita_rep_emit.sv``           copy emitter: copy requests from a gathered packet, in order
``ita_replicator.sv``         unit top: instances and assertions across them
============================  ============================================================

Sizes
-----

=========================================  ===============  ==========  =====================
Quantity                                   Edge-switch      Lab-min     Name
=========================================  ===============  ==========  =====================
Groups ``G`` (``CFG.mcast_groups``)        1,024            8           ``ita_rep_groups``
List nodes ``NL``                          9,216            64          ``ita_rep_list_nodes``
Nodes per group, at most                   9 (``NA``)       5 (``NA``)  ``REP_MAX_NODES``
Copies per packet, at most                 10               6           ``NA + 1``
=========================================  ===============  ==========  =====================

``NL = max(G * NA, 64)``: every group can hold every MAC port and the CPU port at once
(``NA`` nodes each), whatever the other groups hold. ``G`` must be a power of two
(elaboration check). A packet has at most
one copy per list node plus one mirror copy, which is the buffer manager's reference limit
(``NA + 1``: every port, the CPU port and a mirror).

Group table (``TBL_MCAST``)
---------------------------

One entry per group ``g`` (index ``0`` to ``G - 1``), ``ita_rep_group_t``, 19 bits; the
``TBL_MCAST`` ``wdata``/``rdata`` bit positions are the entry's:

=========  =================  ==========================================================
Bits       Field              Meaning
=========  =================  ==========================================================
``13:0``   ``base``           index of the group's first list node
``17:14``  ``count``          list nodes of the group, 0 to ``NA`` (0: the group is empty)
``18``     ``prune_ingress``  make no copy for a node whose port is the frame's ingress port
=========  =================  ==========================================================

A group's list is the ``count`` consecutive nodes ``base``, ``base + 1``, ...,
``base + count - 1``: a walk reads them in this order. Read data bits above 18 are zero.

List memory (``TBL_MCAST_LIST``)
--------------------------------

One node per index ``n`` (``0`` to ``NL - 1``), ``ita_rep_node_t``, 19 bits:

=========  ============  ===============================================================
Bits       Field         Meaning
=========  ============  ===============================================================
``3:0``    ``port``      egress port of the copy, 0 to ``NP`` (``NP``: the CPU port)
``6:4``    ``queue_id``  queue within the port, below ``queues_per_port``
``18:7``   ``edit_idx``  the copy's edit index for the packet editor (0: no edit)
=========  ============  ===============================================================

Read data bits above 18 are zero.

Table access rules (both tables): ``TBL_OP_READ`` and ``TBL_OP_WRITE`` by index; any other
operation is ``TBL_ERR_OP``; an index outside the table is ``TBL_ERR_RANGE``. A ``TBL_MCAST``
write with ``count > NA`` or ``base + count > NL``, and a ``TBL_MCAST_LIST`` write with
``port > NP`` or ``queue_id >= queues_per_port``, is ``TBL_ERR_RANGE`` and writes nothing. Every
response echoes the request's tag. Errors are answered two cycles after the request; a
well-formed access takes the table's RAM port at the latest in the second cycle after the
request (it has priority over the walk) and is answered four cycles after that, except:

* a ``TBL_MCAST`` write first stops new walks and waits until every walk that has read its
  group entry has read all its nodes (at most ``NA + 8`` cycles after the request while the
  copy port keeps taking copies); the write then lands and is answered. After its response no
  walk uses the group's previous list, so software may rewrite the old nodes;
* an access during the clear sweep after reset waits for the sweep's end. Software waits for
  ``MCAST_STATUS.ready`` before its first ``TBL_MCAST`` or ``TBL_MCAST_LIST`` access: the
  sweep (9,216 cycles in Edge-switch) outlasts the table timeout, and an access during it ends
  ``TBL_ERR_TIMEOUT``.

Editing a group while traffic runs: write the new list into nodes that no group entry names,
then write the group entry (one write switches every later walk to the new list, like a pointer
swap), then reuse the old nodes. Writing a node that a group entry names changes the copies of
the packets that read it afterwards, node by node.

Clear sweep: after reset both RAMs are written to zero, one entry of each per cycle (``NL``
cycles: 9,216 in Edge-switch, 64 in Lab-min), so that every group is empty. Hand-offs wait
until the sweep ends (they are not taken), table accesses too; register ``MCAST_STATUS`` bit 0
shows the end.

Request (``ita_rep_req_t``) and the copies it makes
---------------------------------------------------

The queue manager hands off every kept (not aborted, not dropped) pair whose decision has
``mcast``, ``flood`` or ``mirror`` set. The request carries, beside the stored packet's head
cell, cell count, frame length, ingress port ``src_port`` and trace flag, the decision's
replication fields:

=================  ======================================================================
Field              Meaning
=================  ======================================================================
``mcast``          copy to the nodes of group ``mcast_group``
``mcast_group``    group index
``flood``          copy to every enabled MAC port of ``flood_ports`` but ``src_port``
``flood_ports``    the flood domain: the member set of the frame's VLAN (802.1Q bridging or
                   ``FLOOD_VLAN``), else all ones (:doc:`action_resolver`, rule 6)
``qid``            neither ``mcast`` nor ``flood``: the queue of the one forwarded copy;
                   ``flood``: the copies' queue is ``qid mod queues_per_port``
``edit_idx``       the forwarded copy's edit index (neither ``mcast`` nor ``flood``)
``mirror``         one more copy, the mirror copy, to ``mirror_port``
``mirror_port``    mirror destination (a MAC port or the CPU port)
=================  ======================================================================

The copies, in this order (the *slot order*):

1. ``mcast``: one copy per node of the group, in list order, skipping a node when its port is
   disabled (``i_port_enable[port] == 0``, sampled when the node is checked) or when the
   group's ``prune_ingress`` is set and the node's port equals ``src_port``. Copy fields:
   queue ``node.port * queues_per_port + node.queue_id``, ``edit_idx = node.edit_idx``,
   ``mirror = 0``. A group index of ``G`` or more is an empty group.
2. ``flood``: one copy per enabled MAC port ``p`` (0 to ``NP - 1``) with ``p != src_port`` and
   bit ``p`` of ``flood_ports`` set, in
   ascending port order; queue ``p * queues_per_port + (qid mod queues_per_port)``,
   ``edit_idx = 0``, ``mirror = 0``. The CPU port is not flooded (a flood group can name it).
3. neither: one copy on ``qid`` with the request's ``edit_idx``, ``mirror = 0``.
4. ``mirror``: one copy last, queue ``mirror_port * queues_per_port + MIRROR_CTRL.queue mod
   queues_per_port``, ``edit_idx = 0`` (mirror copies are sent unedited), ``mirror = 1``.

N is the number of copies the four rules make (0 to ``NA + 1``). The replicator sends the N
copies as consecutive transfers on ``i_cpy``, the first with ``first = 1`` and ``copies = N``,
the others with ``first = 0``; every copy carries the packet's head cell, cell count, frame
length and ingress port. When N is 0 (an empty group, or every node skipped) it sends one
request with ``first = 1`` and ``copies = 0``: the queue manager frees the packet and counts one
``DROP_MCAST_EMPTY`` drop.

Order: the replicator takes requests in hand-off order and sends all copies of a packet before
any copy of the next. The queue manager enqueues copies in the order it receives them, so on
every queue (and so on every port) the copies are in the order of their packets. A unicast
packet does not pass through the replicator: it can be enqueued before the copies of a
multicast packet of the same ingress port that was joined before it, by at most the
replicator's latency (below). Frames of one flow keep their order while the flow's decision
stays the same kind (all replicated, or all unicast).

Copy-descriptor exhaustion and refused copies are the queue manager's: a copy that admission
refuses (``DROP_ADMISSION``, ``DROP_TRAP_OVERFLOW``) or that finds the copy-descriptor pool
empty (``DROP_BUFFER_FULL``) is dropped alone, counted with its reason and queue, and its
reference is released after the packet's reference set; the other copies go. The replicator
does not retry.

Microarchitecture
-----------------

Walk (``ita_rep_walk``), one request at a time in each stage:

=======  ====================================================================================
Stage    Work
=======  ====================================================================================
I        Input buffer of 2 requests (``ita_fifo_sync``, registered ready); the head is taken
         when stage P is free and no table write waits for the walks to drain.
P        Request register; group RAM request (address ``mcast_group``; the request is
         registered in the RAM wrapper, one copy per macro row).
G1, G2   Group RAM access, read data registered (``ita_ram_1p``, ``LATENCY = 2``).
W        List walk: one node read per cycle at ``base + i`` for ``i`` from 0 to ``count -
         1`` (address from the W register: base plus a 4-bit counter, one 12-bit add); a
         request without ``mcast`` or with ``count = 0`` spends one cycle here. The next
         request's group entry waits in G2 until W is free.
N1, N2   List RAM access, node data registered.
K        Node check (port enable, prune compare of two 4-bit ports) into the node's slot of
         the gather buffer being filled; flood and unicast slots are written in the request's
         W cycle, the mirror slot too.
H        Hand-over: the filled gather buffer (``NA + 1`` slots, each valid bit, queue,
         edit index, mirror) is closed one cycle after its last K, with N = the number of
         valid slots (a popcount of at most 10 bits, registered).
=======  ====================================================================================

Two gather buffers alternate: the walk fills one while the emitter sends the other.

Emitter (``ita_rep_emit``): takes a closed buffer, and sends its valid slots in slot order, one
copy per transfer (a find-first-set over ``NA + 1`` valid bits selects the slot, which is
cleared when the copy is taken), the first with ``first`` and ``copies = N``. The output is a
two-entry ``ita_fifo_sync``-style register pair, so ``i_cpy_valid`` and ``i_cpy`` come from
registers and the queue manager's registered ``o_cpy_ready`` only enables a register. A packet
with N = 0 sends its one empty request.

Table port: each RAM is one-port; a table access takes the RAM port in its slot and the walk
(P for the group RAM, W for the list RAM) waits that cycle.

Cycle budget
~~~~~~~~~~~~

* Latency from a hand-off taken to the first copy valid: ``max(count, 1) + 8`` cycles
  (``I``/``P``/``G1``/``G2``/``W``/``N1``/``N2``/``K``/``H``, then the emitter register), for
  an idle replicator.
* Throughput: the walk takes a new request every ``max(count, 1)`` cycles; the emitter sends
  one copy per cycle while the queue manager is ready. The queue manager takes at least one
  copy every two cycles while pairs wait at its join (the join and the copy port alternate) and
  one per cycle otherwise.
* Requirement: line-rate 1-to-8 multicast of 256-byte frames from one 25G port. A 256-byte
  frame and its 20 bytes of preamble and inter-frame gap last 88.3 ns on the wire, 55 core
  cycles. Eight copies need at most 9 walk cycles (a flood group of nine nodes with the
  ingress port pruned) and at most 16 cycles of the queue manager's copy port: one packet every
  16 cycles is sustained, 3.4 times the required rate.
* Bound on unicast behind a long list: a unicast pair waits in the queue manager's input
  buffers only while the pair ahead of it is a replicated pair that finds no free slot of the
  hand-off FIFO (4 entries; the queue manager reserves the slot before the pair enters its
  join, so its copy port is served meanwhile). The
  hand-off FIFO drains one request whenever the replicator's input buffer has room, which is
  at least once per packet the emitter finishes: at most ``2 * (NA + 1) + 2`` cycles (22 in
  Edge-switch, 14 in Lab-min) while the queue manager keeps taking copies at its slowest rate.
  So a unicast pair waits at most ``2 * (NA + 1) + 2`` cycles per multicast pair ahead of it at
  the join, and not at all behind multicast packets that have already been handed off.

Errors
------

* A group index of ``G`` or more (a MAC entry or next hop naming a group the configuration does
  not have): an empty group, N from the other rules (a mirror copy still goes).
* Table writes outside the ranges above: ``TBL_ERR_RANGE``, nothing written (so no walk can read
  past the list memory or make more than ``NA`` node copies).
* A hand-off with both ``mcast`` and ``flood`` set is a protocol error (asserted); the group
  wins.

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG``.

=====================  =====  ========================  =======================================
Port                   Dir    Type / width              Meaning
=====================  =====  ========================  =======================================
``i_clk``              in     1                         core clock
``i_rst_n``            in     1                         synchronized core reset, active low
``i_rep_valid``        in     1                         hand-off (valid/ready)
``o_rep_ready``        out    1                         registered
``i_rep``              in     ``ita_rep_req_t``
``o_cpy_valid``        out    1                         copy (valid/ready), registered
``i_cpy_ready``        in     1
``o_cpy``              out    ``ita_copy_req_t``        registered
``i_port_enable``      in     ``[NA-1:0]``              port enables (quasi-static)
``i_mirror_queue``     in     ``ita_queue_t``           ``MIRROR_CTRL.queue`` (quasi-static)
``o_ready``            out    1                         clear sweep done (``MCAST_STATUS[0]``)
``i_tbl_req``          in     ``ita_tbl_req_t``         table access (pulse)
``o_tbl_rsp``          out    ``ita_tbl_rsp_t``         registered, tag echoed
=====================  =====  ========================  =======================================

Memories
--------

==============  ===============  ==========  ==============================  =============
Memory          Edge-switch      Lab-min     Access per cycle                Wrapper
==============  ===============  ==========  ==============================  =============
Group RAM       1024 x 19        8 x 19      1 read (P) or 1 table access    ``ita_ram_1p``
List RAM        9216 x 19        64 x 19     1 read (W) or 1 table access    ``ita_ram_1p``
==============  ===============  ==========  ==============================  =============

Both use the wrapper's registered request stage and registered output (``REQ_PIPE = 1``,
``LATENCY = 2``): every macro pin comes from a register and the read data is registered
before the node check.

Timing
------

Every stage is registered. The longest paths by construction: W (a 14-bit add of registers
into the list RAM's request register; 14 bits since the list holds 9,216 nodes), K (two
4-bit compares and a ``NA``:1 enable multiplexer into the slot registers), H (a 10-bit
popcount), and the emitter (a find-first-set over at most 10 bits and the slot multiplexer
into the output register).

Measured with ``make synth UNIT=ita_replicator`` (ASAP7, slow corner, before placement, 625 MHz,
30 % of the period as input and output delay): Edge-switch meets timing with a worst slack of
+740.1 ps (8,021 cells; the group and list RAMs on macros), Lab-min with +765.7 ps (6,972
cells). With the list sized for every group at full membership (9,216 nodes, 14-bit node index)
and the flood domain of a flood (``flood_ports``): Edge-switch +712.6 ps (9,090 cells,
11,575.0 um2), Lab-min +743.5 ps (7,199 cells), the same target. The worst paths start at
input ports (the port enables into the gather buffers' valid bits, the table request into its
capture register). With the table port's abort of an access in flight (this chapter's RTL):
Edge-switch +708.2 ps (9,215 cells, 11,583.2 um2), from a valid flag of the walk's
group-read pipeline (``u_walk.g_vld_r``) into the group table's address register
``u_tables.grp_addr_r``; Lab-min +669.8 ps (7,245 cells, 1,116.5 um2), from the same
register into the emitter's slot register ``u_emit.slot_r``; no failing endpoint
(``make synth UNIT=ita_replicator CONFIG=edge_switch`` and ``CONFIG=lab_min``).

Assertions
----------

Under ``ifndef SYNTHESIS``, at the end of each module: hand-off and copy held while not taken;
``mcast`` and ``flood`` not both set; ``first`` on exactly the first copy of a packet and
``copies`` equal to the copies then sent; at most ``NA + 1`` copies; every copy's queue names a
present queue; one table access outstanding; the walk never reads past ``NL``.

Verification status
-------------------

Written before the RTL; the model and the top-level tests (``multicast``,
``mcast_full_group``, ``mcast_rate``, ``mcast_exhaustion``) are written from this chapter by
the verification side, and there is no unit testbench. ``mcast_rate`` (Edge-switch, seed 1)
measured 0 ingress drops and 8.000 copies per packet for 1-to-8 multicast of 256-byte frames
at 25G wire rate; the state of the other runs is in :doc:`../known_issues`.
