Queue manager
=============

The queue manager (``rtl/queue``, top module ``ita_queue_manager``) pairs every forwarding
decision of the action resolver with the buffer manager's record of the same stored packet
(:doc:`../interfaces`, "Join and enqueue"), drops the pair or gives it a packet descriptor, and
keeps the egress queues as linked lists of descriptors: every queue of the configuration
(``NQ = (NP + 1) * queues_per_port``: 72 in Edge-switch, 20 in Lab-min, the CPU port's
``queues_per_port`` queues last) with its head, tail, packet count and byte count. It sustains
one join (and so one enqueue) and one dequeue per core cycle, with enqueue and dequeue of one
queue in the same cycle, and stamps each descriptor with the core cycle of its join. The cells
themselves stay in the buffer manager, which also keeps each packet's cell chain; a descriptor
holds the head cell and the cell count.

Function
--------

* Join (J stage): the n-th decision with the n-th stored packet, taken from input buffers
  of 2 decisions and 32 stored records (ready registered: ``o_dec_ready``/``o_pkt_ready`` are
  "buffer not full"; a word that the join takes in its arrival cycle bypasses an empty
  buffer). A stored record is issued about four cycles after its packet's last bus word, its
  decision only after the parse and the lookups, so at one packet per cycle the records of
  the packets in between wait here instead of stalling the buffer manager and the bus.
* Drop order, first reason wins: the stored packet is aborted (its ``abort_reason``:
  ``DROP_RX_ERROR``, ``DROP_BUFFER_FULL`` or ``DROP_ABORT_EXHAUSTED``); the decision is
  ``ACT_DROP`` (its ``drop_reason``); no free descriptor (``DROP_BUFFER_FULL``). Admission
  thresholds (``DROP_ADMISSION``, ``DROP_TRAP_OVERFLOW``) are not built yet: no pair is dropped
  for queue occupancy.
* Reference sets: a kept pair sends ``ita_refset_t`` with ``copies = 1``; a pair dropped by
  its decision or for want of a descriptor sends ``copies = 0`` (the buffer manager frees the
  cells). An aborted record sends no reference set: the buffer manager has freed its cells
  already. Reference sets leave through a two-entry FIFO in join order; the join waits while
  that FIFO is full (``i_refset_ready`` low stalls the join and, through the input buffers,
  both producers).
* Ordering of reference set and enqueue: a kept packet's enqueue travels with its reference
  set and enters the queue lists only in the cycle after the buffer manager has taken that
  reference set. While the FIFO is empty, J offers its reference set directly on
  ``o_refset`` (the valid comes from J, never from ``i_refset_ready``); one not taken in that
  cycle enters the FIFO and is offered from there, unchanged, until taken. The buffer manager writes a packet's count when it
  takes the reference set and expects no ``tx_done`` before that; without this ordering, a
  reference set held back behind drops (``o_refset_ready`` low while the buffer manager frees
  dropped packets) would let the packet be dequeued, read and reported done first.
* Queue index: ``qid = dst_port * queues_per_port + queue_id`` for ``ACT_FORWARD``; for
  ``ACT_TRAP`` the CPU port replaces ``dst_port`` and the decision's ``queue_id`` is kept.
  Multicast groups and mirror copies are not expanded here (the multicast replicator's job):
  ``mcast``, ``mcast_group`` and ``mirror_port`` are ignored; ``mirror`` and ``trace`` travel in
  the descriptor.
* Descriptor: everything ``ita_deq_desc_t`` carries except its ``qid`` (head cell, cell
  count, frame length, ingress port, ``timestamp``, action, trap reason, mirror and trace
  flags, edit instructions): 142 bits. ``timestamp`` is a free-running 24-bit counter of core
  cycles (reset to zero, wraps) sampled in the J cycle.
* Dequeue: ``i_deq_valid``/``i_deq_qid`` (the egress dispatcher's request for a non-empty
  queue) returns the head descriptor on ``o_deq_valid``/``o_deq`` exactly ``DEQ_LATENCY = 2``
  cycles later and releases the descriptor to the free list.
* Statistics events: ``o_evt_drop`` once per dropped pair (ingress port, reason, bytes, and the
  queue when the decision named one, that is unless the decision itself dropped),
  ``o_evt_enq`` once per enqueue, ``o_evt_deq`` once per dequeue (queue, bytes).
* Table access, read only, in idle slots: ``TBL_QUEUE`` (a queue's head, tail, bytes,
  packets) and ``TBL_DESC`` (a descriptor's fields and link, or its edit record); see
  "Table access" below.

Not built yet: admission, the ``o_q_bytes``/``o_q_pkts`` occupancy ports named in
:doc:`../interfaces` (the byte and packet counts exist inside and are readable through
``TBL_QUEUE``; the ports arrive with admission and the full scheduler, with their top-level
connections). Until the egress scheduler's DWRR group and shapers land, every queue is
served by strict priority within its port (:doc:`egress_dispatcher`). All ``NQ`` queues
exist and carry traffic: the action resolver takes the queue from the outer VLAN tag's PCP or
from the CPU inject header, and traps go to the CPU port's queue 0.

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG``; localparam ``NQ = ita_num_queues(CFG)``.

====================  =====  ======================  ==========================================
Port                  Dir    Type / width            Meaning
====================  =====  ======================  ==========================================
``i_clk``             in     1                       core clock
``i_rst_n``           in     1                       synchronized core reset, active low
``i_dec_valid``       in     1                       decision (valid/ready)
``o_dec_ready``       out    1                       registered
``i_dec``             in     ``ita_decision_t``
``i_pkt_valid``       in     1                       stored packet (valid/ready)
``o_pkt_ready``       out    1                       registered
``i_pkt``             in     ``ita_pkt_stored_t``
``o_refset_valid``    out    1                       reference set (valid/ready): from J or
                                                     from the FIFO (not from ready)
``i_refset_ready``    in     1
``o_refset``          out    ``ita_refset_t``
``o_q_nonempty``      out    ``[NQ-1:0]``            registered
``i_deq_valid``       in     1                       dequeue request (pulse)
``i_deq_qid``         in     ``ita_qid_t``           a non-empty queue (asserted)
``o_deq_valid``       out    1                       ``DEQ_LATENCY`` after the request
``o_deq``             out    ``ita_deq_desc_t``      from the descriptor RAM output
``o_evt_drop``        out    ``ita_stat_evt_t``      registered
``o_evt_enq``         out    ``ita_stat_evt_t``      from the L-stage registers
``o_evt_deq``         out    ``ita_stat_evt_t``      registered, one cycle after ``o_deq``
``i_tbl_req``         in     ``ita_tbl_req_t``       table access (pulse)
``o_tbl_rsp``         out    ``ita_tbl_rsp_t``       registered
====================  =====  ======================  ==========================================

Block diagram
-------------

::

   i_dec --> [2-entry buffer] --+                              +--> o_refset (direct, or
                                +--> J: join, drop order, -----+    FIFO of refset + enqueue)
   i_pkt --> [2-entry buffer] --+    descriptor, timestamp      |--> o_evt_drop
                                       ^ free descriptor        v enqueue when refset taken
                                       |                        v L registers --> o_evt_enq
                 ita_queue_desc_free --+                        |
                 (counter, ring RAM,  <--- released (C) --+     v
                  4-entry prefetch)                        |  ita_queue_lists
                                                           +- L: counts, non-empty, head/tail
   i_deq_valid/qid ----------------------------------------->   C: descriptor + link RAMs
   ita_queue_tbl (slot) ------------------------------------>   W: head write-back --> o_deq
                                                                |
                                   ita_queue_bytes <--- E (L+2) and D (W) byte updates

Files: ``ita_queue_manager.sv`` (input buffers, join, the reference-set and enqueue FIFO,
events, the byte-count pipeline), ``ita_queue_lists.sv`` (queue state and the linked lists),
``ita_queue_desc_free.sv`` (descriptor free list), ``ita_queue_bytes.sv`` (byte counts),
``ita_queue_tbl.sv`` (table access).

Pipeline
--------

=======  ======================================================================================
Stage    Work
=======  ======================================================================================
J        Both heads present, no queue read pending, the refset FIFO has room (or the record is
         aborted), and a descriptor prefetched (or none left anywhere): take both, choose keep
         or drop, take the descriptor, offer the reference set (directly past an empty FIFO,
         else pushed with its enqueue), register the drop event. When the reference set
         offered in this cycle (J's own or the FIFO head's) is taken, its enqueue, if kept, is
         registered into L.
L        ``ita_queue_lists`` stage L for the enqueue and for a dequeue request of this cycle:
         update the packet counts and ``o_q_nonempty`` (visible the next cycle), read head and
         tail with forwarding from C and W (below).
C        Enqueue: write the descriptor RAM at the new descriptor; into an empty queue write the
         head, else write the link RAM at the old tail; write the tail. Dequeue: read the
         descriptor RAM and the link RAM at the head; release the head descriptor.
W        Dequeue: the RAM outputs are ``o_deq`` (``o_deq_valid``); the link just read becomes
         the queue's head unless the queue emptied.
=======  ======================================================================================

An enqueue decided in J at cycle ``t`` has its reference set taken at ``t`` when
``i_refset_ready`` is high (as it is outside bursts of drops), is in L at ``t + 1`` and shows in
``o_q_nonempty`` at ``t + 2`` (later by the cycles the reference set waits); a dequeue requested
at ``t`` clears ``o_q_nonempty`` (when it took the last packet) at ``t + 1`` and returns its
descriptor at ``t + 2``. This is the cycle budget's "join, admission, enqueue", 2 cycles.

Hazards and forwarding
~~~~~~~~~~~~~~~~~~~~~~

All are resolved in the queue state registers; no RAM is searched.

* **Enqueue and dequeue of one queue in one L cycle.** The dequeue goes first. On a queue
  holding exactly one packet it takes that packet (``c_last``), and the enqueue sees the queue
  empty and writes the head itself in C instead of a link; the count stays one and
  ``o_q_nonempty`` stays set. On a longer queue the enqueue links behind the tail, which is
  never the dequeued head, so the link write and the link read of that C cycle address
  different descriptors (asserted).
* **Two dequeues of one queue in consecutive cycles.** The second one's head is the link the
  first one reads in C; it arrives on the link RAM output in the second one's C cycle, and a
  registered select (``c_head_from_ram_r``) puts that output on the RAM read address. This is
  the one RAM-output-to-RAM-address path of the unit.
* **A dequeue two cycles after another of the same queue** reads the head from the link RAM
  output while W writes the same value into the head register.
* **An enqueue into an empty queue in C** forwards the new descriptor as the head to a
  dequeue in L; it also wins over a W write-back to the same queue's head (that write-back
  names a packet already dequeued).
* **Tail**: only C writes tails; an L-stage tail read forwards the C-stage descriptor of the
  same queue.
* **Descriptor RAM**: a descriptor is written in its enqueue's C cycle and can be read at the
  earliest in the next cycle (a dequeue of it needs the enqueue's L cycle to have passed), so
  the RAM's old-data-on-collision rule never applies; a released descriptor is handed out
  again at the earliest three cycles later.

Descriptor free list
~~~~~~~~~~~~~~~~~~~~

``ND = ita_num_descs(CFG)`` descriptors, one per cell (16384; 256). After reset descriptors
come from a counter, so no initialization walk is needed; released ones are written into a ring
(``ita_ram_1r1w``) and fetched from it once the counter is exhausted. A four-entry prefetch FIFO
(registered ``o_avail``) hides the ring's read latency and sustains one allocation per cycle
alongside one release per cycle. When the prefetch is momentarily empty but descriptors exist
(the ring read in flight), J waits; only when none is left anywhere does a pair drop with
``DROP_BUFFER_FULL``. With one descriptor per cell this cannot happen while the buffer manager
holds a free cell for the packet, so in practice a buffer-full drop comes from the buffer
manager.

Byte counts
~~~~~~~~~~~

``ita_queue_bytes`` keeps one count per queue (frame bytes, as on the stream) with two updates
per cycle: E adds an enqueued length (two cycles after the enqueue's L stage), D subtracts a
dequeued length (in the dequeue's W stage). Each update is a two-stage read-modify-write with
forwarding from the previous result; E and D on the same queue in one cycle are merged into one
net write. The table read of a queue uses the E port in its W cycle, which the join keeps free.

Memories
--------

Arrays over 4,096 bits go through ``ita_ram_1r1w`` and are tiled onto the ASAP7 register
files under ``ITA_USE_ASAP7_MACROS`` (tiling from ``ita_ram_pkg::ita_regfile_tiling``, which
packs narrow entries several to a row under the write mask); smaller ones are flops. Every
RAM here needs a read and a write in the same cycle, so none can use the one-port
``fakeram`` macros: the descriptor RAM is written by the enqueue and read by the dequeue, the
link RAM likewise, the ring is pushed by a release while it is fetched for an allocation.

======================  ==================  =======================  ===========================  ================
Memory                  Edge-switch         Accesses per cycle       Edge-switch storage          Lab-min
======================  ==================  =======================  ===========================  ================
Descriptor data         16384 x 142         1 W (C), 1 R (C)         284 x fakeregfile_128x64     256 x 142:
                                                                     (71 x 4, 32 entries a row)   5 x 128x64
Descriptor link         16384 x 14          1 W (C), 1 R (C)         28 x fakeregfile_128x64      256 x 8, flops
                                                                     (7 x 4, 32 entries a row)
Descriptor free ring    16384 x 14          1 W, 1 R                 28 x fakeregfile_128x64      256 x 8, flops
Head, tail              2 x 72 x 14         2 R (L), 2 W (C, W)      flops, 2016 bits             2 x 20 x 8
Packet counts           72 x 15             2 updates                flops, 1080 bits             20 x 9
Byte counts             72 x 21             2 read-modify-writes     flops, 1512 bits             20 x 15
Prefetch, buffers       4 x 14; 2 x dec.,   push + pop               flops (``ita_fifo_sync``)    flops
                        2 x pkt., 2 x
                        (refset + enq.)
======================  ==================  =======================  ===========================  ================

The queue state (head, tail, counts) is read at a queue index chosen in the same cycle and
written by two stages, which needs more ports than a register file has; at 72 queues it is
2,016 + 1,080 + 1,512 bits of flops, each array below the 4,096-bit limit.

Table access
------------

``ita_queue_tbl`` checks an access (only ``TBL_OP_READ``; ``TBL_ERR_OP`` otherwise;
``TBL_ERR_RANGE`` for a queue index at or above ``NQ`` or a descriptor index at or above
``ND``; an error is answered two cycles after the request), then waits for a slot in the lists:
a cycle without a dequeue request and, for ``TBL_QUEUE``, without an enqueue in L (the join
holds off while a queue read waits, so the slot comes within a cycle or two of a dequeue gap).
The read then travels through L, C and W like a dequeue that changes nothing, so it sees every
operation of earlier cycles and none of later ones, and is answered three cycles after its
slot. Read data (``rdata``, 32-bit words, ``RDATA0`` in bits 31:0):

* ``TBL_QUEUE``, index ``qid``: ``[31:0]`` head descriptor, ``[63:32]`` tail descriptor,
  ``[95:64]`` bytes, ``[127:96]`` packets (head and tail are meaningful while packets is
  non-zero);
* ``TBL_DESC``, index a descriptor: ``[13:0]`` head cell, ``[20:16]`` cell count, ``[31:21]``
  frame length, ``[55:32]`` timestamp, ``[59:56]`` ingress port, ``[61:60]`` action, ``[62]``
  mirror, ``[63]`` trace, ``[67:64]`` trap reason, ``[96 +: 14]`` link (next descriptor,
  meaningful when the descriptor is queued and not its queue's tail);
* ``TBL_DESC`` with index bit 16 set: ``[75:0]`` the descriptor's ``ita_edit_t``.

Timing
------

Every stage is registered; the longest paths at 625 MHz are the L-stage selects (a 72-to-1
multiplexer of a head, tail or count, then a forwarding compare and a 2-to-1 select into the C
registers), the count updates (a 15-bit increment or decrement per queue), and the C-stage
RAM address: link RAM output (register-file clock-to-out of about 0.22 ns, then the packed-row
entry select), a 2-to-1 select, and the address fan-out to the descriptor and link macros. The
dequeued descriptor leaves on the descriptor RAM output and the egress dispatcher uses it in
the same cycle (the longest path of that unit, see :doc:`egress_dispatcher`). The reference set offered directly from J is the one unregistered output: a path
from the input-buffer heads through the join decision (compares and selects, no adder) into
the buffer manager's reference-set buffers. These are estimates from the stage contents; the unit has not been through
``make synth`` or ``make pnr``.

Descriptor RAM write fan-out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The C-stage registers ``ce_valid_r``, ``ce_desc_r`` and ``ce_data_r`` drive the descriptor RAM's
write port directly. ``ita_ram_1r1w`` packs several descriptors into one row of side-by-side
register files (2 in Lab-min, 32 in Edge-switch) and writes one of them under the per-bit write
mask, which it decodes from the low address bits: each of those bits of ``ce_desc_r`` therefore
drives the mask pins of every packed position (142 pins per position), and the address and
data fan out to every macro (5 in Lab-min, 284 in Edge-switch). Synthesis inserts no buffers, so
timing before placement sees one flop driving hundreds (Lab-min) to thousands (Edge-switch) of
pins. The descriptor RAM therefore uses the RAM wrapper's registered write stage
(``WR_PIPE``, :doc:`common_cells`): one copy of the write request per macro row, with a bypass
of the word written in the cycle before, so that no register drives every macro. With it,
``make synth`` reports Lab-min's remaining queue-manager failures in the bypass compare (3
endpoints, -231 ps) and Edge-switch's in the dequeue chain walk from the link RAM's read data
into the descriptor RAM's read address (-6,087 ps); a registered next-descriptor pointer on
the dequeue path is the fix, not built in this release (:doc:`../known_issues`). Descriptor
data in two one-port SRAM banks chosen by descriptor-pointer parity (one bank written, the
other read, as the buffer manager does with its cells) would also take a fraction of the
register-file area.

Assertions
----------

In the modules, under ``ifndef SYNTHESIS``: inputs held while not ready (decision, stored
packet), the reference set held while not taken; the n-th decision and stored packet describe
the same frame (ingress port and length) unless aborted; a kept pair names a port and queue of
the configuration and has cells; every drop has a reason; a dequeue names a present,
non-empty queue and is answered exactly ``DEQ_LATENCY`` later with its queue; the head
forwarding sources are exclusive; no link read and write of one descriptor in a cycle where the
read is used; each queue's non-empty flag equals ``count != 0`` and its count stays within
``ND``; the free list never over-releases (total free descriptors at most ``ND``), never
overflows its prefetch and never takes two sources in a cycle; byte counts never go below zero
or above the buffer; one table access outstanding, read slots only in idle cycles.

Verification status
-------------------

Lint: ``make lint`` flow (Verilator ``-Wall``, slang) on the top level in both configurations
and Verible format. Elaboration: ``lint/elab.sh`` on the top level in both configurations.
The unit testbench is ``dv/buffer/ita_qm_tb.sv`` (``make test``, both configurations), written
from :doc:`../interfaces`: join order, drop order and events, reference sets, enqueue order
per queue, dequeue latency and content, back-to-back dequeues of one queue, the single-entry
enqueue-and-dequeue case at every offset around the join, descriptor exhaustion, reset under
traffic; its open points are in the known-issues list. The unit also runs in every top-level
test (``make test``), whose scoreboard checks order and content of every delivered frame and
whose counter checks compare the enqueue, dequeue and drop counts with the reference model.
Table access (``TBL_QUEUE``, ``TBL_DESC``) is not exercised by any test yet.
