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

Files
-----

===========================  ===============================================================
File                         Contents
===========================  ===============================================================
``ita_buffer_pkg.sv``        write-queue entry, free-job records, table-access states
``ita_buffer_realign.sv``    bus register, per-port cell limit, word FIFO, realignment to cell
                             boundaries, write queue
``ita_buffer_alloc.sv``      cell staging, bank choice, free-list pops, bank write, link and
                             head-port writes, stored records, abort jobs
``ita_buffer_free_list.sv``  free list of one bank: never-used rows, FIFO of returned rows
``ita_buffer_refcount.sv``   refset write and zero buffers, count memory, done
                             read-modify-write
``ita_buffer_walker.sv``     done and drop job queues, chain walk, charge release
``ita_buffer_tbl.sv``        table accesses ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``,
                             ``TBL_FREE_LIST``
``ita_buffer_manager.sv``    cell-read pipeline, bank arbitration, banks, link and head-port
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
``o_refset_ready``      out   1                          from registers (buffers not full)
``i_refset``            in    ``ita_refset_t``           head cell, cells, copies
``i_done_valid``        in    1                          pulse: one copy read its last cell
``i_done``              in    ``ita_tx_done_t``          head cell, cells
``i_rd_valid``          in    1                          cell read request
``o_rd_ready``          out   1                          registered; high from the first cycle
                                                         after reset
``i_rd_req``            in    ``ita_cell_rd_req_t``      cell, core word, tag
``o_rd_rsp_valid``      out   1                          pulse, ``RD_LATENCY = 2`` cycles later
``o_rd_rsp_data``       out   ``[CW-1:0]``               the core word
``o_rd_rsp``            out   ``ita_cell_rd_rsp_t``      next cell of the packet, tag
``i_port_cell_limit``   in    ``[CELL_PTR_W:0]``         ``PORT_CELL_LIMIT`` register
``o_free_cells``        out   ``[CELL_PTR_W:0]``         free cells of both banks, registered
                                                         (``FREE_CELLS`` register)
``i_tbl_req``           in    ``ita_tbl_req_t``          table access broadcast
``o_tbl_rsp``           out   ``ita_tbl_rsp_t``          all zero except in the response cycle
======================  ====  =========================  ========================================

Block diagram
-------------

::

  bus --> ita_buffer_realign ----------------> ita_buffer_alloc --records--> o_pkt (QM)
          S0 bus register,    write queue      staging, bank choice,
          port charge,        (cell words,     free-list pops, bank     --abort jobs--+
          word FIFO,          packet marks)    write, link/port writes                |
          realignment  <---- charge release ----------------------------------+       |
                                                    | cell write (row)        |       |
                 egress reads --> read pipeline --> bank 0 / bank 1 <-- tbl   |       v
                 (cell, word) <-- rsp (word,next)   (ita_ram_1p, one row      |   ita_buffer_walker
                                   ^ link copy A     = one cell)               +-- done queue,
                                   |                                               drop queue,
                 link write --> link copy A, link copy B <---- chain walk ------- chain walk
                                head-port memory   <---- charge port read ------  |
                                                                                  | returned cells
  refset (QM), done (egress) --> ita_buffer_refcount --zero / free jobs--> walker  v
                                                        free list 0, free list 1 --> alloc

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
Done queue / drop queue entries    256 / 8              256 / 8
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
  S0 registers every accepted bus word and computes, for a word that starts a packet,
  ``need`` and the limit threshold ``PORT_CELL_LIMIT - need``. The next cycle applies the
  per-port cell limit (below) and pushes the word, with its drop mark, into a four-entry word
  FIFO. ``o_bus_ready`` is registered: it is high for the next cycle while the FIFO fill plus the
  word in S0 plus the word accepted in this cycle is below four, so an accepted word always
  finds room.

  The FIFO head is turned into cell words. For a packet that started in lane ``k``, cell word
  ``j`` is lanes ``k .. NL-1`` of its bus word ``j`` followed by lanes ``0 .. k-1`` of bus word
  ``j+1`` (a funnel shift by ``k`` lanes; lane 0 needs none). A bus word gives at most one entry
  per cycle to a two-entry write queue:

  ======================  =====================================================================
  Entry                   When
  ======================  =====================================================================
  ``ENTRY_HEAD``          a packet starts at lane 0: the word is its first cell word (its only
                          one when it also ends in the word)
  ``ENTRY_HEAD_END``      a packet starts at lane > 0 and ends in the same word
  ``ENTRY_TAIL``          next cell word of the open packet, from the previous word and this one
  ``ENTRY_RESIDUE``       the open packet started at lane ``k > 0`` and its last word has bytes
                          in lanes ``>= k``: those bytes are one more cell word, from this word
                          alone, in the cycle after the ``ENTRY_TAIL`` (the word is held)
  ``ENTRY_REC_HEAD``,     record of a packet dropped by the cell limit, at its end (no data)
  ``ENTRY_REC_TAIL``
  ``ENTRY_NONE``          a word without a complete cell word (a packet starting at lane > 0
                          that continues, or a word of a dropped packet): no entry
  ======================  =====================================================================

  A shared word (the tail of one packet and the head of the next) gives the tail's entries;
  the head at lane ``k > 0`` gives its first entry with the next word. So a word takes one
  cycle, two when it has a residue.

Allocation (``ita_buffer_alloc``)
  Takes one write-queue entry per cycle. In Lab-min the first ``CWD - 1`` core words of a cell
  are staged in registers; the cell is complete with its fourth word or with the packet's last
  entry. In Edge-switch every entry is a complete cell. A complete cell is written as one bank
  row in the cycle its last word is taken, into a row popped from the chosen bank's free list,
  so a cell takes exactly one bank write slot in either configuration. One cycle later the link
  word ``link[previous cell] = new cell`` is written into both link copies, or, for a head
  cell, the packet's ingress port into the head-port memory. The entry that closes a packet
  pushes its record into a two-entry record FIFO (``o_pkt_*``), and, for an aborted packet, an
  abort job for the walker. An entry waits (no pop) while it needs a bank and none can be
  written, while the record FIFO is full, or while an abort job is still waiting.

Bank choice rule
  A bank can take the write in a cycle when it is not *blocked* (an egress read registered for
  this cycle addresses it, or a table access holds it) and its free list shows a free row.
  With both banks possible the write goes to the bank with more free rows (the comparison of
  the two free counts, registered one cycle earlier: bank 1 when its count is larger); with one
  possible, to that one. Since the egress read of the cycle is known from a register, a cell
  write always goes to the bank that is not being read, and at most one cell read and one cell
  write happen per cycle, never in the same bank. With neither bank possible the entry waits,
  unless the buffer is exhausted (below).

Stored records
  One ``ita_pkt_stored_t`` per bus packet, in bus order, one cycle after its closing entry:
  ``head_cell``, ``cell_count`` (cells allocated; zero when none), ``frame_len``, ``src_port``,
  and for an aborted packet ``aborted = 1`` with its ``abort_reason``. Latency from the
  packet's last bus word accepted to ``o_pkt_valid``: 4 cycles, 5 when that word has a residue,
  without stalls.

Free lists
----------

Each bank has its own free list of rows (``ita_buffer_free_list``), which needs no RAM
initialisation: out of reset a counter hands out rows 0, 1, ... ``ROWS-1`` (never used since
reset) first; returned rows go into an ``ita_fifo_sync`` of ``ROWS`` entries and are handed out
once the counter is exhausted. ``o_valid``/``o_row`` show the next free row (the counter, or
the FIFO's output: its output register in Edge-switch, its flop array through a multiplexer in
Lab-min); one pop and one push per cycle. The free count of the
bank is a register that counts a row from the cycle after its push to the cycle after its pop;
a returned row takes one cycle (flop FIFO, Lab-min) to three cycles (RAM FIFO, Edge-switch) to
show on ``o_valid``. ``o_free_cells`` is the registered sum of the two counts (reset: all
cells), read by software as the ``FREE_CELLS`` register; ``TBL_FREE_LIST`` reads each count.

Reference counts
----------------

A stored packet that the queue manager keeps gets one refset with its number of copies (one
for unicast; the multicast replicator will set more), one ``done`` per copy from the egress
dispatcher after that copy has read its last cell, and its cells return to the free lists when
the last copy is done. The counts (``REFCNT_W = 5`` bits) live in one ``ita_ram_1r1w`` indexed
by head cell (``ita_buffer_refcount``); no initialisation is needed because a packet's count is
written by its refset before any done can read it.

* A refset is taken into one of two buffers (``o_refset_ready`` is registered: neither buffer
  is full). A refset with ``copies > 0`` goes to the two-entry write buffer, whose head is
  written into the count memory in a cycle in which no done write-back has the write port (the
  cycle after the refset was taken at the earliest). A refset with ``copies = 0`` (a pair
  dropped at the join) needs no count; it goes to the four-entry zero buffer, whose head leaves
  as a free job to the walker's drop queue in a cycle in which that queue has room. Kept apart,
  a dropped packet that waits for the walker never holds up the count of a later packet whose
  copy may already be on its way out.
* A done taken in cycle ``t`` reads the count in ``t+1``; the macro's read data is registered
  in ``t+2``, and in ``t+3`` the done either frees the packet (count 1: a job to the walker's
  done queue) or writes back the count minus one. The word read in ``t+1`` misses the writes of
  ``t+1`` and ``t+2`` (a read returns the old word when its address is written in the same
  cycle), so both are forwarded from registers, the newer first. One done per cycle is always
  taken.
* With unicast traffic there is no write-back, so every count is written in the cycle after
  its refset was taken; ``o_refset_ready`` falls only while four dropped packets wait for room
  in the walker's drop queue.

The queue manager offers a kept packet's refset in the cycle it joins the packet's record (so a
refset may come in the same cycle as the record handshake) and enqueues the packet only after
the refset has been taken, so no done can come before its refset. No reference exists before the
refset, which the queue manager sends only with or after the packet's record: the cells of a
packet aborted while being written are never shared, and an aborted record gets no refset (the
buffer manager frees it itself, below).

Abort path
----------

A packet is aborted, with the first reason that applies, in this order:

1. ``DROP_BUFFER_FULL``: its head cell found both free counts zero (see exhaustion below); the
   record has ``cell_count = 0``.
2. ``DROP_ABORT_EXHAUSTED``: a later cell found the buffer exhausted; the rest of the packet's
   entries are consumed without writing.
3. ``DROP_RX_ERROR``: the packet ended with ``eop_err`` (a ``tuser`` error on the last beat or a
   ``tkeep`` violation), known only with its last word, after all its cells were written.

Exhaustion: a complete cell finds no bank that can take it and both free counts are zero. A
head cell is then dropped at once (``DROP_BUFFER_FULL``), even with cells on their way back: the
packet holds no cell yet, and waiting would stall the bus for every port. A later cell is given
up (``DROP_ABORT_EXHAUSTED``) only when no free work is in progress either (the refcount
pipeline, the walker and its queues, and a waiting abort job are all idle); while any of these
is busy, or while free rows exist only in the bank being read, it waits instead, since rows are
about to come back or the bank becomes writable in the next cycle, so a partly written packet
is not given up while its cells can still be had. When the buffer runs out during a flood, the
frame in its middle aborts and returns its cells; a head that comes while they are still on
their way back is dropped with ``DROP_BUFFER_FULL``, and a later one takes the returned rows.

An aborted packet's closing entry issues its record (``aborted = 1``, ``abort_reason``,
``cell_count`` = cells written so far, ``head_cell`` when there is one) and an abort job (head,
count, ingress port, the packet's whole charge). The walker returns the cells along the chain
and releases the charge. The queue manager drops the pair with the record's reason and emits
the drop event (``i_evt_drop``), so the drop is counted once, with its reason, per port, and per
reason; it sends no refset for an aborted record. A packet dropped at its start by the cell
limit has a record only (no cells) with ``DROP_ADMISSION``.

Free walker
-----------

``ita_buffer_walker`` returns the cells of freed packets one cell per cycle. Jobs come from the
done queue (packets whose last copy was done; ``ita_fifo_sync`` of 256 entries) and the drop
queue (refsets with ``copies = 0``, which win a push over an abort job, and abort jobs; 8
entries), the done queue first.
The done queue cannot overflow: the walker serves it before the drop queue at one cell per
cycle, and the cells of the packets that finish in any window are at most the cells read in it
plus the packets partly read at its start (one per egress port) plus the job in service, at
most ``(NA + 1) * 24`` cells (240 in Edge-switch, 144 in Lab-min), each a job of at least one
cell.

A job taken in cycle ``j`` returns its head cell in ``j+1``; while cells remain, the link of the
cell reached in one cycle is read from link copy B in that cycle and its data is the next cell
in the next cycle, so a job of ``n`` cells returns cell ``k`` in ``j+1+k`` (pushed into its
bank's free list one cycle later) and the next job is taken in ``j+n``. Single-cell packets are
freed at one per cycle. The job's charge is released to its port two cycles after it is taken;
for a job from the reference counts the port is read from the head-port memory in ``j+1``.

Limits
------

Static per-port limit
  Each ingress port (the CPU port included) has a charge: the cells of its admitted packets not
  yet released. In the cycle after S0 a packet start is dropped when
  ``charge > PORT_CELL_LIMIT - need``, that is when admitting it would take the port over the
  limit; otherwise ``need`` is added to the
  charge at once, so the next packet of the port sees the previous one whole however far its
  writing has got. The charge is released when the walker takes the packet's job (cells may
  still be on their way back; an allocator that then finds no row waits for them). The limit
  is registered on the way in; a change applies to packets starting after it. Reset:
  ``PORT_CELL_LIMIT`` is all cells, so the limit never drops a frame.
Global limit
  The buffer itself: a packet meets it as ``DROP_BUFFER_FULL`` or ``DROP_ABORT_EXHAUSTED``.
Dynamic per-queue thresholds (later)
  Admission by queue belongs to the queue manager's join, which sees the queue and its
  occupancy; ``o_free_cells`` is the free-cell count such a threshold scales with. The per-port
  comparison in the realigner takes its threshold from a register, so a per-port dynamic
  threshold replaces ``PORT_CELL_LIMIT - need`` there without a new stage.

Cell reads
----------

``o_rd_ready`` is high from the first cycle after reset: reads always win their bank. A request
taken in cycle ``t`` is registered; in ``t+1`` the addressed bank reads the cell's row and link
copy A reads the cell's link; in ``t+2`` ``o_rd_rsp_valid`` carries the requested core word of
the row (Lab-min selects word ``word`` of the four), the tag and ``next_cell`` (the link word;
meaningful on a cell's last word and not for the packet's last cell). ``RD_LATENCY = 2``, one
response per request, in request order. The egress dispatcher reads only cells of packets
already stored, so a read never meets the write of its own cell.

Table access
------------

``ita_buffer_tbl`` answers ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK`` and ``TBL_FREE_LIST`` and no
other table, one access at a time, with one response pulse.

===================  ===========  ========================  ===================================
Table                Op           ``index``                 ``wdata`` / ``rdata``
===================  ===========  ========================  ===================================
``TBL_BUFFER_CELL``  READ, WRITE  ``cell * 4 + chunk``      16 bytes: cell bytes ``16*chunk`` to
                                  (``< 4 * NUM_CELLS``)     ``16*chunk+15``, byte 0 in bits 7:0
``TBL_CELL_LINK``    READ         cell (``< NUM_CELLS``)    ``rdata`` = ``link[cell]`` (stale
                                                            for a packet's last cell)
``TBL_FREE_LIST``    READ         0 or 1 (bank)             ``rdata`` = free rows of the bank
===================  ===========  ========================  ===================================

Another op answers ``TBL_ERR_OP``, an index past the table ``TBL_ERR_RANGE`` (one cycle after
the request, like ``TBL_FREE_LIST``); the response index is the request index. Accesses take
idle slots and never expose a half-written entry:

* A cell read waits for a cycle in which the egress side does not read the cell's bank, reads
  the row and answers two cycles after that slot. A chunk write reads the row in such a slot,
  merges the 16 bytes and writes the row in the next free slot (the banks have no write mask),
  answering one cycle after the write; the allocator is kept off that bank from the request
  until the write (``o_hold``), so no cell write slips in between.
* A link read takes link copy A in a cycle without an egress read, else copy B in a cycle
  without a walker read, and answers two cycles after it.

Writes to a cell that a stored packet owns change the packet; that is the intended debug use.

Pipeline and hazards
--------------------

======  ======================================================================================
Stage   Writer (per bus word)
======  ======================================================================================
S0      bus register; ``need`` and the limit threshold computed on the way in
S1      charge comparison and update; push into the word FIFO with the drop mark
S2      entry kind, funnel shift, push into the write queue (a second cycle for a residue)
S3      staging / bank choice / free-list pop / bank write; record and abort-job push
S4      link and head-port writes; record on ``o_pkt_valid``; abort job to the walker
======  ======================================================================================

Per bank and cycle the bank port goes to the egress read, else to a granted table access, else
to the allocator's write; the allocator never picks a blocked bank, so the write is never
displaced once chosen (asserted).

Hazards and how they are resolved:

* Link read after write: a link word is written one cycle after its cell. The walker reads links
  only of packets whose record has been issued (an abort job is pushed with the closing entry
  and reaches the walker at least two cycles after the last link write), and the egress
  dispatcher only of enqueued packets; an assertion checks that no link word is read in the
  cycle it is written.
* Count read after write: forwarded from the writes of the read cycle and the next (above). A
  done never reads a count whose refset is still at the head of the write buffer (asserted):
  under unicast the buffer drains every cycle.
* Reuse of a returned cell: a cell is pushed into its free list one cycle after the walker has
  read its link, so its link word is read before the cell can be allocated and overwritten.
* Rows in flight: the free counts and the zero flags are registers that count a returned row
  from the cycle after its push, while the row itself may show on ``o_valid`` up to three cycles
  later; exhaustion is declared only with both counts zero (and, for a later cell, no free work
  in progress), so a counted row is waited for, never missed.
* Charge ahead of cells: see the per-port limit.
* Table write: read, merge and write with the bank held in between (above).

Timing at 625 MHz is not met yet. A ``make synth`` run of Edge-switch (slow corner, before the
change below) reported 8,234 failing core-clock endpoints in this unit, the worst (-3.9 ns) from
the count macro's read data through the count update. The count read data is now registered
before any logic uses it (see reference counts); the unit has not been timed again. The other
paths that start at a macro output and go through logic in the same cycle remain: the free-list
FIFO output into the bank choice and the bank address, the bank row multiplexer into
``o_rd_rsp_data``, and the chain walk, where link copy B's read data is the next read address
(macro clock-to-output, the row multiplexer of the tiling, the address decode), which is
inherent to following a linked list at one cell per cycle.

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
* realignment: a 65-byte frame takes 9 lanes, so eight back-to-back frames take 9 words and
  start in lanes 0, 1, ... 7; the seven that start in lanes 1 to 7 end in their start lane of
  the second word and need a residue: 9 + 7 = 16 cycles per 8 frames, 2.0 cycles per frame
  against 2.225 available;
* the allocator takes the 2 entries per frame in 2 cycles; the free walker returns 2 cells per
  frame at one per cycle; the refcount takes one refset and one done per frame.

For the other lengths the cell rate is lower (``L = 60``: 0.476; ``L = 129``: 0.784; ``L =
1514``, a 1518-byte wire frame: 0.624), and over every ``L`` from 60 to 1514 the realigner's
cycles per frame stay at or below 0.899 of the cycles available. So Edge-switch stores and
reads frames of 64 to 1518 wire bytes at line rate on all ports.

Lab-min: the 128-bit bus carries at most one word per cycle, a cell needs one bank write per
four words and a cell read takes one bank slot per core word read, so the banks carry at most
1.25 of their two slots per cycle; the realigner's residue cycle is the
tighter limit. With three ports at line rate every length from 60 to 1514 fits (at most 0.932
of the cycles). With four ports the bus itself cannot carry most lengths above 64 bytes, and for
stream lengths 66 to 72 and 86 to 88 the residue cycle alone takes the realigner past the
cycles available (known limitation).

Memories
--------

Through ``ita_ram_1p`` (banks) and ``ita_ram_1r1w`` (all others, directly or inside
``ita_fifo_sync``); arrays of at most 4,096 bits are flops. Macro counts are those of the
wrappers' tiling functions (``ita_ram_pkg``) under ``ITA_USE_ASAP7_MACROS``.

===================  ==========  =============  ======================  ====================
Memory               Edge-sw.    Per cycle      Edge-switch macros      Lab-min
===================  ==========  =============  ======================  ====================
Bank (x2)            8192 x 512  1 R or 1 W     64 x fakeram7_256x256   128 x 512: 8 x
                                                each (2 wide, 32 deep)  fakeram7_128x64 each
Free-list FIFO (x2)  8192 x 13   1 W, 1 R       14 x regfile each       128 x 7, flops
Cell link (A and B)  16384 x 14  1 W, 1 R each  28 x regfile each       256 x 8, flops
Head port            16384 x 4   1 W, 1 R       8 x regfile             256 x 4, flops
Reference counts     16384 x 5   1 W, 1 R       12 x regfile            256 x 5, flops
Done queue           256 x 19    1 W, 1 R       1 x regfile             same
Drop queue           8 x 29      1 W, 1 R       flops                   flops
Word FIFO            4 x 555     1 W, 1 R       flops                   4 x 171, flops
Write queue          2 x 536     1 W, 1 R       flops                   2 x 152, flops
Record FIFO          2 x 40      1 W, 1 R       flops                   flops
Refset write buffer  2 x 19      1 W, 1 R       flops                   flops
Refset zero buffer   4 x 19      1 W, 1 R       flops                   flops
Port charges         9 x 16      1 update       flops                   5 x 16, flops
===================  ==========  =============  ======================  ====================

"regfile" is ``fakeregfile_128x64``.

Edge-switch total: 128 one-port SRAM macros (``fakeram7_256x256``) for the 1 MiB of cells and
105 register-file macros (``fakeregfile_128x64``); Yosys ``stat`` gives the same counts when
``lint/elab.sh`` elaborates ``ita_buffer_manager`` alone, and ``make elab`` counts 16
``fakeram7_128x64`` for the Lab-min banks. The register files pack 32 (16 for the head
port, 2 for the done queue) narrow entries per row and write them under the per-bit mask.

Reset
-----

Control state is reset: handshake valids and readies, the realigner's open-packet state, the
allocator's packet state, the charges (zero), the free-list counters (every row free), FIFO
pointers, the walker state and the table-access state. Data registers and all memories are not
reset and need no initialisation (see free lists and reference counts). ``o_bus_ready``,
``o_refset_ready`` and ``o_rd_ready`` are low in reset and rise after it.

Assertions
----------

At the end of each module (``ifndef SYNTHESIS``): bus payload stable while stalled, lane and byte
fields within the word, a valid start port and non-zero length; every word inside a packet and
shared words well formed; word FIFO never overflows; charges never go below zero; write-queue pops
only when valid; no write into a blocked bank; a packet never takes more cells than it needs and a
complete one exactly ``need``; entries in packet order; record and abort-job payloads stable while
stalled; at most one free-list pop per cycle, only of a shown row; free list pops only when valid,
pushes only with room, counts in range; refset payload stable while stalled, heads in range, counts
non-zero, a done finds a live count and never reads a count whose refset waits at the head of the
write buffer; done and drop queues never overflow; job sizes at most 24 cells; table responses only
for this unit's tables, one per request, link grants one-hot. In the manager: no cell write in a
bank read or granted to a table access in the same cycle; a response exactly ``RD_LATENCY`` after
each request and none without one; read requests within the buffer; no link read of a word being
written; and a simulation-only ownership map of every cell (allocated only when free, returned only
when allocated, allocated plus free equals ``NUM_CELLS``) and packet map (a record only for a head
cell not in use, a refset only for a stored packet waiting for one with its cell count, a done only
for a packet with copies left).

Known limitations
-----------------

* Lab-min with four ports: the residue cycle limits the realigner for stream lengths 66 to 72
  and 86 to 88 (above).
* Multicast: a count held in the write buffer behind done write-backs is not forwarded to a
  done of the same packet; with more than one copy per packet this needs forwarding from the
  write buffer, or a bound on write-backs per cycle (asserted meanwhile).
* Dynamic per-queue thresholds are not built; only the static per-port limit.
