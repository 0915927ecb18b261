Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning, a line and a reason each. A test marked ``known-fail`` in
``dv/tests.list`` still runs in ``make test`` (it prints XFAIL) and is listed here.

Missed targets and failing tests
--------------------------------

* ``idle_latency`` (top level, Edge-switch, ``known-fail``; ``make perf``): last ingress word to
  first egress word on an idle switch measures 42.4 core cycles, the limit is 40. Split at the
  parser's probe: ingress 9.9, parse 9.0, parse result to first egress beat 22.8. The excess is
  in the two clock-domain crossings: the packet-mode ingress FIFO's commit publication (6.7 to
  7.5 cycles against a budget of 5) and the egress FIFO into the port clock (about 8 against 6).
  Earlier figures of the same test: 44.9 and 43.3 cycles; not recovered in this release.
* ``ita_qm_tb`` (queue manager unit testbench, all three configurations, ``known-fail``): after
  its rework for the entry-based queues (tags equal on both records, head cells unique among
  held packets, dequeues ``DEQ_MIN_GAP`` apart, ``DEQ_LATENCY`` from the package, the
  descriptor-exhaustion phase removed because unicast packets take no descriptor) its first
  random phase ends with "no cells released for 100000 cycles" and no other error: no pair
  completes in the testbench, while the same queue manager passes the top-level tests. The
  cause (testbench or design) is not found yet. At the base of this work the testbench never
  set the packet tags that the join's assertion compares.
* ``ita_async_fifo_tb.packet_wr_fast`` (common cell, ``known-fail``): in packet mode with the
  write clock faster than the read clock, DEPTH 16 with 8-entry packets does not sustain one
  entry per read clock (14 to 15 bubbles in 399 read cycles). DEPTH 32 sustains it
  (``packet_wr_fast32`` passes). The design uses packet mode only with the slower write clock
  (MAC port into the core), where DEPTH 16 passes.
* 625 MHz not closed (``make synth``, OpenROAD flow synthesis for ASAP7, timed at the slow
  corner before placement with high-fanout nets repaired first). Two attempts. The first run
  (Edge-switch) failed in the queue manager (-9,170 ps: one register driving the write enable,
  address and mask pins of the 284 macros of the descriptor RAM), the buffer manager (-3,903
  ps: reference-count macro read data straight into the update logic) and the parser (-725 ps:
  the first stage cycle); the first Lab-min run failed in the queue manager only (-988 ps, the
  same net). Fixed in the RTL since: a registered write stage with one request copy per macro
  row in the RAM wrapper (``WR_PIPE``) on the descriptor RAM, the count RAM's read data
  registered before its update, the parser's register mask 0xF5 with the issue decision
  registered, and more RAMs in macros instead of flops. Second attempt, Lab-min: core clock
  worst slack -231.1 ps (TNS -5,004 ps), 281 failing endpoints: 3 in the queue manager's
  descriptor-RAM bypass compare (``wr_addr_q`` to ``byp_r``, -231.1 ps) and 278 in the parser
  from the L3 stage register into the next stage (-38.3 ps); the port, CPU and control clocks
  meet. Second attempt, Edge-switch: core clock worst slack -6,087 ps (TNS -17,401 ns); the
  parser now meets; 6,812 failing endpoints in the queue manager (worst: the link RAM's read
  entry select into the descriptor RAM's read address and bypass compare in one cycle, the
  dequeue chain walk) and 8,234 in the buffer manager (worst -3,808 ps: the reference-count
  free job into the count write data); the port, CPU and control clocks meet. These misses
  stand in this release; the fixes are a registered next-descriptor pointer on the dequeue path
  and a pipelined free job in the reference-count unit. No placed run (``make pnr``) exists.
* CI time: ``.ci/run`` (``make lint test elab formal``, 158 test runs) took 988 s on a clean
  clone with 8 cores, while two synthesis runs shared the machine; the aim is ten minutes. The longest runs are the Edge-switch top-level tests (``counters``, ``line_rate``,
  ``random_unicast``, ``sim``) and ``mac_fill`` in Lab-min.

Features not built yet
----------------------

* Prefix-match engine, next-hop table, multicast replicator and flooding (``MISS_FLOOD`` drops
  like ``MISS_DROP`` with ``DROP_DMAC_MISS``), packet editor, hardware learning is built but no
  test enables it (``PORT_CTRL`` learn enable resets to 0), aging sweeper, the three-level
  scheduler (egress is strict priority per port and round robin over ports; no DWRR, no
  shapers), queue watermarks and latency histograms, the capture buffer and the packet tracer.
* The decision's mirror, multicast, prefix-match and next-hop fields are zero;
  ``TRAP_STATION_MOVE`` is never raised.
* A table access to a table whose unit is not built answers nothing and ends with
  ``TBL_ERR_TIMEOUT`` and SLVERR after the timeout, instead of an immediate ``TBL_ERR_OP``.
* Top-level tests not written, because their units are not built: 7-to-1 incast, DWRR shares,
  1-to-8 multicast, enqueue and dequeue on a single-cell queue while its shaper runs out of
  tokens, learning and aging, trace records, capture, interrupts at the top level.
* ``make pnr``, ``make coverage`` and ``make mutants`` are not implemented (they fail with a
  message).

Throughput limits found by computation (not measured)
------------------------------------------------------

* Lab-min, four ports at 25G: the egress cell-read port (one 16-byte word per cycle; frames
  start at byte 0 of a cell) needs more than one read per cycle at 65 to 75 and 81 to 95 stream
  bytes (1.124 at 65); the buffer manager's realigner stalls the bus at 66 to 72 and 86 to 88
  bytes. Three ports are within both at every length. Derivations:
  :doc:`units/egress_dispatcher`, :doc:`units/buffer_manager`.
* Edge-switch: eight MAC ports at line rate with 65-byte frames need 0.899 cell reads per cycle
  (met); with the CPU trap stream also saturated, while all nine ports are backlogged the read
  round robin gives a MAC port 0.111 reads per cycle against the 0.1124 it needs (up to 1.2 %
  below line rate until the CPU backlog drains).

Weaknesses of the design
------------------------

* Table requests (``ita_tbl_req_t``) carry no tag: a unit's response arriving after its access
  timed out and after the next access started would be taken for the new access's response.
  Only the timeout's margin over every unit's latency prevents it.
* Exact match: table accesses and learns use idle lookup slots only; under a lookup in every
  core cycle they wait until the control unit's timeout (line rate leaves at most 0.48 lookups
  per cycle at Edge-switch, so slots exist). Learns that find the 4-entry learn queue full are
  skipped (the station's next frame asks again). A source hit of a lookup in flight while its
  entry is moved may set the hit bit of the old place.
* Exact match, Lab-min: fill at the first failed insert is 62 to 68 of 68 places over seeds 1
  to 40 of ``ita_em_fill_tb`` (lowest 91.2 %), close to the 90 % bound; Edge-switch measures
  95.0 %.
* Buffer manager: a reference count held behind multicast write-backs is not forwarded to a
  done of the same packet (asserted; unicast is not affected).
* Queue manager and admission (this block of lines belongs to them):

  * Admission's ``ALPHA`` and ``MIN`` are per queue index within a port (``ADM_QUEUE[k]``
    serves queue ``k`` of every port, the CPU port's included), not per queue: the 0x0200 page
    holds 64 registers, fewer than the 72 queues of Edge-switch.
  * Admission sees a dequeue's discharge one cycle late (it admits slightly less, never more);
    charges are exact (:doc:`units/admission`, "Timing of the values used").
  * Admission resets to "admit everything" (alpha code 15, no minimum, every limit all
    cells); no top-level test programs it yet, so ``DROP_ADMISSION`` and
    ``DROP_TRAP_OVERFLOW`` occur in no top-level test; the 7-to-1 incast figures of ``make
    perf`` are not measured.
  * The replicator ports (``o_rep``, ``i_cpy``) are built but have no partner at the top level
    until the multicast replicator lands: the top level ties ``i_cpy_valid`` low and
    ``i_rep_ready`` high (no decision is multicast today). ``o_rel`` is not connected until the
    buffer manager's ``i_rel`` input is merged; without copies it never pulses.
  * Queue pointers are not writable through ``TBL_QUEUE`` and the stop-and-flush command per
    queue is not built; ``TBL_QUEUE`` and ``TBL_DESC`` reads are exercised by no test.
  * The buffer manager's per-ingress-port cell limit is withdrawn (``PORT_CELL_LIMIT`` at
    0x0208 is now ``ADM_GLOBAL_LIMIT``); until the buffer manager drops its
    ``i_port_cell_limit`` input the top level drives it with all cells (no limit).
  * ``make synth UNIT=ita_queue_manager`` (ASAP7, slow corner, before placement, 625 MHz):
    Lab-min meets timing (39,242 cells, worst slack +134.7 ps, from the copy-port input to the
    admission registers). Edge-switch, first attempt: worst slack -949.6 ps, 2,281 failing
    endpoints, all in the lists (164,372 cells): the cell link RAM's packed-row write mask,
    decoded from one address register, drives 136 macro pins. Second attempt, with the link and
    copy RAMs on the RAM wrapper's registered write stage: 165,899 cells, worst slack -48.9 ps,
    one failing endpoint: the info RAM's read address register (fan-out 130 macro pins) into
    the wrapper's write-bypass compare. The info RAM is never read within a cycle of its
    write reaching the array, so the fix is a read-address copy for the compare (or no bypass
    for this RAM); not done in this release.
  * Cycle budget: join, admission and enqueue take 3 cycles (was 2) and the dequeue latency is
    3 cycles (was 2, with the descriptor RAM output used combinationally by the dispatcher),
    so the idle-switch latency grows by about two cycles against a limit it already misses.
* Statistics: a live counter that is the sum of two banks (port drops, reason drops) may be read
  from the two banks in different cycles under traffic; the snapshot is exact.
* Header parser: the same-type collision hold works on the stages' byte ranges, not on the
  headers present, so some shared words are issued twice when they need not be (costs bus
  cycles, never results).
* ``ita_reset_sync``: its assertions assume that an input level shorter than one clock period
  never starts exactly at a clock edge.

Verification gaps
-----------------

* No unit testbench for the ingress aggregator, the action resolver, the egress dispatcher or
  the statistics counters: they are tested through the top-level tests (and, for the control
  unit, ``ita_ctrl_tb``).
* The reference model does not predict buffer admission or queue occupancy: drops whose
  occurrence depends on timing are accounted (the scoreboard marks a frame missing only in
  order, and the counters of those reasons must add up to the missing frames); the strict
  tests (``line_rate``, ``burst_accept``, ``idle_latency``, ``counters``, ``cpu_write_race``,
  ``rx_error`` at Edge-switch) allow none.
* ``mac_fill`` runs in Lab-min only; the Edge-switch fill (16,416 places through AXI4-Lite)
  does not fit a test's time at Edge-switch simulation speed and is measured by the unit
  testbench ``ita_em_fill_tb``.
* The same-stage header collision under egress back-pressure has no directed top-level test;
  ``random_unicast`` reaches it by chance (Edge-switch), and the parser unit testbench checks
  the hold count without back-pressure only.
* The top-level AXI4-Lite agent runs one access at a time; a write and a read in flight
  together, a stopped core clock and a core reset during an access are tested in
  ``ita_ctrl_tb`` only.
* No test exercises the table access to buffer cells, cell links, free lists
  (``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``, ``TBL_FREE_LIST``), queue state and descriptors
  (``TBL_QUEUE``, ``TBL_DESC``), nor the per-port cell limit (``PORT_CELL_LIMIT``).
* ``ita_bufq_tb`` and ``ita_qm_tb`` test the buffer and queue managers apart, not chained; the
  per-port cell limit, more than two copies and the buffer and queue tables are not exercised
  there. ``ita_bufq_tb`` accepts an exhaustion abort outside its exhaustion phase within a
  72-cell margin, a weak bound in Lab-min.
* ``ita_exact_match_tb``: a lookup between a table access's request and response may see the
  old or the new entry (only the switch order is checked); a full learn queue is not exercised.
* ``ita_fifo_sync``: the proof (``make formal``) covers flop storage only; RAM-backed storage and
  ``ita_async_fifo`` are checked by simulation.
* ``sw_driver`` (top level) runs in Lab-min only; it provokes the table-access timeout with
  ``TBL_ROUTE_V4``, which has no owner in this release (the test must change table when the
  prefix-match engine answers it); insert indices are checked for range, uniqueness and
  consistency only (the model does not predict the hash placement).
* ``parser_corpus_check`` fails where its Python has no scapy (a check that cannot run fails);
  ``.ci/run`` installs scapy 2.8.0, the version the committed corpus was generated with.
* ``ita_ctrl_tb``: the table responder serves ``TBL_MAC`` and ``TBL_COUNTER`` and leaves one
  table silent; values the register reference leaves open (``TBL_STATUS`` while busy, read
  data after an error) are not checked; no control-clock reset during an access.
* ``ita_ram_1r1w`` with ``WR_PIPE``: a read of a row at the edge where a masked write to
  another entry of that row lands is assumed to return the old row (from the macro simulation
  model; the same assumption holds without ``WR_PIPE``).

Substitutions
-------------

* The register reference (``doc/register_map.inc``) and the register test's table
  (``dv/tests/cases/ita_reg_table.svh``) are written by ``sw/ita_reg_gen.py`` through the
  systemrdl-compiler API, because PeakRDL has no reStructuredText or SystemVerilog-table
  exporter on PyPI; the C header comes from the PeakRDL-cheader exporter.
