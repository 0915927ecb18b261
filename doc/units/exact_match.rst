Exact-match engine
==================

The exact-match engine (``ita_exact_match``, ``rtl/lookup``) holds the MAC/VLAN table. For
every packet it looks up a destination key and a source key, one packet per core cycle, with a
fixed latency. Table writes (CPU accesses through ``TBL_MAC`` and ``TBL_MAC_HIT``, hardware
learning, cuckoo moves) take the slots in which no lookup arrives, and a lookup always sees
the table as of its read cycle (read-after-write forwarding). Its interfaces are in
:doc:`../interfaces`, sections "Exact-match lookup" and "Table access".

Files
-----

=========================  ==================================================================
File                       Contents
=========================  ==================================================================
``ita_em_pkg.sv``          geometry, hash polynomials and CRC, row type, sequencer states
``ita_em_hash.sv``         one hash: XOR matrix of a CRC over the 60-bit key
``ita_em_buckets.sv``      bucket RAMs, pending rows, forwarding, clear sweep after reset
``ita_em_cam.sv``          overflow CAM, two compare ports
``ita_em_hitbits.sv``      hit bits: RAM for bucket entries, flops for CAM entries
``ita_em_ctrl.sv``         control sequencer: operation states, probes, hit-bit port, responses
``ita_em_op_in.sv``        operation intake: table request latch and decode, operation start
``ita_em_place.sv``        placement datapath: home probe rows, free places, the commit's
                           deposit or CAM write
``ita_em_search.sv``       breadth-first search of the insert: node table, probes, moves
``ita_em_learn_rules.sv``  learn rules, learned-entry and event accounting
``ita_em_learn_in.sv``     learn input: duplicate filter, learn queue, loss counters
``ita_em_age.sv``          aging timer and sweep index
``ita_em_learn_stats.sv``  learn and age event counters, learned entries per port
``ita_exact_match.sv``     pipeline stages, instances
=========================  ==================================================================

Keys, entries and indices
-------------------------

The key is ``ita_mac_key_t`` = ``{vid, mac}``, 60 bits, VID in bits 59:48. An entry is
``ita_mac_entry_t`` (mirror, group, mcast, valid, static, key, port; 78 bits). ``mcast``,
``group`` and ``mirror`` are the destination actions of the action resolver (the entry names a
multicast group instead of a port, and mirrors the frames it forwards); the engine returns them
for the destination key (``dst_mcast``, ``dst_group``, ``dst_mirror`` of ``ita_em_rsp_t``) and
otherwise only stores them: learning creates entries with the three zero, and a learn that
moves an entry changes its port only. The table has ``N = CFG.mac_entries``
bucket entries in two sub-tables of ``N / 8`` buckets of 4 ways, and ``C =
CFG.mac_cam_entries`` CAM entries.

======================  ===================  ==================
Quantity                Edge-switch          Lab-min
======================  ===================  ==================
Bucket entries ``N``    16384                64
Buckets per sub-table   2048 (11-bit index)  8 (3-bit index)
CAM entries ``C``       32                   4
======================  ===================  ==================

Entry index (``TBL_MAC`` index, ``src_index`` and ``dst_index`` of a response, hit-bit index): a bucket entry is
``{sub_table, bucket, way}`` (``sub_table * N/2 + bucket * 4 + way``), from 0 to ``N - 1``;
CAM entry ``c`` is ``N + c``.

Hash functions
--------------

Sub-table 0 is indexed by hash 0, sub-table 1 by hash 1. Both are CRCs over the 60-bit key,
computed as follows (the reference model must use exactly this):

* CRC register of 32 bits, start value ``0xFFFFFFFF``;
* key bits shifted in from bit 59 down to bit 0; for each bit,
  ``feedback = crc[31] ^ key[i]``, ``crc = crc << 1``, and if ``feedback`` then
  ``crc ^= POLY``;
* no reflection, no final inversion; the bucket index is the low bits of the register
  (``crc[10:0]`` at Edge-switch, ``crc[2:0]`` at Lab-min).

Hash 0 uses the IEEE 802.3 polynomial ``0x04C11DB7`` (CRC-32), hash 1 the Castagnoli
polynomial ``0x1EDC6F41`` (CRC-32C). They are two different linear maps; for the bucket index
widths of both configurations the combined 22-bit (6-bit) map has full rank, so the two bucket
indices of random keys are independent and uniform.

Since the CRC is linear, ``ita_em_hash`` computes, at elaboration, the set of key bits whose
XOR gives each output bit (``em_crc_taps``: output bit ``j`` of the CRC of each unit key with
a zero start) and the constant from the start value (``em_crc_invert``). Each output bit is one
XOR tree of at most 60 inputs (about six XOR2 levels), which fits stage 0 with the key
multiplexer in front of it.

Memories
--------

Each sub-table is held twice: one copy is read by the destination lookup (and by the
sequencer's probes), the other by the source lookup, so one packet reads four rows in one
cycle from one-port RAMs. A row is one bucket, four entries, 264 bits, way 0 in the low bits.
A write of a sub-table writes both its copies in the same cycle.

=========================  ====================  =============  =========================
Memory                     Depth x width         Wrapper        Macros: Edge-switch
                           (Lab-min)                            (Lab-min)
=========================  ====================  =============  =========================
Bucket rows: 4 RAMs, one   2048 x 264 (8 x 264)  ita_ram_1p     7 x fakeram7_2048x39 per
per sub-table and copy                                          RAM, 28 in all (6 x
                                                                fakeram_32x46 per RAM, 24)
Hit bits, bucket entries   16384 x 1 (64 x 1)    ita_ram_1r1w   4 x fakeregfile_128x64
                                                                (flops)
Hit bits, CAM entries      32 (4)                flops          flops
CAM                        32 x 66 (4 x 66)      flops          flops
CAM data snapshot          32 x 5 (4 x 5)        flops          flops (stage 2)
Pending rows               2 x (264 + 11)        flops          flops
                           (2 x (264 + 3))
Learn queue                16 x 64               ita_fifo_sync  flops
Duplicate filter           8 x (64 + 2)          flops          flops
=========================  ====================  =============  =========================

=============================  =============================================================
Memory                         Accesses per cycle
=============================  =============================================================
Bucket RAM, destination copy   1 read (destination lookup, or a probe in a slot without a
(sub-table 0 and 1)            request) or 1 write (drain of the sub-table's pending row)
Bucket RAM, source copy        1 read (source lookup, or the probe key's row, not used, in a
(sub-table 0 and 1)            probe's slot) or 1 write (the same drain)
Hit-bit RAM                    1 write (committed source hit, else the maintenance register),
                               1 read (``TBL_MAC_HIT READ``)
CAM                            2 compares (destination and source key), 1 write
=============================  =============================================================

Every packet reads four rows in stage 1 (its destination key in the destination copies of
both sub-tables, its source key in the source copies), one read per one-port RAM; the
sequencer's probes use the destination copies in cycles without a request. A drain writes the
same row into both copies of its sub-table in one idle slot, so the copies never differ in a
cycle in which they are read. The macro counts are those of the Yosys elaboration in macro
mode (``make elab``): Edge-switch 28 ``fakeram7_2048x39`` (264 bits in 7 macros of 39 bits)
and 4 ``fakeregfile_128x64``; Lab-min 24 ``fakeram_32x46`` (the wrapper takes macros for an
array of 2,112 bits because their footprint is smaller than flops), everything else flops.
The one-port behaviour is the same in both.

The RAMs are not reset. After reset ``ita_em_buckets`` writes every row of the four RAMs to
zero, one row per cycle (2048 cycles at Edge-switch, 8 at Lab-min), whether lookups arrive
or not: during the sweep the lookups do not read the RAMs and every lookup misses, which is
the true content of an empty table. The sequencer starts no operation before the sweep ends;
table accesses and learns that arrive meanwhile wait (the control unit's table-access timeout
is 4096 cycles). The hit-bit RAM is not swept (see "Hit bits").

Pipeline
--------

A request in cycle ``t`` (stage 0) is answered in cycle ``t + EM_LATENCY``, ``EM_LATENCY =
4``, with no exception; nothing stalls the pipeline.

======  ============================================================================
Stage   Work
======  ============================================================================
0       Key select: the request's keys, or in a cycle without a request the
        sequencer's probe key for both copies (the source copies' rows of a probe are
        not used; no RAM is read at an address from a request register that no request
        has loaded). Four hashes (two keys, two polynomials); a probe by index replaces
        the destination bucket indices. Registered.
1       Four RAM reads (destination and source copy of both sub-tables). CAM compare
        of both keys against all entries, a CAM write of this cycle in place of the
        entry it replaces (match vectors registered with a snapshot of the CAM's port
        and static fields). Forwarding compare of each read's bucket against the
        pending row of its sub-table and against the row deposited in this cycle
        (registered flag).
2       Rows from the RAMs or, with the flag, from the pending register (empty rows
        during the clear sweep). Sixteen 60-bit way compares (key and valid). CAM:
        lowest matching entry, its port, static bit and index. Registered.
3       First hit in the order sub-table 0 ways 0-3, sub-table 1 ways 0-3, CAM; port,
        static bit and entry index of the source hit, entry index of the destination hit
        (the destination index is reported to the packet tracer only). Registered.
4       ``o_rsp_valid``/``o_rsp`` from the stage-3 registers; a source hit's index
        goes to the resolver with the response, which commits it after the packet's
        end (see "Hit bits"). A lookup writes nothing.
======  ============================================================================

A key present in more than one place (only possible through ``WRITE`` by index) is found at
its lowest entry index. On a miss the response's port, static and index fields are zero.

The CAM is compared in stage 1, the cycle of the RAM read, so that a CAM write and a bucket
deposit become visible to the same requests. Its port and static fields are captured with the
match (a write in the compare cycle included), so a CAM write in the cycle after the compare
cannot change the port returned for the old key.

Timing at 625 MHz
~~~~~~~~~~~~~~~~~

Each stage is sized for the 1.6 ns cycle of ASAP7 at the slow corner, where one 32-bit add or
a compare with a multiplexer fills a stage. Deepest logic per stage, by construction:

=======  ===================================================================================
Stage    Deepest path
=======  ===================================================================================
0        request/probe key multiplexer, CRC XOR tree of at most 60 key bits (six XOR2
         levels, the whole CRC fits one stage), probe-index multiplexer, the RAM address
         multiplexer (sweep, drain, read), registers: the bucket register and each RAM's
         pin registers (below)
1        the macro pins straight from their registers; CAM: 60-bit equality of 32 entries
         with the same-cycle write multiplexer, register; forwarding: 11-bit equality,
         register
2        macro clock-to-output (about 0.22 ns), blank and forwarding multiplexers, 60-bit
         equality and valid (XOR and a six-level AND tree), register; CAM prefix-OR of 32
         match bits and the port OR tree
3        first of 8 hit bits, 8-to-1 multiplexer of the 4-bit port, index concatenation
4        response registers; hit-bit RAM write request from the commit input register into
         the RAM wrapper's write register (the macro is written one cycle later)
=======  ===================================================================================

The sequencer's longest paths are the 32-to-1 multiplexer of a CAM entry into the response
register and, in the search, the captured row's key through a hash unit (six XOR2 levels) and
an 11-bit compare with the grandparent's bucket into the node table; the hit-bit read adds one
2-to-1 multiplexer after the register-file macro.

Measured: ``make synth UNIT=ita_exact_match CONFIG=edge_switch`` (OpenROAD flow synthesis for
ASAP7, timed at the slow corner before placement, the unit constraints' input and output delays
of 30 % of the period) gives 98,061 cells (121,051.3 um2 with the bucket and hit-bit macros), no
failing endpoint at 1,600 ps and a worst slack of +283.5 ps, measured with the hit-bit RAM's
write request driving the macro pins through the select of source hit or maintenance write (one
gate) into the 128 data pins of a register-file macro (the 20 worst paths of the report were that
net); the write request now passes the RAM wrapper's write register first ("RAM pin registers"),
and Edge-switch was not timed again with it. The sequencer with the search is 51,290 cells, the CAM
14,326, the learn input (input register, filter and queue) 8,385, the counters 2,847, the aging
timer 529.
``CONFIG=lab_min``: 56,467 cells (9,100.0 um2; 56,430 with the hit-bit write register, the same
worst path and slack), no failing endpoint, worst slack +270.3 ps: the
sequencer's state register through the probe's bucket select into the bucket RAMs' address
registers; the 20 worst paths end there, in the stage-1 bucket register, in the bucket RAMs'
write-data registers and in the event counters from the sequencer's events (the 20th
+435.2 ps); the sequencer 27,916 cells, the learn input 8,385.
The learn input's register ("Learn input: duplicate filter and queue") starts the filter's
compares, the push and the loss events from a register, and ``o_learn_lost`` leaves a register:
no path of the learn input is among the 20 worst of either report. Placement and routing took
about 145 ps of this unit's slack in its previous layout (integration chapter, "Sign-off: place
and route"); the same loss would leave +138.5 ps (Edge-switch) and +125.3 ps (Lab-min).

RAM pin registers
~~~~~~~~~~~~~~~~~

Every bucket RAM (two copies of two sub-tables, 32 macros at Edge-switch) takes its enable,
write enable and address from registers of its own, and each sub-table's two RAMs take their
write data from one register, so no multiplexer or OR gate lies between a register and a
macro pin. The hit-bit RAM's write request (source hit or maintenance write, selected after
their registers) passes the wrapper's write register (``ita_ram_1r1w`` with ``WR_PIPE``, one copy
per macro row) and reaches the macro a cycle later; the wrapper forwards the pending bit to a
read of its entry in that cycle, so a ``TBL_MAC_HIT READ`` sees the same bits as with an
unregistered write. The bucket registers are loaded in stage 0 with the pins of the next cycle, from the
values that cycle's selects are made of: the sweep state after reset, the drain decided a
cycle ahead, the pending row and bucket as they will be (a deposit of this cycle included,
since it can drain in the next idle slot), and the read's stage-0 bucket index. In the reset
cycle they are loaded with the sweep's first write (row 0, zeros). The pins are the same as
in a design that selects them in stage 1, so the one-lookup-per-cycle rate, the drain in the
first idle slot and the forwarding rule below do not change; an assertion checks in every
simulation that each pin register equals the stage-1 select of its cycle.

Idle-slot writes and read-after-write forwarding
------------------------------------------------

A cycle whose stage 1 holds neither a request nor a probe is an idle slot: the four RAMs are
free. The sequencer never writes a RAM itself; it *deposits* a whole new row for a sub-table in
that sub-table's pending register (``ita_em_buckets``), only while the register is empty. The
deposit is part of the table from its own cycle on: a read of that bucket in stage 1 in the
deposit cycle or later is forwarded the new row in stage 2 (the register loads the row at the
edge that ends the deposit cycle, so it holds it in stage 2). In the first idle slot after the
deposit the pending row is written to both copies of its sub-table and the register empties;
reads after that find the row in the RAM. Both sub-tables' pending rows can drain in the same
idle slot. A CAM write is seen in the same way: the stage-1 compare of its cycle already
compares against the written entry.

Hazard rule: the row (or CAM entry) a lookup returns is the table as of its stage-1 cycle, the
*read cycle*. A deposit or CAM write in cycle ``d`` is seen by every lookup whose read cycle is
``d`` or later, that is every request presented in cycle ``d - 1`` or later, and by none
presented before. The engine's writes of one operation are all deposited before its table
response (see "Control sequencer"), so a lookup presented in the cycle of ``o_tbl_rsp`` or
later sees the whole operation.

A forwarded row cannot change between stage 1 and stage 2: the register takes a deposit only
while empty, stays full from the cycle after a deposit until its drain, and the next deposit
can land no earlier than the cycle after the drain, after every read that matched the old row
has left stage 2. A lookup never sees half a row: the row is written in one cycle in both
copies, or the lookup is forwarded the whole row.

::

  cycle              d-1      d        d+1      d+2      d+3      d+4      d+5      d+6
  sequencer                   deposit
                              K in B0
  pending sub-tbl 0  -        -        B0       B0       B0       -        -        -
  i_req              W:K      A:K      X:K      -        Y:K      -        -        -
  stage 1 (reads)    -        W        A        X        (idle)   Y        -        -
  row source                           same-    pending  pending  drain:   RAM
                                       cycle                      B0 to
                                       deposit                    both
                                                                  copies
  o_rsp                                         W hit    A hit    X hit    -        Y hit

``W`` reads in the deposit cycle and is forwarded the deposited row; ``A`` and ``X`` read the
pending register. The drain waits for the idle slot at ``d + 3``; ``Y`` reads the RAM after
the drain. A second deposit into the same sub-table waits until the register is empty; the
first lands in the RAM before it.

An assertion in ``ita_em_buckets`` keeps a behavioural copy of the logical table (updated at
every deposit) and checks every stage-2 row against it as of the read cycle (a deposit of that
cycle included), whether the row came from the RAM or from the pending register; others check
that a forwarded read still finds the matched bucket in the pending register, that deposits go
only into an empty register, and that drains happen only in idle slots.

Probes
------

The sequencer reads the table only through the lookup pipeline. A probe (a key, or a bucket
index for accesses by index) enters stage 0 in a cycle without a request; stage 2 hands the
sequencer both forwarded destination-copy rows and their bucket indices, stage 3 the key's
hit vector (8 ways) and CAM match. Probes never delay a lookup, and a probe does not set hit
bits or produce a response. The operation's own probe is alone in flight; the search's probes
by index (below) follow each other in consecutive idle slots, and the search counts them in a
delay line of its own, so that each returned row is matched to its node.

Insert algorithm
----------------

``INSERT`` (``TBL_MAC``) and learns (with the learn rules below) run these steps, and stop at
the first that applies:

1. Probe the key. If the key is in a bucket (lowest index first) or in the CAM, update that
   entry in place: a CPU insert writes the whole entry from ``wdata``; a learn
   changes the port of a non-static entry whose port differs and does nothing otherwise.
2. A free way of a home bucket: the home bucket with more free ways (sub-table 0 when both
   have as many), its lowest free way. Filling the less loaded bucket first keeps the two
   sub-tables level, so that fewer inserts need the search of step 3.
3. Bounded breadth-first search for a free way, at most ``EM_SEARCH_DEPTH = 3`` moves
   (``ita_em_search``, below). If a path is found, its moves are written and the new entry
   takes the home place the path starts from.
4. The lowest free CAM entry.
5. Otherwise ``TBL_ERR_FULL`` (for a CPU insert) and an ``o_insert_fail`` pulse (CPU insert
   or learn). Nothing has been written.

Breadth-first search
~~~~~~~~~~~~~~~~~~~~

The search walks a tree of buckets. Level 0 holds the key's two home buckets (nodes 0 and
1, the node number is the home sub-table). The children of a node are the alternate buckets
of the four entries its row holds: way ``w`` of node ``n`` at level ``L`` gives node ``4n +
w`` at level ``L + 1``, in the other sub-table. So level ``L`` has ``2 * 4^L`` nodes, a node's
number spells its path (home sub-table, then one way per level), and the sub-table of a
level-``L`` node is the home sub-table of its path, inverted for odd ``L``. A node with a
free way at level ``L`` is a path of ``L`` moves: the entry on the path in each bucket moves
to the next bucket, the last into the free way, and the new entry takes the freed way of the
home bucket.

* **Order.** Levels 0, 1, 2, 3 in turn, the nodes of a level in number order. The first node
  in that order with a free way ends the search; a level is searched only when the levels
  before it found none, so a path found is a shortest one, and of those the lowest numbered.
* **Probes.** A node is read by a probe by bucket index (a probe by index reads the same
  bucket in both sub-tables; the node's sub-table is kept). Probes of one level need nothing
  from each other, so they enter the pipeline one per idle slot, several in flight; their rows
  return in issue order two cycles after the slot, the node number travelling beside them in
  a delay line of the search. The next level starts when every probe of the level has
  returned.
* **Children.** When a node's row returns (registered first, the timing rule for macro read
  data), the search's hash units (both polynomials for each of the four entries, the XOR
  matrices of ``ita_em_hash``) give the alternate buckets of its four entries in the other
  sub-table, which are written into the node table at the end of that cycle.
* **Repeats.** A path must not hold a bucket twice (its moves would write one row from two
  stale copies). A child equal to its grandparent (the bucket two levels up, in the same
  sub-table) is marked dead when it is written, and neither it nor its children are probed.
  With at most three moves that finds every repeat a path can hold: a level-2 node equal to
  the home bucket of its path, and a level-3 node equal to its level-1 ancestor (full, so it
  could not end a path anyway); the other pairs of a path are in different sub-tables, and
  the found node has a free way while every bucket before it is full.
* **Bounds.** At most 2 + 8 + 32 + 128 = 170 search probes and 3 reads of the path, each
  probe in an idle slot; about 190 cycles without lookup traffic and about 350 with lookups in
  half the cycles, far below the control unit's table-access timeout of 4096 cycles.
  ``make test TESTS=ita_em_fill`` prints the longest insert as ``figure em_insert_cycles_max``.
* **State.** The node table holds the bucket index and a dead bit of each node of levels 1 to
  3 (168 entries of 12 bits at Edge-switch, 1,848 bits without the dead bits; 4 bits at
  Lab-min) in flops; the delay line, the found node (number, level, free way), and the rows
  and buckets of the path (four rows) are registers. No RAM is searched: every read is a probe
  through the lookup pipeline.

Moves
~~~~~

A path of ``k`` moves has buckets ``B0`` (home, sub-table ``s``) to ``Bk`` (the found node),
entries ``e0`` to ``e(k-1)`` (``ej`` in way ``wj`` of ``Bj``) and the free way ``f`` of
``Bk``. After the search the rows of ``B0`` to ``B(k-1)`` are read again by probes (their
buckets come from the node table; only the sequencer writes the table, so they are the rows
the search saw), and the row of ``Bk`` was kept when it was found. Then, from the last move to
the first, one deposit each:

* ``Bk`` with ``e(k-1)`` in way ``f``; then ``B(k-1)`` with ``e(k-2)`` in way ``w(k-1)``; ... ;
  ``B1`` with ``e0`` in way ``w1``; each deposit waits for the pending register of its
  sub-table, and sets the hit bit of the place it fills;
* then, as in step 2, ``B0`` with the new entry in way ``w0`` (the row of ``B0`` probed in step
  1 is still current: no move writes ``B0``).

What a lookup sees while entries move: each deposit is part of the table from its own cycle
on (read-after-write forwarding, "Idle-slot writes and read-after-write forwarding"). The
deposit that writes ``ej`` into ``B(j+1)`` comes before the deposit that overwrites ``ej`` in
``Bj``, so from the first deposit to the last every moved entry is in its old place, its new
place or both, with the same contents: a lookup in flight, whatever its read cycle, finds it
with its port, static bit and destination actions, and never sees half a row. Only the
source index (and so the hit bit a source hit sets) may name the old place. The new entry
is visible from the last deposit on, before the table response, and a failed search writes
nothing. The requirements' corner case, a learn or a CPU write to the entry being looked up
in the same cycle, follows the hazard rule: the lookup returns the entry as of its read
cycle, the old one if its read cycle comes before the deposit, the new one from the deposit's
cycle on. Entries are relocated by inserts: software finds an entry by key (``SEARCH``)
rather than by a remembered index.

Measured fill
~~~~~~~~~~~~~

``dv/lookup/ita_em_fill_tb.sv`` (in ``make test``, ``make test TESTS=ita_em_fill``) inserts
random distinct keys through ``TBL_MAC INSERT`` into an empty table until the first
``TBL_ERR_FULL``, with lookups in half the cycles checked against the keys answered so far. It
then checks that the failed insert changed nothing, that a ``SEARCH`` finds every inserted key
and that a ``READ`` of every index finds exactly the inserted entries, each once, and requires
a fill of at least 97 % of the places (bucket plus CAM entries) for random keys and 95 % for
sequential keys at Edge-switch, 90 % at Lab-min. Results:

=============  =======  ====  ============================  ============================
Configuration  Keys     Seed  Entries at the first failure  Fill of bucket + CAM places
=============  =======  ====  ============================  ============================
Edge-switch    random   1     15,977                        97.3 % of 16,416
Edge-switch    random   7     15,955                        97.2 % of 16,416
Lab-min        random   1     67                            98.5 % of 68
Lab-min        random   7     65                            95.6 % of 68
=============  =======  ====  ============================  ============================

(``make test TESTS=ita_em_fill``, both configurations.) The longest insert, from the request
pulse to the response with lookups in half the cycles, is 397 and 449 cycles at Edge-switch
(seeds 1 and 7) and 340 to 373 at Lab-min (``figure em_insert_cycles_max``), far below the
control unit's table-access timeout of 4096 cycles. The keys come from a generator of their
own, so a seed's figure does not depend on the lookup traffic.

Sequential keys (one OUI, consecutive station numbers from a random start, VLAN 1;
``ita_em_fill_tb.seq``, ``+SEQUENTIAL=1``) fill further, because consecutive keys differ in the
low key bits, which both CRCs spread over the bucket indices without collisions: Edge-switch
16,416 of 16,416 places (100 %, seed 1) and 16,366 (99.7 %, seed 7), Lab-min 68 of 68 (seeds 1
and 7), against a required 95 % at Edge-switch.

Why three moves: a calculation of the same placement order on random keys (not part of the
test suite, Edge-switch geometry) first fails at 95.4-95.5 % of the places with at most two
moves (two seeds), at 97.1-97.5 % with at most three (four seeds) and at about 97.7 % with at
most four (one seed, without the less-loaded rule of step 2; 680 probes and a node table of
7.4 kbit, which would need a RAM); three is the smallest bound that reaches 97 %.

CAM
---

``C`` entries in flops, valid bits reset. Two compare ports (the destination and the source key
in stage 1). The sequencer writes one entry per cycle, seen by the compares of its own cycle
like a deposit; it also reads the entries directly for reads by index, searches and free-entry
selection. The CAM receives an entry only when step 3 of the insert algorithm has failed, and
entries are never moved out of it.

Hit bits
--------

One hit bit per entry (``ita_em_hitbits``): bucket entries in an ``ita_ram_1r1w`` of ``N x
1`` (the wrapper packs the bits into rows under its per-bit mask), CAM entries in flops.

* Every committed source hit sets its entry's bit. The action resolver sends a packet's
  source hit (``i_hit_set_valid``, ``i_hit_set_index``: the response's ``src_index``) after the
  packet's end has been taken from the core bus, and none for a packet cut by a port reset
  (:doc:`action_resolver`, "Learning"), at most one a cycle from a register; the engine
  registers it and writes the bit in the next cycle. Committed source hits own the write port:
  they are never delayed or dropped and take no table write slot.
* A placement (insert, update, move, ``WRITE`` of a valid entry) sets the bit of every place
  that received an entry, after the deposit.
* ``TBL_MAC_HIT`` ``READ`` returns the bit as of its read cycle (including a source hit written
  in that cycle) and clears it; a source hit written after the read sets it again. A packet's
  commit comes after its lookup by the resolver's merge and the packet's remaining bus words
  (about 90 cycles for a 1,522-byte frame at Lab-min and 22 at Edge-switch without
  back-pressure): a ``READ`` in between does not see that packet's hit, the next ``READ`` does.
  ``TBL_MAC_HIT`` ``WRITE`` sets or clears it (``wdata[0]``).

The sequencer's writes (placement sets, clears, ``WRITE``) go through one maintenance register
that drains in the first cycle without a source hit; a source hit on the same entry supersedes
it. The RAM's read of an entry written in the same cycle returns the old bit; the source hit of
that cycle is added to the read data.

The hit-bit RAM is not cleared after reset: a place's bit is defined from the first placement at
that place on, and ``TBL_MAC_HIT`` ``READ`` reports ``hit && valid`` (it reads the bucket row
first), so the bit of a place without a valid entry reads as zero. A source hit committed after its
entry moved or was deleted (the index is the place its lookup found) may set the old place's bit;
this gives the place's next entry at most one extra aging period. The aging sweeper reads and clears
the bits through the same port (see "Aging sweeper").

Hardware learning
-----------------

Which frames learn
~~~~~~~~~~~~~~~~~~

The action resolver asks to learn (``i_learn_valid``, ``i_learn = {key, port}``) for a frame
that reached its lookup rules on a port with ``learn_enable`` set, when the source lookup
missed or hit a non-static entry of another port (:doc:`action_resolver`, "Learning").

* **Errored frames** (``ita_parse_result_t.rx_error``, a tuser error on the frame's last beat,
  known at the start of the packet because the aggregator forwards only complete frames) are
  dropped by the resolver before the lookup: they issue no lookup, so they neither learn nor
  set a hit bit. A corrupted source address must not move a station or keep a dead one alive.
* **Frames cut by a port reset** (the ingress FIFO's read side reset while the aggregator reads
  the frame: it ends with ``eop_err`` although its ``sop_err`` was 0) are looked up, but the
  resolver commits neither their learn nor their source hit (:doc:`action_resolver`,
  "Learning"): they neither learn nor set a hit bit.
* **Frames the buffer aborts for its own reasons** (buffer exhaustion at the start or in the
  middle of the frame, ``DROP_BUFFER_FULL``, ``DROP_ABORT_EXHAUSTED``) and frames dropped later
  at the join (admission) do learn and set their hit bit: they arrived without error, so the
  station is where the frame says, and the loss is the switch's congestion, not the station's.
  (The abort is known only after the parse result has been resolved, so gating on it would also
  need a second lookup stage.) Frames dropped before the bus (ingress FIFO overflow, runts,
  oversize) never reach the resolver and do not learn.
* ``PORT_CTRL[p].learn_enable`` resets to 0 (learning off) on every port: a switch that comes
  out of reset forwards only to the entries software installed until software enables learning
  per port. The reference model starts with learning off too.

Learn input: duplicate filter and queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ita_em_learn_in`` takes every ``i_learn_valid`` pulse (there is no ready) into its input
register and, in the next cycle, from registers only:

1. **Duplicate filter.** Eight slots of recent learns ``{key, port}``, each with a 2-bit life
   counter. A learn equal to a live slot is discarded and counts ``LEARN_FILTERED``: a station
   that sends a burst asks once, not once per frame, while its first learn waits. A learn that
   is queued writes the next slot (round robin) with life 3; every 64 cycles every life counter
   counts down by one, so a slot lives 128 to 192 cycles, longer than a learn takes in the
   queue and the sequencer at line rate (the queue holds 16 learns of at most about 12 cycles
   each in the busiest case), and short enough that a learn lost later (port limit, full
   table) is asked again by the station's next frame within a quarter of a microsecond.
2. **Queue.** A learn that passes the filter is pushed into a 16-entry ``ita_fifo_sync``. A
   learn that finds it full is lost: ``LEARN_LOST_QUEUE`` counts it and ``o_learn_lost``
   pulses, which sets ``IRQ_RAW.learn_lost`` (bit 5). The filter slot is written only for a
   queued learn, so a lost learn is not filtered when the station asks again.

Timing of a learn pulse in cycle ``t``: the input register holds it in cycle ``t + 1``, where
the filter and the queue's full flag decide; from cycle ``t + 2`` a filtered or lost learn shows
in ``LEARN_FILTERED`` or ``LEARN_LOST_QUEUE``, a queued one is at the queue head (when the queue
was empty) and its filter slot is live. ``o_learn_lost`` is a register: it pulses in cycle
``t + 2``, the cycle in which ``LEARN_LOST_QUEUE`` shows the loss, and the control unit sets
``IRQ_RAW.learn_lost`` from it one cycle later (cycle ``t + 3``). The input register adds one
cycle to every step behind it and leaves the outcome of every learn as the two rules above give
it: a learn is compared with the slots of every learn queued before it, the one of the cycle
before included (its slot is written at the end of its decision cycle), so a burst of one station
in consecutive cycles is queued once; a slot's 128 to 192 cycles run from its learn's decision
cycle ``t + 1``; a learn is lost when the queue is full in cycle ``t + 1``. No path runs from the
unit's learn port into the filter, the queue or the counters, or from the filter to an output,
in one cycle; at the top level the action resolver's learn register feeds the input register
alone.

The filter compares the learn in the input register with eight registered slots: eight 64-bit
equalities and an OR into the push, about nine gate levels.

Learn rules in the sequencer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The sequencer takes the oldest learn as described under "Control sequencer" and runs the insert
algorithm with these rules:

* the key is in the table (bucket or CAM):

  - a static entry is never changed (the frame may have been trapped as a station move, see
    below); nothing is counted;
  - a non-static entry with the same port is left alone;
  - a non-static entry with another port ``q``: a **station move**. If the new port ``p``
    is at its learn limit (below) the learn is lost and counts ``LEARN_LOST_LIMIT``; else the
    entry's port becomes ``p`` in place (one deposit), ``LEARN_MOVES`` counts it, the learned
    entries of ``q`` and ``p`` are updated and the hit bit is set;

* the key is not in the table: if port ``p`` is at its learn limit the learn is lost and
  counts ``LEARN_LOST_LIMIT``; else the entry ``{valid, not static, key, p}`` is placed by the
  insert algorithm and counts ``LEARN_NEW``; a learn that finds no room counts
  ``LEARN_LOST_FULL`` and pulses ``o_insert_fail`` (``IRQ_RAW.insert_fail``).

Learns are never answered on the table-access bus.

Learned entries per port and the learn limit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For every port ``p`` (0 to ``NP``) the engine keeps ``learned[p]``: the number of valid,
non-static entries of the table whose port is ``p``. Every write of the sequencer that replaces
an entry updates it from the entry it removes and the entry it writes at that place: a learn,
a station move, a CPU ``INSERT`` (also an update in place), ``WRITE`` by index, ``DELETE``, and
an age deletion. Cuckoo moves relocate entries and change nothing. ``learned[p]`` reads in
``PORT_LEARN_LIMIT[p]`` bits 31:16 and resets to 0 with the table.

``PORT_LEARN_LIMIT[p]`` bits 15:0 (``ita_port_cfg_t.learn_limit``, reset 0xFFFF, no limit in
either configuration) bound learning only: a learn that would add an entry of port ``p``
(a new entry or a station move onto ``p``) while ``learned[p] >= limit`` is lost and counted.
CPU writes are never refused for the limit (they may exceed it; learning then stops until
entries are deleted or aged). The compare ``learned[p] >= limit[p]`` is registered per port
every cycle; the sequencer uses it in its decide step, at least four cycles after the last
update of ``learned`` (one operation at a time), so the flag is never stale.

Station-move trap
~~~~~~~~~~~~~~~~~

``PORT_CTRL[p].move_trap`` (``ita_port_cfg_t.move_trap``, reset 0) makes the action resolver
trap a frame received on ``p`` whose source lookup hit an entry of another port, static or not,
with ``TRAP_STATION_MOVE`` instead of forwarding it (:doc:`action_resolver`, rule 5.0). The
learn request of the frame is issued as without the trap, so a non-static entry still moves
and counts. With ``move_trap`` 0 the move is only learned and counted.

Learn and age counters
~~~~~~~~~~~~~~~~~~~~~~

``ita_em_learn_stats`` keeps eight 32-bit event counters (wrapping, reset 0, read only in
``0x0310``-``0x032C``, see "Learning and aging registers"): ``LEARN_NEW``, ``LEARN_MOVES``,
``LEARN_FILTERED``, ``LEARN_LOST_QUEUE``, ``LEARN_LOST_LIMIT``, ``LEARN_LOST_FULL``,
``AGE_DELETED``, ``AGE_SWEEPS``. Each counter has one event source that pulses at most once a
cycle, so every event counts (one 32-bit increment per counter per cycle, registered).

Aging sweeper
-------------

``ita_em_age`` holds the aging timer and the sweep position; the sweep's work is an operation
of the sequencer, so it takes idle lookup slots like every other table write and a CPU access
never sees a half-done step.

* **Timer.** With ``AGE_CTRL.enable`` set, a 10-bit prescaler counts core cycles and a 32-bit
  period counter counts its 1024-cycle ticks. When the count reaches ``AGE_TIME`` (0 acts as 1)
  a sweep is requested and the count restarts; with enable clear the timer holds at zero and no
  sweep is requested (a sweep in progress completes). ``AGE_TIME`` is in units of 1024 core
  cycles, 1.6384 us at 625 MHz: the reset value 183,105 is 300.0 s (the default aging time of
  IEEE 802.1Q), the largest value 2^32 - 1 is 7,036 s (1 h 57 min), so the range covers seconds
  to hours.
* **Sweep.** A requested sweep starts when the previous one has ended (at most one waits) and
  visits every entry index in order, ``0`` to ``N + C - 1`` (the buckets, then the CAM). At its
  last index ``AGE_SWEEPS`` counts and ``AGE_STATUS.busy`` clears.
* **Age step** (one index, one sequencer operation): read the entry (a probe by index for a
  bucket entry, the CAM register for a CAM entry). An invalid or static entry ends the step.
  Otherwise read and clear the entry's hit bit (the ``TBL_MAC_HIT READ`` path): a set bit ends
  the step (the entry was hit since the last visit and stays); a clear bit deletes the entry
  (one deposit of its row with the way cleared, or a CAM write of an invalid entry), counts
  ``AGE_DELETED`` and decrements the port's ``learned`` count.
* **Priority.** A waiting table access goes first. When both a learn and an age step wait they
  alternate, one each, so neither starves the other: under a learn at every opportunity a
  sweep takes at most twice its time on an idle table.

Guarantee: an index is visited once per sweep, and sweeps start one ``AGE_TIME`` apart unless a
sweep outlasts it (then back to back). An entry whose last source hit was written at time ``t`` has
its bit cleared at the first visit after ``t`` and is deleted at the next one, so it is deleted no
earlier than ``AGE_TIME - S`` and no later than ``2 * AGE_TIME + S`` after ``t``, where ``S`` is the
duration of one sweep. A source hit written between the step's hit-bit read and its deposit is lost
with the entry; the station's next frame learns it again.

Sweep duration ``S``: an age step takes the probe (four cycles once an idle slot comes, plus
the decide cycle), the hit-bit read (two cycles) and for a deletion the deposit and its hit-bit
write, about 9 to 12 cycles on an idle table, so ``S`` is about 200,000 cycles (0.3 ms) for the
16,416 entries of Edge-switch and under 1,000 cycles for Lab-min; at line rate (more than half
the slots idle) and with learns alternating it stays below 1,000,000 cycles (1.6 ms), far below
the shortest useful age time of one second. ``AGE_TIME`` below ``S`` (a test setting) gives back
to back sweeps.

Learning and aging registers
----------------------------

In the range ``0x0300``-``0x03FF`` (:doc:`../registers` gives the full reference). The per-port
fields ``PORT_CTRL[p].move_trap`` (bit 2) and ``PORT_LEARN_LIMIT[p]`` (``0x0408 + 16p``) sit in
the per-port blocks.

==========  ====================  =====  ===========================================
Address     Register              Type   Contents (reset)
==========  ====================  =====  ===========================================
0x0300      ``AGE_CTRL``          RW     ``[0]`` enable (0)
0x0304      ``AGE_TIME``          RW     ``[31:0]`` period in 1024 core cycles (183105)
0x0308      ``AGE_STATUS``        RO     ``[0]`` busy: a sweep is in progress (0)
0x0310      ``LEARN_NEW``         RO     entries created by learning (0)
0x0314      ``LEARN_MOVES``       RO     station moves learned (0)
0x0318      ``LEARN_FILTERED``    RO     learns discarded by the duplicate filter (0)
0x031C      ``LEARN_LOST_QUEUE``  RO     learns lost at the full learn queue (0)
0x0320      ``LEARN_LOST_LIMIT``  RO     learns refused by the port's learn limit (0)
0x0324      ``LEARN_LOST_FULL``   RO     learns that found no room in the table (0)
0x0328      ``AGE_DELETED``       RO     entries deleted by the aging sweeper (0)
0x032C      ``AGE_SWEEPS``        RO     sweeps completed (0)
==========  ====================  =====  ===========================================

The register file reads these from ``o_learn_stats`` (``ita_learn_stats_t``, registered in the
engine) and drives ``i_age_cfg`` (``ita_age_cfg_t``); both are in the core clock domain.

Control sequencer
-----------------

``ita_em_ctrl`` runs one operation at a time: a waiting table access first, then a queued
learn or an age step (alternating when both wait). States: ``INIT`` (waits for the clear
sweep), ``IDLE``, ``PROBE`` (offers the operation's probe), ``PROBE_WAIT``, ``DECIDE`` (home
probe), ``SEARCH`` (the breadth-first search and its moves), ``CAM_TRY``, ``COMMIT`` (one
deposit or CAM write once its pending register is free, with the hit bit of the place it
fills set in the same cycle), ``HIT_ACCESS``, ``HIT_WAIT``, ``RESPOND``. A probe or a drain
needs an idle slot, so an operation takes longer under heavy traffic; with no traffic a search
answers about 7 cycles after the request pulse and an insert into a free way about 9. At the
line rate of Edge-switch (at most 0.48 packets per cycle, see :doc:`../architecture`) more than
half the slots are idle.

A learn offers the probe of its key in the cycle it starts, from the learn queue's head, so a
learn into a free way takes six cycles when the slots are idle: start and probe (cycle 0),
stages 1 to 3 (cycles 1 to 3), ``DECIDE`` (cycle 4), ``COMMIT`` with the deposit and the hit
bit (cycle 5); the next learn starts in cycle 6. That is 104 million learns per second at
625 MHz on an idle pipeline; each busy slot in front of the probe adds a cycle. At line rate
from new sources the learn queue stays full, so the learn rate is the sequencer's rate: the
top-level ``learn_rate`` test measures 74.4 million stations per second (Edge-switch, seed 1;
target 50), where an earlier sequencer, with a start cycle before the probe and two hit-bit
cycles after the deposit (about 13 cycles per learn with lookups in half the slots), gave
48.3.

The sequencer is five modules:

* ``ita_em_ctrl``: the state machine, the probe and deposit multiplexers, the hit-bit port and
  the response;
* ``ita_em_op_in``: the operation intake: the table request latch and decode (first state and
  the answer of an access that needs no probe), the start of an operation (access, learn or age
  step) and the operation record;
* ``ita_em_place``: the home probe's rows and hit vector, their evaluation (the found entry and
  its place, the free place of the less loaded home bucket, the first free CAM entry) and the
  commit's deposit or CAM write;
* ``ita_em_search``: the breadth-first search, its node table and the moves;
* ``ita_em_learn_rules``: the learn rules and the learned-entry and event accounting.

The state machine decides on the evaluations of ``ita_em_place`` in the same cycle, so the
split adds no cycle to any operation.

Table access
------------

One access at a time. A request (``i_tbl_req.valid``) for ``TBL_MAC`` or ``TBL_MAC_HIT`` is
latched; other table ids are ignored. Each latched access is answered with exactly one
``o_tbl_rsp`` pulse. A request that arrives while another is still waiting to start replaces
it (the control unit has then given up on the first one, see :doc:`../interfaces`); an access
already started is completed and answered.

``wdata``/``rdata`` bits ``[77:0]`` hold an ``ita_mac_entry_t``: ``[77]`` mirror, ``[76:67]``
group, ``[66]`` mcast, ``[65]`` valid, ``[64]`` static, ``[63:52]`` VID, ``[51:4]`` MAC,
``[3:0]`` port; ``READ``, ``SEARCH`` and ``INSERT`` answers carry all of them, and the other
bits are zero in ``rdata``.

===========  ======  ========================  =============  ====================  ================
Table        Op      Request                   Status         Response index        ``rdata``
===========  ======  ========================  =============  ====================  ================
TBL_MAC      READ    index                     OK, ERR_RANGE  request index         entry at the
                                                                                    index
TBL_MAC      WRITE   index, entry (valid       OK, ERR_RANGE  request index         entry written
                     used)
TBL_MAC      INSERT  entry (valid ignored)     OK, ERR_FULL   place used (0: full)  entry stored,
                                                                                    valid set (0:
                                                                                    full)
TBL_MAC      DELETE  key                       OK, ERR_MISS   place freed (0:       entry removed
                                                              miss)                 (0: miss)
TBL_MAC      SEARCH  key                       OK, ERR_MISS   place (0: miss)       entry (0: miss)
TBL_MAC      other   ``-``                     ERR_OP         request index         0
TBL_MAC_HIT  READ    index                     OK, ERR_RANGE  request index         ``[0]`` hit bit
                                                                                    of a valid
                                                                                    entry; cleared
TBL_MAC_HIT  WRITE   index, ``wdata[0]``       OK, ERR_RANGE  request index         0
TBL_MAC_HIT  other   ``-``                     ERR_OP         request index         0
===========  ======  ========================  =============  ====================  ================

An index is in range below ``N + C``; ``ERR_RANGE`` answers carry ``rdata`` 0. An ``INSERT``,
or a ``WRITE`` of a valid entry, whose port is past the CPU port (``port > NP``) is refused
with ``ERR_RANGE`` before anything is read or written: frames to such an entry would have no
egress. ``WRITE`` is a raw
access: it does not check for the key elsewhere and may place a key in a bucket its hashes do
not select (lookups will not find it there). ``WRITE`` of a valid entry sets the place's hit
bit. ``INSERT`` with an existing key (in a bucket or the CAM) updates it in place and answers
its index. For an insert that moves other entries the answer is the new entry's place.

Assertions
----------

At the end of each module: fixed latency (every response exactly ``EM_LATENCY`` cycles after its
request), a slot never shared by a request and a probe, source index in range, CAM first match
one-hot; forwarding correctness against the logical table as of the read cycle, a forwarded read
finding its matched bucket in the pending register, deposits only into a free pending register, RAM
writes only in idle slots; hit-bit accesses only when the port is free, committed source hits
written in the cycle after they arrive; table responses only for an open request and one cycle long,
insert failures only on inserts, probe results only when one is in flight, the search's rows in line
with its delay line, moves only of valid entries onto free places or the place the next move freed,
no bucket twice on a path, the operation's and the search's probes and deposits never together;
learned entries per port never wrap below zero or above the table; the learn filter and queue take
at most one learn a cycle; an age deletion only of a valid, non-static entry.

Known limitations
-----------------

* Learns arriving faster than they can be inserted are lost at the full learn queue (counted,
  ``IRQ_RAW.learn_lost``); the station's next frame asks again.
* Under a lookup load of one request in every cycle no probe and no drain can happen: table
  accesses then wait (and may time out in the control unit) while lookups stay correct.
* An insert that finds no path within three moves probes all 170 nodes: in a nearly full table
  it holds the sequencer for up to about 450 cycles with lookups in half the cycles, and learns
  behind it wait in the learn queue.
