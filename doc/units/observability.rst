Observability unit
==================

The observability unit (``ita_observe``, ``rtl/observe``) is what a bring-up engineer uses to
see inside the block. Besides the 64-bit counters with their atomic snapshot (chapter
:doc:`statistics`) it holds:

* queue, port and buffer **watermarks** (highest occupancy since the last read);
* a **latency histogram** of eight bins per queue, in the snapshot;
* a **capture buffer** with a match-and-mask trigger on the parsed fields and the decision,
  two modes, and a **counter freeze**;
* a **packet tracer** that records every stage's decision for a frame injected with the trace
  flag (or for the capture trigger frame);
* three interrupt sources of the control unit's interrupt aggregation.

It takes its inputs from interfaces that exist between the other units at the top level
(core bus, parse results, decisions, stored packets, queue occupancy, dequeues, replicator
copies, transmit reports, statistics events) and from five registered trace taps in the action
resolver, the queue manager and the packet editor (section "Packet tracer"); no other unit
carries logic for it. Registers are ``0x0B00``-``0x0CFF``
(:doc:`../registers`), tables ``TBL_CAPTURE`` (14), ``TBL_TRACE`` (15), ``TBL_WATERMARK`` (18)
and ``TBL_HIST`` (19; the last two also written by index), interrupt bits 6, 7 and 8.

Files
-----

===========================  ================================================================
File                         Contents
===========================  ================================================================
``ita_obs_pkg.sv``           trigger key, capture metadata and trace record layouts, register
                             offsets, histogram and capture parameters
``ita_observe.sv``           the unit: freeze and event gating, time base, table response
                             merge, instances
``ita_obs_regs.sv``          registers 0x0B00-0x0CFF, interrupt pulses
``ita_obs_watermark.sv``     queue, port and buffer watermarks, ``TBL_WATERMARK``
``ita_obs_sum_tree.sv``      pipelined adder tree of the port and buffer occupancy sums
``ita_obs_age.sv``           age tracker: per-queue epoch counts, the aged verdict of each
                             dequeue response
``ita_obs_hist.sv``          latency binning, histogram bank, ``TBL_HIST``
``ita_obs_cap_stage.sv``     header-byte staging of every frame on the core bus
``ita_obs_cap_match.sv``     trigger key, match and mask of the parsed fields and the decision
``ita_obs_capture.sv``       capture modes, capture memory, ``TBL_CAPTURE``
``ita_obs_tracer.sv``        trace record assembly and store, ``TBL_TRACE``
``ita_obs_tbl_port.sv``      table-access port and read sequencer of each of the four tables
``ita_stats_*.sv``           counters and snapshot (:doc:`statistics`)
===========================  ================================================================

Time base
---------

``now`` is the number of core cycles since the core reset left, modulo 2^24
(``ita_timestamp_t``), counted exactly as the queue manager counts the enqueue timestamp it
writes into every packet's information (a counter reset to zero that adds one every cycle).
Every cycle value in a capture or trace record is ``now`` of the cycle named: the cycle of
the handshake (bus word, parse result, decision, stored packet) or of the dequeue response.

Counter freeze
--------------

``frozen`` is one register. While it is set, no event is taken by the statistics counters,
the histogram bank or the watermarks: their event inputs are gated in the cycle they arrive,
all with the same register, so every counter stops at one cycle boundary and no counter sees
an event that another one missed. Events presented while frozen are not counted and not kept.
Table reads, table writes, snapshots and read-and-clear of watermarks work while frozen (a
read-and-clear restarts the watermark at the current occupancy, which it then keeps until the
release; a written counter, bin or watermark keeps its written value).

* Set by the capture trigger when ``CAP_CTRL.freeze`` is set, or by software
  (``FREEZE.freeze``). For the trigger: when the trigger frame's decision handshake is in cycle
  ``t``, events presented to the unit in cycle ``t + 3`` and before are counted, those from
  ``t + 4`` on are not (decision registered, match, capture decision, freeze register).
* Cleared only by software (``FREEZE.release``); a release and a set in the same cycle leave it
  set. Counting resumes with the events presented in the cycle after the release.
* ``FREEZE.frozen`` reads it. A freeze raises no interrupt of its own: a freeze by the trigger
  comes with the capture-trigger interrupt (bit 6).

Queue watermarks
----------------

Inputs: the queue manager's registered occupancy outputs ``o_q_cells[NQ]`` (cells, from the
admission to the dequeue) and ``o_q_bytes[NQ]`` (frame bytes, from the enqueue to the dequeue),
sampled every cycle.

* Queue ``q``: the highest ``q_cells[q]`` and the highest ``q_bytes[q]`` of any cycle since the
  last read of that watermark (cells and bytes are two maxima, reached possibly in different
  cycles).
* Port ``p`` (egress port, 0 to ``NP``): the highest sum over the port's queues
  (``p * queues_per_port`` to ``p * queues_per_port + queues_per_port - 1``) of the same cycle,
  separately for cells and bytes.
* Buffer: the highest sum over every queue of the same cycle, cells and bytes.

Exact at the full rate: every cycle's occupancy is compared, whatever the number of queues that
change in that cycle. The sums are formed by a pipelined adder tree (one add per stage) from
the same cycle's values, so a port or buffer maximum is that of one real cycle; it reaches its
register a fixed number of cycles after the occupancy (three for a port, three more for the
buffer at Edge-switch), which only delays it.

Widths: cells 18 bits, bytes 21 bits (the queue manager's counter widths), zero extended to 32.
Reset: all watermarks zero. A read of a watermark (``TBL_WATERMARK``, ``READ``) returns the
maximum including the cycle of the read and restarts that watermark (cells and bytes) from the
occupancy of the cycle of the read, so no peak is lost between two reads. While frozen the
watermarks do not change except by a read or a write.

``TBL_WATERMARK`` (18), ``READ`` and ``WRITE`` (below; else ``TBL_ERR_OP``):

====================  ===========================================================
Index                 Watermark
====================  ===========================================================
``qid``               queue ``qid``, 0 to ``NQ - 1``
``0x100 + p``         egress port ``p``, 0 to ``NP`` (``NP`` is the CPU port)
``0x200``             the whole buffer (every queue)
====================  ===========================================================

``rdata[31:0]`` the highest cells, ``rdata[63:32]`` the highest bytes, the rest zero. Any other
index answers ``TBL_ERR_RANGE``. Latency: about four cycles; a read is served in any cycle.

``TBL_WATERMARK`` ``WRITE`` (same index): ``wdata[31:0]`` cells, ``wdata[63:32]`` bytes (bits
above the occupancy widths, cells 18 bits and bytes the buffer's byte width, are ignored). The
write is served in any cycle ``c``, as a read is, and sets the watermark to the larger of the
written value and the occupancy of cycle ``c``, cells and bytes apart: the write wins, and the
occupancy of its own cycle is applied after it, as every later cycle's is. Writing zero
restarts a watermark from the current occupancy without reading it; a written value above the
occupancy stays until a read. The answer is ``TBL_OK`` with the watermark so set in the read
layout. A write while frozen sets the watermark the same way. Other operations answer
``TBL_ERR_OP``.

Latency histogram
-----------------

Input: every dequeue response of the queue manager (``o_deq_valid``, ``o_deq``). The queueing
delay of the dequeued copy is ``d = (now - o_deq.timestamp) mod 2^24`` in core cycles, ``now``
of the cycle of ``o_deq_valid``: the time from the join (the enqueue timestamp) to the dequeue
response. Bin, from ``HIST_CFG`` (``base`` B, 24 bits, and ``shift`` S, 0 to 23):

========  ==========================================================
Bin       Delay ``d`` (core cycles)
========  ==========================================================
0         ``d < B``
k, 1-6    ``B + (k - 1) * 2^S <= d < B + k * 2^S``
7         ``d >= B + 6 * 2^S``
========  ==========================================================

That is ``k = min(7, 1 + ((d - B) >> S))`` for ``d >= B``. A copy that waited ``2^24`` core
cycles or longer (26.8 ms, a paused port or a stopped queue), whose ``d`` has wrapped, counts in
bin 7 whatever ``d`` says: the delay saturates into the top bin (section "Age of the queued
copies" below). Reset: B = 64, S = 6. A change of
``HIST_CFG`` applies to dequeues from the cycle after the write; software clears the bins by a
snapshot with clear after a change if it wants bins of one setting only.

Age of the queued copies
~~~~~~~~~~~~~~~~~~~~~~~~

The 24-bit timestamp alone cannot tell a delay ``d`` from ``d + 2^24``. The age tracker
(``ita_obs_age``) keeps, for every queue, how many of its queued copies were enqueued in each
of the last epochs of ``E = 2^23`` core cycles (an epoch starts where ``now mod 2^23 = 0``):
``n1`` since the start of the current epoch ``T1``, ``n2`` in the epoch before, ``n3`` in the
one before that, ``n4`` earlier. Its inputs are the queue manager's enqueue events, its dequeue
responses and the stop-and-flush drop events (``DROP_QUEUE_FLUSH``, with the queue); a queue's
copies leave in their enqueue order, so the copy that leaves is counted in the oldest non-zero
count, which gives its epoch. At each epoch start ``n4 += n3``, ``n3 = n2``, ``n2 = n1``,
``n1 = 0``. With ``u = now mod 2^23`` (the time since ``T1``) and the enqueue event at most a
few cycles after the timestamp (less than ``2^21``), the copy's true delay ``D`` is:

* epoch 1: ``D < 2^24``, so ``D = d``;
* epoch 2: ``u < D < 2^24 + u``; it is ``2^24`` or more exactly when ``d <= u``;
* epoch 3: ``2^23 + u < D < 2^24 + 2^23 + u``; it is ``2^24`` or more exactly when
  ``d < u + 2^22`` (a wrapped ``d`` is at most ``u`` plus the enqueue lag, an unwrapped one
  above ``u + 2^23``);
* epoch 4 or earlier: ``D > 2^24``.

Such a copy is *aged*: the histogram counts it in bin 7 and the packet tracer records its
latency as ``2^24 - 1``. Each count holds the copies one queue can hold (cells plus copy
descriptors: 15 bits in Edge-switch, four counts for each of 72 queues, 4,320 flops; 9 bits and
720 flops in Lab-min), all updated in parallel at an epoch start, so they are flops; the update is one
decrement or increment per count and cycle and, at an epoch start, one add (``n4 + n3``). The
aged flag comes two cycles after the dequeue response (events registered, then the compare),
as the histogram's second stage uses it. Assertion: a copy never leaves a queue whose counts
are all zero.

Each bin of each queue is one counter row of 128 bits (``[63:0]`` dequeued copies in the bin,
``[127:64]`` their frame bytes), counting from zero after reset, wrapping modulo 2^64, in a
bank of the counter engine's kind (``ita_stats_bank``: live and snapshot RAMs through the RAM
wrappers, read-modify-write pipeline with forwarding, one event per cycle sustained,
back-to-back events on one row included). Row ``qid * 8 + bin``, ``NQ * 8`` rows (576 at
Edge-switch, 160 at Lab-min).

Snapshot: the histogram bank is part of the counter snapshot (:doc:`statistics`, "Snapshot
algorithm"): it takes the same epoch toggle, clear flag and copy start as the counter banks,
and ``o_snap_done`` waits for its copier too, so a snapshot holds the counters and every bin as
of the same epoch toggle, and ``SNAP_CTRL.clear`` restarts the bins with the counters. A
dequeue response reaches the bank three cycles after it is presented (the binning stages), two
cycles after a statistics event presented in the same cycle reaches the counter banks: with the
go in cycle ``g``, the snapshot's bins hold the dequeue responses presented before cycle
``g - 2``, its counters the statistics events presented before ``g``.

``TBL_HIST`` (19), ``READ`` and, for a live bin, ``WRITE`` (a snapshot bin's ``WRITE`` and any
other operation answer ``TBL_ERR_OP``): ``index[9:0] = qid * 8 + bin``,
``index[12]`` = 0 live bin, 1 the bin in the last snapshot; every other index bit zero and
``qid < NQ``, else ``TBL_ERR_RANGE``. ``rdata[63:0]`` copies, ``rdata[127:64]`` bytes. A
snapshot read before the first snapshot since the core reset has completed returns zero (the
reset does not clear the snapshot RAM; a snapshot taken before the reset is not visible after
it); a snapshot read while a
snapshot is being taken answers ``TBL_ERR_BUSY`` (as ``TBL_SNAPSHOT`` does, below). A live read
takes an idle slot of the bank (a cycle without a dequeue).

A ``WRITE`` of a live bin sets the whole row, ``wdata[63:0]`` copies and ``wdata[127:64]``
bytes, by the rule of the counter rows (:doc:`statistics`, "Table writes"): it is taken in one
cycle ``c`` of the dequeue responses, the first in which the bank has no binned dequeue or one
on the written row; the bin becomes the written value plus the increment of the dequeue
response presented in cycle ``c`` (if it falls in that bin), then of every later one, and the
dequeues before ``c`` are overwritten. The answer is ``TBL_OK`` with the bin as right after
cycle ``c`` (the written value plus that increment), nine cycles after ``c`` (three binning
stages, the bank's five, the table port's response). A write while frozen sets the bin, which
then stays until the release; a write that waits is withdrawn by an abort (nothing written), one
taken by the bank completes and answers it. A snapshot never changes by a write (the bank's
first operation on a row since the snapshot point copies the row first).

Snapshot reads while busy
-------------------------

A read of ``TBL_SNAPSHOT`` or of a snapshot bin of ``TBL_HIST`` while a snapshot is being taken
(``SNAP_CTRL.busy``) would return a mix of old and new rows; it is refused with the table
status ``TBL_ERR_BUSY`` (6; the write of ``TBL_CMD`` answers SLVERR). A ``SNAP_CTRL`` write
with ``go`` while busy is refused visibly too: the snapshot is not restarted and the write
answers SLVERR.

Capture buffer
--------------

The capture buffer records frames as they pass the action resolver's output: for each frame,
its first 128 bytes as they arrived on the core bus and a metadata record. Capacity
``CAP_ENTRIES`` = ``capture_entries`` of the configuration (256 at Edge-switch, 16 at
Lab-min).

Trigger key and match
~~~~~~~~~~~~~~~~~~~~~

For every decision (``o_dec_valid`` and ``i_dec_ready`` of the resolver), the unit forms a
512-bit trigger key from the frame's parse result (taken at the parse-result handshake, kept in
order in a FIFO and paired with the decision by the packet tag) and from the decision. The
frame matches when ``((key ^ CAP_MATCH) & CAP_MASK) == 0``; a mask of zero matches every frame.
``CAP_MATCH[i]`` and ``CAP_MASK[i]`` hold key bits ``32i + 31 : 32i``.

===========  ====================  =========================================================
Key bits     Field                 Source
===========  ====================  =========================================================
47:0         dmac                  ``parse.dmac``
95:48        smac                  ``parse.smac``
107:96       vid                   outer tag's VID (``parse.vlan[0].vid``), 0 when untagged
123:108      ethertype             ``parse.ethertype`` (after the VLAN tags)
127:124      ingress port          ``parse.src_port``
255:128      src_ip                ``parse.src_ip`` (IPv4 in 159:128)
383:256      dst_ip                ``parse.dst_ip`` (IPv4 in 287:256)
391:384      ip_proto              ``parse.ip_proto``
407:392      l4_src_port           ``parse.l4_src_port``
423:408      l4_dst_port           ``parse.l4_dst_port``
434:424      presence              ``parse.presence`` (``ita_pres_e`` bit order)
435          malformed             ``parse.malformed``
436          fragmented            ``parse.fragmented``
437          depth_exceeded        ``parse.depth_exceeded``
438          ipv4_cksum_bad        ``parse.ipv4_cksum_bad``
447:439      reserved              zero
449:448      action                ``dec.action`` (``ita_action_e``)
454:450      reason                ``dec.drop_reason`` when the action is drop, else
                                   ``dec.trap_reason`` zero extended
458:455      egress port           ``dec.dst_port``
461:459      queue                 ``dec.queue_id``
462          mcast                 ``dec.mcast``
463          mirror                ``dec.mirror``
511:464      reserved              zero
===========  ====================  =========================================================

Fields of a header that is absent are those of the parse result (zero). Reserved key bits are
zero, so a mask bit set there makes a frame match only if the match bit is zero too.

Modes
~~~~~

``CAP_CTRL.arm`` (write 1) empties the buffer (count, write index, trigger state) and starts
recording in the mode of ``CAP_CTRL.mode``; ``CAP_CTRL.stop`` (write 1) stops it. The first
recorded frame after arm is entry 0.

* **Until full** (mode 0): every matching frame is recorded at the next entry. The first
  match is the trigger. When the buffer holds ``CAP_ENTRIES`` records, recording stops
  (``done``) and interrupt bit 7 is raised; the write index is then 0 and ``wrapped`` stays
  clear (it is set only by a ring that has written its last entry).
* **Ring** (mode 1): every frame is recorded, the oldest entry being overwritten once the
  buffer has wrapped. The first matching frame is the trigger and is recorded; then ``N`` =
  ``CAP_POST`` more frames are recorded (``N`` at most ``CAP_ENTRIES - 1``; larger values act as
  ``CAP_ENTRIES - 1``), and recording stops (``done``, interrupt bit 7). The buffer then holds
  the trigger frame, the ``N`` frames after it and up to ``CAP_ENTRIES - N - 1`` frames before it,
  oldest first from ``CAP_WR_INDEX`` when ``wrapped``, else from entry 0.

At the trigger (both modes): ``triggered`` is set, ``CAP_TRIGGER_INDEX`` takes the trigger
frame's entry, interrupt bit 6 is raised, the counters freeze when ``CAP_CTRL.freeze`` is set,
and the tracer follows the trigger frame when ``CAP_CTRL.trace`` is set (section "Packet
tracer"). ``CAP_MATCHES`` counts the matching frames since arm while recording (32 bits,
wrapping). One frame is recorded per decision, so the buffer keeps up with any decision rate.

Header bytes
~~~~~~~~~~~~

Every frame's first 128 bytes are written, as they pass on the core bus from the ingress
aggregator to the parser, into a staging memory of ``CAP_STAGE_ROWS`` rows (128 at
Edge-switch, 64 at Lab-min) indexed by the low bits of the packet tag, 16 columns of one
8-byte lane each, with the tag. A recorded frame's row is read when its decision arrives and
written with the metadata into the capture memory. The staging rows cover every frame between
the core bus and the decision (the resolver holds at most ``DEC_FIFO_DEPTH`` frames, the
parser fewer than ten); should a row have been overwritten by a later frame (its tag differs),
the record is kept with ``hdr_lost`` set and undefined bytes. Bytes past the frame's length
are undefined; ``hdr_bytes`` gives how many are the frame's.

``TBL_CAPTURE`` (14)
~~~~~~~~~~~~~~~~~~~~

``READ`` only (else ``TBL_ERR_OP``). ``index = entry * 16 + w``, entry below ``CAP_ENTRIES``,
``w`` 0 to 8, else ``TBL_ERR_RANGE``. ``w`` = 0..7: ``rdata`` byte ``i`` (bits ``8i+7:8i``) is
frame byte ``16w + i``. ``w`` = 8: the metadata record below. Entries not written since arm
read undefined data (``CAP_COUNT`` says which are written). Reads are served while recording
runs, in a cycle without a capture write (capture writes come at most one per decision, so a
read waits a few cycles at most at line rate).

Metadata record (``w`` = 8):

=========  ===============  ==========================================================
Bits       Field            Meaning
=========  ===============  ==========================================================
11:0       tag              packet tag
15:12      src_port         ingress port
26:16      frame_len        frame bytes
31:27      reserved         zero
55:32      cycle            ``now`` of the decision handshake
63:56      hdr_bytes        ``min(frame_len, 128)``
74:64      presence         parse presence vector
75         malformed        parse result
79:76      malformed_cause  ``ita_malformed_e``
80         fragmented       parse result
81         rx_error         the frame ended with a tuser error
82         injected         the frame came from the CPU port
83         hdr_lost         the staging row was overwritten; bytes undefined
85:84      action           ``ita_action_e``
89:86      dst_port         decision's egress port (CPU port for a trap)
92:90      queue            decision's queue
93         mcast            multicast decision
103:94     mcast_group      group
104        mirror           mirror copy requested
109:105    drop_reason      ``ita_drop_reason_e``
113:110    trap_reason      ``ita_trap_reason_e``
114        trigger          this record is the trigger frame
115        match            the frame matched the trigger key
116        depth_exceeded   parse result
117        ipv4_cksum_bad   parse result (``ipv4_cksum_bad``)
127:118    reserved         zero
=========  ===============  ==========================================================

Packet tracer
-------------

A frame is traced when it enters the core bus with its inject metadata's ``trace`` bit (bit 12
of the CPU inject header, ``ita_inject_hdr_t.trace``) and ``TRACE_CTRL.enable`` is set, or
when it is the capture trigger frame and ``CAP_CTRL.trace`` is set. One frame is followed at a
time: a traced frame that arrives while a trace is in progress is not followed and counted in
``TRACE_STATUS.missed``. The record is assembled from what each stage reports, recognised by
the packet tag up to the join of decision and stored packet, and after it by the frame's head
cell (unique while the frame is in the buffer) and, once a copy is dequeued, its egress port.

Trace taps
~~~~~~~~~~

The aggregator, parser, resolver decision, stored packet, dequeue, copy and transmit reports
are interfaces between units at the top level. Five reports come from small registered taps in
the units (``ita_pkg``, "Trace taps"); each is a register loaded from values the unit already
computes, valid for one cycle, and adds no logic to the unit's datapath (the load-balancing
tap's per-port LAG choices travel beside it through the routed path: load-balancing chapter,
"Trace"):

=========================  ==============================================================
Tap (unit, signal)         Valid, and what it carries
=========================  ==============================================================
exact match                the resolver's bridged merge (the merge every packet passes,
(``ita_action_resolver``,  routed or not) of a frame with the trace flag
``o_trace_em``)            (``ita_parse_result_t.inject.trace``) that issued an
                           exact-match request: tag; the response's destination hit, port,
                           group entry flag, group and entry index, source hit, port and
                           entry index
prefix match               stage F of the routed path for a routed frame with the trace flag
(``ita_res_route``,        whose route was looked up (routing checks passed): tag; the
``o_trace_lpm``)           route hit, the next-hop index, and the next-hop entry's action
                           and port (zero on a miss)
admission                  every J-stage outcome of the queue manager to which admission
(``ita_queue_manager``,    applies (a unicast pair that is neither aborted, dropped nor
``o_trace_adm``)           handed to the replicator, or a copy of a packet that has copies):
                           copy flag, tag (pairs; zero for copies), head cell, queue,
                           ``Q[q]`` and ``alpha * F`` as the rule compares them (admission
                           chapter, "Timing of the values used"), the threshold-off flag
                           (``ALPHA[q] >= 10``), kept, and the drop reason (``DROP_NONE``
                           when kept; ``DROP_ADMISSION``, ``DROP_TRAP_OVERFLOW``, or
                           ``DROP_BUFFER_FULL`` for a copy refused for want of a copy
                           descriptor)
load balancing             the decision of a frame with the trace flag as the resolver pushes
(``ita_res_route``,        it into its decision FIFO (either exit of the routed path), two
``o_trace_lb``)            cycles later: tag, the frame's flow hash, the ECMP group and the
                           chosen member (or none), the LAG group and the chosen member (or
                           none), as the load-balancing chapter ("Trace") defines them
editor                     every frame copy's step 0 in the packet editor (E1): egress port,
(``ita_editor``,           head cell, and the edits applied (effective operations, below)
``o_trace_edit``, through
the egress dispatcher)
=========================  ==============================================================

Stages
~~~~~~

Each stage is recorded once, by the first report that matches, and sets its bit of
``stages``; a stage whose report does not come, or came before the trace started, leaves its
fields and its bit zero. Every stage's match is qualified by its own ``stages`` bit: the
12-bit packet tag wraps after 4,096 frames (about 8,600 core cycles at line rate), so a frame
that waits longer, for example in the queue of a paused port, sees later frames with its tag
pass the parser and the resolver, and their reports must not replace its recorded parser and
resolver stages or end its trace as dropped.

===================  ========================================================================
Stage (bit)          Taken from, and how the traced frame is recognised
===================  ========================================================================
aggregator (0)       the core-bus word that starts the frame (its ``sop`` transfer): port,
                     lane, cycle, length; the tag starts the trace
parser (1)           the parse result with the trace's tag: presence, offsets, 5-tuple,
                     cause, cycle
ternary ACL          the ACL result with the trace's tag (``ita_acl`` ``o_res``, one per
(``acl_seen``)       parse result at the resolver's bridged merge, looked up or not): the
                     rule and its profile; recorded once, guarded by ``acl_seen`` (word 6)
                     as the other stages by their bits; a trigger trace has none
exact match (2)      the exact-match tap with the trace's tag
prefix match (3)     the prefix-match tap with the trace's tag
resolver (4)         the decision with the trace's tag: action, ports, queue, reasons, group,
                     mirror, edit next hop, cycle
load balancing       the resolver's load-balancing tap with the trace's tag (one per
(``lb_seen``)        decision, two cycles after the resolver pushes it): flow hash, ECMP and
                     LAG groups and members; recorded once, guarded by ``lb_seen`` (word 0)
                     as the other stages by their bits; part of the resolver's report, so a
                     trigger trace has none. It comes no later than a drop can end the trace:
                     the decision leaves the FIFO's output register one cycle after its push
                     at the earliest, its tracer register takes it one cycle later and the
                     drop ends the trace in the cycle after that, with the tap's stage
buffer (5)           the stored-packet record with the trace's tag: head cell, cells, abort,
                     cycle
admission (6)        the admission tap of a pair with the trace's tag, or, for a frame
                     handed to the replicator, of the first copy with the trace's head cell
                     (after the buffer stage); after the replication stage every copy's
                     admission tap with the trace's head cell that refuses the copy is
                     counted in ``refused`` (word 6), the first copy's included
dequeue (7)          the first dequeue response with the trace's head cell, ingress port and
                     length: queue, enqueue timestamp, cycle, latency, copy and mirror flags,
                     egress port (``qid / queues_per_port``)
replication (8)      the first copy (``ita_copy_req_t.first``) of the replicator to the queue
                     manager, at its handshake, with the trace's head cell: number of copies
editor (9)           the editor tap with the dequeued copy's head cell and egress port (after
                     the dequeue)
egress (10)          the packet editor's transmit report (``o_done_valid`` of the egress
                     dispatcher, with ``o_evt_tx``) with the dequeued copy's head cell and
                     egress port: port, edited length, cycle
===================  ========================================================================

A trace of the capture trigger frame starts at the trigger, after its decision: its
aggregator, parser and resolver stages come from the capture's metadata (port, length,
presence, malformed flags, decision) and their other fields are zero; its exact-match and
prefix-match stages stay zero. Its stored record and admission may have passed before the
trigger: the dequeue is then recognised by queue, ingress port and length, which another frame
of the same port, length and queue dequeued first can also match (listed in the known issues),
and the head cell for the editor and egress stages is the dequeue's.

End of a trace
~~~~~~~~~~~~~~

A trace completes, and its record is written and interrupt bit 8 raised, when:

* the egress report of the dequeued copy arrives (verdict 1, transmitted);
* the decision is a drop and the stored record has been seen (verdict 2), or the stored record
  is aborted and the decision has been seen (verdict 3);
* the admission tap of the traced pair (not a copy) refuses it (verdict 5);
* the count of refused copies of a frame handed to the replicator reaches the number of
  copies of its replication stage, that is every copy was refused at admission (verdict 5,
  in the cycle after the last refusal was counted). A frame of which only some copies are
  refused goes on: it ends with the transmit report of the copy dequeued first (verdict 1) or
  by the timeout, and ``refused`` says how many copies were refused until then;
* the replicator's first copy of the traced frame carries zero copies (verdict 6: no copy, the
  packet is freed);
* else ``TRACE_TIMEOUT + 1`` core cycles after both the decision and the stored record were
  seen (verdict 4: not transmitted within the time, for example a copy held in the queue of a
  paused port or of a stopped queue, or dequeued but not yet sent). The timer counts from the
  cycle both are seen and is not restarted by later stages.

When several apply in one cycle the first in the order 1, 2, 3, 5, 6, 4 gives the verdict; a
frame with a drop decision and an aborted stored record therefore ends with verdict 2. A
trigger trace of a drop ends at once (verdict 2). The stages reported in the cycle a trace
ends are recorded.

A packet cut by a port reset (:doc:`action_resolver`, "Learning") is captured and traced like
any other frame: its capture record holds its decision and the bytes that passed on the core bus
(after the cut not the frame's), and its trace ends as aborted (verdict 3); neither record
changes a table or a counter, so capture and trace do not wait for the packet's end.

Record store: ``TRACE_RECORDS`` = 4 records in a ring; trace number ``n`` (counted from 0 after
reset or ``TRACE_CTRL.clear``) is record ``n mod 4``. ``TRACE_STATUS.done_count`` is the number
of traces completed (8 bits, wrapping).

``TBL_TRACE`` (15), ``READ`` only (else ``TBL_ERR_OP``): ``index = record * 8 + w``, record 0 to
3, ``w`` 0 to 7, else ``TBL_ERR_RANGE``. Record layout (128-bit words; fields not listed and
reserved fields are zero, as are the fields of a stage not recorded):

====  ========  ===================  ======================================================
w     Bits      Field                Meaning
====  ========  ===================  ======================================================
0     11:0      tag                  packet tag
0     19:12     seq                  trace number, modulo 256
0     30:20     stages               bit per stage recorded (table "Stages")
0     31        by_trigger           traced as the capture trigger frame
0     34:32     verdict              1 transmitted, 2 dropped by the resolver, 3 aborted by
                                     the buffer, 4 not transmitted within
                                     ``TRACE_TIMEOUT``, 5 refused at admission, 6 no copy
0     38:35     agg_port             ingress port
0     41:39     agg_lane             start lane on the core bus
0     65:42     agg_cycle            cycle of the starting word
0     76:66     frame_len            frame bytes
0     108:77    flow_hash            the frame's flow hash (load-balancing chapter, "Flow
                                     hash"), every frame's, load-balanced or not
0     109       lb_seen              the load-balancing tap with the trace's tag was
                                     recorded (section "Stages")
0     110       ecmp                 the routed rules reached an ECMP next hop (rule 5e2)
0     111       ecmp_chosen          a member of its group was chosen (clear: the group
                                     index past ``CFG.ecmp_groups`` or no enabled member)
0     115:112   ecmp_member          the chosen member ``m`` (``TBL_ECMP_GROUP`` index
                                     ``g * ecmp_members + m``), zero unless ``ecmp_chosen``
0     127:116   ecmp_group           the group ``g``: the ECMP next hop's index, zero unless
                                     ``ecmp``
1     10:0      presence             parse presence vector
1     11        malformed
1     15:12     malformed_cause
1     16        fragmented
1     24:17     payload_offset
1     112:25    hdr_offset           11 offsets of 8 bits, ``ita_pres_e`` order from bit 25
1     120:113   ip_proto
1     121       depth_exceeded
1     122       ipv4_cksum_bad
2     127:0     src_ip
3     127:0     dst_ip
4     15:0      l4_src_port
4     31:16     l4_dst_port
4     55:32     parse_cycle          cycle of the parse result
4     56        em_dst_hit           destination entry found
4     60:57     em_dst_port          its port (zero on a miss)
4     61        em_src_hit           source entry found
4     65:62     em_src_port          its port (zero on a miss)
4     80:66     em_src_index         its entry index: bucket entries, then the CAM from
                                     the bucket entries' count (zero on a miss)
4     81        lpm_hit              route found
4     93:82     lpm_nexthop          its next-hop index (zero on a miss)
4     108:94    em_dst_index         destination entry index (as em_src_index)
4     109       em_dst_mcast         the destination entry names a group
4     119:110   em_dst_group         its group (zero unless em_dst_mcast)
4     121:120   nh_action            next-hop entry's action (``ita_nh_action_e``; zero on a
                                     route miss)
4     125:122   nh_port              next-hop entry's port (zero on a route miss)
5     1:0       action               ``ita_action_e``
5     5:2       dst_port
5     8:6       queue
5     9         mcast
5     19:10     mcast_group
5     20        mirror
5     24:21     mirror_port
5     29:25     drop_reason
5     33:30     trap_reason
5     34        l3_routed
5     46:35     nexthop              edit next hop
5     70:47     dec_cycle            cycle of the decision
5     84:71     head_cell            stored packet
5     89:85     cells
5     90        aborted
5     95:91     abort_reason
5     119:96    stored_cycle
5     120       lag                  the destination port of the deciding rule is a member
                                     port of a LAG group (rule L2 or L3 applied)
5     121       lag_chosen           a member of that group was chosen (clear: rule L2,
                                     no enabled member)
5     124:122   lag_group            the group ``k``, zero unless ``lag``
5     127:125   lag_member           the chosen member ``m`` (``TBL_LAG_GROUP`` index
                                     ``k * lag_members + m``), zero unless ``lag_chosen``
6     6:0       qid                  queue of the dequeued copy
6     30:7      enq_cycle            enqueue timestamp (join)
6     31        acl_seen             the ternary ACL result with the trace's tag was
                                     recorded (section "Stages")
6     32        acl_hit              a valid rule matched (``ita_acl_result_t.hit``)
6     41:33     acl_rule             the lowest matching rule (zero on a miss)
6     55:42     acl_action           its action profile as ``ACL_PROFILE`` holds it (bits
                                     13:0: kind, mirror, queue, DSCP), zero on a miss,
                                     whether or not the resolver's rule 11 applied it
6     87:64     deq_cycle            cycle of the dequeue response
6     111:88    latency              ``deq_cycle - enq_cycle`` modulo 2^24; ``2^24 - 1``
                                     for an aged copy (waited ``2^24`` cycles or more)
6     112       copy                 a replicated copy
6     113       deq_mirror           a mirror copy
6     119:114   copies               replication: copies of the packet (first copy's
                                     ``copies``, 0 to ``MAX_COPIES``)
6     125:120   refused              copies of the packet refused at admission (section
                                     "Stages", admission), 0 to ``copies``
7     3:0       egress_port          the dequeued copy's port (``qid / queues_per_port``)
7     27:4      tx_cycle             cycle of the egress report
7     38:28     tx_len               edited frame bytes sent (the egress report's bytes)
7     39        ed_mac               MAC rewrite (routed copy: destination from the next hop,
                                     source the router MAC)
7     40        ed_ttl               TTL or hop-limit decrement
7     41        ed_cksum             incremental IPv4 checksum update
7     42        ed_vlan_push         a tag pushed
7     43        ed_vlan_pop          the outer tag removed (a pop, or the untag below)
7     44        ed_vlan_rewrite      the outer tag's VID and PCP rewritten
7     45        ed_untag             the egress port's default VLAN sent untagged
7     47:46     ed_mpls_op           MPLS operation applied (``ita_mpls_op_e``)
7     49:48     ed_mpls_push         labels pushed (0 to 2)
7     60:50     ed_len               edited length decided at step 0
7     67:61     adm_qid              queue of the admission
7     85:68     adm_occupancy        ``Q[q]`` compared by the rule (cells)
7     103:86    adm_threshold        ``alpha * F`` compared by the rule (cells): the rule's
                                     shift of ``F`` for every code ``a`` of ``ALPHA[q]``
                                     (``F << (a - 6)`` for ``a >= 6``, ``F >> (6 - a)``
                                     below), modulo 2^18, also when the code switches the
                                     threshold off
7     104       adm_dyn_off          the dynamic threshold is off (``ALPHA[q] >= 10``)
7     105       adm_kept             admitted
7     110:106   adm_reason           ``ita_drop_reason_e`` of a refusal, else ``DROP_NONE``
====  ========  ===================  ======================================================

Load-balancing fields (words 0 and 5, ``lb_seen``) are the choices the lookup rules (rules 5
and 6 of :doc:`action_resolver`) made for the frame, as the load-balancing chapter ("Trace")
defines them, whether or not rule 11 (the ACL) then changed the decision; with ``dst_port``
(word 5) and the bucket tables they show why a flow took its member: the ECMP bucket is
``flow_hash[log2(ecmp_buckets)-1:0]``, the LAG bucket ``flow_hash[16 +: log2(lag_buckets)]``,
and a chosen member other than the bucket's member is a failover.

Editor fields are those of the frame copy as the packet editor chapter defines its effective
operations: ``ed_mac`` is the copy's routed flag (edit index above 0), ``ed_ttl`` its
``ttl_edit`` (routed, an IPv4 or IPv6 header present, and no MPLS swap taking place),
``ed_cksum`` is ``ed_ttl`` with an
IPv4 header, ``ed_vlan_push`` a push not cancelled by the untag, ``ed_vlan_pop`` a pop or the
untag of an outer tag that is not pushed, ``ed_vlan_rewrite`` a rewrite not cancelled by the
untag, ``ed_untag`` the untag decision, ``ed_mpls_op`` the record's effective MPLS operation,
``ed_mpls_push`` 2 for a two-label push, 1 for a one-label push, else 0, and ``ed_len`` the
edited length (at least 60).

Interrupts
----------

Three sources of the control unit's interrupt registers, each a one-cycle pulse:

=====  ==================  ==========================================================
Bit    Source              Condition
=====  ==================  ==========================================================
6      capture_trigger     the capture trigger frame was recorded (and the counters
                           froze if ``CAP_CTRL.freeze``)
7      capture_done        recording stopped: the buffer is full (until full), or the
                           ``N`` frames after the trigger are recorded (ring)
8      trace_done          a trace record was written
=====  ==================  ==========================================================

Registers (0x0B00 - 0x0CFF)
---------------------------

Served by ``ita_obs_regs`` through the control unit's register file (which decodes the range
and passes the word offset, the write data and the strobes); every other address of the range
is unmapped (SLVERR). Byte strobes are honoured; a WO1 bit acts only with its lane strobed.

=========  =====================  =====  =================================================
Address    Register               Type   Fields
=========  =====================  =====  =================================================
0x0B00     ``FREEZE``             mixed  [0] frozen (RO); [1] release (WO1); [2] freeze
                                         (WO1)
0x0B04     ``HIST_CFG``           RW     [23:0] base (reset 64); [28:24] shift (reset 6;
                                         values above 23 act as 23)
0x0B10     ``CAP_CTRL``           mixed  [0] arm (WO1); [1] stop (WO1); [4] mode (RW: 0
                                         until full, 1 ring); [5] freeze (RW); [6] trace
                                         (RW); reset 0
0x0B14     ``CAP_POST``           RW     [8:0] frames recorded after the trigger in ring
                                         mode (reset 0)
0x0B18     ``CAP_STATUS``         RO     [0] running; [1] triggered; [2] done; [3] wrapped (ring
                                         mode only);
                                         [25:16] count (records held, 0 to
                                         ``CAP_ENTRIES``)
0x0B1C     ``CAP_INDEX``          RO     [8:0] write index (next entry); [24:16] trigger
                                         index
0x0B20     ``CAP_MATCHES``        RO     [31:0] matching frames since arm, wrapping
0x0B40+4i  ``CAP_MATCH[i]``       RW     key bits 32i+31:32i, i = 0 to 15 (reset 0)
0x0B80+4i  ``CAP_MASK[i]``        RW     mask of the same bits (reset 0)
0x0C00     ``TRACE_CTRL``         mixed  [0] enable (RW, reset 1); [1] clear (WO1: forget
                                         the records and the trace in progress, zero the
                                         counts)
0x0C04     ``TRACE_STATUS``       RO     [0] busy (a trace in progress); [6:4] records held
                                         (0 to 4); [15:8] done_count; [31:16] missed
                                         (saturating)
0x0C08     ``TRACE_TIMEOUT``      RW     [23:0] core cycles (reset 0x100000)
=========  =====================  =====  =================================================

Reset values are those after the core reset. ``CAP_STATUS`` after reset: all zero (not
running). Writing ``arm`` while running restarts the capture. ``stop`` sets ``done`` without
an interrupt.

Pipelines and timing
--------------------

Every memory follows the timing rule (address, data and enables from registers; read data
registered before logic). Trigger match: the 512-bit compare is split into 16 word compares in
one stage and their reduction in the next; the parse part is compared before the FIFO. Header
staging: the bus word is registered, the per-column lane select, row and enable are computed
into registers, then written. Capture: decision registered; FIFO head and staging read; match
combined; recording decision and write index; memory write. Histogram: delay subtract, base
subtract, shift and clamp, one stage each, then the bank. Watermarks: compare and update in one
stage per queue; adder trees one add per stage. Tracer: every report and tap registered on
arrival, then compared with the trace's tag, head cell or port (one compare of at most 14 bits
per stage) into the record registers; the count of refused copies is compared with the copies
from the record registers, a cycle after the refusal; the taps in the units are registers
loaded from values the unit already computes.

Table access: ``TBL_CAPTURE``, ``TBL_TRACE``, ``TBL_WATERMARK`` and ``TBL_HIST`` each have an
instance of one sequencer (``ita_obs_tbl_port``): take the request (cycle 0), decode (cycle 1:
the table's status for the operation and index, a refusal answered in cycle 2), request one
read or write and hold it until the table grants it (a memory in a cycle without a record write,
the histogram bank in an idle slot or, for a write, a cycle whose dequeue is on the written
bin; the watermarks and the snapshot bins at once), take the data when the table marks it
valid, answer in the next cycle. A write's data is taken from the bus by the table itself in
the request's cycle. The table supplies only its
decode, its grant and its data; the port's assertions check one request at a time, a grant
only for a held request, a request held until granted and a one-cycle response.

Parameters and checks
---------------------

``CFG`` sets ``NA``, ``NQ``, ``CAP_ENTRIES`` (a power of two, at most 512) and the staging
depth. Elaboration checks: capture entries a power of two and at most 512, the histogram rows
within the bank's index width. Assertions: one table response per request, the tag of a
decision equal to the tag at the head of the parse-key FIFO, no FIFO overflow, capture writes
at most one per cycle, no read of the staging row in flight.

Verification status
-------------------

Lint: Verilator ``-Wall --lint-only`` and slang on the top level in both shipped
configurations, behavioural and with the macro models (``make lint-top``), and Verible's format
check on the unit's files. The unit has no testbench of its own; its tests are top-level tests
with the reference model, written from this chapter (test plan, ``obs_*`` in
``dv/tests.list``). With the count of refused copies, ``obs_trace`` passes in Lab-min, seeds 1
and 2, and in Edge-switch, seed 1, run alone (60 records each, every field equal to the
model's, verdicts 1 to 6 among them). ``obs_capture`` passes in Lab-min, seed 1, and in
Edge-switch, seed 1 (``+obs_per_port=4``), with triggers on the ``mcast`` and ``mirror`` key bits
among its 28 captures (groups named by MAC entries, a MAC entry's mirror action and ingress
mirroring). ``counter_write`` writes live bins and watermarks (with the counters) while two
ports run at line rate: each answer against the model's dequeues or occupancy of the write's
access window, the written bins after the drain, later watermark reads in the model's range.
The latency histogram and the counter engine also run
in the statistics counters' unit testbench (``ita_stats_tb``, chapter :doc:`statistics`,
"Verification status"): bins and their snapshot against its model, with the dequeue responses
driven directly (``HIST_CFG`` changed only between dequeues; the freeze input toggled under
traffic). What the tests do not reach is in the known issues
(observability verification).

Timing (``make synth UNIT=ita_observe``, slow corner, before placement), with the count of
refused copies: 625 MHz met in both configurations, worst slack +258.3 ps on the register read
path (``i_reg_addr`` to ``o_reg_rdata``), 122,390 cells at Lab-min and 191,460 at
Edge-switch. With the age tracker (``make synth UNIT=ita_observe CONFIG=edge_switch``):
Edge-switch 234,135 cells (62,691 um2), of which ``ita_obs_age`` 42,751 cells (5,610 um2: 72
queues of four 15-bit counts with their increment, decrement and epoch add); worst slack
+258.3 ps, still the register read path; the twenty worst paths are all on it, so every path
of the age tracker has more than +274.6 ps. Lab-min (``CONFIG=lab_min``): 128,849 cells
(30,715 um2), ``ita_obs_age`` 7,408 cells (976 um2), worst slack +258.3 ps on the same register
read path. With the counter engine's row reads (both counters of a row per read):
Lab-min +258.3 ps, the same worst path, 123,177 cells (``make synth UNIT=ita_observe
CONFIG=lab_min``, before the age tracker).

With the table ports' abort of an access in flight (before the table writes): Edge-switch 236,072
cells (63,089.0 um2; ``ita_obs_age`` 43,223 cells, the counter engine
55,212), worst slack +258.3 ps, no failing endpoint, on the register read path (``i_reg_addr``
to ``o_reg_rdata``) (``make synth UNIT=ita_observe CONFIG=edge_switch``); Lab-min 130,958 cells
(31,066.6 um2; ``ita_obs_age`` 7,299, the counter engine 52,372), worst slack +258.3 ps on the
same path (``CONFIG=lab_min``).

With the table writes, the changed parts timed alone (``make synth UNIT=ita_obs_hist`` and
``UNIT=ita_obs_watermark``, ``CONFIG=edge_switch`` and ``CONFIG=lab_min``; the counter engine in
:doc:`statistics`), no failing endpoint: ``ita_obs_hist`` Edge-switch 15,666 cells, worst slack
+562.8 ps, Lab-min 9,009 cells, +564.1 ps (both from the ``i_clear`` input through the bank's
stage-2 selection and low add); ``ita_obs_watermark`` Edge-switch 74,034 cells, +396.7 ps,
Lab-min 19,694 cells, +476.5 ps (both from the ``i_freeze`` input to the table port's data
register). Alone, a unit's inputs carry the flow's input delay.

The whole unit with the table writes (``make synth UNIT=ita_observe NUM_CORES=2``, slow corner,
before placement, 625 MHz): ``CONFIG=lab_min`` 135,533 cells, 31,656.4 um2 (the counter engine
53,532 cells, ``ita_obs_watermark`` 19,518, ``ita_obs_capture`` 15,431, ``ita_obs_tracer``
10,693, ``ita_obs_hist`` 9,458, ``ita_obs_age`` 7,304), worst slack +251.4 ps, no failing
endpoint: the counter engine's table write's cycle decision (:doc:`statistics`), from its row
register ``row_r`` (fanout 37 with the macro address pins, 325.9 ps to its output) through the
compare with the banks' event rows into the table port's ``abort_r``; then the register read
path (``i_reg_addr`` to ``o_reg_rdata``) +258.3 ps, as before. ``CONFIG=edge_switch`` 243,014
cells, 63,980.2 um2 (``ita_obs_watermark`` 72,838 cells, the counter engine 56,159,
``ita_obs_age`` 42,615, ``ita_obs_cap_stage`` 18,758, ``ita_obs_hist`` 15,927,
``ita_obs_capture`` 15,097), worst slack +258.3 ps, no failing endpoint, on the register read
path (``i_reg_addr`` to ``o_reg_rdata``); the report's 20 worst paths are all on it (to
+273.5 ps). Both meet the design margin of 160 ps before placement.

After that run, with the load-balancing fields of the trace record (the tap register and its
stage guard): ``make synth UNIT=ita_obs_tracer CONFIG=lab_min`` meets the clock, worst slack +695.5 ps,
11,298 cells, 1,923.8 um2, from the ``i_timeout`` input into the trace state register; the
tracer was not timed alone before the change, nor in Edge-switch; ``ita_observe`` whole was not
timed again after it.
