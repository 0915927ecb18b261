Queue manager
=============

The queue manager (``rtl/queue``, top module ``ita_queue_manager``) pairs every forwarding
decision of the action resolver with the buffer manager's record of the same stored packet
(:doc:`../interfaces`, "Join and enqueue"), applies admission (:doc:`admission`), and keeps the
egress queues as linked lists: every queue of the configuration (``NQ = (NP + 1) *
queues_per_port``: 72 in Edge-switch, 20 in Lab-min, the CPU port's ``queues_per_port`` queues
last) with its head, its prefetched second entry, its tail and its counts of packets, bytes and
cells. It sustains one admission and one enqueue per core cycle and one dequeue per core cycle
across queues, with enqueue and dequeue of one queue in the same cycle (also on a queue that
holds one single-cell packet), and stamps each packet with the core cycle of its join.

The cells stay in the buffer manager, which keeps each packet's cell chain. The queue manager
keeps no per-cell and no per-packet descriptor of its own beyond the records below; there is no
descriptor free list for unicast packets.

Files
-----

===========================  ===============================================================
File                         Contents
===========================  ===============================================================
``ita_queue_pkg.sv``         J record, reference-set FIFO entry, TBL_QUEUE pointer view
``ita_queue_join.sv``        input buffers, A stage (pairing, copy-port arbitration, hand-off
                             slot reservation), J register, enqueue timestamp
``ita_queue_manager.sv``     J outcome (drop order, refset, hand-off), hand-off FIFO, packet
                             information write, drop-event merge, events, byte-count
                             pipeline, the unit's assertions
``ita_queue_refset.sv``      reference-set FIFO and direct offer, enqueue register, release
                             FIFO and the merge with the flush releases
``ita_queue_lists.sv``       queue registers, link, info and copy RAMs, dequeue pipeline
``ita_queue_flush.sv``       stop-and-flush command
``ita_queue_admit.sv``       admission (:doc:`admission`), ``ita_queue_adm_regs.sv`` its
                             registers
``ita_queue_desc_free.sv``   copy descriptor free list
``ita_queue_bytes.sv``       byte count per queue
``ita_queue_tbl.sv``         table access ``TBL_QUEUE``, ``TBL_DESC``
===========================  ===============================================================

Queue entries
-------------

A queue links *entries*. An entry is named by ``ita_entry_t`` (``ita_pkg``): a ``copy`` bit and
an index of ``CELL_PTR_W`` bits.

* A **packet entry** (``copy = 0``) is a unicast packet; its index is the packet's head cell.
  A stored packet occupies its head cell until its last release, so the head cell names the
  packet uniquely while it is queued and needs no allocation.
* A **copy entry** (``copy = 1``) is one replicated copy of a stored packet; its index names a
  per-copy descriptor from a pool of ``NCD = ita_num_copy_descs(CFG)`` (2048 in Edge-switch,
  32 in Lab-min), with a free list. A copy needs its own queue link (several copies of one
  packet sit in different queues, or twice in one) and its own edit index.

Per-packet information (``ita_pkt_info_t``, 71 bits, in the *info RAM* indexed by the head
cell, ``NC`` entries), written once at the join for every packet that is kept (unicast) or
handed to the replicator (multicast):

=================  =====  ==============================================================
Field              Bits   Meaning
=================  =====  ==============================================================
``frame_len``      11     frame bytes as on the stream
``src_port``       4      ingress port
``timestamp``      24     core cycle of the join's A stage (free-running, wraps)
``trap``           1      ``ACT_TRAP`` (else ``ACT_FORWARD``)
``trap_reason``    4      ``ita_trap_reason_e``
``trace``          1      record every stage's decision
``edit_idx``       12     next-hop or edit index for the packet editor (0: no edit)
``hdr``            6      ``ita_hdr_sum_t``: VLAN tags (0-2), MPLS labels (0-2), L3 kind
                          (none, IPv4, IPv6); the editor derives the L3 offset as
                          ``14 + 4 * (vlan_tags + mpls_labels)``
``bridged``        1      the decision's ``edit.bridged`` without ``edit.l3_routed``:
                          ``edit_idx`` holds the VID
``dscp``           7      the decision's ``edit.dscp``: the ternary ACL's DSCP rewrite of
                          the packet's copies (``set``, 6-bit ``dscp``; packet editor,
                          rule 7)
=================  =====  ==============================================================

``edit_idx`` is the decision's ``edit.nexthop`` when ``edit.l3_routed`` is set, else the
decision's ``edit.vlan_vid`` (the frame's VLAN) when ``edit.bridged`` is set, else 0. The
dequeue descriptor carries ``bridged`` and ``vid`` (that VLAN) beside ``edit_idx``, which is
then 0 for the packet itself (a copy's is its descriptor's), and the replicator gets 0 as the
forwarded copy's edit index of a bridged packet; the packet editor tags a bridged copy by the
VLAN table (:doc:`packet_editor`, rule 2b). The hand-off to the replicator also carries the
decision's ``flood_ports``. ``hdr``
comes from the decision's ``edit.presence``. The decision's other edit fields are not stored:
the editor takes its instructions from its own table at ``edit_idx`` (no per-packet edit record).

Per-copy descriptor (``ita_copy_info_t``, in the *copy RAM*, ``NCD`` entries): ``edit_idx``
(12), ``mirror`` (1) and ``timestamp`` (24): the core cycle of the copy's enqueue (its L stage,
the cycle of its enqueue event ``o_evt_enq``), on the same free-running count as the packets'
join timestamp. Each copy of a packet has its own: the copies of one packet are enqueued in
different cycles, and a dequeued copy's ``timestamp`` (``ita_deq_desc_t``) is its
descriptor's, a unicast packet's the information's. The copy's head cell and cell count travel
in the queue links (below).

Links: one *link word* (``ita_qlink_t``) per entry in the *link RAMs* (the cell link RAM of
``NC`` words for packet entries, the copy link RAM of ``NCD`` words for copy entries): the next
entry of the queue, that entry's head cell and its cell count (``1 + CELL_PTR_W + CELL_PTR_W +
CELL_CNT_W`` = 34 bits in Edge-switch). A link word is written when the entry after it is
enqueued and read when the entry becomes its queue's second entry.

Queue state (flops, per queue): ``head`` and ``nxt`` (entry, head cell and cell count of the
first and second entries), ``nxt_ok`` (``nxt`` holds the second entry), ``tail`` (entry), the
packet count, and (in the admission unit) the cell count. Byte counts: ``ita_queue_bytes``.

Function
--------

* Join (A and J stages): a decision is paired with a stored packet only when their tags are
  equal (``dec.tag == pkt.tag``). Both streams are in bus order and each holds one record per
  bus packet, so the heads of the two input buffers always carry equal tags; an assertion
  stops the simulation on a mismatch (a lost or extra record). The hardware has no recovery
  from a mismatch: it would be a design error upstream, not a traffic condition. Input buffers of 2 decisions and 32 stored records with
  registered ready, bypassed while empty. A stored record is issued about four cycles after
  its packet's last bus word, its decision after the parse and the lookups, so at one packet
  per cycle the records of the packets in between wait here without stalling the buffer
  manager.
* Drop order, first reason wins: the stored packet is aborted (its ``abort_reason``); the
  decision is ``ACT_DROP`` (its ``drop_reason``); admission refuses it (``DROP_ADMISSION`` for a
  MAC port's queue, ``DROP_TRAP_OVERFLOW`` for a CPU queue; :doc:`admission`).
* Queue index: ``qid = dst_port * queues_per_port + queue_id`` for ``ACT_FORWARD``; for
  ``ACT_TRAP`` the CPU port replaces ``dst_port`` and the decision's ``queue_id`` is kept.
* Unicast (``mcast = 0``): a kept pair writes the packet's information, sends ``ita_refset_t``
  with ``copies = 1`` and enqueues packet entry ``{0, head_cell}``. A pair dropped by its
  decision or by admission sends ``copies = 0``. An aborted record sends nothing (the buffer
  manager has freed its cells).
* Replicated (``mcast``, ``flood`` or ``mirror`` set, and not dropped): the pair writes the
  packet's information and is handed to the replicator on ``o_rep`` (``ita_rep_req_t``, with
  the decision's group, flood and mirror fields, its queue as ``qid`` and the packet's
  ``edit_idx``); it sends no reference set and is not admitted here. The replicator returns N copies on ``i_cpy`` (below).
* Copies (``i_cpy``, ``ita_copy_req_t``, from the replicator): the first copy of a packet
  (``first``) carries the packet's total ``copies`` N and sends ``ita_refset_t`` with
  ``copies = N``; a request with ``first`` and ``copies = 0`` only frees the packet
  (``copies = 0``, one drop event ``DROP_MCAST_EMPTY``, nothing enqueued). Every copy is
  admitted on its own queue like a unicast packet, takes a copy descriptor (``DROP_BUFFER_FULL``
  when the pool is empty) and is enqueued as copy entry ``{1, copy_idx}``; a refused copy
  releases its reference on ``o_rel`` (``ita_tx_done_t``) after its packet's reference set has
  been taken.
* Ordering of reference set, enqueue and release: each kept copy's enqueue and each refused
  copy's release travels through the reference-set FIFO behind (or with) its packet's
  reference set and reaches the lists (or ``o_rel``) only in the cycle after that reference set
  has been taken (:doc:`../interfaces`, "Reference counts"). While the FIFO is empty, J offers
  its reference set directly on ``o_refset``; one not taken enters the FIFO. FIFO entries
  without a reference set (second and later copies) leave as soon as they reach its head.
* Releases (``o_rel``, valid/ready with the buffer manager's ``o_rel_ready``): an executed
  entry with a release pushes it into a two-entry release FIFO whose output is ``o_rel``; the
  entry executes (and its reference set, if it carries one, is offered) only while that FIFO
  is not full (a register), so the offer of ``o_refset`` never depends on ``i_rel_ready``.
  J's direct offer of an entry that may carry a release (a copy to which admission applies)
  waits for that whether or not the admission refuses it, so the offer does not depend on the
  admission decision either: while the release FIFO is full such an entry enters the FIFO and
  is offered from its head, on its registered release flag.
  While the buffer manager's release queue is full, releases wait in this FIFO, then in the
  reference-set FIFO and in J: nothing is lost, and J stops only while a release or a
  reference set is held (asserted: a release is held until taken and never pushed into a full
  FIFO).
* Join and copy port share J: one admission per cycle. The copy port has priority while it is
  valid (a replicator in the middle of a packet's copies is not held behind new packets); the
  join takes every other cycle at least while both wait (alternation), which is more than the
  worst packet rate of 0.476 per cycle.
* Hand-off slots: the hand-off FIFO (``o_rep``) has ``REP_DEPTH = 4`` entries. A pair that goes
  to the replicator (not aborted, not dropped by its decision, ``mcast``) is loaded into J only
  while the FIFO's fill plus the hand-off that J holds is below ``REP_DEPTH``; otherwise it waits
  in the input buffers. J therefore never waits for ``i_rep_ready``, and the copy port (the
  copies of packets handed off earlier) is served whatever the FIFO's state: a replicator that
  stops taking hand-offs while it sends copies cannot deadlock the join (asserted: no hand-off
  without a slot). Four slots sustain one multicast pair per cycle while the replicator takes
  one hand-off per cycle.
* Dequeue: ``i_deq_valid``/``i_deq_qid`` returns the head entry's ``ita_deq_desc_t`` on
  ``o_deq_valid``/``o_deq`` exactly ``DEQ_LATENCY = 3`` cycles later (``ita_pkg``); a dequeued
  copy entry returns its descriptor to the copy free list.
* Copy descriptor free list (``ita_queue_desc_free``): descriptors never used since reset come
  from a counter, released ones go into a ring in an ``ita_ram_1r1w`` of ``NCD`` words, and a
  six-entry prefetch FIFO hands out one per cycle. Every ring pin comes from a register: a
  released descriptor is registered and written in the next cycle (write stage), and a ring
  read is decided one cycle ahead and issued from the read-enable and read-pointer registers.
  A descriptor released in cycle ``t`` can be handed out from ``t + 5`` (two cycles later than
  with the combinational read enable and the direct write, which the prefetch FIFO's two more
  entries cover: one allocation per cycle is still sustained).
* Occupancy outputs, per queue, registered: ``o_q_pkts`` (packets, from the enqueue's L
  stage to the dequeue's L stage), ``o_q_bytes`` (frame bytes, as ``ita_queue_bytes`` counts
  them), ``o_q_cells`` (cells, from the admission to the dequeue's D1 stage: what admission
  compares).
* Statistics events: ``o_evt_drop`` once per dropped pair or refused copy (ingress port,
  reason, bytes, and the queue when one was chosen), ``o_evt_enq`` once per enqueue,
  ``o_evt_deq`` once per dequeue (queue, bytes).
* Table access in idle slots: ``TBL_QUEUE`` (queue state, read, and its counts written while
  the queue is stopped; pointers, read and write while the queue is stopped) and ``TBL_DESC``
  (per-packet information and copy descriptors with their link words, read and write); see
  "Table access".
* Stop and flush: a stopped queue is not dequeued by the scheduler; a flush releases every
  entry it holds through ``o_rel`` with one ``DROP_QUEUE_FLUSH`` drop event each; see "Stop and
  flush".

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG``; localparams ``NQ = ita_num_queues(CFG)``, ``NA =
ita_num_all_ports(CFG)``.

=====================  =====  ========================  =======================================
Port                   Dir    Type / width              Meaning
=====================  =====  ========================  =======================================
``i_clk``              in     1                         core clock
``i_rst_n``            in     1                         synchronized core reset, active low
``i_dec_valid``        in     1                         decision (valid/ready)
``o_dec_ready``        out    1                         registered
``i_dec``              in     ``ita_decision_t``
``i_pkt_valid``        in     1                         stored packet (valid/ready)
``o_pkt_ready``        out    1                         registered
``i_pkt``              in     ``ita_pkt_stored_t``
``o_refset_valid``     out    1                         reference set (valid/ready)
``i_refset_ready``     in     1
``o_refset``           out    ``ita_refset_t``
``o_rel_valid``        out    1                         one reference released (valid/ready)
``i_rel_ready``        in     1                         buffer manager's ``o_rel_ready``
``o_rel``              out    ``ita_tx_done_t``         release FIFO output
``o_rep_valid``        out    1                         packet to replicate (valid/ready)
``i_rep_ready``        in     1
``o_rep``              out    ``ita_rep_req_t``         registered (FIFO output)
``i_cpy_valid``        in     1                         copy to enqueue (valid/ready)
``o_cpy_ready``        out    1                         registered
``i_cpy``              in     ``ita_copy_req_t``
``i_free_cells``       in     ``CELL_PTR_W + 1``        buffer manager's free cells (registered)
``i_adm_cfg``          in     ``ita_adm_cfg_t``         admission registers (quasi-static)
``o_adm_used``         out    ``CELL_PTR_W + 1``        cells held by all queues
``o_adm_trap_used``    out    ``CELL_PTR_W + 1``        cells held by the CPU queues
``o_q_nonempty``       out    ``[NQ-1:0]``              registered flags, stopped queues masked
``o_q_pkts``           out    ``[NQ]``                  packets per queue, registered
``o_q_bytes``          out    ``[NQ]``                  bytes per queue, registered
``o_q_cells``          out    ``[NQ]``                  cells per queue, registered
``i_deq_valid``        in     1                         dequeue request (pulse)
``i_deq_qid``          in     ``ita_qid_t``             a non-empty queue (asserted)
``o_deq_valid``        out    1                         ``DEQ_LATENCY`` after the request
``o_deq``              out    ``ita_deq_desc_t``        registered
``o_evt_drop``         out    ``ita_stat_evt_t``        registered
``o_evt_enq``          out    ``ita_stat_evt_t``        registered
``o_evt_deq``          out    ``ita_stat_evt_t``        registered
``i_q_stop``           in     ``[NQ-1:0]``              stop bit per queue (``QUEUE_STOP``)
``i_flush_go``         in     1                         flush command (pulse)
``i_flush_qid``        in     ``ita_qid_t``             queue to flush
``o_flush_busy``       out    1                         a flush runs
``o_flush_done``       out    1                         pulse: the command completed
``o_flush_reject``     out    1                         with done: the queue was not stopped
``o_flush_pkts``       out    16                        with done: entries released
``i_tbl_req``          in     ``ita_tbl_req_t``         table access (pulse)
``o_tbl_rsp``          out    ``ita_tbl_rsp_t``         registered, tag echoed
=====================  =====  ========================  =======================================

Pipeline
--------

=======  ======================================================================================
Stage    Work
=======  ======================================================================================
A        Admission read: for the J candidate of the next cycle (the copy-port head or the
         joined pair, chosen by the arbiter), register its queue, port, cells needed, and the
         selected counts and parameters (:doc:`admission`). The pair's input-buffer heads and
         the copy-port head are taken (popped) here.
J        Admission decision (with forwarding of the previous J's charge), drop order, copy
         descriptor allocation, reference set offered (directly past an empty FIFO, else
         pushed with its enqueue or release), the packet's information write request, the
         replicator hand-off, the drop event. The cell counts are charged at the end of J.
L        ``ita_queue_lists`` stage L for the enqueue (from the reference set taken) and for a
         dequeue request of this cycle: packet counts, ``o_q_nonempty`` (next cycle), head,
         ``nxt`` and tail next states, the link write request and the prefetch request.
C / D1   Enqueue: link RAM write at the old tail (queues of two or more entries), copy RAM
         write. Dequeue: info RAM read at the head cell and copy RAM read at the copy index,
         both addresses from the D1 registers; the cells are discharged; a copy descriptor is
         released. Prefetch F1: link RAM read at the new head.
D2       Dequeue: RAM outputs through a 2:1 select into the output register. F2: link RAM
         output registered.
D3       ``o_deq`` from the output register. F3: the fetched link word becomes ``nxt``.
=======  ======================================================================================

A joined unicast packet that is admitted in J at cycle ``t`` has its reference set taken at
``t`` when ``i_refset_ready`` is high, is in L at ``t + 1`` and shows in ``o_q_nonempty`` at
``t + 2``; the pair reached A at ``t - 1``. This is the cycle budget's "join, admission,
enqueue", 3 cycles (was 2). A dequeue requested at ``t`` clears ``o_q_nonempty`` (when it took
the last entry) at ``t + 1`` and returns its descriptor at ``t + 3``.

Dequeue with a prefetched second entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The rule of the design is that no RAM output reaches a RAM address or a compare in the same
cycle. A dequeue therefore never follows a link at the moment it needs it: each queue holds its
first two entries in registers (``head``, ``nxt``), and the link word of the new head is fetched
in the background after each dequeue.

Let ``n`` be the queue's entry count before the L cycle and ``c = n - 1`` after a dequeue of that
cycle (``c = n`` without one). In L, per queue:

* Dequeue: the output is ``head`` (entry, head cell, cell count, registered into D1 through a
  ``NQ``:1 select). The new head is ``nxt``. When ``c >= 2`` the entry after the new head exists
  and its link word is already in the RAM: a prefetch of ``link[nxt]`` is started (F1 address
  from a register), ``nxt_ok`` clears, and in F3 (three cycles later) the fetched word becomes
  ``nxt`` with ``nxt_ok`` set.
* Enqueue of entry ``X``: ``c = 0``: ``X`` becomes the head. ``c = 1``: ``X`` becomes ``nxt``
  directly (no link write: the only entry is the head, whose successor is ``nxt``). ``c >= 2``:
  the link word ``X`` is written at the old tail in C. In every case ``X`` becomes the tail.
* Dequeue first: on a queue with one entry, a dequeue and an enqueue in one L cycle give
  ``c = 0`` for the enqueue, which writes the head itself; ``o_q_nonempty`` stays set. This is
  the single-cell-packet case of the requirements; no forwarding path exists because both
  operations act on the queue registers in the same cycle.

Why a fetched link word is always valid: the word at entry ``E`` is written (in C, one cycle
after its L) when the entry after ``E`` is enqueued while ``E`` is neither the head nor absent
(``c >= 2`` with ``E`` the tail); a prefetch of ``link[E]`` starts only when ``E`` becomes the
head with at least one entry behind it, at the earliest in the L cycle after that enqueue's
L, so its F1 read comes at least one cycle after the write. In the one cycle where both happen
(dequeue and enqueue of one queue in one L with ``c >= 2``) the write goes to the old tail and
the read to the new head, which differ because ``c >= 2`` (asserted). While a prefetch of a
queue is in flight, ``c >= 2`` holds until F3, because the next dequeue of that queue is at least
``DEQ_MIN_GAP`` cycles later; so no enqueue takes the ``c = 1`` path and nothing else writes
``nxt`` in that window (asserted).

``DEQ_MIN_GAP = 4`` (``ita_pkg``) is the contract with the egress scheduler: two dequeue
requests of one queue are at least four cycles apart, so ``nxt_ok`` is set again before the next
one (L at ``t``, F3 writes ``nxt`` at the end of ``t + 3``, the next L at ``t + 4``). An assertion
checks the gap and that a dequeue of a queue with two or more entries finds ``nxt_ok``. A frame
of 60 bytes at 25G lasts about 17 core cycles, so no port needs a shorter gap.

Table access
~~~~~~~~~~~~

``ita_queue_tbl`` checks an access (an error is answered two cycles after the request:
``TBL_ERR_RANGE`` for an index outside the table, ``TBL_ERR_OP`` for another operation than
read or write, ``TBL_ERR_BUSY`` (SLVERR) for a write of the queue view or of the pointer view of
a queue that is not stopped (``QUEUE_STOP``) or is being flushed). A *slot* is a cycle without a dequeue request (the scheduler's or a
flush's), an enqueue in L or an info write; every RAM access and every pointer write takes
one, so it never meets the traffic's accesses of the same RAM port or queue registers and the
info RAM is never read in the cycle after its write. Every response copies the request's tag.
Read data (``RDATA0`` in bits 31:0), and the write data of the same layout:

* ``TBL_QUEUE``, index ``qid``: ``[15:0]`` head entry, ``[31:16]`` tail entry,
  ``[63:32]`` bytes, ``[79:64]`` packets, ``[99:80]`` cells, ``[115:100]`` second entry,
  ``[116]`` ``nxt_ok`` (head, tail and second entry are meaningful while packets is non-zero,
  resp. at least two); entries as ``ita_entry_t`` (``[15]`` copy bit, low bits the index).
  Selected from the registers in the cycle after the request, answered two cycles after it.
  A write (only while the queue is stopped and no flush runs on it) sets the three counts from
  ``wdata`` in the same positions (bits above a count's width, 15 bits of packets, 21 of bytes
  and 18 of cells in Edge-switch, are ignored; the entry fields are not written: they are the
  pointer view's) and is answered with zero data when the last count is written (see
  "Count write" below).
* Count write. Each count is replaced in one cycle and nothing is lost: a change of that count
  in its cycle is replaced with it, a change in a later cycle is added to the written value.
  The packet count (``ita_queue_lists``) is written in the slot (no enqueue in L, no dequeue
  request). The byte count (``ita_queue_bytes``) is written two cycles later, where the byte
  update of an enqueue in L reaches its R stage: enqueues before the slot are replaced, later
  ones added, as for the packet count; a dequeue update of the queue in the same R cycle (a
  dequeue requested before the slot, before the stop took effect) is replaced. The cell count
  (``ita_queue_admit``) is written after that, in the first cycle that, like the cycle before
  it, has no admission charge and no discharge (of any queue): the difference to the queue's
  count is registered in every cycle while the write waits, and the queue's count becomes the
  written value while its port's count and the global count (``ADM_USED_CELLS``, and
  ``ADM_TRAP_USED_CELLS`` for a CPU queue) change by that difference, so every sum stays exact
  and the admission's comparisons see the new count from the next A stage. Charges of a
  stopped queue continue (enqueues into it do), so software writes the counts while no frame
  is admitted to the queue, e.g. after stopping the ingress ports that feed it or with no
  traffic to it; with the count of the list's entries written, the list stays consistent.
  Latency: at least eight cycles from the slot; a write whose slot has passed runs to its end
  (an abort is answered with its answer). Use: repair a queue whose entries were rewritten
  (a packet count, a cell count after a pointer or link rewrite), e.g. after its flush.
* ``TBL_QUEUE``, index ``256 + qid``: the *pointer view* (``ita_qm_qptr_t`` of
  ``ita_queue_pkg``): ``[33:0]`` head position and ``[67:34]`` second position (each an
  ``ita_qlink_t``: entry, head cell, cell count), ``[68]`` ``nxt_ok``, ``[83:69]`` tail entry.
  Read like the queue view. A write (only while the queue is stopped and no flush runs on it)
  replaces the four registers in a slot and is answered four cycles after it; the packet,
  byte and cell counts are written through the queue view (above). Software
  keeps the list consistent: the positions it writes name entries the queue holds, the link
  word of every entry but the head and the last names the next one (``TBL_DESC`` writes), and
  ``nxt_ok`` is 1 when the queue holds two entries or more. Enqueues into the stopped queue
  continue and link at the tail register, so a rewritten tail takes the next one.
* ``TBL_DESC``, index a head cell below ``NC``: the ``ita_pkt_info_t`` in bits 63:0 and its
  ``dscp`` in bits 104:98 (meaningful while the packet is stored and was kept or replicated),
  and the cell link word of that packet entry in bits 97:64 (meaningful for an entry that is
  neither the queue's head nor its last; the head's successor is the pointer view's second
  position);
* ``TBL_DESC``, index ``0x10000 + k``, ``k`` below ``NCD``: copy descriptor ``k``: the
  ``ita_copy_info_t`` in bits 36:0 (``edit_idx`` 11:0, ``mirror`` 12, ``timestamp`` 36:13) and
  its link word in bits 97:64 (meaningful as a packet entry's).
* A ``TBL_DESC`` read reads the info or copy RAM and the link RAM through the dequeue path's
  D1 and F1 registers in its slot and is answered four cycles after it; a write writes both
  words of the entry (info or copy RAM, and link RAM through the C-stage registers) in its
  slot. A write to the entry of a queued packet changes that packet (the debug use); to keep
  a dequeue from seeing a half-written list, write the entries of a stopped queue.

Stop and flush
~~~~~~~~~~~~~~

``i_q_stop`` (``QUEUE_STOP`` registers, one bit per queue) masks a queue's flag on
``o_q_nonempty``: the scheduler sees the queue empty and stops dequeuing it (a dequeue it
requested before it saw the stop still completes: the lists' own flag is what the dequeue
assertion checks); enqueues, admission and the counts continue.

``ita_queue_flush`` runs one command at a time (``i_flush_go`` with ``i_flush_qid``; a go while
busy is ignored by the registers):

* A queue that is not stopped is refused at once: ``o_flush_done`` with ``o_flush_reject``
  and no entry.
* Settle: eight cycles (more than ``DEQ_MIN_GAP + DEQ_LATENCY``) in which dequeues the
  scheduler requested before it saw the stop reach the lists. Then the command takes the
  queue's packet count ``n``: it flushes the ``n`` entries queued at that point; entries
  enqueued later stay.
* Run: ``n`` dequeues through the lists' dequeue port, each in a cycle without a scheduler
  request, ``DEQ_MIN_GAP`` apart, one in flight at a time and only with a free slot in the
  two-entry output FIFO. A flushed entry is marked through D1 to D3: it discharges its cells
  from admission, returns a copy descriptor and leaves the byte count like any dequeue, but
  it does not appear on ``o_deq`` and sends no dequeue event.
* Each flushed entry leaves the output FIFO as one release (``ita_tx_done_t`` of its head cell
  and cell count) merged onto ``o_rel`` with the releases of refused copies (an offer is held
  until taken), and one drop event (``DROP_QUEUE_FLUSH``, ingress port, queue, bytes) merged
  onto ``o_evt_drop`` in a cycle without a drop of J. The buffer manager frees the cells when
  the last reference of the packet is gone (a unicast packet at once).
* ``o_flush_done`` pulses when the last entry has left, with ``o_flush_pkts`` (entries
  released); the registers keep it in ``FLUSH_STATUS`` and set ``IRQ_RAW.queue_flush``.

A flush of ``n`` entries takes about ``8 + 4 n`` core cycles on an idle queue port. Assertions:
a flushed entry belongs to the queue being flushed, every flush dequeue returns its entry
``DEQ_LATENCY`` later, the queue stays stopped while it is flushed and the scheduler never
dequeues it meanwhile.

Memories
--------

Arrays over 4,096 bits go through ``ita_ram_1r1w`` (each is written by one stage and read by
another in the same cycle, so none uses the one-port macros) and are tiled onto the ASAP7
register files under ``ITA_USE_ASAP7_MACROS``; smaller ones are flops.

=================  ===============  ======================  ========================  ==========
Memory             Edge-switch      Access per cycle        Edge-switch storage       Lab-min
=================  ===============  ======================  ========================  ==========
Info RAM           16384 x 71       1 W (J+1), 1 R (D1)     144 x regfile 128x64      256 x 71
Cell link RAM      16384 x 34       1 W (C), 1 R (F1)       regfiles (RAM wrapper     256 x 34
                                                            tiling)
Copy link RAM      2048 x 34        1 W (C), 1 R (F1)       RAM wrapper tiling        32 x 34
Copy RAM           2048 x 13        1 W (C), 1 R (D1)       RAM wrapper tiling        32 x 13
Copy free ring     2048 x 11        1 W, 1 R                RAM wrapper tiling        flops
Queue state        72 x 99          per queue               flops                     20 x 99
=================  ===============  ======================  ========================  ==========

The per-queue, per-port and global counters that are reset (the lists' packet counts, the byte
counts, the admission's cell and copy-descriptor counts) are packed arrays. Yosys builds an
unpacked array as a memory and its reset as write ports; the flops it maps it to then keep the
reset only inside their data logic (a term and its complement of the register's own bit), which
a gate-level run from X does not resolve: in the Lab-min netlist of ``make synth
CONFIG=lab_min`` the packet counts of six queues stayed unknown through reset, and with them
``o_q_nonempty`` (integration chapter, "Sign-off: gate level"). ``make elab`` fails on an array
that is reset through memory write ports.

Compared with the previous descriptor lists (16384 x 142 descriptor data, 16384 x 14 links,
16384 x 14 descriptor free ring: 2.79 Mbit), the lists hold 1.72 Mbit in Edge-switch.
The widths are the package's (sized for Edge-switch); Lab-min leaves the upper index bits
constant, and synthesis removes them.

Timing
------

Every stage is registered. The macro pins of the info, copy and link RAMs come from the D1, C
and F1 registers; the info RAM uses the RAM wrapper's registered write stage (one copy of the
write request per macro row). RAM outputs reach only a 2:1 select before a register (D2, F2).
The longest logic is in L (a ``NQ``:1 select of head, ``nxt`` and tail by a registered enqueue
queue or by the scheduler's request) and in A and J (:doc:`admission`). The info RAM has no
write bypass (``RD_BYPASS = 0`` of ``ita_ram_1r1w``): a packet's information is written in
``J + 1`` and first read by a dequeue's D1 in ``J + 3`` or later, and a table access takes a
slot without an info write in the cycle before, so no read meets the pending write (asserted)
and the read-address register, which fans out to every macro of the array, drives no compare.
The count write of a stopped queue (the byte count's set path, the admission's count write)
came after the figures below. With it, on the tree before the admission pick's AND-OR form,
``make synth UNIT=ita_queue_manager CONFIG=lab_min``: 53,595 cells, 8,589.9 um2, met, worst
slack +86.2 ps (below the 160 ps margin), from the stored-packet input into the admission's
``j_q_occ_r``, the path of the figures below.

With both the count write and the pick's AND-OR form (``make synth UNIT=ita_queue_manager
NUM_CORES=2``, ASAP7, slow corner, before placement, 625 MHz): ``CONFIG=lab_min`` 55,349 cells,
8,700.8 um2, worst slack +165.6 ps (no failing endpoint), from the J registers
(``j_dq_fwd_r``) through the descriptor rule, the copy's release flag and the reference-set
FIFO's direct offer to ``o_refset_valid``; then the decision input ``i_dec`` (its action)
through the join's trap select of the port into ``j_p_room_r`` +169.6 ps. ``CONFIG=edge_switch``
185,211 cells, 86,287.8 um2, worst slack +122.3 ps, below the design margin, on the same path
to ``o_refset_valid`` (arrival 997.7 ps); then the decision input into ``j_dp_occ_r`` and
``j_p_occ_r`` +175.0 ps, ``o_refset[0]`` +233.5 ps.

Two changes take the admission decision off the reference-set offer and the action's compare
off the select lines, with no cycle added:

* the reference-set FIFO's direct offer of an entry that may carry a release (a copy to which
  admission applies, known before the admission decides) waits for a free release slot
  whether or not the admission refuses the copy ("Function", releases), so ``o_refset_valid``
  no longer depends on the rule; a kept copy waits in the FIFO instead only while the release
  FIFO is full;
* the join gives the admission the pair's queue as its decision's ``dst_port`` names it and
  the trap flag apart, and the admission forms a third candidate, the pair at the CPU port's
  queue of its ``queue_id``: the flag, a compare of the decision's action, only takes part in
  the pick's AND-OR (:doc:`admission`, "Pipeline").

With them: ``CONFIG=lab_min`` 55,378 cells, 8,735.5 um2, worst slack +208.0 ps (no failing
endpoint), from the decision input ``i_dec`` (``dst_port``) through the dec buffer's bypass
select and the select lines' buffer tree (ten buffers in a row in the netlist, about 585 ps)
into ``j_dlimit_r``; the report's 20 worst paths are all from ``i_dec`` into the A-stage J
registers (``j_dlimit_r``, ``j_p_occ_r``, ``j_dp_occ_r``, up to +222.3 ps).
``CONFIG=edge_switch`` 184,953 cells, 86,292.5 um2, worst slack +189.8 ps (no failing endpoint),
from ``j_q_occ_r`` through the cell rule and the unicast reference set's ``copies`` (``j_keep``)
to ``o_refset[0]`` (arrival 930.2 ps, Lab-min 869.6 ps: a named output, :doc:`../integration`,
"Timing between units"; ``o_refset_valid`` arrives before 448 ps in Lab-min); then the
scheduler's dequeue request ``i_deq_valid`` into the lists' ``nxt_r`` +205.1 ps; the decision
input into the A-stage J registers +217.6 ps (``j_dmin_r``), the copy input +224.3 ps
(``j_q_occ_r``). Both meet the design margin of +160 ps before placement. The select lines'
buffer trees are the synthesis's (its mapper sees a unit input as arriving at the clock edge and
chains buffers on the high-fanout queue index bits: nine to eleven deep on the pair's queue
index in both configurations, before and after the change), so the A-stage figures move by tens
of picoseconds between netlists of the same RTL (Lab-min, decision input into the A stage:
+169.6 ps before the first change, +130.4 ps with it alone, the A stage's RTL unchanged).
On this RTL (``make test TESTS=...``, ``JOBS=2``): ``ita_qm_tb``, ``ita_bufq_tb`` and
``ita_bufq_chain_tb`` (beh Edge-switch and Lab-min, macro Lab-min; seeds 1 and 2) and its
``copies``, ``copies_lab``, ``releases``, ``copy_adm`` and ``copy_adm_lab`` variants pass (28
runs); at the top level in Edge-switch, seed 1, ``incast_7to1`` (idle cycles of the congested
port while queued 0, other ports' drops 0), ``flush_deep_queue``, ``mcast_paused_port`` and
``table_repair`` pass; in Lab-min ``random_unicast`` (seeds 1 and 2), ``table_repair``,
``exhaustion`` and ``mcast_exhaustion`` (seed 1) pass.
Measured with ``make synth UNIT=ita_queue_manager`` (ASAP7, slow corner, before placement,
625 MHz), with the stop-and-flush and the table writes: Edge-switch worst slack +19.5 ps
(182,902 cells), Lab-min +88.3 ps (45,412 cells), both from the decision input through the
A-stage pick into the admission registers. With the admission trace tap the same target gives
Edge-switch +35.6 ps (184,430 cells) and Lab-min +108.7 ps (46,457 cells, 7,425.9 um2), no
failing endpoint, on the same path (the decision input into the admission's occupancy
registers). Before the info RAM lost its bypass Edge-switch missed by 48.9 ps on its
read-address register.

With the copy descriptor admission, the per-copy timestamps and the registered copy free ring,
``make synth UNIT=ita_queue_manager CONFIG=edge_switch`` misses: worst slack -29.2 ps (195,050
cells, 84,546.6 um2; 19 failing endpoints, all in the admission's J registers ``j_q_occ_r`` and
``j_dq_occ_r``), measured before the descriptor threshold's second shift (off that path). The
path: the stored-packet input (at 30 % of the period) through the join's pick and its buffer
tree into the ``NQ``:1 selects of the cell and descriptor counts and the add of U's charge. An
attempt that selected the counters' next states instead (no add after the select) measured
-83.6 ps (196,130 cells): the select lines' buffer tree, not the add, dominates, and the attempt
was withdrawn; its Lab-min figure was +31.9 ps (48,609 cells). The target of +160 ps is not met.

The admission now takes both candidates' queues from the join beside its pick (the pair's queue
from the decision head, the head copy's queue) and makes the ``NQ``:1 selects of the cell and
descriptor counts, and the compares with the U and J stages' queues, for each of them; the pick,
which arrives late from the stored-packet input through the arbiter, only chooses between their
results. ``make synth UNIT=ita_queue_manager CONFIG=edge_switch``: worst slack +29.9 ps
(169,933 cells, 84,760.8 um2; no failing endpoint), from the dequeue's info read-address
register ``d1_info_addr_r`` (fanout 145) back into itself; the decision input into the
admission's ``j_dq_occ_r`` has +81.5 ps. The design margin of +160 ps is not met (known
issues); Lab-min not timed with this change.

The info RAM's read-address register ``d1_info_addr_r`` is loaded in every cycle (no hold): it
drives the address pins of every macro of the array (144 in Edge-switch) unbuffered before
placement, and the hold's select fed that net back into its own input. The address matters only
with the read enable ``d1_info_rd_r``, which is set exactly in the cycle after a dequeue request
or a table read of the cell RAMs, so the value it then holds is the one loaded with it. On the
table ports' abort (this chapter's RTL) and before this change: ``make synth
UNIT=ita_queue_manager CONFIG=edge_switch`` +25.2 ps (171,020 cells, 84,799.2 um2), on the same
path, and ``CONFIG=lab_min`` +75.6 ps (49,631 cells, 8,151.1 um2), from the stored-packet input
``i_pkt`` through the join's pick into the admission's ``j_p_room_r``. With it, and before
the two changes below: ``CONFIG=edge_switch`` +75.1 ps (173,242 cells, 85,016.1 um2; no failing
endpoint), from the scheduler's dequeue request ``i_deq_qid`` through its range compare, the
flush's dequeue arbitration and the lists' enqueue-dequeue hit into the enqueue's link write
register ``c_link_addr_r``; the J-stage admission registers (``j_dq_occ_r``) to the
reference-set offer ``o_refset_valid`` +85.8 ps.

Three changes take the pick, the range compare and the charge adds off these paths, with no
cycle added:

* the admission forms every value its J registers take for both candidates (the pair at the
  heads and the head copy: queue, port and limits, the ``NQ``:1 selects of the cell and
  descriptor counts with U's charge, the thresholds, the rooms less the cells, which the join
  now gives for both), and the pick only selects between the two results at the registers'
  inputs;
* every compare of the J-stage rule is the sign of one three-operand sum of J registers
  (count, forwarded charge, limit or threshold) instead of the add of the charge followed by a
  compare;
* the scheduler's dequeue request is taken without a compare of its queue index with ``NQ``
  (the scheduler requests only queues it sees non-empty; a request outside the configuration
  is an assertion failure, as before).

With them: ``make synth UNIT=ita_queue_manager CONFIG=edge_switch`` +79.9 ps (171,855 cells,
84,918.6 um2; no failing endpoint), below the design margin: all of the report's 20 worst paths
run from the stored-packet input ``i_pkt`` through the join's pick and its buffer tree into the
admission's J registers (``j_dp_occ_r``, ``j_dq_occ_r``, ``j_q_occ_r``, ``j_p_room_r``, the
thresholds). In the report the path after the pick's buffer tree still holds about ten logic
levels ending in an adder's sum bit: the netlist appears to select the two candidates' operands
by the pick and then add (synthesis sharing one adder between the two candidates), which
puts the pick back in front of the add (taken out by the two changes below). The dequeue request
path and the reference-set offer are not among the 20 worst paths (+98.6 ps or more).
``CONFIG=lab_min`` on the same RTL: +98.8 ps (50,414 cells, 8,262.6 um2; no failing endpoint), from
the decision input ``i_dec`` through the pair's queue index, the ``NQ``:1 select of its cell count
and the add of U's charge into ``j_q_occ_r``; the pick's paths +120 ps and more.
On this RTL (``make test TESTS=...``): ``ita_qm_tb``, ``ita_bufq_tb`` and ``ita_bufq_chain_tb``
(beh Edge-switch and Lab-min, macro Lab-min; seeds 1 and 2) and its ``copies``, ``releases`` and
``copy_adm`` variants pass; at the top level ``random_unicast`` (seeds 1 and 2) and
``queue_tables`` pass in both configurations, ``multicast`` in Lab-min (seeds 1 to 3) and
``line_rate`` in Edge-switch; ``idle_latency`` (Edge-switch) stays within its known-fail bounds
(39.3 cycles at 60 and 64 bytes).

Two more changes take the pick and the add of U's charge off the A stage, with no cycle added
and the admission rule unchanged (:doc:`admission`, "Pipeline"):

* every count goes from its ``NQ``:1 or ``NA``:1 select to its J register with nothing after
  it; U's charge joins the previous J's in the count's forwarded charge, formed beside the
  select (compares of registered queue indices and one add of two cell counts, the previous
  J's charge signal selecting between U's charge alone and both), which the J stage's
  three-operand sums already take;
* each candidate's values (queue, port, cells, counts, forwarded charges, limits less the
  cells, thresholds, descriptor minimum and port limit) are one packed record, and the pick is
  an AND-OR of the two records: a multiplexer after two operators of one kind is what synthesis
  merges into one operator behind a multiplexer of the operands, an AND-OR it leaves alone.

With them: ``make synth UNIT=ita_queue_manager CONFIG=lab_min`` +229.9 ps (51,872 cells,
8,344.5 um2; no failing endpoint), from the admission's J registers (``j_q_occ_r``) through the
rule and the J outcome to the reference-set offer ``o_refset_valid``; the A-stage paths from
the decision input ``i_dec`` into the J registers (``j_p_room_r``, the limit less the cells)
+290.0 ps and more. ``CONFIG=edge_switch``: +165.3 ps (176,521 cells, 85,268.1 um2; no failing
endpoint), from the J registers (``j_dq_occ_r``) through the descriptor rule and the J outcome
to ``o_refset_valid``; then the decision input ``i_dec`` through the pair's queue index and the
``NQ``:1 select into ``j_dp_occ_r`` +193.4 ps and the scheduler's dequeue request
``i_deq_valid`` into the enqueue's link write register ``c_link_addr_r`` +194.2 ps. Both meet
the design margin of +160 ps before placement.
On this RTL (``make test TESTS=...``): ``ita_qm_tb``, ``ita_bufq_tb`` and ``ita_bufq_chain_tb``
(beh Edge-switch and Lab-min, macro Lab-min; seeds 1 and 2) and its ``copies``,
``copies_lab``, ``releases``, ``copy_adm`` and ``copy_adm_lab`` variants pass; at the top level
in Edge-switch ``incast_7to1``, ``mcast_paused_port``, ``exhaustion``, ``mcast_exhaustion``,
``random_unicast`` (seeds 1 and 2), ``queue_tables`` and ``line_rate`` pass, in Lab-min
``exhaustion``, ``random_unicast`` (seeds 1 and 2), ``queue_tables``, ``mcast_exhaustion`` and
``multicast`` seeds 1 and 2 pass. ``multicast`` seed 3 (Lab-min) failed in the testbench's
statistics-event probe at core cycle 2: a drop event (``DROP_ABORT_EXHAUSTED``) of the random
initial state, seen before the two-flop reset synchronizers had passed the asserted reset on,
not a queue manager outcome; with the probe checking only after it has seen the reset
(:doc:`../testplan`), ``multicast`` seeds 1 to 3, ``exhaustion`` and ``mcast_exhaustion`` pass
in Lab-min.

Selects after the memories and before the admission registers, and what registering them
would cost:

* The info RAM (``NC`` x 71 bits: 144 ``fakeregfile_128x64`` in Edge-switch, by the wrapper's
  tiling 16 macro rows of nine macros with eight entries to a row; 128 macros before the DSCP
  rewrite's 7 bits, 12.5 % more footprint) ends in the wrapper's 16:1 macro-row select and 8:1
  entry select (128 inputs per bit, as the 128:1 row select of 64 bits before), then the D2
  register. A register before that select (one
  per macro row) or after it (the wrapper's output register) would add one cycle between the
  dequeue request and its response: ``DEQ_LATENCY`` from 3 to 4, which the scheduler's
  ``DEQ_MIN_GAP`` and the flush's one-dequeue-in-flight rule rest on, and one cycle more on
  every frame's latency. Not done; the path starts at the macro's clock-to-out and has no
  logic but the select before D2.
* The A-stage pick of the join (decision and stored-packet heads, or the copy head) and the
  pair's trap flag choose, as an AND-OR, between the values that the admission forms for its
  three candidates (the pair at the queue of its decision's ``dst_port``, the pair as a trap at
  the CPU port's queue, the copy; the counts through its ``NQ``:1 (72:1) selects) at the J
  registers' inputs. Registering the pick would add a cycle
  between the join and the admission decision (one more cycle of every frame's latency and of the
  forwarding distance between consecutive decisions, which the J-stage forwarding then has to cover
  for two records). Not done.
* The copy descriptor free list's ring (``ita_queue_desc_free``): the read enable and the
  write are registered (the two cycles are covered by two more prefetch entries, at no cost
  in throughput).

Assertions
----------

Under ``ifndef SYNTHESIS``, at the end of each module: inputs held while not ready
(decision, stored packet, copy), outputs held while not taken (reference set, replicator
hand-off); a joined pair carries equal tags, and port and length agree unless aborted; a kept
pair names a queue of the configuration and has cells; every drop has a reason; a dequeue names
a present, non-empty queue, keeps ``DEQ_MIN_GAP`` from the previous dequeue of that queue,
finds ``nxt_ok`` when the queue holds two or more entries, and is answered exactly
``DEQ_LATENCY`` later with its queue; a link write and a prefetch read of one cycle address
different entries; no ``c = 1`` enqueue while a prefetch of that queue is in flight; each
queue's non-empty flag equals ``count != 0``; the copy free list never over-releases; byte and
cell counts stay within the buffer; one table access outstanding.

Verification status
-------------------

``ita_qm_tb`` (the queue manager alone: pairs, drops, refsets, dequeues in enqueue order, the
single-entry case at every offset, reset under traffic) and ``ita_bufq_chain_tb`` (chained with
the buffer manager against its model; phases ``copies`` and ``releases`` for the replicator
ports and the release back-pressure) pass in both configurations (:doc:`../testplan`). The
top-level test ``queue_tables`` checks the table access, the queue-pointer and descriptor
writes and the stop-and-flush against the reference model. ``table_repair`` writes a stopped
queue's counts (a running queue refused with ``TBL_ERR_BUSY``) after a flush that a rewritten
cell count left with three cells charged, and checks the admission's used cells back at zero;
no test writes the counts while an enqueue or a charge of the same queue is in flight. The
replicator ports have no partner at the top level yet (:doc:`../known_issues`).
Copy descriptor exhaustion with the egress held (no descriptor comes back) is predicted copy
by copy by ``ita_bufq_chain_tb`` phase ``copy_admission``; exhaustion and recovery while the
egress dequeues is ``mcast_desc_exhaustion`` (top level, both configurations;
:doc:`../testplan`, "Copy descriptor exhaustion under dequeue"): line-rate multicast into
sinks that alternate between slow and fast phases runs the pool out again and again, the
dequeued copies' descriptors come back in bursts and are recycled through the free list's ring
to later copies, and every outcome is judged by ``ita_adm_check`` (a copy refused as
``DROP_BUFFER_FULL`` must find every descriptor in use but those released in the seven cycles
before; a copy kept must find one).
