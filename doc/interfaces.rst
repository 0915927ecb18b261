Interfaces between units
========================

This chapter fixes every interface between the units of Itasca-ESW cycle by cycle: the signal
names, the records of ``ita_pkg`` they carry, and which side may stall which. Every unit module
takes the configuration record as ``parameter ita_pkg::ita_cfg_t CFG``. Throughout, ``NP`` is
``CFG.num_ports``, ``NA = NP + 1`` counts the MAC ports and the CPU port (index ``NP``), ``CW``
is ``ita_core_bits(CFG)`` and ``NL`` is ``ita_num_lanes(CFG)``. Byte ``i`` of any word is bits
``8*i+7 : 8*i`` (AXI4-Stream byte order); the first frame byte is the destination MAC's most
significant byte.

Handshake conventions
---------------------

``valid/ready``
  AXI4-Stream rules: a transfer happens in a cycle where both are high; once valid is high it
  stays high, with its payload stable, until the transfer; valid never depends combinationally
  on ready. Where a ready is registered (skid buffer) the text says so.

``valid only``
  A fixed-latency pipeline that never stalls. The consumer must take every beat; the producer
  may only issue when the consumer has reserved room, which is arranged with a credit counter
  upstream (stated per interface).

``pulse``
  A one-cycle event; at most one per cycle per port.

Every valid/ready and valid-only interface carries concurrent assertions in the producer or
consumer: payload stable while stalled, valid held until ready, no beat when no credit.

Frames on the MAC-client streams
--------------------------------

Frames on the AXI4-Stream MAC-client interfaces do **not** carry the FCS: the MAC model strips
and checks it on receive (reporting a bad FCS with ``tuser`` on the last beat) and appends it on
transmit. A 64-byte frame on the wire is therefore 60 bytes on the stream (8 beats, the last
with ``tkeep = 8'h0F``), 8 lanes of the core bus (one 512-bit word in Edge-switch, 4 words of
128 bits in Lab-min), and one 64-byte cell. The stream length limits are ``FRAME_MIN_BYTES = 60``
and ``FRAME_MAX_BYTES = 1522`` (a 1500-byte payload with two VLAN tags). ``tkeep`` is all ones
on every beat but the last, and contiguous from byte 0 on the last; any other ``tkeep`` is a
protocol violation checked by an assertion and handled as an errored frame.

On the CPU streams every frame is preceded by an 8-byte header beat (byte 0 in bits 7:0):
``ita_inject_hdr_t`` on inject, ``ita_trap_hdr_t`` on trap. Frame lengths in the core never
include it.

==========  ===============  ==================================================================
Bits        Field            Inject header (``ita_inject_hdr_t``)
==========  ===============  ==================================================================
``3:0``     ``dst_port``     destination port of a bypassed frame
``6:4``     ``queue_id``     its queue
``7``       ``bypass``       1: straight to ``dst_port``, ``queue_id``, no lookup; 0: a
                             pipeline frame
``11:8``    ``src_port``     the ingress port of a pipeline frame; a value past the CPU port:
                             see :doc:`units/ingress_aggregator`, "CPU inject port"
``12``      ``trace``        trace the frame (:doc:`units/observability`)
``63:13``                    zero
==========  ===============  ==================================================================

==========  ===============  ==================================================================
Bits        Field            Trap header (``ita_trap_hdr_t``); bits not listed are zero
==========  ===============  ==================================================================
``3:0``     ``src_port``     the frame's ingress port
``12:8``    ``trap_reason``  ``ita_trap_reason_e`` (:doc:`registers`, "Enumeration codes")
``13``      ``mirror``       a mirror copy (the frame was also forwarded)
``14``      ``trace``        a traced frame
``26:16``   ``frame_len``    bytes after the header
``55:32``   ``timestamp``    the copy's enqueue time in core cycles, modulo 2^24
==========  ===============  ==================================================================

``TVALID`` may be low between the beats of an inject frame; after a reset released inside a
frame the inject stream finds the next frame start as the MAC ports do
(:doc:`units/ingress_aggregator`, "Reset released inside a frame"), so the CPU side sends the
rest of a frame that a reset cut without gaps (that chapter's "Limits").

Clocks and resets
-----------------

=====================  =============  ===========================================
Clock                  Frequency      Domain
=====================  =============  ===========================================
``i_port_clk[p]``      390.625 MHz    MAC port ``p`` (ingress and egress), ``p < NP``
``i_cpu_clk``          390.625 MHz    CPU inject and trap streams
``i_core_clk``         625 MHz        everything between the FIFOs
``i_ctrl_clk``         200 MHz        AXI4-Lite slave and the interrupt output
=====================  =============  ===========================================

Each clock has an active-low reset input (``i_port_rst_n[p]``, ``i_cpu_rst_n``,
``i_core_rst_n``, ``i_ctrl_rst_n``) that may assert asynchronously; the top level passes each
through ``ita_reset_sync`` in its own domain, and every unit sees only synchronized resets,
used synchronously (the control unit's AXI4-Lite assertions also read ``i_ctrl_rst_n`` itself,
so that they are off while the master is in reset; no logic does). Units whose FIFOs cross
domains take both resets. Reset order: any order; a FIFO side held in reset drops what is
written to it, and the control unit answers an access
whose core side is in reset with SLVERR at once; a control reset drops every answer the core
side still holds for accesses of before it. A core reset ends each frame in flight on an egress
stream with one closing beat after the beat on offer (:doc:`units/egress_dispatcher`, "Core
reset under traffic").

Crossings (all through ``ita_async_fifo`` or ``ita_sync_2ff``):

* port/CPU clock to core: one packet-mode FIFO per ingress port and a drop-event FIFO
  (ingress aggregator);
* core to port/CPU clock: one FIFO per egress port (egress dispatcher); the pause input
  through ``ita_sync_2ff`` into the core clock;
* control clock to core and back: the register-access request and response FIFOs (control
  unit); the interrupt line through ``ita_sync_2ff`` into the control clock.

Top level: ``ita_switch_top``
-----------------------------

``parameter ita_pkg::ita_config_e CONFIG = ITA_CONFIG_EDGE_SWITCH``; an illegal record stops
elaboration. Ports, grouped by interface:

* Clocks and resets: ``i_core_clk``, ``i_core_rst_n``, ``i_ctrl_clk``, ``i_ctrl_rst_n``,
  ``i_port_clk[NP]``, ``i_port_rst_n[NP]``, ``i_cpu_clk``, ``i_cpu_rst_n``.
* MAC ingress, per port (port clock): ``i_rx_tdata[NP][63:0]``, ``i_rx_tkeep[NP][7:0]``,
  ``i_rx_tlast[NP]``, ``i_rx_tuser[NP]`` (error, last beat), ``i_rx_tvalid[NP]``,
  ``o_rx_tready[NP]`` (high out of reset; the block drops instead of stalling a MAC).
* MAC egress, per port (port clock): ``o_tx_tdata``, ``o_tx_tkeep``, ``o_tx_tlast``,
  ``o_tx_tvalid``, ``i_tx_tready``, ``i_tx_pause`` (level; takes effect at a frame boundary).
* CPU inject (CPU clock): ``i_cpu_rx_tdata[63:0]``, ``i_cpu_rx_tkeep``, ``i_cpu_rx_tlast``,
  ``i_cpu_rx_tvalid``, ``o_cpu_rx_tready`` (back-pressures the CPU: injected frames are not
  dropped for FIFO space).
* CPU trap (CPU clock): ``o_cpu_tx_tdata``, ``o_cpu_tx_tkeep``, ``o_cpu_tx_tlast``,
  ``o_cpu_tx_tvalid``, ``i_cpu_tx_tready``.
* AXI4-Lite slave (control clock), 32-bit data, 16-bit address: ``i_axil_awaddr``,
  ``i_axil_awprot``, ``i_axil_awvalid``, ``o_axil_awready``, ``i_axil_wdata``, ``i_axil_wstrb``,
  ``i_axil_wvalid``, ``o_axil_wready``, ``o_axil_bresp``, ``o_axil_bvalid``, ``i_axil_bready``,
  ``i_axil_araddr``, ``i_axil_arprot``, ``i_axil_arvalid``, ``o_axil_arready``,
  ``o_axil_rdata``, ``o_axil_rresp``, ``o_axil_rvalid``, ``i_axil_rready``.
* Interrupt (control clock): ``o_irq``, level, high while any enabled status bit is set.

Inside the core the MAC ports and the CPU port are handled alike as ``NA`` ports; the top level
concatenates the CPU stream as index ``NP`` of the ingress aggregator's and egress dispatcher's
port arrays (with its own clock and reset).

Unit chain
----------

::

  MAC rx x NP, CPU inject
     |  (port clocks)
  ita_ingress_aggregator --bus--> ita_parser --bus (pass-through)--> ita_buffer_manager
                                     |                                   |  stored packets
                                parse results                            v
                                     v                            ita_queue_manager <--+
                              ita_action_resolver --decisions------------^  (join)     |
                                |        ^                                 |  enqueue  |
                          EM req|        |EM rsp                 q_nonempty|  dequeue  |
                                v        |                                 v           |
                              ita_exact_match                    ita_egress_dispatcher-+
                                                                  |  cell reads via BM
                                                                  v  (port clocks)
                                                              MAC tx x NP, CPU trap

  ita_ctrl (AXI4-Lite, registers, table access, interrupts) and ita_stats_counters
  (observability unit counters) connect to every unit.

Core packet bus (aggregator to parser to buffer manager)
--------------------------------------------------------

``valid/ready``. Signals (``<p>`` is the interface prefix): ``<p>_valid``, ``<p>_ready``,
``<p>_data[CW-1:0]``, ``<p>_side`` (``ita_bus_side_t``).

This is the reference parser design's packet convey protocol ("Design Methodology of
Configurable High Performance Packet Parser for FPGA", section III.A, Input Packet Interface):
a packet starts on any 8-byte lane (*partially aligned start*), and one word may carry the tail
of one packet and the head of the next (*shared words*); packets never overlap in a lane. The
aggregator places each packet at the first free lane after the previous one when the next
packet is ready in the same cycle; otherwise the word is sent with its free lanes empty.

* ``sop``/``sop_lane``/``sop_port``/``sop_len``/``sop_inject`` describe the packet that starts
  in the word; ``eop``/``eop_byte``/``eop_err`` the one that ends in it. With both set,
  ``eop_byte < 8*sop_lane`` means two packets (tail then head).
* The length is known at the start because the aggregator forwards only complete frames.
* ``eop_err`` is the authoritative error mark; downstream units must not assume the error is
  known before the last word.
* A packet, once started, is sent without idle words between its words while ``ready`` is high
  (the aggregator releases only complete frames). ``ready`` low stalls the whole bus.
* Lane sizes: ``sop_lane`` uses the low ``$clog2(NL)`` bits and ``eop_byte`` the low
  ``$clog2(CW/8)`` bits; upper bits are zero (assertion).

The parser passes the bus through unchanged, in order, to the buffer manager (its ``o_bus_*``
port). A word is forwarded only when the parser has taken it, so the buffer manager and the
parser see the same words in the same order.

Packet tags
-----------

The ingress aggregator gives every packet it places on the core bus a tag, ``sop_tag``
(``ita_pkt_tag_t``, ``PKT_TAG_W`` bits), one more than the previous packet's and wrapping. The
tag travels with the packet: the parser copies it into ``ita_parse_result_t.tag``, the action
resolver into ``ita_decision_t.tag`` and the buffer manager into ``ita_pkt_stored_t.tag``. The
queue manager's join pairs a decision with a stored packet only when their tags are equal, and
an assertion stops the simulation on a mismatch; the tag also names the packet in trace and
capture records and in the testbench. ``sop_err`` repeats the packet's ``eop_err`` at its start
(the aggregator forwards only complete frames, so the error is known then); the parser copies
it into ``ita_parse_result_t.rx_error``, which gates learning and hit bits. ``eop_err`` stays the
buffer manager's authoritative abort mark.

Parse results (parser to action resolver)
-----------------------------------------

``valid/ready``, registered ``ready`` from the resolver (credit based, see below). Signals:
``o_result_valid``, ``i_result_ready``, ``o_result`` (``ita_parse_result_t``). One result per
packet, in bus order, at most one per cycle. The result's latency from the packet's last
parse word (the word holding its byte ``min(frame_len, 128) - 1``) is constant for a given
stage-register mask (stalls excepted), whatever headers are present; the parser never holds a
word. ``i_result_ready`` low stalls the parser, which in
turn stalls the bus. Timing: the fields that the parser's last stage writes (L4 ports, TCP flags,
the TCP and UDP presence bits and offsets, ``payload_offset``, ``malformed``,
``malformed_cause``, ``depth_exceeded``) leave it after that stage's decode, a named output of
:doc:`integration`, "Timing between units", which its receivers budget for; every other field
comes from a register through a 2:1 select.

Exact-match lookup (action resolver to exact-match engine)
----------------------------------------------------------

``valid only``, fixed latency. Request: ``i_req_valid``, ``i_req`` (``ita_em_req_t``: the
destination key, the source key, the ingress port). Response: ``o_rsp_valid``, ``o_rsp``
(``ita_em_rsp_t``) exactly ``EM_LATENCY`` cycles later (a localparam of the engine, exported as
``o_latency`` is not needed: the resolver pairs responses in order with a context FIFO). One request
per cycle sustained; table writes never delay a response. Learn requests: ``i_learn_valid`` (pulse,
from a register), ``i_learn`` (``ita_learn_req_t``); the engine takes every pulse and counts the
learns it filters or loses (exact-match chapter, "Hardware learning"). Source hit commits:
``i_hit_set_valid`` (pulse, from a register), ``i_hit_set_index`` (``MAC_INDEX_W`` bits), at most
one per cycle after the packet's end, every one taken (exact-match chapter, "Hit bits"). Learn and
age configuration: the engine reads ``i_port_cfg[NA]`` (``learn_limit``) and ``i_age_cfg``
(``ita_age_cfg_t``) and returns ``o_learn_stats`` (``ita_learn_stats_t``) to the register file, all
in the core clock.

The resolver builds the keys: the VLAN is the outer tag's VID, or the ingress port's default
VID for an untagged frame.

Route lookup (action resolver to prefix-match engine)
-----------------------------------------------------

``valid only``, fixed latency. Request: ``i_lkp_valid``, ``i_lkp`` (``ita_lpm_req_t`` of
``ita_lpm_pkg``: ``ipv6``, the 64-bit key), from the resolver's registers. Response:
``o_rsp_valid``, ``o_rsp`` (``ita_lpm_rsp_t``: ``hit``, ``nexthop``) exactly ``LPM_LATENCY =
ita_lpm_pkg::lpm_latency(CFG)`` cycles later (31 at Edge-switch, 19 at Lab-min), from
registers. One request per cycle sustained; route updates never delay a response. During the
clear sweep after reset every lookup misses. ``o_ready[1:0]`` (IPv4, IPv6) goes high when the
sweep has finished (register ``L3_STATUS``). Drop and trap reasons added for routing:
``DROP_NEXTHOP`` (19), ``TRAP_IP_OPTIONS`` (9), ``TRAP_ROUTER_IP`` (10), ``TRAP_NEXTHOP``
(11); ``DROP_NO_ROUTE``, ``TRAP_NO_ROUTE`` and ``TRAP_TTL_EXPIRED`` exist already.

Forwarding decisions (action resolver to queue manager)
-------------------------------------------------------

``valid/ready``: ``o_dec_valid``, ``i_dec_ready``, ``o_dec`` (``ita_decision_t``). One decision
per parse result, in order. The resolver's lookup pipeline does not stall: it holds decisions
in an output FIFO of ``DEC_FIFO_DEPTH`` entries and keeps a credit counter of free FIFO entries
minus packets in flight; its ``o_parse_ready`` (to the parser) is high while a credit is left
(registered).

Stored packets (buffer manager to queue manager)
------------------------------------------------

``valid/ready``: ``o_pkt_valid``, ``i_pkt_ready``, ``o_pkt`` (``ita_pkt_stored_t``). One record
per bus packet, in bus order, issued in the cycle its last cell is written (or at its abort),
with the packet's bus ``sop_tag`` in ``tag``. The buffer manager stalls its bus input when it
cannot issue. The buffer manager applies no admission: it aborts a packet only for buffer
exhaustion (``DROP_BUFFER_FULL``, ``DROP_ABORT_EXHAUSTED``) and for an errored frame
(``DROP_RX_ERROR``); every other drop, the per-port cell limit included, is the queue manager's
admission. ``o_free_cells`` (registered) is the free-cell count of both banks.

Join and enqueue (inside the queue manager)
-------------------------------------------

The queue manager pairs a decision with a stored packet only when their tags are equal
(``ita_decision_t.tag == ita_pkt_stored_t.tag``, see "Packet tags"); both streams are in bus
order with one record per bus packet, so the heads of its two input buffers carry equal tags,
and an assertion stops the simulation on a mismatch. A pair is dropped, with the first reason
in this order: the stored packet's abort reason; the decision's drop reason; admission
(``DROP_ADMISSION``, or ``DROP_TRAP_OVERFLOW`` for a CPU queue; :doc:`units/admission`). A
unicast pair dropped for the decision's reason or at admission sends ``ita_refset_t`` with
``copies = 0`` to the buffer manager, which frees the cells; a pair whose stored packet was
aborted sends no reference set, because the buffer manager has already freed an aborted
packet's cells itself. A kept unicast pair writes the packet's information (``ita_pkt_info_t``,
indexed by its head cell), sends ``ita_refset_t`` with ``copies = 1`` and is linked at the tail
of queue ``qid = dst_port * queues_per_port + queue_id`` (a trap uses the CPU port), stamped
with the core cycle counter (``ita_timestamp_t``). A pair whose decision has ``mcast``,
``flood`` or ``mirror`` set (not dropped) writes the packet's information and goes to the
replicator ("Multicast copies"). Every drop
here emits one drop event with its reason.

Multicast copies (queue manager and multicast replicator)
---------------------------------------------------------

* Hand-off, ``valid/ready``: ``o_rep_valid``, ``i_rep_ready``, ``o_rep`` (``ita_rep_req_t``:
  tag, head cell, cell count, frame length, ingress port, ``mcast`` and group, ``flood``,
  ``qid`` and ``edit_idx`` of the forwarded copy, ``mirror`` and ``mirror_port``, trace), one
  per replicated pair in join order, from a registered FIFO output of the queue manager. The
  queue manager fills ``qid`` as for a unicast pair (``dst_port * queues_per_port + queue_id``)
  and ``edit_idx`` as the packet's information; :doc:`units/multicast_replicator` gives the
  copies each request makes. The packet's cells stay
  allocated and uncounted until the replicator answers.
* Copies, ``valid/ready``: ``i_cpy_valid``, ``o_cpy_ready`` (registered), ``i_cpy``
  (``ita_copy_req_t``: head cell, cell count, frame length, ingress port, ``qid``,
  ``edit_idx``, ``mirror``, ``first``, ``copies``), one copy per transfer. The copies of one
  packet arrive consecutively; the first has ``first`` set and ``copies`` = N, the packet's
  total number of copies (1 to ``MAX_COPIES``); later copies have ``first`` clear. A request
  with ``first`` set and ``copies = 0`` (a group with no member left) frees the packet: the
  queue manager sends ``copies = 0`` and counts one ``DROP_MCAST_EMPTY`` drop, nothing is
  enqueued. The replicator may send copies of the next packet before all copies of this one
  only after the N-th copy.
* The queue manager sends the packet's reference set (``copies = N``) with the first copy,
  admits each copy on its own queue, and enqueues it as a copy entry with its own per-copy
  descriptor (its ``edit_idx`` and ``mirror``); a refused copy (admission, or no free copy
  descriptor: ``DROP_BUFFER_FULL``) is released on ``i_rel`` of the buffer manager after the
  reference set has been taken.
* ``ita_deq_desc_t.copy`` marks a dequeued copy; its ``edit_idx`` and ``mirror`` are the copy's.

Reference counts (queue manager and egress dispatcher to buffer manager)
------------------------------------------------------------------------

* ``i_refset_valid``/``o_refset_ready``/``i_refset`` (``ita_refset_t``): valid/ready with
  ``o_refset_ready`` registered, from the queue manager, once per stored packet that was not
  aborted: in stored order for unicast packets, with its first copy for a multicast packet (so
  multicast reference sets may come after those of later unicast packets). ``copies`` is the
  number of references, at most ``MAX_COPIES`` (every port, the CPU port and a mirror);
  ``copies = 0`` frees the packet's cells at once.
* ``i_done_valid``/``i_done`` (``ita_tx_done_t``): pulse from the egress dispatcher when one
  copy has read its last cell. The buffer manager takes one per cycle, always.
* ``i_rel_valid``/``o_rel_ready``/``i_rel`` (``ita_tx_done_t``): valid/ready with
  ``o_rel_ready`` registered, from the queue manager when one reference is released without a
  transmission (a copy refused at admission, or a queue flush). One per cycle, beside
  ``i_done``; ``o_rel_ready`` is high while the buffer manager's release queue has room and
  falls only during a burst of releases longer than the queue while dones come in most
  cycles; the queue manager holds a release (valid and payload) until it is taken.
* A reference set taken in cycle ``t`` (valid and ready) is in force for every done or release
  presented in cycle ``t + 1`` or later; the queue manager enqueues a copy only after its
  packet's reference set has been taken.
* Every copy ends with exactly one done or one release; a done or release for a packet whose
  count is zero is a protocol error (asserted).

When the count reaches zero the buffer manager returns the packet's cells to their free lists.

Queues: dequeue (egress dispatcher to queue manager)
----------------------------------------------------

* ``o_q_nonempty[NQ-1:0]`` (``NQ = ita_num_queues(CFG)``): a queue holds at least one entry
  not yet dequeued; registered, updated the cycle after each enqueue or dequeue, with the
  dequeue's own effect visible in the next cycle.
* ``i_deq_valid`` (pulse), ``i_deq_qid`` (``ita_qid_t``): dequeue the head entry of a
  non-empty queue. One dequeue per cycle sustained across queues, and a dequeue in the cycle a
  queue of one single-cell packet is enqueued. Two requests of one queue are at least
  ``DEQ_MIN_GAP`` (``ita_pkg``, 4) cycles apart: the egress scheduler keeps this distance and
  the queue manager asserts it, because each queue's second entry is prefetched from the link
  RAM in the three cycles after a dequeue (:doc:`units/queue_manager`, "Dequeue with a
  prefetched second entry").
* ``o_deq_valid`` (pulse), ``o_deq`` (``ita_deq_desc_t``, registered) exactly ``DEQ_LATENCY``
  (``ita_pkg``, 3) cycles after the request. ``ita_deq_desc_t`` carries the queue, the head
  cell, the cell count, the frame length, the ingress port, the enqueue timestamp, the action
  (``ACT_FORWARD`` or ``ACT_TRAP``) and trap reason, the mirror and trace flags, ``copy``, and
  for the packet editor ``edit_idx`` (next-hop or edit index, 0 for none) and ``hdr``
  (``ita_hdr_sum_t``: VLAN tag count, MPLS label count, L3 kind); there is no per-packet edit
  record. ``frame_len`` is what DWRR deficits and shaper tokens are charged with.
* ``o_q_pkts[NQ]``, ``o_q_bytes[NQ]``, ``o_q_cells[NQ]`` (registered): packets, frame bytes
  and cells per queue, for the scheduler, the watermarks and admission. Packets and bytes
  count from the enqueue to the dequeue, cells from the admission to the dequeue.

Cell reads (egress dispatcher to buffer manager)
------------------------------------------------

* Request: ``i_rd_valid``, ``o_rd_ready``, ``i_rd_req`` (``ita_cell_rd_req_t``: cell, word
  within the cell, a tag returned with the data). At most one core word per cycle.
  ``o_rd_ready`` is high from the first cycle after reset. ``i_rd_valid`` and ``i_rd_req`` come
  from registers of the egress dispatcher: the buffer manager decides the bank accesses of the
  next cycle from them.
* Response: ``o_rd_rsp_valid``, ``o_rd_rsp_data[CW-1:0]``, ``o_rd_rsp`` (``ita_cell_rd_rsp_t``,
  with the packet's next cell on the cell's last word), all registered, exactly
  ``RD_LATENCY = 3`` cycles after the request, in request order.

Reads have priority over writes for the bank they address; the buffer's writer takes the other
bank in that cycle (each bank is one-port).

Next-hop entries for the packet editor (action resolver to egress dispatcher)
-----------------------------------------------------------------------------

* ``i_ed_rd_valid`` (pulse) and ``i_ed_rd_index`` (``NEXTHOP_W`` bits): the dequeue
  descriptor's ``edit_idx`` in the cycle the descriptor reaches the dispatcher (``o_deq_valid``
  of the queue manager, a register); the next-hop table loads its editor copy's address register
  with it at that edge.
* ``o_ed_entry`` (``ita_nexthop_t``, registered): the entry, three cycles later. Never stalled;
  a read during the clear sweep returns the zero entry.
* The dispatcher also takes ``i_router_mac[NA]`` (the routing block's router MACs, the source
  MAC of a routed copy) and ``i_edit_cfg`` (``ita_edit_cfg_t``: ``EDIT_PORT[p]`` of every port)
  from the control unit, sampled when a copy's edit record is built (three cycles after its
  descriptor).

Egress ports (egress dispatcher, core to port clock)
----------------------------------------------------

The dispatcher keeps a credit per egress FIFO entry of every port and reads a cell only for a
port that has room for it; pause (synchronized) and an empty credit pool make a port
ineligible at the next frame boundary, never in the middle of a frame. Frames leave on the
port's AXI4-Stream in order per queue; the CPU port's frames carry the trap header.

Statistics events (every unit to the counter engine)
----------------------------------------------------

``pulse`` of ``ita_stat_evt_t`` (its own ``valid`` bit). Sources, one event per cycle each:

==================  =====================================================================
Source port         Meaning
==================  =====================================================================
``i_evt_rx``        ingress aggregator: a frame entered the core bus (port, bytes)
``i_evt_idrop``     ingress aggregator: a frame was dropped before the bus (port, reason)
``i_evt_drop``      queue manager: a frame was dropped at the join (port, reason, queue)
``i_evt_enq``       queue manager: a copy was enqueued (queue, bytes)
``i_evt_deq``       queue manager: a copy was dequeued (queue, bytes)
``i_evt_tx``        egress dispatcher: a frame left on a port (egress port, bytes)
==================  =====================================================================

The counter engine must take one event per source per cycle with no loss, including
back-to-back events on the same counter.

Table access (control unit to every table)
------------------------------------------

Core clock. The control unit broadcasts ``o_tbl_req`` (``ita_tbl_req_t``, a one-cycle pulse)
to all units; the unit that owns ``table_id`` answers once with ``ita_tbl_rsp_t`` (pulse) on
its own ``o_tbl_rsp``.
One access is outstanding at a time at each owner (a unit's table port), one that timed out
included: every owner may assume it. Each owner's response reaches the control unit on an
input of its own (``ita_tbl_owner_e``). Every request carries a ``tag`` (``TBL_TAG_W`` bits, one
more per request) that the owner copies into its response; the control unit takes a response
only from the owner and with the tag of the access in flight. After a timeout it sends no
further request to that owner until a response with the timed-out request's tag has arrived
and been dropped, or a core reset; requests to other owners go on meanwhile. For the tables
of ``TBL_ABORTABLE`` (every owned table but the prefix-match engine's) it also sends an abort
(a request pulse with op ``TBL_OP_ABORT`` and the timed-out tag): the owner drops the access
where it waits and answers the abort once with that tag, or lets an access past its last wait
end and answer it (control unit chapter, "Request tracking per owner"). A table whose owner
is absent from a configuration is answered at once with
``TBL_ERR_OP`` by the control unit. A unit takes the access in an idle slot of its own
pipeline and never exposes a half-written entry; the control unit ends an access that is not
answered within ``TBL_TIMEOUT_CYCLES`` with ``TBL_ERR_TIMEOUT`` and an AXI SLVERR. Per-table
layouts of ``index``, ``wdata`` and ``rdata`` are in the register reference.

Configuration (control unit to units, core clock)
-------------------------------------------------

Quasi-static registers held in the core clock domain by the control unit: per-port
``ita_port_cfg_t`` (``o_port_cfg[NA]``), the miss policy (``ita_miss_policy_e``), buffer limits.
A change takes effect for packets that reach the unit after it; no unit needs them stable
across a packet.

Register and table-access layouts shared by hardware, software and tests
------------------------------------------------------------------------

The complete reference is :doc:`registers`; these layouts are fixed here because the driver,
the reference model and several units depend on them.

Registers (byte address, access):

* ``0x0000`` ``ID`` RO ``0x49544153``; ``0x0004`` ``VERSION`` RO ``0x00010000``;
  ``0x0008`` ``CFG_PORTS`` RO (``[7:0]`` ports, ``[15:8]`` queues per port, ``[31:16]`` core
  bits); ``0x000C`` ``CFG_BUFFER`` RO (bytes); ``0x0010`` ``CFG_MAC`` RO (``[23:0]`` entries,
  ``[31:24]`` CAM entries); ``0x0014`` ``CFG_ROUTES`` RO (``[15:0]`` IPv4, ``[31:16]`` IPv6);
  ``0x0018`` ``CFG_TABLES`` RO (``[15:0]`` next hops, ``[31:16]`` groups); ``0x001C``
  ``CFG_CAPTURE`` RO; ``0x0020`` ``SCRATCH`` RW, byte strobes honoured.
* ``0x0100`` ``IRQ_STATUS`` W1C, ``0x0104`` ``IRQ_ENABLE`` RW, ``0x0108`` ``IRQ_RAW`` RO.
  Bits: 0 table-access timeout, 1 MAC insert failure, 2 ingress overflow drop, 3 buffer
  exhaustion (``DROP_BUFFER_FULL`` or ``DROP_ABORT_EXHAUSTED``), 4 counter snapshot done,
  5 learn lost at the full learn queue, 6 capture trigger, 7 capture done, 8 trace done
  (:doc:`units/observability`, "Interrupts").
* ``0x0200`` ``MISS_POLICY`` RW ``[1:0]`` (``ita_miss_policy_e``, reset ``MISS_TRAP``);
  ``0x0204`` ``FREE_CELLS`` RO ``[14:0]`` (cells on the free lists of both banks, reset: all
  cells); ``0x0208`` to ``0x02FC``: admission (:doc:`units/admission`, "Registers").
* ``0x0300``-``0x032C`` learning and aging: ``AGE_CTRL``, ``AGE_TIME``, ``AGE_STATUS`` and
  eight read-only event counters (exact-match chapter, "Learning and aging registers").
* ``0x0400 + 0x10 * p`` ``PORT_CTRL[p]`` RW: ``[0]`` enable (reset 1), ``[1]`` learn enable
  (reset 0), ``[2]`` station-move trap (reset 0); ``0x0404 + 0x10 * p`` ``PORT_VLAN[p]`` RW
  ``[11:0]`` default VID (reset 1); ``0x0408 + 0x10 * p`` ``PORT_LEARN_LIMIT[p]``: ``[15:0]``
  learn limit RW (reset 0xFFFF), ``[31:16]`` learned entries of the port RO; ``p`` from 0 to
  ``NP`` (the CPU port last).
* ``0x0800`` ``TBL_CMD`` RW: ``[4:0]`` table (``ita_table_e``), ``[10:8]`` op
  (``ita_tbl_op_e``), ``[31]`` go (write 1 to start; an access started while busy is ignored
  and answered SLVERR); ``0x0804`` ``TBL_INDEX`` RW ``[23:0]``; ``0x0810``-``0x081C``
  ``TBL_WDATA0..3`` RW (``WDATA0`` holds bits 31:0); ``0x0820``-``0x082C`` ``TBL_RDATA0..3``
  RO; ``0x0830`` ``TBL_STATUS`` RO: ``[0]`` busy, ``[1]`` done, ``[4:2]`` status
  (``ita_tbl_status_e``); ``0x0834`` ``TBL_RESULT_INDEX`` RO ``[23:0]``. A write to ``TBL_CMD``
  with go set is answered on the AXI bus only when the access has completed: OKAY on
  ``TBL_OK``, ``TBL_ERR_MISS`` and ``TBL_ERR_FULL`` (software reads ``TBL_STATUS``), SLVERR on
  a timeout, a range or an op error.
* ``0x0900`` ``SNAP_CTRL``: ``[0]`` go (W, self-clearing), ``[1]`` clear live counters on
  snapshot (RW), ``[8]`` busy (RO).
* Every other address: SLVERR, read data zero.

Table ``TBL_MAC`` (exact-match): ``wdata``/``rdata`` bits ``[77:0]`` are an
``ita_mac_entry_t`` (``[77]`` mirror, ``[76:67]`` group, ``[66]`` mcast: the entry names group
``group`` instead of ``port``, ``[65]`` valid, ``[64]`` static, ``[63:52]`` VID, ``[51:4]``
MAC, ``[3:0]`` port). Learning creates entries with ``mcast``, ``group`` and ``mirror`` zero
and changes only the port of an entry it moves. ``INSERT`` takes the entry (its valid bit is ignored) and answers the index
it used (``TBL_ERR_FULL`` when neither bucket nor the CAM has room; an existing entry with the
same key is updated in place); ``DELETE`` and ``SEARCH`` take the key in the same bit positions
and answer the index; ``READ``/``WRITE`` take an index: bucket entries are
``{sub_table, bucket, way}`` from 0 to ``mac_entries - 1``, CAM entries follow from
``mac_entries``. Table ``TBL_MAC_HIT``: index as above, ``rdata[0]`` the hit bit (a read
clears it).

Routing registers: ``0x0500 + 8 * p`` ``ROUTER_MAC_LO[p]`` and ``0x0504 + 8 * p``
``ROUTER_MAC_HI[p]`` RW (``p`` from 0 to ``NP``), ``0x0580`` ``L3_CTRL`` RW (``[0]`` IPv4 and
``[1]`` IPv6 routing enable, ``[2]`` trap IPv4 options, ``[3]``/``[4]`` trap frames to the router's
IPv4/IPv6 address, ``[5]`` route miss traps), ``0x0584`` ``ROUTER_IPV4``, ``0x0590``-``0x059C``
``ROUTER_IPV6_0..3`` RW, ``0x05A0`` ``L3_STATUS`` RO (``[0]`` IPv4, ``[1]`` IPv6, ``[2]`` next-hop
table swept after reset); all reset to 0.

Tables ``TBL_ROUTE_V4`` and ``TBL_ROUTE_V6``: ``wdata``/``rdata`` ``[63:0]`` key (IPv4 address in
``[31:0]``, IPv6 address bits 127:64), ``[70:64]`` prefix length, ``[91:80]`` next hop;
``INSERT``, ``DELETE``, ``SEARCH`` by prefix, ``READ`` of a raw trie entry, result index the
family's installed prefix count (:doc:`units/prefix_match`, "Table access"). Table
``TBL_NEXTHOP``: ``READ``/``WRITE`` by index of ``ita_nexthop_t`` in ``[127:0]``
(:doc:`units/action_resolver`, "Next-hop table").

Multicast registers (``0x0700``-``0x07FF``, :doc:`registers`): ``0x0700`` ``FLOOD_CTRL``
(``[1:0]`` mode, ``[4]`` broadcast floods), ``0x0704`` ``MIRROR_CTRL`` (``[3:0]`` port,
``[6:4]`` queue, ``[8]`` enable), ``0x0708`` ``MIRROR_INGRESS`` (bit ``p`` per port),
``0x070C`` ``MCAST_STATUS`` (RO, ``[0]`` tables ready), ``0x0710`` ``MCAST_INFO`` (RO,
``[15:0]`` list nodes, ``[19:16]`` nodes per group), ``0x0740 + 4 * p`` ``FLOOD_GROUP[p]``
(``[9:0]`` group, ``[16]`` enable).

Tables ``TBL_MCAST`` (13, groups) and ``TBL_MCAST_LIST`` (17, replication-list nodes):
``READ``/``WRITE`` by index; layouts in :doc:`units/multicast_replicator`. ``TBL_MCAST``:
``[13:0]`` base node, ``[17:14]`` node count, ``[18]`` prune the ingress port.
``TBL_MCAST_LIST``: ``[3:0]`` port, ``[6:4]`` queue, ``[18:7]`` edit index.

Table ``TBL_COUNTER`` (live, ``READ`` and ``WRITE``: statistics chapter, "Table writes") and
``TBL_SNAPSHOT`` (the last snapshot, ``READ`` only), ``rdata[63:0]`` one 64-bit counter,
counting from zero and wrapping modulo 2^64:

* port counters ``index = p * 8 + k`` for ``p`` from 0 to ``NP``: ``k = 0`` received frames,
  1 received bytes, 2 transmitted frames, 3 transmitted bytes, 4 dropped frames (every drop of a
  frame received on the port), 5 dropped bytes; a pipeline injection (bypass 0) counts its
  received frames and ingress drops under the CPU port and its drops at the join under its
  ``src_port``;
* queue counters ``index = 0x400 + qid * 8 + k``: 0 enqueued frames, 1 enqueued bytes,
  2 dequeued frames, 3 dequeued bytes, 4 dropped frames, 5 dropped bytes (drops of a frame whose
  decision named the queue, the buffer's aborts (``DROP_BUFFER_FULL``,
  ``DROP_ABORT_EXHAUSTED``) included);
* drop-reason counters ``index = 0x800 + reason * 2 + k``: 0 frames, 1 bytes.

Bytes are frame bytes as on the stream (no FCS, no CPU header).

Register address ranges
-----------------------

Each unit's registers sit in their own range of the AXI4-Lite map, so that a unit's registers
are added without moving another's:

================  ==========================================================================
Range             Unit
================  ==========================================================================
``0x0000-00FF``   identification and configuration (control unit)
``0x0100-01FF``   interrupts (control unit; one status bit per event source)
``0x0200-02FF``   miss policy, buffer limits and per-queue admission (buffer and queue core)
``0x0300-03FF``   learning and aging (exact-match engine)
``0x0400-04FF``   per-port registers, ``0x10`` bytes per port: ``+0x0`` ``PORT_CTRL``,
                  ``+0x4`` ``PORT_VLAN``, ``+0x8`` ``PORT_LEARN_LIMIT`` (``+0xC`` unmapped)
``0x0500-05FF``   routing: router MAC, L3 controls (action resolver, prefix-match engine)
``0x0600-06FF``   egress scheduler: time base and global shaper settings
``0x0700-07FF``   multicast and mirroring
``0x0800-08FF``   table access (control unit)
``0x0900-09FF``   counter snapshot (observability unit)
``0x0A00-0AFF``   packet editor: per-port egress settings (``EDIT_PORT``) and the MPLS TTL
                  model (``EDIT_CTRL``) (egress dispatcher)
``0x0B00-0CFF``   freeze, histogram, capture and tracer (observability unit,
                  :doc:`units/observability`)
``0x0D00-0DFF``   queue stop and flush (queue manager; registers in ``ita_ctrl_qm_regs``)
================  ==========================================================================

Per-entry state (weights, shapers, routes, groups, capture records) is reached through the
table access, not through registers.
