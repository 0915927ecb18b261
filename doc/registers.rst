Register reference
==================

.. The SystemRDL description sw/ita_regs.rdl is the single source of the register map. The
   C header sw/ita_regs.h, the field tables of section "Generated register tables" (the file
   register_map.inc), the tables of section "Enumeration codes" (register_enums.inc) and the
   register test's table are generated from it by sw/ita_reg_gen.py;
   the prose of this chapter is written from the same file. A change to the map is made in the
   RDL first, then regenerated (make -C sw regs) and described here.

The control unit's AXI4-Lite slave (:doc:`units/control_unit`) decodes a 16-bit byte address
space of 32-bit registers. The layouts that hardware, software and tests share are fixed in
:doc:`interfaces` (section "Register and table-access layouts"); this chapter gives every
register with its fields, access, reset value and byte-strobe behaviour, and the data layouts
of the tables that the indirect access reaches.

General rules
-------------

* **Responses.** OKAY for every mapped address; SLVERR, with read data zero, for every address
  not listed here (including the per-port blocks past the CPU port in a configuration with
  fewer ports, and the holes between registers), for a table access that ends with a timeout,
  a range or an operation error, for a ``TBL_CMD`` go while an access is busy, for a fast-path
  or snapshot-window read whose row read ends with such a status, for a write to the snapshot
  window, for every access made while the core is in reset (at once), and for any access that
  the core side does not answer within the control unit's timeout (core clock stopped).
* **Accesses in flight.** The slave accepts up to eight reads and eight writes before
  answering them; write responses come in the order of the writes and read data in the order
  of the reads (AXI4-Lite has no IDs). A write that follows a write to ``TBL_CMD`` is taken
  only after the ``TBL_CMD`` write was answered.
* **Address bits 1:0** are ignored: an access addresses the whole 32-bit word.
* **Byte strobes** are honoured on every writable register: a byte lane whose ``WSTRB`` bit is
  low keeps its bits; a write-1-to-clear bit or a go bit in that lane has no effect.
  ``AWPROT``/``ARPROT`` are ignored.
* **Read-only registers** ignore writes and answer OKAY. Reserved bits read zero and ignore
  writes.
* **Reset values** are those after the core reset; every register lives in the core clock
  domain, so a core reset restores them.
* Access abbreviations: RO read only; RW read/write; W1C write 1 to clear; WO1 write 1 to act
  (a pulse; reads 0).

Register summary
----------------

==========  ==========================  =====  ========================================
Address     Register                    Type   Contents
==========  ==========================  =====  ========================================
0x0000      ``ID``                      RO     0x49544153 ("ITAS")
0x0004      ``VERSION``                 RO     0x00010000
0x0008      ``CFG_PORTS``               RO     ports, queues per port, core bits
0x000C      ``CFG_BUFFER``              RO     packet buffer bytes
0x0010      ``CFG_MAC``                 RO     MAC entries, CAM entries
0x0014      ``CFG_ROUTES``              RO     IPv4 and IPv6 prefixes
0x0018      ``CFG_TABLES``              RO     next hops, multicast groups
0x001C      ``CFG_CAPTURE``             RO     capture buffer records
0x0020      ``SCRATCH``                 RW     free for software
0x0100      ``IRQ_STATUS``              W1C    pending and enabled interrupt sources
0x0104      ``IRQ_ENABLE``              RW     interrupt enables
0x0108      ``IRQ_RAW``                 RO     pending interrupt sources
0x0200      ``MISS_POLICY``             RW     destination-miss policy
0x0204      ``FREE_CELLS``              RO     free buffer cells
0x0208      ``ADM_GLOBAL_LIMIT``        RW     cells all queues together may hold
0x020C      ``ADM_TRAP_LIMIT``          RW     cells the CPU queues may hold
0x0210      ``ADM_USED_CELLS``          RO     cells held by all queues
0x0214      ``ADM_TRAP_CELLS``          RO     cells held by the CPU queues
0x0220+4p   ``ADM_PORT_LIMIT[p]``       RW     cells egress port ``p`` may hold (MAC ports)
0x0240+4k   ``ADM_QUEUE[k]``            RW     alpha code and guaranteed cells of queue ``k``
0x0260+4k   ``ADM_DESC_QUEUE[k]``       RW     alpha code and guaranteed copy descriptors of ``k``
0x0280+4p   ``ADM_DESC_PORT_LIMIT[p]``  RW     copy descriptors port ``p`` may hold (CPU last)
0x0300      ``AGE_CTRL``                RW     aging sweeper enable
0x0304      ``AGE_TIME``                RW     age period, 1024 core cycles per unit
0x0308      ``AGE_STATUS``              RO     sweep in progress
0x0310      ``LEARN_NEW`` ..            RO     eight learn and age event counters
            ``AGE_SWEEPS`` (0x032C)
0x0400+16p  ``PORT_CTRL[p]``            RW     port enable, learn enable, station-move trap
0x0404+16p  ``PORT_VLAN[p]``            RW     default VID
0x0408+16p  ``PORT_LEARN_LIMIT[p]``     mixed  learn limit (RW), learned entries (RO)
0x0500+8p   ``ROUTER_MAC_LO[p]``        RW     router MAC of port p, bits 31:0
0x0504+8p   ``ROUTER_MAC_HI[p]``        RW     router MAC of port p, bits 47:32
0x0580      ``L3_CTRL``                 RW     routing enables, trap and miss controls
0x0584      ``ROUTER_IPV4``             RW     the router's IPv4 address
0x0590      ``ROUTER_IPV6_0..3``        RW     the router's IPv6 address (4 words)
0x05A0      ``L3_STATUS``               RO     route and next-hop tables ready
0x0600      ``SCHED_TIMEBASE``          RW     shaper refill period in core cycles
0x0604      ``SCHED_OVERHEAD``          RW     bytes charged per frame: shapers, DWRR
0x0608      ``SCHED_QUANTUM``           RW     DWRR quantum shift
0x0700      ``FLOOD_CTRL``              RW     flood mode, broadcast flooding
0x0704      ``MIRROR_CTRL``             RW     mirror destination port and queue, enable
0x0708      ``MIRROR_INGRESS``          RW     ingress mirroring, one bit per port
0x070C      ``MCAST_STATUS``            RO     group and list tables ready
0x0710      ``MCAST_INFO``              RO     list nodes, nodes per group
0x0740+4p   ``FLOOD_GROUP[p]``          RW     flood group of ingress port p, enable
0x0800      ``TBL_CMD``                 RW     table, operation, go
0x0804      ``TBL_INDEX``               RW     entry index
0x0810      ``TBL_WDATA0..3``           RW     entry or key to write (4 words)
0x0820      ``TBL_RDATA0..3``           RO     entry read (4 words)
0x0830      ``TBL_STATUS``              RO     busy, done, status
0x0834      ``TBL_RESULT_INDEX``        RO     index used or found
0x0900      ``SNAP_CTRL``               mixed  counter snapshot go, clear, busy
0x1200      ``FAST_CTRL``               RW     fast reads: table, index step, last word
0x1204      ``FAST_INDEX``              RW     index of the next fast row read
0x1208      ``FAST_STATUS``             RO     status of the last fast row read
0x1210      ``FAST_RDATA0..3``          RO     row read (word 0 reads the row; 4 words)
0x8000      snapshot window             RO     ``TBL_SNAPSHOT`` counters, 0x8000 - 0xDFFF
0x0A00+4p   ``EDIT_PORT[p]``            RW     packet editor: default VLAN sent untagged
0x0A40      ``EDIT_CTRL``               RW     packet editor: MPLS TTL model of a pop
0x0E00      ``VLAN_CTRL``               RW     802.1Q bridging enable
0x1000      ``HASH_SEED`` ..            RW     flow hash: seed, field select (0x1004),
            ``HASH_CTRL`` (0x1008)             symmetric option
0x1010+4k   ``LAG_MEMBER_DISABLE[k]``   RW     link aggregation: members of group ``k`` out
0x0B00      ``FREEZE`` ..               mixed  counter freeze, histogram bins, capture and
            ``TRACE_TIMEOUT`` (0x0C08)         tracer (observability chapter, "Registers")
0x0F00      ``PARSE_CTRL``              RW     parse-depth policy of routed frames
0x0F04      ``PARSE_DEPTH_COUNT``       RO     frames past the parse depth
0x0F08      ``PARSE_CKSUM_COUNT``       RO     frames with a bad IPv4 header checksum
==========  ==========================  =====  ========================================

``p`` runs from 0 to ``NP`` (the number of MAC ports); block ``NP`` is the CPU port. Edge-switch
maps ``p`` = 0..8 (0x0400-0x048F), Lab-min ``p`` = 0..4 (0x0400-0x044F).

Address ranges of the register blocks added after the first release, each specified in its own
section below (the ternary ACL's in :doc:`units/acl`, "Registers"):

=================  ================================================================
Range              Block
=================  ================================================================
0x0A40 - 0x0A7F    Packet editor, global settings (MPLS TTL model)
0x0E00 - 0x0EFF    802.1Q bridging: VLAN table controls, ingress filtering
0x0F00 - 0x0F7F    Header parser: parse-depth policy and counts (section "Header parser")
0x1000 - 0x10FF    Flow hash, ECMP groups and link aggregation
0x1100 - 0x11FF    Ternary ACL: controls and L4 port range checkers
0x1200 - 0x12FF    Table access, fast path: row reads and an auto-incrementing index (specified
                   below: 0x1200 - 0x121F; the rest of the range unmapped)
0x8000 - 0xFFFF    Read-only window onto the snapshot memories (specified below: the counter
                   snapshot at 0x8000 - 0xDFFF; 0xE000 - 0xFFFF unmapped)
=================  ================================================================

Table codes of ``TBL_CMD`` added with them (``ita_table_e``): 20 ``TBL_VLAN``, 21
``TBL_ACL_RULE``, 22 ``TBL_ACL_COUNTER``, 23 ``TBL_ECMP_GROUP``, 24 ``TBL_ECMP_BUCKET``, 25
``TBL_LAG_GROUP``, 26 ``TBL_LAG_BUCKET``; 27 to 31 are undefined.

Enumeration codes
-----------------

The codes that software reads or writes in counters, records and headers, with the names of
``ita_pkg``; the register header has each as a macro ``ITA_<name>`` (``ITA_DROP_RUNT`` is 2).
Generated from ``sw/ita_regs.rdl``:

.. include:: register_enums.inc

Identification and configuration (0x0000 - 0x00FF)
--------------------------------------------------

All read only; the values are fixed by the configuration.

===============  =======  ====================  ================  ==========
Register         Bits     Field                 Edge-switch       Lab-min
===============  =======  ====================  ================  ==========
``ID``           31:0     value                 0x49544153        0x49544153
``VERSION``      31:16    major                 1                 1
``VERSION``      15:0     minor                 0                 0
``CFG_PORTS``    7:0      ports (MAC ports)     8                 4
``CFG_PORTS``    15:8     queues_per_port       8                 4
``CFG_PORTS``    31:16    core_bits             512               128
``CFG_BUFFER``   31:0     bytes                 1048576           16384
``CFG_MAC``      23:0     entries               16384             64
``CFG_MAC``      31:24    cam_entries           32                4
``CFG_ROUTES``   15:0     ipv4                  4096              32
``CFG_ROUTES``   31:16    ipv6                  1024              8
``CFG_TABLES``   15:0     next_hops             4096              16
``CFG_TABLES``   31:16    groups                1024              8
``CFG_CAPTURE``  31:0     entries               256               16
===============  =======  ====================  ================  ==========

``SCRATCH`` (0x0020), RW, reset 0x00000000: bits 31:0, any value; each byte lane is written
only when its strobe is set.

Interrupts (0x0100 - 0x01FF)
----------------------------

The three registers share one bit layout:

====  ====================  ===================================================================
Bit   Field                 Source (event in the core clock)
====  ====================  ===================================================================
0     tbl_timeout           an indirect table access was not answered within
                            ``TBL_TIMEOUT_CYCLES`` (4096) core cycles
1     insert_fail           the exact-match engine could not place an entry (its
                            ``o_insert_fail`` pulse)
2     ingress_overflow      an ingress drop event with reason ``DROP_INGRESS_OVERFLOW``
3     buffer_exhausted      a join drop event with reason ``DROP_BUFFER_FULL`` or
                            ``DROP_ABORT_EXHAUSTED``
4     snap_done             a counter snapshot completed
5     learn_lost            a learn was lost at the exact-match engine's full learn queue
                            (``LEARN_LOST_QUEUE`` counted it)
6     capture_trigger       the capture trigger frame was recorded
7     capture_done          capture recording stopped (buffer full, or the frames after the
                            trigger recorded in ring mode)
8     trace_done            a packet-trace record was written
10    queue_flush           a queue's stop-and-flush command completed (``FLUSH_STATUS``)
====  ====================  ===================================================================

Bits 31:11 and 9 are reserved (read 0, writes ignored).

``IRQ_RAW`` (0x0108), RO, reset 0
  A bit is set by its source event whether or not it is enabled, and stays set until software
  clears it through ``IRQ_STATUS``.
``IRQ_ENABLE`` (0x0104), RW, reset 0
  1 lets the pending bit drive ``o_irq``.
``IRQ_STATUS`` (0x0100), W1C, reset 0
  Reads ``IRQ_RAW & IRQ_ENABLE``. Writing 1 to a bit (its byte lane strobed) clears that bit of
  ``IRQ_RAW``, enabled or not; writing 0 has no effect. An event in the same cycle as the clear
  leaves the bit set. ``o_irq`` (control clock, level) is high while any bit of
  ``IRQ_STATUS`` is 1; it follows a change four to six control cycles later (register in the
  core clock, two-flop synchronizer).

Global control (0x0200 - 0x02FF)
--------------------------------

``MISS_POLICY`` (0x0200), RW, reset 0
  Bits 1:0 ``policy`` (``ita_miss_policy_e``): 0 trap to the CPU port (``MISS_TRAP``), 1 drop
  (``MISS_DROP``), 2 flood (``MISS_FLOOD``, as ``FLOOD_CTRL`` says), 3 reserved (drops like
  ``MISS_DROP``). The value written is passed to the action resolver unchanged.
Admission (0x0208 - 0x02FC)
  The dynamic per-queue admission of the queue manager; fields, reset values and the rule are
  in :doc:`units/admission`, "Registers" and "Copy descriptors". ``ADM_PORT_LIMIT[p]`` exists
  for ``p < NP``, ``ADM_QUEUE[k]`` and ``ADM_DESC_QUEUE[k]`` for ``k < queues_per_port``,
  ``ADM_DESC_PORT_LIMIT[p]`` for ``p <= NP`` (the CPU port at ``NP``); other addresses of the
  range are unmapped (SLVERR). Reset values admit everything the buffer holds (alpha code 15,
  no minimum, every limit all cells or all copy descriptors).

``FREE_CELLS`` (0x0204), RO, reset: all cells (16384 in Edge-switch, 256 in Lab-min)
  Bits 14:0 ``cells``: the buffer manager's count of cells on the free lists of both banks
  (its ``o_free_cells``), registered in the core clock every cycle, so a read returns the count
  of two to three core cycles before the read is served. It changes under traffic; software
  uses it to watch buffer occupancy, not as an exact figure.

0x020C - 0x02FF are unmapped.

Learning and aging (0x0300 - 0x03FF)
------------------------------------

Served by the register file from the exact-match engine's configuration inputs and counters
(:doc:`units/exact_match`, sections "Hardware learning" and "Aging sweeper").

``AGE_CTRL`` (0x0300), RW, reset 0
  Bit 0 ``enable``: the aging timer runs and requests a sweep every ``AGE_TIME``; 0 holds the
  timer at zero (a sweep in progress completes).
``AGE_TIME`` (0x0304), RW, reset 183105 (0x0002CB41)
  Bits 31:0 ``units``: the age period in units of 1024 core cycles (1.6384 us at 625 MHz);
  the reset value is 300 s; 0 acts as 1.
``AGE_STATUS`` (0x0308), RO, reset 0
  Bit 0 ``busy``: a sweep is in progress.
Event counters (0x0310 - 0x032C), RO, reset 0, 32 bits each, wrapping
  ``LEARN_NEW`` (0x0310) entries created by learning; ``LEARN_MOVES`` (0x0314) station moves
  learned; ``LEARN_FILTERED`` (0x0318) learns discarded by the duplicate filter;
  ``LEARN_LOST_QUEUE`` (0x031C) learns lost at the full learn queue; ``LEARN_LOST_LIMIT``
  (0x0320) learns refused by the port's learn limit; ``LEARN_LOST_FULL`` (0x0324) learns that
  found no room in the table; ``AGE_DELETED`` (0x0328) entries deleted by the aging sweeper;
  ``AGE_SWEEPS`` (0x032C) sweeps completed.

0x030C, 0x0330 - 0x03FF are unmapped.

Per-port configuration (0x0400 - 0x04FF)
----------------------------------------

One block of 16 bytes per port ``p`` (0 to ``NP``, the CPU port last); offset 0xC of each
block is unmapped. The registers drive ``o_port_cfg[p]`` (``ita_port_cfg_t``), which
the indirect table ``TBL_PORT_CFG`` also reads and writes.

``PORT_CTRL[p]`` (0x0400 + 16p), RW

====  ==============  =====  ==================================================
Bit   Field           Reset  Meaning
====  ==============  =====  ==================================================
0     enable          1      ingress and egress of the port enabled
1     learn_enable    0      hardware learning of the port's source addresses
2     move_trap       0      trap a frame whose source address is in the table
                             on another port with ``TRAP_STATION_MOVE``
====  ==============  =====  ==================================================

``PORT_VLAN[p]`` (0x0404 + 16p), RW: bits 11:0 ``default_vid``, reset 1, the VLAN of untagged
frames received on the port.

Routing (0x0500 - 0x05FF)
-------------------------

The routing registers drive the action resolver's routing configuration (``ita_l3_cfg_t`` and
the router MACs; :doc:`units/action_resolver`, "Configuration" and rule 5). Every field resets
to 0, so the block only bridges until software enables routing.

``ROUTER_MAC_LO[p]`` (0x0500 + 8p), RW, reset 0: bits 31:0 of port ``p``'s router MAC (``p``
from 0 to ``NP``, the CPU port last; Edge-switch 0x0500-0x0547, Lab-min 0x0500-0x0527).
``ROUTER_MAC_HI[p]`` (0x0504 + 8p), RW, reset 0: bits 15:0 are bits 47:32 of the router MAC.
A frame received on port ``p`` whose destination MAC equals it is a routing candidate; the
packet editor writes the egress port's router MAC as a routed frame's source MAC.

``L3_CTRL`` (0x0580), RW, reset 0

====  ====================  =============================================================
Bit   Field                 Meaning
====  ====================  =============================================================
0     v4_enable             route IPv4 frames sent to a router MAC
1     v6_enable             route IPv6 frames sent to a router MAC
2     trap_ipv4_options     trap routed IPv4 frames with options (``TRAP_IP_OPTIONS``)
3     trap_router_ipv4      trap routed frames to ``ROUTER_IPV4`` (``TRAP_ROUTER_IP``)
4     trap_router_ipv6      trap routed frames to ``ROUTER_IPV6`` (``TRAP_ROUTER_IP``)
5     miss_trap             a route miss traps (``TRAP_NO_ROUTE``); 0 drops
                            (``DROP_NO_ROUTE``)
====  ====================  =============================================================

``ROUTER_IPV4`` (0x0584), RW, reset 0: the router's IPv4 address (bit 31 the first address
bit). ``ROUTER_IPV6_i`` (0x0590 + 4i, ``i`` 0 to 3), RW, reset 0: word ``i`` holds bits
``32i + 31 : 32i`` of the router's IPv6 address (``ROUTER_IPV6_3`` bits 127:96, the first
address bits).

``L3_STATUS`` (0x05A0), RO: bit 0 the IPv4 route table, bit 1 the IPv6 route table, bit 2 the
next-hop table has finished its clear sweep after reset (:doc:`units/prefix_match`, "Node
clearing"). Software waits for all three before its first route or next-hop access.

The other addresses of 0x0500 - 0x05FF are unmapped.

Queue stop and flush (0x0D00 - 0x0DFF)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``QUEUE_STOP[n]`` (0x0D00 + 4n, n = 0 to 2), RW, reset 0: bit ``b`` stops queue ``32n + b``
(queue index ``port * queues_per_port + queue``, the CPU port's queues last; bits past the
configuration's queues are storage only). A stopped queue shows empty to the egress scheduler
and is no longer dequeued; enqueues continue. ``FLUSH_CTRL`` (0x0D10): ``queue`` (bits 6:0, RW)
and ``go`` (bit 31, write 1 to start, reads 0; a go while a flush runs is ignored).
``FLUSH_STATUS`` (0x0D14), RO: ``busy`` (bit 0), ``done`` (bit 1, the last command completed;
cleared by the next go), ``refused`` (bit 2, the queue was not stopped), ``packets`` (bits
31:16, entries released by the last command). Completion sets ``IRQ_RAW.queue_flush``. The
command and the queue-pointer writes are specified in :doc:`units/queue_manager`, "Stop and
flush" and "Table access". The other addresses of 0x0D00 - 0x0DFF are unmapped.

Route and next-hop tables
~~~~~~~~~~~~~~~~~~~~~~~~~

``TBL_ROUTE_V4`` (10) and ``TBL_ROUTE_V6`` (11): the layout, operations and status codes are
in :doc:`units/prefix_match`, "Table access"; ``TBL_NEXTHOP`` (12): in
:doc:`units/action_resolver`, "Next-hop table".

``PORT_LEARN_LIMIT[p]`` (0x0408 + 16p): bits 15:0 ``limit`` RW, reset 0xFFFF: learning adds no
entry of port ``p`` (new or moved onto it) while the port holds ``limit`` or more valid
non-static entries; bits 31:16 ``learned`` RO, reset 0: the number of valid non-static
entries of port ``p`` in the MAC table (the exact-match engine's count). A write changes only
``limit``.

Egress scheduler (0x0600 - 0x06FF)
----------------------------------

Held by the control unit in the core clock and sent to the egress dispatcher as
``ita_sched_cfg_t``; byte strobes honoured; bits not listed read 0. The algorithm, the rate
formula and the per-queue, per-port and per-group settings (indirect table ``TBL_SCHED``) are
in :doc:`units/egress_scheduler`.

* ``SCHED_TIMEBASE`` (0x0600), RW: bits 9:0 ``period``, reset 128: core cycles between two
  refills of every token bucket; values below 8 act as 8.
* ``SCHED_OVERHEAD`` (0x0604), RW: bits 7:0 ``shaper``, reset 24: bytes added to the dequeued
  frame's length for the token buckets (FCS, preamble, inter-frame gap); bits 15:8 ``dwrr``,
  reset 0: bytes added for the DWRR deficits.
* ``SCHED_QUANTUM`` (0x0608), RW: bits 2:0 ``shift``, reset 6: a DWRR queue's quantum is
  ``max(weight, 1) << shift`` bytes.

Multicast, flooding and mirroring (0x0700 - 0x07FF)
---------------------------------------------------

Held by the control unit in the core clock and sent to the action resolver and the multicast
replicator as ``ita_mcast_cfg_t`` (:doc:`units/action_resolver`, rules 6 and 10;
:doc:`units/multicast_replicator`); byte strobes honoured; bits not listed read 0; every RW
field resets to 0. Addresses 0x0700 - 0x07FF not listed are unmapped (SLVERR).

* ``FLOOD_CTRL`` (0x0700), RW: bits 1:0 ``mode`` (``ita_flood_mode_e``): 0 ``FLOOD_ALL``,
  every enabled MAC port but the ingress port; 1 ``FLOOD_PORT``, the ingress port's
  ``FLOOD_GROUP`` when enabled, else as 0; 2 ``FLOOD_VLAN``, the VLAN table's member set of
  the frame's VLAN (``TBL_VLAN``), every enabled member but the ingress port; 3 as 0.
  Bit 4 ``bcast_flood``: a frame to the broadcast address that misses the MAC table floods
  whatever the miss policy (0: it follows ``MISS_POLICY``).
* ``MIRROR_CTRL`` (0x0704), RW: bits 3:0 ``port`` (the mirror destination, a MAC port or the
  CPU port ``NP``), bits 6:4 ``queue`` (its queue; the low bits are used when
  ``queues_per_port`` is below 8), bit 8 ``enable``.
* ``MIRROR_INGRESS`` (0x0708), RW: bit ``p`` (0 to ``NP``) mirrors the frames received on port
  ``p`` that are forwarded.
* ``MCAST_STATUS`` (0x070C), RO: bit 0 ``ready``, the clear sweep of the group and list tables
  after reset has finished. Software waits for ``MCAST_STATUS.ready`` before its first
  ``TBL_MCAST`` or ``TBL_MCAST_LIST`` access: the sweep (9,216 cycles in Edge-switch) outlasts
  the table timeout, and an access during it ends ``TBL_ERR_TIMEOUT``.
* ``MCAST_INFO`` (0x0710), RO: bits 15:0 ``list_nodes`` (``NL``: 9,216 in Edge-switch, 64 in
  Lab-min), bits 19:16 ``max_nodes`` (nodes per group, ``NA``: 9 and 5).
* ``FLOOD_GROUP[p]`` (0x0740 + 4p, ``p`` = 0 to ``NP``), RW: bits 9:0 ``group``, bit 16
  ``enable``.

Indirect table access (0x0800 - 0x08FF)
---------------------------------------

``TBL_CMD`` (0x0800), RW, reset 0

=======  ==========  =====  ============================================================
Bits     Field       Type   Meaning
=======  ==========  =====  ============================================================
4:0      table_id    RW     table (``ita_table_e``)
10:8     op          RW     operation (``ita_tbl_op_e``): 0 read, 1 write, 2 insert,
                            3 delete, 4 search
31       go          WO1    start an access (byte lane 3 strobed); reads 0
=======  ==========  =====  ============================================================

A write with go set starts one access with the table and operation of the same write (merged
with the register under the strobes), ``TBL_INDEX`` and ``TBL_WDATA0..3``. The write is
answered on the AXI bus only when the access has completed: OKAY when the status is
``TBL_OK``, ``TBL_ERR_MISS`` or ``TBL_ERR_FULL`` (software reads ``TBL_STATUS``), SLVERR on
``TBL_ERR_TIMEOUT``, ``TBL_ERR_RANGE``, ``TBL_ERR_OP``, ``TBL_ERR_BUSY`` or an undefined
status. A write with go
set while an access is busy is ignored as a whole (the table and op fields keep their values)
and answered SLVERR; since the write that started the running access is itself answered only
at its completion, this happens only after that write was answered by the control side's
timeout. Undefined table codes (27 to 31) and operation codes (5 to 7) end at once with
``TBL_ERR_OP`` (code 5, ``TBL_OP_ABORT``, is used by the control unit itself on the table-access
bus and is not a software operation). After a ``TBL_ERR_TIMEOUT`` the owner of that table may
still be working on the access: the next access to a table of the same owner (a retry
included) waits until the owner has answered the timed-out one, whose answer is discarded,
and then runs; it still ends within its own timeout, counted from its go, with
``TBL_ERR_TIMEOUT`` if the owner has not answered by then. Accesses to the tables of other
owners run at once. Every owner but the prefix-match engine (``TBL_ROUTE_V4``,
``TBL_ROUTE_V6``) aborts: it drops the timed-out access where it waits and answers within a
few cycles, so its next access does not wait; a timed-out write to such a table either took
effect before the timeout or not at all (software reads the entry back), and a timed-out
``TBL_MAC`` insert either placed its entry or left it out (the moves of its search keep every
other entry). The owners and their tables are listed in the control unit chapter, "Request
tracking per owner".

``TBL_INDEX`` (0x0804), RW, reset 0: bits 23:0 ``index``, table-specific (see below).

``TBL_WDATA0..3`` (0x0810, 0x0814, 0x0818, 0x081C), RW, reset 0: the 128-bit entry or key;
``TBL_WDATA0`` holds bits 31:0, ``TBL_WDATA3`` bits 127:96. They keep their values between
accesses.

``TBL_RDATA0..3`` (0x0820 - 0x082C), RO, reset 0: the 128-bit data answered by the last
access (same word order); zero after a timeout.

``TBL_STATUS`` (0x0830), RO, reset 0

====  ======  ===================================================================
Bits  Field   Meaning
====  ======  ===================================================================
0     busy    an access is in progress (from the go until its write response
              leaves the core side)
1     done    an access has completed since the last go
4:2   status  ``ita_tbl_status_e`` of the last access: 0 ``TBL_OK``, 1 ``TBL_ERR_RANGE``,
              2 ``TBL_ERR_FULL``, 3 ``TBL_ERR_MISS``, 4 ``TBL_ERR_OP``,
              5 ``TBL_ERR_TIMEOUT``, 6 ``TBL_ERR_BUSY`` (a snapshot read while a
              snapshot is being taken; answered SLVERR)
====  ======  ===================================================================

``TBL_RESULT_INDEX`` (0x0834), RO, reset 0: bits 23:0, the index answered by the last access
(the entry an insert used or a search found; for a local table the request's index; zero after
a timeout).

Counter snapshot (0x0900 - 0x09FF)
----------------------------------

``SNAP_CTRL`` (0x0900)

====  ======  =====  =====  ==================================================================
Bit   Field   Type   Reset  Meaning
====  ======  =====  =====  ==================================================================
0     go      WO1    0      take a snapshot of every counter and histogram bin; refused
                            while busy (the snapshot is not restarted and the write
                            answers SLVERR); reads 0
1     clear   RW     0      the snapshot restarts the live counters from zero at the
                            snapshot point (sampled with go; a write of go and clear together
                            uses the new clear)
8     busy    RO     0      a snapshot is being copied; clears when the copy completes (and
                            ``IRQ_RAW.snap_done`` sets)
====  ======  =====  =====  ==================================================================

Table access, fast path (0x1200 - 0x12FF)
-----------------------------------------

Reads of whole table rows without ``TBL_CMD``, for software that reads many entries: a read of
``FAST_RDATA0`` reads one row through the table-access engine and answers its first word, the
other words come from the same row, and the index advances by itself. Every access here is a
plain register access (no held response), so several may be in flight.

``FAST_CTRL`` (0x1200), RW, reset 0x03020008

======  =========  ======  ============================================================
Bits    Field      Reset   Meaning
======  =========  ======  ============================================================
4:0     table_id   8       table that ``FAST_RDATA0`` reads (``ita_table_e``, operation
                           ``READ``); an undefined code, a table whose owner is absent, or
                           ``TBL_PORT_CFG`` is answered ``TBL_ERR_OP`` without an access
23:16   step       2       added to ``FAST_INDEX`` after a read of word ``last_word``
25:24   last_word  3       the ``FAST_RDATA`` word whose read advances the index
======  =========  ======  ============================================================

The reset value reads the counter rows: ``TBL_COUNTER``, two counters per row, the index
advancing by 2 after the fourth word.

``FAST_INDEX`` (0x1204), RW, reset 0: bits 23:0 the index (the table's layout) of the row that
the next read of ``FAST_RDATA0`` reads; the block adds ``FAST_CTRL.step`` after each read of
word ``FAST_CTRL.last_word`` (whatever that read answered), modulo 2^24. A write sets it.

``FAST_STATUS`` (0x1208), RO, reset 0: bits 4:2 the ``ita_tbl_status_e`` of the last row read
of the fast path or the snapshot window (codes as in ``TBL_STATUS``).

``FAST_RDATA0..3`` (0x1210 - 0x121C), RO, reset 0

* A read of ``FAST_RDATA0`` reads the row at ``FAST_INDEX`` of table ``FAST_CTRL.table_id``,
  as a ``TBL_CMD`` ``READ`` would (the owner's latency, the table-access timeout of 4,096 core
  cycles, one request outstanding), and answers bits 31:0 of its data: OKAY when the status
  is ``TBL_OK``, ``TBL_ERR_MISS`` or ``TBL_ERR_FULL``, else SLVERR with zero data. If a
  ``TBL_CMD`` access is running, the row read starts when it has ended. It does not change
  ``TBL_STATUS``, ``TBL_RDATA0..3`` or ``TBL_RESULT_INDEX``.
* A read of ``FAST_RDATA1..3`` answers bits ``32n+31:32n`` of the row last read (by
  ``FAST_RDATA0`` or the snapshot window; zero after a read that did not end ``TBL_OK``)
  without an access, OKAY.
* Writes are ignored (OKAY).

For ``TBL_COUNTER`` a row is both counters of an even index: words 0 and 1 the frame counter,
words 2 and 3 the byte counter ("Table data layouts"). Reading every counter of port ``p``:
write ``FAST_INDEX`` = ``8p``, then read ``FAST_RDATA0..3`` three times (the index advances to
``8p + 2``, ``8p + 4``, ``8p + 6``).

Snapshot window (0x8000 - 0xDFFF)
---------------------------------

A read-only view of the last counter snapshot: counter ``i`` of ``TBL_SNAPSHOT`` (``i`` <
0xC00, the index layout of "Table data layouts") at byte address ``0x8000 + 8i``, bits 31:0
first, bits 63:32 at ``0x8004 + 8i``. The window is valid from the completion of a snapshot
(``SNAP_CTRL.busy`` low) until the next go: a read while a snapshot is being copied answers
SLVERR (``TBL_ERR_BUSY`` in ``FAST_STATUS``), a read before the first snapshot since the core
reset reads zero, a read of an index that is not a counter (``TBL_ERR_RANGE``) answers SLVERR
with zero data, and a write answers SLVERR. A read reads the 16-byte row of its counter pair
(the even index and the one after it) once and answers the other three words of the row from
the same read, until a snapshot go; it changes ``FAST_RDATA0..3`` (the row) and
``FAST_STATUS``, not ``FAST_INDEX``. 0xE000 - 0xFFFF is unmapped (SLVERR); the histogram
snapshot is read through ``TBL_HIST`` (``FAST_CTRL.table_id`` = 19, step 1, last word 3).

Packet editor (0x0A00 - 0x0AFF)
-------------------------------

``EDIT_PORT[p]`` (0x0A00 + 4p, ``p`` from 0 to ``NP``, the CPU port last; Edge-switch
0x0A00-0x0A20, Lab-min 0x0A00-0x0A10), RW, reset 0:

====  =================  =================================================================
Bit   Field              Meaning
====  =================  =================================================================
0     untag_default      send the port's default VLAN (``PORT_VLAN[p].default_vid``)
                         untagged: the outer tag of a frame leaving the port is removed when
                         its VID equals the default VID (after the next hop's VLAN
                         operation, unless that was a pop)
====  =================  =================================================================

``EDIT_CTRL`` (0x0A40), RW, reset 0:

====  =================  =================================================================
Bit   Field              Meaning
====  =================  =================================================================
0     mpls_ttl_uniform   TTL model of an MPLS pop (RFC 3443): 0 pipe (the popped label's
                         TTL is discarded, the IP TTL decremented as on any routed copy),
                         1 uniform (the popped label's TTL, decremented, goes into the
                         label or the IP header below it, the IPv4 checksum updated)
====  =================  =================================================================

The edits of a routed or replicated copy are fields of its next-hop entry (``TBL_NEXTHOP``,
:doc:`units/packet_editor`, "Edit index and next-hop entry"). The other addresses of
0x0A00 - 0x0AFF are unmapped.

Header parser (0x0F00 - 0x0F7F)
-------------------------------

A frame past the parse depth (a third VLAN tag, MPLS label or IPv6 extension header, or a
header past the 128-byte window; ``depth_exceeded`` of the parse result) is not malformed: it
is bridged on its L2 header. ``PARSE_CTRL`` decides one for the router (addressed to its
ingress port's router MAC with ``L3_CTRL.v4_enable`` or ``v6_enable`` set;
:doc:`units/action_resolver`, rules 3 and 5). The counts are of parse results as the action
resolver takes them, bridged or routed, one per frame.

=====================  ======  =====  =====  ====================================================
Register               Bits    Type   Reset  Meaning
=====================  ======  =====  =====  ====================================================
``PARSE_CTRL``         0       RW     0      ``depth_drop``: 1 drops such a frame
(0x0F00)                                     (``DROP_PARSE_DEPTH``), 0 traps it to the CPU port
                                             (``TRAP_PARSE_DEPTH``); byte lane 0
``PARSE_DEPTH_COUNT``  31:0    RO     0      parse results with ``depth_exceeded`` since the core
(0x0F04)                                     reset; wraps
``PARSE_CKSUM_COUNT``  31:0    RO     0      parse results with ``ipv4_cksum_bad`` since the
(0x0F08)                                     core reset; wraps. A routed one is dropped
                                             (``DROP_IPV4_CHECKSUM``), a bridged one forwarded
=====================  ======  =====  =====  ====================================================

The other addresses of 0x0F00 - 0x0F7F are unmapped.

802.1Q bridging (0x0E00 - 0x0EFF)
---------------------------------

``VLAN_CTRL`` (0x0E00), RW, reset 0:

====  =======  ========================================================================
Bit   Field    Meaning
====  =======  ========================================================================
0     enable   802.1Q bridging for frames accepted from then on: ingress filtering by
               the VLAN table's member sets (``DROP_VLAN_FILTER``), per-VLAN learning,
               flooding inside the VLAN's members, and egress tagging of bridged copies
               by the VLAN table's untagged sets
====  =======  ========================================================================

The VLAN table is ``TBL_VLAN`` (20): layout, operations and status codes in
:doc:`units/action_resolver`, "802.1Q bridging". The other addresses of 0x0E00 - 0x0EFF are
unmapped.

Flow hash (0x1000 - 0x10FF)
---------------------------

``HASH_SEED`` (0x1000, reset 0), ``HASH_FIELDS`` (0x1004, bits 7:0, reset 0xFF) and
``HASH_CTRL`` (0x1008, bit 0 ``symmetric``, reset 0), all RW with byte strobes: the flow hash's
starting value, field select and symmetric option, taken for frames accepted from then on
(:doc:`units/load_balancing`, "Flow hash" and "Registers"). The ECMP tables are
``TBL_ECMP_GROUP`` (23) and ``TBL_ECMP_BUCKET`` (24): layouts and operations in
:doc:`units/load_balancing`, "ECMP". ``LAG_MEMBER_DISABLE[k]`` (0x1010 + 4k, ``k`` below
``CFG.lag_groups``: 0x1010 - 0x102C at Edge-switch, 0x1010 - 0x1014 at Lab-min; bits
``[lag_members-1:0]``, RW, reset 0) takes member ``m`` of link-aggregation group ``k`` out of
the member choice; the groups' tables are ``TBL_LAG_GROUP`` (25) and ``TBL_LAG_BUCKET`` (26):
layouts and operations in :doc:`units/load_balancing`, "Link aggregation". The other addresses
of 0x1000 - 0x10FF are unmapped.

Table data layouts
------------------

``index``, ``wdata`` and ``rdata`` below are ``TBL_INDEX``, ``TBL_WDATA0..3`` and
``TBL_RDATA0..3``. Bits not listed are zero in ``rdata`` and ignored in ``wdata``.

Tables that stay read-only, and why: ``TBL_CAPTURE`` and ``TBL_TRACE`` hold records of what
the block saw and decided, written by the capture and the tracer alone (``CAP_CTRL`` and the
tracer's controls restart them); ``TBL_SNAPSHOT`` is the copy of the live counters at the
snapshot point, which a write would falsify, and so are the histogram's snapshot bins. The live
counters (``TBL_COUNTER``), the live histogram bins (``TBL_HIST``) and the watermarks
(``TBL_WATERMARK``) are written by index while traffic runs (:doc:`units/statistics` and
:doc:`units/observability`, "Queue watermarks" and "Latency histogram"). The free list's
entries and status words (``TBL_FREE_LIST``) stay read-only (the list's order and counts are
the hardware's): a leaked cell goes back onto its list by the return word, a ``WRITE`` of
index ``NUM_CELLS + 3`` that refuses a cell already free with ``TBL_ERR_FULL``
(:doc:`units/buffer_manager`, "Returning a cell to its free list"). A stopped queue's packet,
byte and cell counts are written through its ``TBL_QUEUE`` view, ``TBL_ERR_BUSY`` when the
queue is not stopped or is being flushed (:doc:`units/queue_manager`, "Table access").

``TBL_PORT_CFG`` (0), answered by the control unit
  ``READ`` and ``WRITE``; ``index`` = port (0 to ``NP``, else ``TBL_ERR_RANGE``); other
  operations ``TBL_ERR_OP``. Data bits 30:0 are one ``ita_port_cfg_t``: bits 30:15
  ``learn_limit``, bit 14 ``move_trap``, bit 13 ``enable``, bits 12:1 ``default_vid``, bit 0
  ``learn_enable`` (the same state as ``PORT_CTRL[p]``, ``PORT_VLAN[p]`` and
  ``PORT_LEARN_LIMIT[p]`` bits 15:0).

``TBL_MAC`` (1) and ``TBL_MAC_HIT`` (2), answered by the exact-match engine
  As fixed in :doc:`interfaces`: data bits 77:0 are one ``ita_mac_entry_t`` (bit 77 mirror,
  76:67 group, 66 mcast, 65 valid, 64 static, 63:52 VID, 51:4 MAC, 3:0 port; ``READ``,
  ``SEARCH`` and ``INSERT`` answers carry all of them); ``INSERT`` answers the index used
  (``TBL_ERR_FULL`` when neither bucket nor the CAM has room; an entry with the same key is
  updated in place), ``DELETE`` and ``SEARCH`` take the key in the same bit positions and
  answer the index; ``READ``/``WRITE`` take an index: bucket entries
  ``{sub_table, bucket, way}`` from 0 to ``mac_entries - 1``, then the CAM entries.
  ``TBL_MAC_HIT``: the same index, ``rdata[0]`` the hit bit (a read clears it).

``TBL_COUNTER`` (8, live) and ``TBL_SNAPSHOT`` (9, last snapshot), answered by the counter engine
  ``READ``, and ``WRITE`` of ``TBL_COUNTER`` (else ``TBL_ERR_OP``): a write of an even index
  sets the row (``wdata[63:0]`` the frame counter, ``wdata[127:64]`` the byte counter), one of
  an odd index the byte counter alone (``wdata[63:0]``); the counter becomes the written value
  plus the increments of the write's cycle and every later one, and the answer's ``rdata`` is
  the counter as a read right after that cycle returns it (:doc:`units/statistics`, "Table
  writes"). ``rdata[63:0]`` one 64-bit counter, counting from zero
  after reset and wrapping modulo 2^64; for a frame counter (an even index: ``k`` = 0, 2, 4 of
  a port or queue, ``k`` = 0 of a drop reason) ``rdata[127:64]`` is the byte counter of the
  same row (index + 1), so one read returns the whole row; for a byte counter ``rdata[127:64]``
  is zero. ``TBL_RESULT_INDEX`` echoes the index. Index layout:

  ==========================  ==========================================================
  Index                       Counter
  ==========================  ==========================================================
  ``p * 8 + k``               port ``p`` (0 to ``NP``): k = 0 received frames, 1 received
                              bytes, 2 transmitted frames, 3 transmitted bytes, 4 dropped
                              frames, 5 dropped bytes (every drop of a frame received on
                              the port, before the bus or at the join); a pipeline
                              injection (bypass 0) counts its received frames and ingress
                              drops under the CPU port and its drops at the join under its
                              ``src_port``
  ``0x400 + qid * 8 + k``     queue ``qid`` (0 to ``(NP + 1) * queues_per_port - 1``):
                              k = 0 enqueued frames, 1 enqueued bytes, 2 dequeued frames,
                              3 dequeued bytes, 4 dropped frames, 5 dropped bytes (drops of
                              a frame whose decision named the queue, the buffer's aborts
                              (``DROP_BUFFER_FULL``, ``DROP_ABORT_EXHAUSTED``) included)
  ``0x800 + reason * 2 + k``  drop reason ``reason`` (0 to 31, ``ita_drop_reason_e``):
                              k = 0 frames, 1 bytes
  ==========================  ==========================================================

  ``TBL_ERR_RANGE`` for ``k`` = 6 or 7, a port or queue past the configuration's last, index
  bits 9:6 non-zero in the reason region, index 0xC00 - 0xFFF, or any of bits 23:12 set.
  ``TBL_SNAPSHOT`` reads zero until the first snapshot has completed; a read while a snapshot
  is being copied (``SNAP_CTRL.busy``) answers ``TBL_ERR_BUSY`` and SLVERR. Bytes are frame bytes as on the stream (no FCS, no CPU header).

Other tables
  The layouts of ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``, ``TBL_FREE_LIST``, ``TBL_QUEUE``,
  ``TBL_DESC``, ``TBL_ROUTE_V4``, ``TBL_ROUTE_V6``, ``TBL_NEXTHOP``, ``TBL_MCAST``,
  ``TBL_MCAST_LIST``, ``TBL_CAPTURE``, ``TBL_TRACE``, ``TBL_WATERMARK``, ``TBL_HIST``,
  ``TBL_SCHED``, ``TBL_VLAN``, ``TBL_ACL_RULE`` and ``TBL_ACL_COUNTER`` are given in the
  chapter of the unit that owns the table.
  Table codes 23 to 26 are the ECMP and link-aggregation tables (``TBL_ECMP_GROUP``,
  ``TBL_ECMP_BUCKET``, ``TBL_LAG_GROUP``, ``TBL_LAG_BUCKET``, :doc:`units/load_balancing`).
  An access to an undefined table code (27 to 31), with an undefined operation code (5 to 7),
  or to a table whose unit is not in the design ends at once with ``TBL_ERR_OP`` and SLVERR (the control
  unit answers it; no owner is waited for). An owner that does not answer within
  ``TBL_TIMEOUT_CYCLES`` (4,096 core cycles) ends the access with ``TBL_ERR_TIMEOUT`` and
  SLVERR; an answer after that is ignored, also when the next access has started (every
  request carries a tag that its response must return).

The entry layout of every table (the ``wdata`` and ``rdata`` words; for ``TBL_QUEUE`` the state
and the pointer view, for ``TBL_DESC`` a packet entry and a copy descriptor, for
``TBL_CAPTURE`` a header chunk and the metadata, for ``TBL_FREE_LIST`` an entry and a status
word) is also part of the SystemRDL description (``addrmap ita_tables``): the generated table
"Table data layouts" at the end of this chapter and the ``ITA_TABLES__*`` macros of
``sw/ita_regs.h`` come from it. The owners' chapters keep the index layouts, the operations
and the status codes. Layouts of 128-bit words (the pointer view, ``TBL_DESC``,
``TBL_TRACE``) are registers of 128 bits there: their macros give each field's position and
width (``_bp``, ``_bw``); a mask (``_bm``) past bit 63 is not a valid C constant and is not
used.

Software header and driver
--------------------------

``sw/ita_regs.h`` is generated from ``sw/ita_regs.rdl`` by ``make -C sw regs``, which runs
``sw/ita_reg_gen.py``: it elaborates the description with the SystemRDL compiler
(``systemrdl-compiler`` from PyPI) once per configuration and exports the header with the
PeakRDL-cheader exporter (hierarchical type names, the Edge-switch port count): a packed
``ita_regs_t`` layout whose member offsets are the register addresses, and ``_bm``, ``_bp``,
``_bw`` and ``_reset`` macros for every field. The same RDL describes Lab-min with
``-P NUM_PORTS=4`` and the Lab-min configuration values; only the size of the ``PORT`` array
and the reset values of the configuration registers differ, so one header serves both (the
driver reads ``CFG_PORTS``). The header also holds the table data layouts of
``addrmap ita_tables`` (``ITA_TABLES__<table>__W<n>__<field>_bm``, ``_bp``, ``_bw``: word
``n`` of the entry), exported by the same exporter and inserted before the header's closing
lines. ``sw/ita_driver.c`` uses it for register access through caller supplied accessors (a read,
a write and, optionally, ``read_many``: several reads issued back to back, answered in order),
the table access, interrupts (bits from the ``IRQ_STATUS`` fields), the free-cell count, and
every table entry it packs or unpacks: MAC entries with their destination actions, queue
state, scheduler entries, routes, next hops, multicast groups and list nodes, counters,
watermarks, histogram bins, capture records and trace records (``ITA_TABLES__MAC``,
``__QUEUE``, ``__SCHED``, ``__ROUTE_V4``, ``__NEXTHOP``, ``__MCAST``, ``__MCAST_LIST``,
``__COUNTER``, ``__WATERMARK``, ``__HIST``, ``__CAPTURE``, ``__TRACE``); the index layouts
(counter, scheduler, watermark, histogram, capture and trace indices) are written in the
driver as the owners' chapters give them. ``make -C sw check`` builds it with ``gcc -Wall -Wextra -Werror
-std=c11``; the top-level testbench compiles the same file as C++.

Return codes name the outcome: ``ITA_OK``, ``ITA_ERR_BUS`` (a plain access answered SLVERR),
``ITA_ERR_ID``, ``ITA_ERR_REFUSED`` (a queue flush of a queue not stopped), ``ITA_ERR_BUSY``,
``ITA_ERR_ARG``, and for a table access one code per table status: ``ITA_ERR_TBL_BASE -
status`` (``ITA_ERR_TBL_RANGE`` -11, ``ITA_ERR_TBL_FULL`` -12, ``ITA_ERR_TBL_MISS`` -13,
``ITA_ERR_TBL_OP`` -14, ``ITA_ERR_TBL_TIMEOUT`` -15, the access answered SLVERR after the
owner's timeout, ``ITA_ERR_TBL_BUSY`` -16, ``ITA_ERR_TBL_UNDEFINED`` -17);
``ita_strerror`` gives each its name, which the scenario loader of ``make sim SCENARIO=``
prints with a failing call. ``ita_counter_read`` reads one counter through ``TBL_CMD``;
``ita_counter_read_fast`` reads a range of counters through the fast path (the snapshot
window for the last snapshot, ``FAST_RDATA`` rows for the live counters), with
``read_many`` where the accessors provide it.

The same script writes the field tables below (PeakRDL has no reStructuredText exporter, so the
script walks the compiled description itself) and ``dv/tests/cases/ita_reg_table.svh``: one
record per register of each configuration (address, reset value, and masks of the read-only,
read/write, write-1-to-clear, write-1-to-act and hardware-updated bits), from which the
top-level register test takes what it checks. ``make -C sw regs-check`` regenerates the three
files in memory and fails when a committed one differs.

Generated register tables
-------------------------

Access: RO read only, RW read/write, W1C write 1 to clear, WO1 write 1 to act (reads 0).

.. include:: register_map.inc
