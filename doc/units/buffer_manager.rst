Buffer manager
==============

The buffer manager (``rtl/buffer``, top module ``ita_buffer_manager``) stores every packet of the
core packet bus in 64-byte cells of a shared buffer held in two one-port banks, links the cells
of each packet, issues one stored-packet record per bus packet in bus order, keeps a reference
count per stored packet, and returns the cells of aborted, dropped and transmitted packets to
the free lists of the two banks. It answers the egress dispatcher's cell reads and the control
unit's table accesses to the buffer, the cell links and the free lists. Its interfaces are fixed
in :doc:`../interfaces` (sections "Core packet bus", "Stored packets", "Reference counts", "Cell
reads" and "Table access").

Admission belongs to the queue manager (its join sees the queue, the port and the occupancies;
see :doc:`queue_manager`). The buffer manager takes every packet of the bus and drops only for
buffer exhaustion (``DROP_BUFFER_FULL``, ``DROP_ABORT_EXHAUSTED``) and for a frame that ended
with an error (``DROP_RX_ERROR``); ``o_free_cells`` is the free-cell count that the queue
manager's dynamic thresholds scale with.

Design rule at 625 MHz, followed by every memory of the unit: a macro's address, data and
enables come from a register (one copy per macro row, inside the RAM wrapper), a macro's read
data is registered before any logic deeper than a small multiplexer, and no macro output feeds
a compare, an add or another macro's address in the same cycle.

Files
-----

===========================  ===============================================================
File                         Contents
===========================  ===============================================================
``ita_buffer_pkg.sv``        write-queue entry, free-job records, table-access states
``ita_buffer_realign.sv``    bus register, word FIFO, realignment to cell boundaries, write
                             queue of cell-word pairs
``ita_buffer_alloc.sv``      cell staging, bank choice one cycle ahead, free-list pops, bank
                             write request, link writes, stored records, abort jobs, write
                             stall count
``ita_buffer_free_list.sv``  free list of one bank: never-used rows, ring of returned rows,
                             position memory and the table return
``ita_buffer_refcount.sv``   refset write buffer, release queue, count memory, decrement
                             pipeline with forwarding
``ita_buffer_walker.sv``     done, drop and release job queues, two interleaved chain walks
``ita_buffer_rel_jobs.sv``   release job queue and its slot credits
``ita_buffer_tbl.sv``        table accesses ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``,
                             ``TBL_FREE_LIST``
``ita_buffer_manager.sv``    bank port arbitration, banks, cell-read pipeline, link
                             memories, free-cell count, unit assertions
===========================  ===============================================================

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG`` (default ``ITA_CFG_EDGE_SWITCH``); localparam
``CW = ita_core_bits(CFG)``.

======================  ====  =========================  ========================================
Port                    Dir   Type / width               Meaning
======================  ====  =========================  ========================================
``i_clk``, ``i_rst_n``  in    1                          core clock, synchronized reset
``i_bus_valid``         in    1                          core bus from the parser's pass-through
``o_bus_ready``         out   1                          registered
``i_bus_data``          in    ``[CW-1:0]``               bus word
``i_bus_side``          in    ``ita_bus_side_t``         bus sideband
``o_pkt_valid``         out   1                          stored-packet record (record FIFO)
``i_pkt_ready``         in    1                          from the queue manager
``o_pkt``               out   ``ita_pkt_stored_t``       record (record FIFO)
``i_refset_valid``      in    1                          reference count from the queue manager
``o_refset_ready``      out   1                          registered (write buffer not full)
``i_refset``            in    ``ita_refset_t``           head cell, cells, copies
``i_done_valid``        in    1                          pulse: one copy read its last cell
``i_done``              in    ``ita_tx_done_t``          head cell, cells
``i_rel_valid``         in    1                          release without transmission (queue
                                                         manager), valid/ready
``o_rel_ready``         out   1                          registered (release queue has room)
``i_rel``               in    ``ita_tx_done_t``          head cell, cells
``i_rd_valid``          in    1                          cell read request
``o_rd_ready``          out   1                          registered; high from the first cycle
                                                         after reset
``i_rd_req``            in    ``ita_cell_rd_req_t``      cell, core word, tag
``o_rd_rsp_valid``      out   1                          pulse, ``RD_LATENCY = 3`` cycles later
``o_rd_rsp_data``       out   ``[CW-1:0]``               the core word (registered)
``o_rd_rsp``            out   ``ita_cell_rd_rsp_t``      next cell of the packet, tag
``o_free_cells``        out   ``[CELL_PTR_W:0]``         free cells of both banks, registered
                                                         (``FREE_CELLS`` register)
``o_wr_stalls``         out   32                         write stall cycles since reset, wraps
``o_bank_free``         out   ``[FREE_CNT_W-1:0]`` x 2   free rows of each bank, registered
``i_tbl_req``           in    ``ita_tbl_req_t``          table access broadcast
``o_tbl_rsp``           out   ``ita_tbl_rsp_t``          all zero except in the response cycle
======================  ====  =========================  ========================================

``o_wr_stalls`` and ``o_bank_free`` are also readable through ``TBL_FREE_LIST`` (below); the
ports let a testbench measure stalls and bank imbalance cycle by cycle.

Block diagram
-------------

::

  bus --> ita_buffer_realign --------------> ita_buffer_alloc --records--> o_pkt (QM)
          S0 bus register,   write queue     staging, bank choice for   --abort jobs--+
          word FIFO,         (pairs of cell  the next cycle, free-list                |
          realignment        words)          pops, link writes                        |
                                                  | bank write request               |
          egress read request --+                 v                                  |
          (cell, word)          +--> bank port arbitration (one cycle ahead) <-- tbl |
                                     | request registers, one copy per macro row     |
                                     v                                               v
                                bank 0 / bank 1 --> output registers ----> o_rd_rsp  walker
                                link copy A (egress, tbl) / link copy B (walker, tbl)  |
  refset (QM), done (egress), release (QM) --> ita_buffer_refcount --free jobs--> walker
                                               free list 0, free list 1 <-- returned cells

Configurations
--------------

=================================  ===================  ===================
Quantity                           Edge-switch          Lab-min
=================================  ===================  ===================
Cells ``NUM_CELLS``                16384                256
Rows per bank ``ROWS``             8192                 128
Cell pointer bits used             14                   8
Core words per cell ``CWD``        1 (512 bits)         4 (128 bits)
Lanes per core word ``NL``         8                    2
Done / drop / release job queues   512 / 8 / 8          256 / 8 / 8
=================================  ===================  ===================

Cell format
-----------

A cell is 64 bytes and is one row of one bank (512 bits, byte ``i`` of the cell in bits
``8*i+7 : 8*i``). A cell pointer (``ita_cell_ptr_t``) names the bank in bit 0 and the row in
the bits above it; bits past ``$clog2(NUM_CELLS)`` are zero. A packet of ``L`` bytes takes
``need = ceil(L / 64)`` cells: frame byte 0 is byte 0 of its head cell and cell ``k`` of the
packet holds frame bytes ``64*k`` to ``64*k+63``, whatever lane the packet started in on the
bus. Bytes of the last cell past the frame's end are not defined. Core word ``w`` of a cell
(the ``word`` of a cell read, Lab-min only) is cell bytes ``16*w`` to ``16*w+15``.

The cells of a packet are chained through the link memory: ``link[c]`` is the next cell of the
packet after cell ``c``. The link word of a packet's last cell is not written and holds a stale
value; the record's ``cell_count`` tells every reader where the chain ends. A packet is named
everywhere by its head cell and its cell count.

Writer
------

Realignment (``ita_buffer_realign``)
  S0 registers every accepted bus word and pushes it into a four-entry word FIFO in the next
  cycle. ``o_bus_ready`` is registered: it is high for the next cycle while the FIFO fill plus
  the word in S0 plus the word accepted in this cycle is below four, so an accepted word always
  finds room.

  The FIFO head is turned into cell words, **one bus word per cycle whatever the frame length
  and start lane**, as long as the write queue has room. For a packet that started in lane
  ``k``, cell word ``j`` is lanes ``k .. NL-1`` of its bus word ``j`` followed by lanes
  ``0 .. k-1`` of bus word ``j+1`` (a funnel shift by ``k`` lanes; lane 0 needs none). A bus
  word gives one write-queue entry, which holds one or two cell words of one packet:

  ======================  =====================================================================
  Entry                   When
  ======================  =====================================================================
  ``ENTRY_HEAD``          a packet starts at lane 0: the word is its first cell word (its only
                          one when it also ends in the word)
  ``ENTRY_HEAD_END``      a packet starts at lane > 0 and ends in the same word
  ``ENTRY_TAIL``          next cell word of the open packet, from the previous word and this one
  ``ENTRY_TAIL_RES``      the open packet started at lane ``k > 0`` and its last word has bytes
                          in lanes ``>= k``: the tail cell word and, as the entry's second cell
                          word, those bytes (the residue, this word rotated by ``k`` lanes)
  ``ENTRY_NONE``          a word without a complete cell word (a packet starting at lane > 0
                          that continues): no entry
  ======================  =====================================================================

  A shared word (the tail of one packet and the head of the next) gives the tail's entry; the
  head at lane ``k > 0`` gives its first entry with the next word. A head at lane 0 never
  shares its word with a tail, so one entry per word is always enough. The write queue holds
  two entries; the realigner stops only while it is full.

Allocation (``ita_buffer_alloc``)
  Takes one cell word per cycle from the write-queue head (the first word of a pair, then the
  second; the entry leaves with its last word). In Lab-min the first ``CWD - 1`` core words of
  a cell are staged in registers; the cell is complete with its fourth word or with the
  packet's last word. In Edge-switch every cell word is a complete cell. A complete cell is
  written as one bank row, into a row popped from the chosen bank's free list, so a cell takes
  exactly one bank write slot in either configuration. The bank write request is presented to
  the bank port in the cycle the cell's last word is taken and reaches the bank one cycle later
  (the bank's request registers). One cycle after the request the link word ``link[previous
  cell] = new cell`` is presented to both link copies. The word that closes a packet pushes its
  record into a two-entry record FIFO (``o_pkt_*``), and, for an aborted packet, an abort job
  for the walker. A word waits (no pop) while it needs a bank and none can be written, while
  the record FIFO is full, or while an abort job is still waiting.

Bank choice rule (one cycle ahead)
  Every bank access is decided one cycle before it happens and registered at the bank pins
  (ita_ram_1p with ``REQ_PIPE = 1``: one register copy of enable, write enable, address and
  data per macro row). In cycle ``t`` the bank port arbitration sees the egress read request
  presented in ``t`` (``i_rd_valid``, ``i_rd_req``: registers of the egress dispatcher), the
  table-access request and the allocator's cell; the accesses happen in ``t+1``. A bank is
  *blocked* for ``t+1`` when the egress read of ``t`` addresses it or a table access holds it.
  A bank can take the write when it is not blocked and its free list shows a free row.

  *Preference*: with both banks possible the write goes to the bank with more free rows (the
  comparison of the two free counts, registered one cycle earlier: bank 1 when its count is
  larger, bank 0 on a tie); with one possible, to that one. An assertion checks that with both
  banks possible the write goes to the preferred bank. Since the read of ``t+1`` is known in
  ``t``, a cell write never goes to the bank being read, and at most one cell read and one cell
  write happen per cycle, never in the same bank. With neither bank possible the cell waits
  (a *write stall*), unless the buffer is exhausted (below).

Write stalls
  ``o_wr_stalls`` counts the cycles in which the allocator holds a complete cell of a live
  packet and no bank can take it (a registered 32-bit counter, wrapping). Bank imbalance is
  ``o_bank_free[0] - o_bank_free[1]``.

Stored records
  One ``ita_pkt_stored_t`` per bus packet, in bus order, one cycle after its closing word is
  taken: ``tag`` (the bus ``sop_tag``), ``head_cell``, ``cell_count`` (cells allocated; zero
  when none), ``frame_len``, ``src_port``, and for an aborted packet ``aborted = 1`` with its
  ``abort_reason``. The record shows one cycle after the last cell's bank write request, that
  is in the cycle that cell is written; a read of a cell can be requested only after its
  record has passed the queue manager's join and enqueue, so it always finds the cell written.
  Latency from the packet's last bus word accepted to ``o_pkt_valid``: 4 cycles, 5 when that
  word gives two cell words, without stalls.

Free lists
----------

Each bank has its own free list of rows (``ita_buffer_free_list``), which needs no RAM
initialisation: out of reset a counter hands out rows 0, 1, ... ``ROWS-1`` (never used since
reset) first; returned rows are written into a ring of ``ROWS`` entries (an ``ita_ram_1r1w``
with its registered write stage; flops in Lab-min) and handed out, once the counter is
exhausted, through a four-entry output queue that the ring prefetches into. The prefetch read
is decided one cycle ahead from the registered fill levels (never from the pop of the cycle),
so the ring's pins all come from registers and one pop per cycle is sustained.
``o_valid``/``o_row`` show the next free row (the counter, or the head of the output queue, both
registers); one pop and one push per cycle. The free count of the bank is a register that
counts a row from the cycle after its push to the cycle after its pop; a returned row takes
three cycles (ring write, ring read, output queue) to show on ``o_valid``. The ring keeps a
slot's word after the prefetch until it is written again, which is what the table reads of
free-list entries use (below).

The pop comes late in its cycle: it follows the egress read request (an input) through the
bank choice (the allocator, above). Every register of the free list that a pop changes takes
it as its last select, over values formed from registers alone: the count's increment and
decrement and its zero tests (``o_zero`` after a pop is ``count == 1`` with no push, without
one ``count == 0`` with no push), the never-used counter's increment and its last-row test,
and the output queue's fill level and the prefetch decision for the next cycle, each for a pop
and for none; no adder's carry and no compare waits for the pop in the RTL. Synthesis still
merges the pop into some of these cones (it sees every input of the module arriving at once),
but it crosses at most six gates after its fan-out buffer there (``make synth
UNIT=ita_buffer_manager CONFIG=edge_switch``: about 250 ps to ``o_zero``, 330 ps to the
never-used counter, against 540 ps to ``o_zero`` before; see "Timing").
``o_free_cells`` is the registered sum of the two counts (reset: all cells), read by software as
the ``FREE_CELLS`` register.

Reference counts
----------------

A stored packet that the queue manager keeps gets one refset with its number of copies (one for
unicast; up to ``NA + 1``: every port, the CPU port and a mirror), and then one decrement per
copy: a ``done`` from the egress dispatcher after the copy has read its last cell, or a
``release`` from the queue manager for a copy that is not transmitted (refused at admission,
flushed). Its cells return to the free lists when the count reaches zero. A refset with
``copies = 0`` frees the packet at once. The counts (``REFCNT_W = 5`` bits, up to 31) live in
one ``ita_ram_1r1w`` indexed by head cell (``ita_buffer_refcount``) with its registered write
stage (``WR_PIPE = 1``); no initialisation is needed because a packet's count is written by its
refset before any decrement can read it.

Contract (interfaces chapter): a refset taken in cycle ``t`` is in force for every done or
release presented in ``t + 1`` or later.

Inputs
  A refset with ``copies > 0`` is taken into the two-slot write buffer (``o_refset_ready`` is
  registered: a slot is free); one with ``copies = 0`` into the four-entry zero buffer, whose
  head leaves as a free job to the walker's drop queue when that queue has room. A done is
  taken in every cycle into the done register. A release is taken (valid/ready)
  into the eight-entry release queue; ``o_rel_ready`` is registered and high while the queue
  can take one more.

Decrement pipeline (one operation per cycle)
  ======  ================================================================================
  Cycle   Operation ``op`` (head cell, cell count, decrement ``dec`` of 1 or 2)
  ======  ================================================================================
  D0      choose: the done register if valid, merged with the release queue's head when that
          names the same head cell (``dec = 2``, the release leaves the queue); else the
          release queue's head (``dec = 1``) when the walker grants a release credit (a
          slot of its release job queue reserved for the operation). Registered.
  D1      count memory read at the registered head cell.
  D2      the macro's read data registered.
  D3      count = newest of (write presented in D2's cycle, write presented in D1's cycle,
          the write-buffer slot with this head cell, the registered read data); ``count ==
          dec``: a free job (head, cells) to the walker's done queue (an operation with a
          done) or to its release job queue (a release alone); ``count > dec``: the
          write-back ``count - dec`` is presented to the count memory in this cycle.
  ======  ================================================================================

  The write port takes the write-back when there is one, else the oldest write-buffer slot.
  Every write-buffer slot is compared with the head cell in D3 (no slot is left
  unforwarded), and the two writes presented since the read are forwarded from registers: a
  read returns the old word when its address is written in the same cycle, and a write
  presented after the read is not seen by it.

  A decrement may meet its own packet's refset still waiting in a slot (write-backs of other
  packets held the port). It is folded into the slot, so that the slot, written later, never
  brings back the old count: in slot 0 the result is written at once and the slot leaves; in
  slot 1 the slot takes the result; a result of zero frees the packet and removes the slot. A
  head cell has one live packet at a time, so at most one slot matches, and a write-back to
  the memory never leaves a slot of its head cell behind (both asserted).

  With the contract above: a refset taken in ``t`` is in a write-buffer slot from ``t + 1``
  until it is written; a decrement presented in ``t + 1`` reaches D3 in ``t + 5`` at the
  earliest and finds the count in the memory, in the write registers or in its slot.

Rates
  One done and one release are taken per cycle; one decrement operation per cycle is done, so a
  done never waits, and releases are served in cycles without a done (or with the done of the
  same packet). Dones come at most at the line rate of the egress ports (0.54 per cycle with
  minimum frames on all nine ports of Edge-switch), which leaves at least 0.46 operations per
  cycle for releases; a longer burst of releases fills the queue and lowers ``o_rel_ready``.
  A release alone enters D0 only with a release credit of the walker: each such operation
  reserves one slot of the walker's release job queue from D0 until its result, registered
  one cycle after D3 (a free job pushed into the slot, or the slot given back). The walker
  frees released packets only as fast as it returns their cells, so a flush of a deep queue is
  paced by the walker (24 cycles per 24-cell packet when no done is waiting), and the release
  queue's ``o_rel_ready`` passes the back-pressure on to the queue manager.
  Writes: a packet of ``N`` copies needs one refset write and ``N - 1`` write-backs; a refset
  waits in its slot (forwarded) while write-backs take the port, and ``o_refset_ready`` falls
  only while both slots wait.

The queue manager offers a kept packet's refset in the cycle it joins the packet's record (so a
refset may come in the same cycle as the record handshake) and enqueues a copy only after the
refset has been taken. No reference exists before the refset, which the queue manager sends
only with or after the packet's record: the cells of a packet aborted while being written are
never shared, and an aborted record gets no refset (the buffer manager frees it itself, below).

Abort path
----------

A packet is aborted, with the first reason that applies, in this order:

1. ``DROP_BUFFER_FULL``: its head cell found both free counts zero (see exhaustion below); the
   record has ``cell_count = 0``.
2. ``DROP_ABORT_EXHAUSTED``: a later cell found the buffer exhausted; the rest of the packet's
   words are consumed without writing.
3. ``DROP_RX_ERROR``: the packet ended with ``eop_err`` (a ``tuser`` error on the last beat or a
   ``tkeep`` violation), known only with its last word, after all its cells were written.

Exhaustion: a complete cell finds no bank that can take it and both free counts are zero. A
head cell is then dropped at once (``DROP_BUFFER_FULL``), even with cells on their way back: the
packet holds no cell yet, and waiting would stall the bus for every port. A later cell is given
up (``DROP_ABORT_EXHAUSTED``) only when no free work is in progress either (the reference-count
pipeline and its buffers, the walker and its queues, and a waiting abort job are all idle);
while any of these is busy, or while free rows exist only in the bank being read, it waits
instead, since rows are about to come back or the bank becomes writable in the next cycle.

An aborted packet's closing word issues its record (``aborted = 1``, ``abort_reason``,
``cell_count`` = cells written so far, ``head_cell`` when there is one) and an abort job (head,
count). The walker returns the cells along the chain. The queue manager drops the pair with the
record's reason and emits the drop event; it sends no refset for an aborted record.

Free walker
-----------

``ita_buffer_walker`` returns the cells of freed packets at one cell per cycle. Jobs come from
three queues, served in this order:

* the done queue: packets whose count reached zero in an operation with a done (an
  ``ita_fifo_sync`` of ``(NA + 2) * 24`` entries rounded up to a power of two);
* the drop queue: refsets with ``copies = 0``, which win a push over an abort job, and abort
  jobs (8 entries);
* the release job queue: packets whose count reached zero in an operation of a release alone
  (8 entries, ``REL_SLOTS``).

Only dones feed the done queue, and it cannot overflow: while it holds a job both chains hold
one (a chain without cells takes the next job before its turn), so the walker returns one cell
per cycle, and the cells of the packets that finish in any window are at most the cells read in
it plus the packets partly read at its start (one per egress port) plus the jobs in service
(two, of any queue), at most ``(NA + 2) * 24`` cells, each a job of at least one cell. Its
occupancy is asserted against that bound (``DQ_BOUND``), not only against its depth.

Releases are not bounded by the egress reads (a flush of a stopped queue sends one every few
cycles): they are bounded by credits. The walker keeps ``rel_rsv_r``, the slots reserved by
release operations in the reference-count pipeline, and grants a credit
(``o_rel_credit``, from registers) while ``REL_SLOTS - entries - rel_rsv_r`` is at least one.
A granted operation reserves a slot in D0 (``i_rel_reserve``) and settles it one cycle after
D3 (``i_rel_settle``), with a free job pushed into the reserved slot or without one; entries
plus reservations never exceed ``REL_SLOTS`` (asserted in simulation and proved with
SymbiYosys, ``dv/formal/ita_buffer_rel_jobs.sby``, both as one-expression assertions and as
concurrent assertions in simulation), so a push always finds room. The queue and its credits
are ``ita_buffer_rel_jobs``. A flush of a deep queue is therefore paced by the walker: the
flush of 670 packets of 24 cells takes about 16,000 cycles instead of overflowing the done
queue (``flush_deep_queue``).

Two chains, A and B, take turns: chain A owns the even cycles, chain B the odd ones. In its
turn a chain returns its current cell (pushed into the cell's bank free list one cycle later)
and, when the job has more cells, reads the cell's link from link copy B; the read data is
registered into the chain's current cell and into the link read-address register in the next
cycle (the other chain's turn), so a link read's data never feeds a read address in the same
cycle. A chain without a job takes the next job in the cycle before its turn; a job of ``n``
cells takes ``n`` turns of its chain. Single-cell packets are freed at one per cycle (both
chains), long packets at one cell per cycle while both chains hold one.

Cell reads
----------

``o_rd_ready`` is high from the first cycle after reset: reads always win their bank. A request
presented in cycle ``t`` is registered at the addressed bank's pins and at link copy A's read
address; in ``t+1`` the bank reads the cell's row and link copy A reads the cell's link; in
``t+2`` the row is registered in the bank's output register (the RAM wrapper's ``LATENCY =
2``, right behind its macro-row multiplexer) and the link word, the bank and the word index in
the response registers; in ``t+3`` ``o_rd_rsp_valid`` carries the core word (the read bank's
output register through a 2:1 select, in Lab-min with the 4:1 word select after it), the tag
and ``next_cell`` (the link word; meaningful on a cell's last word and not for the packet's
last cell). ``RD_LATENCY = 3``, one response per request, in request order.

The macro's read data therefore passes only the macro-row multiplexer (32:1 in Edge-switch,
``fakeram7_256x256`` rows) before a register; the bank and word selects, which followed it in
the same cycle before, come after the register at no cost in cycles, since the response
register they fed is gone (512 more flops: an output register per bank instead of one response
register). Registering before the 32:1 select as well would take an output register per macro
row (32 x 512 bits per bank) and one more cycle on every cell read, against the idle-latency
budget of the architecture chapter; it is not done. A table read of a cell waits one more
cycle (state ``TBL_ST_CELL_REG``). The egress dispatcher reads only cells of packets
already stored, so a read never meets the write of its own cell.

Table access
------------

``ita_buffer_tbl`` answers ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK`` and ``TBL_FREE_LIST`` and no
other table, one access at a time, with one response pulse that echoes the request's ``tag``.

===================  ===========  ========================  ===================================
Table                Op           ``index``                 ``wdata`` / ``rdata``
===================  ===========  ========================  ===================================
``TBL_BUFFER_CELL``  READ, WRITE  ``cell * 4 + chunk``      16 bytes: cell bytes ``16*chunk`` to
                                  (``< 4 * NUM_CELLS``)     ``16*chunk+15``, byte 0 in bits 7:0
``TBL_CELL_LINK``    READ, WRITE  cell (``< NUM_CELLS``)    ``link[cell]`` in the low bits
                                                            (stale for a packet's last cell)
``TBL_FREE_LIST``    READ         ``bank * ROWS + k``       entry ``k`` of the bank's free list
                                  (``< NUM_CELLS``)         counted from the next row handed
                                                            out: ``rdata[ROW_W-1:0]`` the row,
                                                            ``rdata[32]`` set when ``k`` is
                                                            below the bank's free count
                     READ         ``NUM_CELLS + b``         ``b`` = 0, 1: free rows of bank
                                                            ``b``; ``b`` = 2: ``o_wr_stalls``
                     WRITE        ``NUM_CELLS + 3``         return: ``wdata[CELL_IDX_W-1:0]``
                                                            the cell (bank in bit 0) pushed
                                                            back onto its bank's free list
                                                            unless it is free (below); zero
                                                            ``rdata``
===================  ===========  ========================  ===================================

Another op answers ``TBL_ERR_OP`` (a ``WRITE`` of an entry or a status word and a ``READ`` of
index ``NUM_CELLS + 3`` too: the list's order and counts are the hardware's), an index past the
table ``TBL_ERR_RANGE`` (one cycle after the request); the response index is the request index. Accesses take idle slots and never
expose a half-written entry:

* A cell read waits for a cycle in which the egress side does not request the cell's bank,
  reads the row in the next cycle and answers two cycles after that. A chunk write reads the
  row in such a slot, merges the 16 bytes and writes the row in the next free slot (the banks
  have no write mask); the allocator is kept off that bank from the request until the write
  (bank held), so no cell write slips in between.
* A link read takes link copy A in a cycle without an egress read, else copy B in a cycle
  without a walker read, and answers two cycles after it. A link write is presented to both
  copies in a cycle without an allocator link write.
* A free-list entry is read by position: the never-used rows are computed (``fresh + k``), the
  returned rows are read from the free list's ring in a cycle without its own read.

Writes to a cell or a link that a stored packet owns change the packet; that is the intended
debug use. A cell or link write never changes which cells are free; a return (below) adds one.

Returning a cell to its free list
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cell that no packet owns and no list holds (*leaked*: after a table write that shortened a
packet's cell count, for example) is given back by a ``TBL_FREE_LIST`` ``WRITE`` of index
``NUM_CELLS + 3`` with the cell in ``wdata``. The cell's bank's free list (``ita_buffer_free_list``)
runs the return while traffic runs; the allocator's pops and the walker's pushes go on in every
cycle, nothing is held and the bank port is not used.

* **Rule.** The return is refused with ``TBL_ERR_FULL`` (OKAY on the bus; nothing is written,
  the free count does not change) when the cell was free in any cycle from the request to the
  push: a never-used row, a row on the list, or a row that the allocator popped or the walker
  pushed in that time. Otherwise the cell's row is pushed at the list's tail, like a row the
  walker returns, and counted from the cycle after the push (``FREE_CELLS`` one higher), and the
  answer is ``TBL_OK``. A cell already free is therefore never listed twice: no double free. A
  cell that a stored packet owns is not free and is accepted: software returns only cells it
  knows to be leaked (a stopped buffer, or a cell whose packet's count it rewrote).
* **How free is found without a search.** A *position memory* per bank (``ROWS`` words of
  ``ROW_W`` bits, an ``ita_ram_1r1w`` written with every push of the ring at the row, with the
  ring slot as data; not initialised) names the ring slot of every row's last push. In order:
  the position of the row is read (two cycles: registered address, registered output); the ring
  slot it names is read through the table-read path in a cycle without a prefetch read, and
  in the cycle the position arrives the list's live part is registered (the oldest slot, that
  of the output queue's head, and the number of returned rows on the list); the row is free
  when it is at or above the never-used counter, or its slot lies within the live part and the
  ring word there is the row. A row never pushed since reset lies in no live slot whatever its
  position word says. Besides, every push of the row from the request cycle on, and every pop
  of it (``o_row`` with ``i_pop``) from the request cycle to the cycle before the push, is
  compared with it and makes it free. A pop is compared in its cycle into a register of its
  own and counted from the next cycle, so the return's check is not on the pop's path.
* **Why this is exact.** The live part only advances at its head (pops) and grows at its tail
  (pushes), and a live slot is not written again before it leaves. A row that is free when
  the live part is registered is found free (its slot is inside and holds it), unless it was
  popped since, which the compare sees; a row that was free before only and was popped, or
  that comes back later, is seen by the compare. So a row that passes was allocated in every
  cycle from the request to its push, and its push cannot meet its own pop. A pop of the row
  after the live part is registered is of a row that the live part holds or that was pushed
  since, so neither the check nor the push needs the compare of a pop in its own cycle; a pop
  up to the cycle before the check is counted in the check.
* **Push.** The ring has one write port, which the walker's returned row keeps: the return is
  pushed in the first cycle after the check without a returned row of that bank (a pop in the
  same cycle is allowed, as for any push). A push of the row by the walker while the return
  waits refuses it.

Latency: at least nine cycles from the request to the answer (two for the position, one to
register it, two or more for the ring read, the check, the push, the answer), more while the
prefetch keeps the ring's read port or returned rows arrive in every cycle. One access at a
time; a return issued to its list runs to its end, and an abort (control unit chapter) is
answered with its answer. Timing: every RAM pin comes from a register (the position memory's
read address is the return's row register, its write port that of the ring), the position
memory's output is registered before the subtract and the compare, the compare with
``o_row`` ends with the pop in a register of its own, and the compare with ``i_push_row`` in
the register of rows seen; the return's state takes no pop of its own cycle.

Abort (control unit chapter, "Request tracking per owner"): a request with op
``TBL_OP_ABORT`` for one of these tables drops the access in progress. A step that waits for
its slot (a cell read or the write of a chunk write, a link read, a link write) is given up;
a chunk write whose row read is done ends without its write, so the cell is unchanged; a row
or link read that already has its slot, and a free-list entry read already issued to its
list, return first and their data are dropped; a return issued to its list runs to its end
(pushed or refused) and its answer, ``TBL_OK`` with zero data, answers the abort. The abort is answered once, ``TBL_OK`` with its
tag, zero data and the access's index: one cycle after it when no read was in flight, else
when the read returns (at most four cycles after the abort for a cell or link read; a
free-list read waits for its list's slot). An abort while idle is answered one cycle after it.
The bank hold and the link requests end with the dropped step.

Pipeline and hazards
--------------------

======  ======================================================================================
Stage   Writer (per bus word)
======  ======================================================================================
S0      bus register
S1      push into the word FIFO
S2      entry kind, funnel shifts, push into the write queue
S3      staging / bank choice / free-list pop / bank write request; record and abort-job push
S4      bank write (request registers); link write request; record on ``o_pkt_valid``
======  ======================================================================================

Per bank and cycle the bank port goes to the egress read, else to a granted table access, else
to the allocator's write; the allocator never picks a blocked bank, so the write is never
displaced once chosen (asserted).

Hazards and how they are resolved:

* Link read after write: a link word is presented one cycle after its cell's bank request.
  The walker reads links only of packets whose record has been issued (an abort job is pushed
  with the closing word and reaches the walker at least two cycles after the last link write),
  and the egress dispatcher only of enqueued packets; an assertion checks that no link word is
  read in the cycle it is written.
* Count read after write: forwarded from the writes presented since the read and from every
  write-buffer slot (above).
* Reuse of a returned cell: a cell is pushed into its free list one cycle after the walker has
  read its link, so its link word is read before the cell can be allocated and overwritten.
* Rows in flight: the free counts and the zero flags are registers that count a returned row
  from the cycle after its push, while the row itself may show on ``o_valid`` up to three cycles
  later; exhaustion is declared only with both counts zero (and, for a later cell, no free work
  in progress), so a counted row is waited for, never missed.
* Table write: read, merge and write with the bank held in between (above).

Bandwidth
---------

Every figure here is computed from the structure above, not measured. A frame of ``L`` stream
bytes (the MAC-client streams carry no FCS) takes ``L + 4 + 20`` bytes on the wire; the eight
25G ports of Edge-switch bring ``200e9 / (8 * (L + 24))`` frames per second, that is
``40 / (L + 24)`` frames per 625 MHz cycle, and each frame needs ``ceil(L / 64)`` cell writes
and as many cell reads (one 512-bit read per cell in Edge-switch).

Worst case: the cell rate ``ceil(L/64) * 40 / (L + 24)`` is largest for the shortest frame
that needs two cells, ``L = 65`` stream bytes (a 69-byte frame on the wire with its FCS):

* frames per cycle: 40 / 89 = 0.449 (one every 2.225 cycles);
* cell writes per cycle: 2 * 0.449 = 0.899, and as many reads: 1.798 of the two banks' two
  slots per cycle. A write needs the bank not being read to show a free row; with the buffer
  not full both banks do, and the bank choice keeps the two free counts level;
* realignment: one bus word per cycle at every length and start lane; a 65-byte frame takes
  9 lanes, so eight back-to-back frames take 9 words and 16 cell words;
* the allocator takes the 2 cell words per frame in 2 cycles; the free walker returns 2 cells
  per frame at one per cycle; the refcount takes one refset and one done per frame.

For the other lengths the cell rate is lower (``L = 60``: 0.476; ``L = 129``: 0.784; ``L =
1514``, a 1518-byte wire frame: 0.624). The realigner takes a word per cycle, so the bus is never
held by it; the allocator's one cell word per cycle and the banks' one write per cycle carry at
most 0.899 cells per cycle. So Edge-switch stores and reads frames of 64 to 1518 wire bytes at
line rate on all ports, as long as the non-read bank shows a free row (write stalls are counted).

Lab-min: the 128-bit bus carries at most one word per cycle, a cell needs one bank write per
four words and a cell read takes one bank slot per core word read, so the banks carry at most
1.25 of their two slots per cycle. The allocator takes one core word per cycle: a word with a
residue gives two, so the allocator, not the realigner, is the limit; with three ports at line
rate every length from 60 to 1514 fits. With four ports the bus itself cannot carry most lengths
above 64 bytes.

Memories
--------

Through ``ita_ram_1p`` (banks, ``REQ_PIPE = 1``) and ``ita_ram_1r1w`` (all others, directly or
inside ``ita_fifo_sync``; ``WR_PIPE = 1`` for the link and count memories); arrays of at most
4,096 bits are flops.

===================  ==========  =============  ======================  ====================
Memory               Edge-sw.    Per cycle      Edge-switch macros      Lab-min
===================  ==========  =============  ======================  ====================
Bank (x2)            8192 x 512  1 R or 1 W     64 x fakeram7_256x256   128 x 512: 8 x
                                                each (2 wide, 32 deep)  fakeram7_128x64 each
Free-list ring (x2)  8192 x 13   1 W, 1 R       14 x regfile each       128 x 7, flops
Position memory      8192 x 13   1 W, 1 R       14 x regfile each       128 x 7, flops
(x2)
Cell link (A and B)  16384 x 14  1 W, 1 R each  28 x regfile each       256 x 8, flops
Reference counts     16384 x 5   1 W, 1 R       12 x regfile            256 x 5, flops
Done queue           512 x 19    1 W, 1 R       2 x regfile             256 x 19, 1 x regfile
Drop queue           8 x 19      1 W, 1 R       flops                   flops
Word FIFO            4 x 550     1 W, 1 R       flops                   4 x 166, flops
Write queue          2 x 1060    1 W, 1 R       flops                   2 x 292, flops
Record FIFO          2 x 52      1 W, 1 R       flops                   flops
Refset write buffer  2 x 19      1 W, 1 R       flops                   flops
Release queue        8 x 19      1 W, 1 R       flops                   flops
===================  ==========  =============  ======================  ====================

"regfile" is ``fakeregfile_128x64``. The head-port memory of earlier revisions is gone with the
per-port limit (now the queue manager's admission).

Reset
-----

Control state is reset: handshake valids and readies, the realigner's open-packet state, the
allocator's packet state, the free-list counters (every row free), FIFO pointers, the walker
and reference-count pipeline valids, the stall counter and the table-access state. Data
registers and all memories are not reset and need no initialisation (see free lists and
reference counts). ``o_bus_ready``, ``o_refset_ready``, ``o_rel_ready`` and ``o_rd_ready`` are
low in reset and rise after it.

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): bus payload stable while stalled, lane and byte
fields within the word, a valid start port and non-zero length; every word inside a packet and
shared words well formed; word FIFO never overflows; write-queue pops only when valid; no write
into a blocked bank; **with both banks possible the write goes to the preferred bank**; a write
stall only with no bank able to take the cell; a packet never takes more cells than it needs and
a complete one exactly ``need``; words in packet order; record and abort-job payloads stable
while stalled; at most one free-list pop per cycle, only of a shown row; free-list pops only
when valid, pushes only with room, counts in range, the output queue never overflows and the
never-used rows, the ring, the word in flight and the output queue add up to the free count;
refset payload stable while stalled, heads in range, copies at most ``NA + 1``; **a decrement
finds a live count** (``count >= dec``), **at most one write-buffer slot matches a decrement
and a write-back to the memory never leaves a slot of its head cell behind**, the write buffer
packed and never overflowing, release payload stable while stalled, the release queue never
overflows; done, drop and release job queues never overflow; the done queue holds at most
``DQ_BOUND`` jobs; release job queue entries plus reservations at most ``REL_SLOTS``, a settle
only of a reservation; job sizes at most 24 cells; a walker chain
that holds cells when it prepares has read its link; table responses only for this unit's
tables, one per request, with the request's tag. In the manager: no cell write in a bank read
or granted to a table access in the same cycle; a response exactly ``RD_LATENCY`` after each
request and none without one; read requests within the buffer; no link read of a word being
written.

Cell ownership (a cell allocated only when free, returned only when allocated, allocated plus
free equal to ``NUM_CELLS``) and packet life (a refset only for a stored packet, a decrement
only for a packet with copies left) are checked by a checker in ``dv/`` bound into this unit,
not by logic inside the RTL. Its observation points are ports: an allocation is
``ita_buffer_alloc.o_fl_pop[b]`` with the row ``i_fl_row[b]`` (cell ``{row, b}``), a return
``ita_buffer_walker.o_push_valid`` with ``o_push_cell``, the free rows
``ita_buffer_manager.o_bank_free``, and the packet events the manager's own ports
(``o_pkt_*``, ``i_refset_*``, ``i_done_*``, ``i_rel_*``).

Timing
------

``make synth UNIT=ita_buffer_manager`` (the unit alone, OpenROAD flow synthesis for ASAP7,
slow corner, before placement, inputs and outputs constrained at 30 % of the period), with the
free list's late pop ("Free lists") and the pop's compare of a table return counted one cycle
later ("Returning a cell to its free list"):

=============  =========  ==============  ==================================================
Config         Cells      Area (um2)      Core clock at 625 MHz
=============  =========  ==============  ==================================================
Edge-switch    254,533    421,651.6       met, worst slack +313.3 ps, no failing endpoint
Lab-min        56,789     14,115.4        met, worst slack +380.7 ps, no failing endpoint
=============  =========  ==============  ==================================================

Both are above the design margin of 160 ps. The worst path of Edge-switch runs from the egress
read request (``i_rd_valid``, an input at 30 % of the period) through the bank port
arbitration into the request registers of one macro row of bank 1 (address and write data,
loaded on the row's hit; 32 rows of two ``fakeram7_256x256`` per bank), the same path and slack
as before the change (+313.2 ps); the free lists' worst endpoints are now at +382.2 ps (bank
1's count) and +394.6 ps (bank 0's never-used counter), ``o_zero`` at +462.9 ps. The worst
path of Lab-min runs from ``i_rd_valid`` through the bank choice and the pop into a free list's
ring read address (the prefetch decision). The unit's depth from ``i_rd_valid`` to its first
register is thus 806.7 ps in Edge-switch and 739.3 ps in Lab-min (1,120 ps less the slack;
integration chapter, "Timing between units"). The banks' request registers take most of the
cells of the two bank instances (88,737 each in Edge-switch).

Before the change (the same targets; Edge-switch run again on the tree before it, with the same
figures, Lab-min not run again): Edge-switch 254,425 cells, 421,641.3 um2, worst slack +152.1
ps, below the margin, from ``i_rd_valid`` through the bank choice and the pop into bank 0's free
list's ``o_zero`` register (the pop reached the free list 404 ps after ``i_rd_valid`` and then
passed the count's borrow chain and its zero compare, 543 ps); Lab-min 56,804 cells, 14,117.2
um2, +246.5 ps, into the ring read address. Earlier figures of the unit: +190.3 ps and +377.0 ps
(248,897 and 45,944 cells) before the table return, +155.8 ps and +285.4 ps (234,896 and 42,179
cells) before the release job queue and the banks' output registers.

The free list alone (``ITA_UNIT_PARAMS="ROWS 8192" make synth UNIT=ita_buffer_free_list
CONFIG=edge_switch``, after the change): 6,028 cells, 8,428.3 um2, worst slack +468.7 ps
(``i_tbl_pos`` into the table read's slot register). It does not reproduce the unit's path:
alone, ``i_pop`` is an input at 480 ps, where in the unit it arrives after the bank choice;
from ``i_pop`` its worst path takes 333 ps, into the ring read address (+767.8 ps).

Verification
------------

* ``ita_bufq_tb`` (``dv/buffer``, both configurations): random frames of 60 to 1518 bytes at
  every start lane with shared words, tuser-error aborts, exhaustion in the middle of a
  packet, reads of 0 to 2 copies with a data check of every byte, the bank rule at the banks'
  request ports, ``RD_LATENCY`` and the free count back to all cells after every phase.
* ``ita_buffer_refcount_tb`` (``dv/buffer``): the reference counts alone; refsets of 0 to
  ``NA + 1`` copies over a pool of 24 head cells (a head is set again within cycles of its
  free), a done and a release of one packet in one cycle, a done and a release in every cycle
  (the release queue fills), references in the cycle after their refset, a reset under
  traffic; each packet freed exactly once, after its last reference. With the write-buffer
  fold removed (a fault applied to a copy) it fails by its own checks, not only by the unit's
  assertions.
* ``buffer_tables`` (top level, both configurations): the three tables idle and under random
  unicast traffic (see the test plan).
* ``ita_bufq_tb``, phase "free-list returns", and ``table_repair`` (top level, both
  configurations): cells leaked on purpose and returned, returns of free cells refused (see
  the test plan); ``ita_bufq_tb``, phase "return and pop": returns of the cell that the
  allocator pops 0 to 3 cycles after the request, all refused.
* The unit assertions (above) run in every test; the top-level tests ``random_unicast``,
  ``line_rate``, ``rx_error`` and ``exhaustion`` exercise the unit in the whole block.

Known limitations
-----------------

* Lab-min with four ports: the bus and the allocator cannot carry line rate above 64 bytes
  (above).
* ``o_rel_ready`` falls during a burst of releases longer than the release queue while dones
  come at line rate; the queue manager waits.
