Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning, a line and a reason each. A test marked ``known-fail`` in
``dv/tests.list`` still runs in ``make test`` (it prints XFAIL) and is listed here.

Missed targets and failing tests
--------------------------------

* ``idle_latency`` (top level, Edge-switch, ``known-fail``; ``make perf``): last ingress word to
  first egress word on an idle switch measures 41.7 to 43.3 core cycles on the merged design
  (worst 43.3; seed 1, ``make test TESTS=^idle_latency$``), the limit is 40. Split at the
  parser's probe: ingress 8.0 to 9.0, parse 7.0, parse result to first egress beat 26.1 to 27.6.
  The front end takes 3.3 cycles less than before this release (ingress 9.9 and parse 9.0
  before: parse results are offered when finished and the packet-mode FIFO lost two
  registers), and the part after the parser grew by about four cycles: the resolver's decision
  register in front of its RAM-backed FIFO, the queue manager's three-cycle join and dequeue,
  and the buffer manager's registered cell-read response (``RD_LATENCY`` 3), each added for the
  625 MHz timing rule. Earlier figures of this test: 44.9, 43.3, 42.4 and, on the front end
  alone, 40.8 cycles; the target is not reached in this release.
* ``ita_qm_tb`` (queue manager unit testbench, all three configurations, ``known-fail``): after
  its rework for the entry-based queues (tags equal on both records, head cells unique among
  held packets, dequeues ``DEQ_MIN_GAP`` apart, ``DEQ_LATENCY`` from the package, the
  descriptor-exhaustion phase removed because unicast packets take no descriptor) its first
  random phase ends with "no cells released for 100000 cycles" and no other error: no pair
  completes in the testbench, while the same queue manager passes the top-level tests. The
  cause (testbench or design) is not found yet. At the base of this work the testbench never
  set the packet tags that the join's assertion compares.
* 625 MHz (``make synth UNIT=<module>``, OpenROAD flow synthesis for ASAP7, slow corner,
  before placement): every unit redesigned in this release was timed alone, and all meet the
  clock but one: the queue manager in Edge-switch misses by -48.9 ps on one endpoint (the info
  RAM's read-address register, fan-out 130 macro pins, into the RAM wrapper's write-bypass
  compare; second attempt, see "Queue manager and admission" below). Figures: buffer manager
  +155.8 ps (Edge-switch) and +285.4 ps (Lab-min), queue manager +134.7 ps (Lab-min), header
  parser +48.3 ps and +58.5 ps, exact-match engine +207.4 ps (Edge-switch), prefix-match engine
  +314.5 ps and +373.5 ps (after its node merge), egress scheduler +22.2 ps and +305.6 ps.
  Units not timed alone in this release: the ingress aggregator, the action resolver, the
  egress dispatcher around the scheduler, the control unit and the statistics counters. The
  whole configurations were not synthesized and timed again in this release: the last whole
  figures (-231 ps Lab-min, -6,087 ps Edge-switch, ``make synth``) were of the previous buffer
  and queue core and no longer describe the design. No placed run (``make pnr``) exists.
* CI time: ``make test`` (209 runs of 84 testbench builds) took about 30 minutes on 8 cores in
  the last run of this release (with other jobs on the machine); ``.ci/run`` runs lint, elab
  and formal beside it (about 9 minutes of one core together). The aim of ten minutes is
  missed: building the 84 testbenches takes about two thirds of the time, and the Edge-switch
  top-level runs take 1.5 to 5 minutes each (``routing``, now also run at Edge-switch, adds two
  runs of 3.5 to 7 minutes). ``.ci/run`` on a clean clone took 1,887 s (test
  1,869 s, lint 180 s, elab 232 s and formal 13 s beside it) on 8 cores shared with a synthesis
  run; the control-unit testbench's build (``ita_ctrl_tb``, one 1,800-line file) ends last:
  Verilator's front end alone takes about 20 minutes of one core on it, so splitting that file
  (and building the slowest testbenches first) would shorten the run most. In that run the
  four ``ita_ctrl_tb`` runs failed on the routing and scheduler registers, which the testbench
  did not yet count as mapped; with that corrected they pass (``make test
  TESTS=^ita_ctrl_tb$``, both configurations, seeds 1 and 2), but ``.ci/run`` was not run again.

* ``learn_rate`` (top level, Edge-switch, ``known-fail``; ``make perf``): 48.3 million stations
  per second (seed 1, ``make test``), target 50, on the merged design; the exact-match engine
  measured 56.7 before the other units were merged (fewer lookups per cycle reach the engine's
  idle slots behind the merged resolver and front end; not analysed further).
* ``ita_bufq_chain_tb.copies_lab`` (``known-fail``): the queue manager's copy port deadlocks in
  Lab-min while a multicast pair waits for room in the hand-off to the replicator (see "Buffer
  and queue core" below). A known hang of the copy path: multicast is not used until the
  replicator lands, but it must be fixed first.

Features not built yet
----------------------

* Multicast replicator, multicast groups and flooding (``MISS_FLOOD`` drops like ``MISS_DROP``
  with ``DROP_DMAC_MISS``), mirroring; the decision's mirror and multicast fields are zero. The
  queue manager's replicator ports are tied off at the top level.
* Packet editor: routed frames leave with their received MACs, TTL and checksum.
* Observability beyond the counters: queue watermarks, latency histograms, the capture buffer,
  the packet tracer and their interrupts.
* Port and reason counters in SRAM (they are in flops), a deeper cuckoo search for a 97 % MAC
  table fill, snapshot refusal while a snapshot runs, queue-pointer writes and a per-queue
  stop-and-flush command.
* ``make pnr`` is not implemented (it fails with a message); ``make mutants`` runs, but its
  table of deliberate test bugs (``dv/mutants/mutants.tsv``) is empty in this release, so it
  fails; ``make coverage`` is implemented and was run on a part of the suite only (89.6 % of
  the RTL's lines, 90.8 % of its branches, from ``random_unicast`` and two unit tests); it is
  not part of ``.ci/run``.
* ``make sim SCENARIO=`` takes ports, MAC entries, the miss policy, egress back-pressure and
  pause, and traffic; routes, next hops, scheduler and admission settings are not scenario keys
  yet. The control testbench is one 1,800-line file, and the unit testbenches repeat their
  clock, reset and watchdog harness (no shared unit-bench package yet).

Routing (prefix-match engine, next-hop table, routed forwarding)
----------------------------------------------------------------

* Routed frames leave unedited until the packet editor exists: the decision carries
  ``l3_routed``, the next-hop index and the next hop's VLAN and MPLS fields, but no MAC rewrite,
  TTL or hop-limit decrement or checksum update is applied yet. The editor's second read port of
  the next-hop table (destination MAC, second label) is not built.
* Router MACs are per port only; no per-VLAN router MAC.
* Memory budget: the two tries take 4.74 Mbit at Edge-switch (over a quarter of it update-only
  slot memory), of the order of the packet buffer. A compressed node format (tree bitmap) would need
  about a third of the entry bits; not built.
* Route updates use the cycles in which no lookup is at a level; under a lookup in every core
  cycle an update waits and can end with the control unit's timeout (line rate leaves at least
  half of the cycles free). A route or next-hop access within ``LPM_INIT_CYCLES`` of the core
  reset (16,384 core cycles at Edge-switch) is held until the clear sweep ends and can time out
  the same way; software waits for ``L3_STATUS`` (``ita_l3_wait_ready``).
* Latency: a bridged frame is decided in 7 cycles (6 before the decision register in front of
  the decision FIFO's RAM was added), a routed frame, and any frame behind one in the routed
  path, in 27 at Edge-switch; ``idle_latency`` was not rerun with either.
* Capacity figures (``lpm_v4_prefixes_at_first_insert_failure``,
  ``lpm_v6_prefixes_at_first_insert_failure``) and ``lpm_lookup_accept_per_cycle`` come from the
  prefix-match testbench (``ita_lpm_tb`` with ``PERF=1``). Earlier smoke checks (outside the
  repository, no make target, not figures of the project) inserted 4,096 IPv4 and
  1,024 IPv6 prefixes of a realistic mix at Edge-switch and 32 and 8 at Lab-min without a
  failed insert, checked lookups against a plain search after inserts, deletes and 300 updates
  under lookups in every other cycle (each result equal to the set before or after the update),
  and checked the routed rules of the resolver on directed frames with a stand-in exact match.

Prefix-match, routing and scheduler verification
------------------------------------------------

* ``dwrr_share_max_error_pct`` and ``shaper_rate_max_error_pct`` come from ``ita_sched_tb`` with
  ``PERF=1`` in ``make perf`` (Edge-switch, seed 1: 0.555 %, target 2, weights 1, 2, 5, 10, 20,
  40, 80 and 127 over 20,000 frames of 60 to 1522 bytes; 0.112 %, target 1, queue shapers 10
  Mb/s to 25 Gb/s and port shapers 2, 10 and 20 Gb/s). These figures were measured on the
  scheduler RTL before the other units were merged, and not again on the merged design.
* ``sched_top_perf`` (Edge-switch, ``make perf``) was not run, so
  ``dwrr_share_max_error_pct_top`` is not measured; the unit figures
  ``dwrr_share_max_error_pct`` and ``shaper_rate_max_error_pct`` were not measured again on the
  merged design. ``sched_corner`` ran in both configurations (seed 1: Lab-min 73 occurrences,
  Edge-switch 56; both pass).
* The scheduler model takes the refill tick of each cycle from the design's time-base register
  (``tick_r``, a hierarchical probe): the chapter fixes the period, not the phase. The testbench
  checks the period between ticks after the first interval following a reset or a change of P.
* The scheduler testbench checks each grant against the legal set (the highest ``sp_ok`` queue,
  or any ``dwrr_ok`` queue when the DWRR group wins); the DWRR round robin's order is not
  checked, only the long-run shares against the chapter's fairness bound.
* ``sched_top`` (top level, Lab-min, seed 1, passes) checks the chapter's bounds per interval
  in which every DWRR queue is backlogged. Lab-min's 16 KiB buffer holds a few frames per queue,
  so these intervals are short (62 intervals, about 14 frames each, in seed 1) and the byte
  shares taken over them are far from the weights (``dwrr_share_error_pct_lab_min`` 41.9 %,
  weights 16 and 127; informative, not a target): each interval starts with the deficits left
  by the one before, which one frame per queue can skew. The requirements' 2 % is measured in
  Edge-switch only (``sched_top_perf``, ``dwrr_share_max_error_pct_top``, ``make perf``, weights
  8 to 127 over six DWRR queues; weight 1 is left out of that figure because 20,000 frames give
  a weight-1 queue about 60 frames, so one frame is 1.7 % of its share). ``sched_top_perf`` has
  not been run yet: its figure is not measured.
* ``sched_top`` measures work conservation only while the port shaper is disabled (phase 1):
  with the port shaper enabled the port's token count is not observable at the top level.
  Strict priority above the group is checked through the top queue's shaped rate (a group
  placed above it would take that rate), not per decision.
* ``routing`` (top level; runs and passes in Lab-min and Edge-switch, seeds 1 and 2): route
  updates under traffic change routes of address ranges that the traffic avoids and the next
  hop of one route between two forwarding next hops (its frames may take either port); a route
  change that turns a frame in flight from forward to drop or trap is checked only at the
  engine, by ``ita_lpm_tb``. Routed frames are compared unedited (the packet editor is not
  built). The C driver sets the default routes and a few others through DPI-C.
* The egress monitor's pause check allows one port-clock cycle from pause to the last frame
  start (the port's input register); a deliberate fault that ignores pause in
  ``ita_egress_port_tx`` is caught by ``random_unicast`` at Lab-min seed 2, not seed 1.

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

* Coding standard: modules past its guide of about 600 lines of logic (counted without comments
  and blank lines, assertions included): ``ita_queue_manager`` 740, ``ita_em_ctrl`` 736,
  ``ita_ctrl_regfile`` 663; they are to be split by function. The shared package ``ita_pkg``
  (698 lines) holds types and constant functions only.

* Exact match: table accesses, learns and age steps use idle lookup slots only; under a lookup
  in every core cycle they wait until the control unit's timeout (line rate leaves at most 0.48
  lookups per cycle at Edge-switch, so slots exist). Learns that find the 16-entry learn queue
  full are lost and counted (``LEARN_LOST_QUEUE``, ``IRQ_RAW.learn_lost``); the station's next
  frame asks again. A source hit of a lookup in flight while its entry is moved may set the hit
  bit of the old place. A source hit between an age step's hit-bit read and its deletion is
  lost with the entry (the station is learned again by its next frame).
* Exact match: the MAC table fill at the first failed insert stays at the two-move cuckoo
  search (95.0 % for random keys at Edge-switch, above the requirements' 90 % but below the 97 %
  asked of this work: a deeper breadth-first search is not built). ``ita_em_ctrl`` is 879 lines
  and the control unit's ``ita_ctrl_regfile`` 744, past the 600-line guide of the coding
  standard (learn rules, age step, and every unit's registers); the driver still packs the MAC
  entry itself.
* Aging: the sweep visits every index, one probe per bucket entry, so an Edge-switch sweep
  takes about 132,000 cycles on an idle table (``ita_exact_match_tb``: 395,870 cycles for three
  back-to-back sweeps); probing a bucket once for its four ways would make it four times
  shorter. Both are far below the shortest age time of use (one second).
* Exact match, Lab-min: fill at the first failed insert is 62 to 68 of 68 places over seeds 1
  to 40 of ``ita_em_fill_tb`` (lowest 91.2 %), close to the 90 % bound; Edge-switch measures
  95.0 %.
* Buffer manager and queue manager: the release port is valid/ready (``o_rel_ready``), but the
  queue manager presents releases as pulses without looking at ``o_rel_ready``; a release
  presented while the release queue is full would be lost (asserted in the buffer manager). No
  release occurs today: releases come only from copies refused at admission, and no decision is
  multicast until the replicator lands.
* Buffer manager: a ``TBL_FREE_LIST`` entry read of a returned row waits for a cycle without a
  prefetch read of its bank's free list, a cell read for a cycle without an egress read of its
  bank; under continuous pops or reads of one bank it ends in the control unit's timeout
  (SLVERR). An entry read is a snapshot of a list that moves under traffic.
* Queue manager and admission:

  * Admission's ``ALPHA`` and ``MIN`` are per queue index within a port (``ADM_QUEUE[k]``
    serves queue ``k`` of every port, the CPU port's included), not per queue: the 0x0200 page
    holds 64 registers, fewer than the 72 queues of Edge-switch.
  * Admission sees a dequeue's discharge one cycle late (it admits slightly less, never more);
    charges are exact (:doc:`units/admission`, "Timing of the values used").
  * Admission resets to "admit everything" (alpha code 15, no minimum, every limit all
    cells).
  * The replicator ports (``o_rep``, ``i_cpy``) are built but have no partner at the top level
    until the multicast replicator lands: the top level ties ``i_cpy_valid`` low and
    ``i_rep_ready`` high (no decision is multicast today).
  * Queue pointers are not writable through ``TBL_QUEUE`` and the stop-and-flush command per
    queue is not built; ``TBL_QUEUE`` and ``TBL_DESC`` reads are exercised by no test.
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
    3 cycles (was 2), so the idle-switch latency grows by about two cycles.
* Statistics: a live counter that is the sum of two banks (port drops, reason drops) may be read
  from the two banks in different cycles under traffic; the snapshot is exact.
* Header parser: it never holds the second packet of a word that carries the same header
  type for two packets, which the requirements describe (after the reference parser design's
  section III.C); every stage has an extractor per packet of a slot instead, so the hold is
  never needed (header parser chapter, "Shared words: one extractor per packet"). A deliberate
  difference from the requirements' text, listed for the integrator's decision.
* Header parser: ``payload_offset`` saturates at 255 (8 bits); only an IPv6 extension header
  of more than about 180 bytes reaches it.
* Ingress aggregator: after a port reset, a frame whose first beat waits with ``tvalid`` high
  before ``tready`` rises is discarded with the tails of interrupted frames (the port cannot
  tell the two apart); drops pending in a port's counts at a reset of either side are lost.
* ``ita_reset_sync``: its assertions assume that an input level shorter than one clock period
  never starts exactly at a clock edge.
* Egress scheduler (:doc:`units/egress_scheduler`), found by synthesis and by reasoning: the
  one-cycle decision (``i_q_nonempty`` through the SP and DWRR selects and the 9-port round
  robin into the grant register) meets 625 MHz at Edge-switch by only 22 ps before placement
  (``make synth UNIT=ita_egress_scheduler CONFIG=edge_switch``); no placed run exists. A
  port is held from its grant until its frame's charge is written (5 cycles at
  ``DEQ_LATENCY = 2``). With quanta smaller than a frame, a DWRR group whose candidates are
  all in debt spends up to ``ceil(C_MAX / Q_min)`` cycles replenishing (28 at weight 1 and the
  reset unit of 64 bytes) before it is served again; the SP group is served meanwhile. The
  deficit bound ``deficit < Q`` holds only while weights and the quantum shift are unchanged
  (a lowered weight leaves a deficit above its new quantum until it is spent); the assertion
  checks the bound of the largest quantum.

Verification gaps
-----------------

* No unit testbench for the action resolver, the egress dispatcher or the statistics counters
  (the ingress aggregator has ``ita_ingress_tb``): they are tested through the top-level tests (and, for the control
  unit, ``ita_ctrl_tb``).
* The reference model does not predict buffer admission or queue occupancy: drops whose
  occurrence depends on timing are accounted (the scoreboard marks a frame missing only in
  order, and the counters of those reasons must add up to the missing frames); the strict
  tests (``line_rate``, ``burst_accept``, ``idle_latency``, ``counters``, ``cpu_write_race``,
  ``rx_error`` at Edge-switch) allow none.
* ``mac_fill`` runs in Lab-min only; the Edge-switch fill (16,416 places through AXI4-Lite)
  does not fit a test's time at Edge-switch simulation speed and is measured by the unit
  testbench ``ita_em_fill_tb``.
* ``burst_accept`` still builds its backlog by stopping the core clock, so its figures can be
  measured with frames of one cell only (a longer frame's egress port starves in the middle of
  the frame). A hold of the aggregator-to-parser handshake by forcing the two nets was tried
  and tripped the parser input buffer's ready check (the forced ready is seen inside the
  parser too); a hold inside the aggregator's RTL for the test is not wanted in the product.
* The same-type header collision under egress back-pressure is a directed case of the parser
  unit testbench (``ita_parser_tb``, 60-byte frames in the last lane under pass-through and
  result back-pressure); at the top level ``random_unicast`` reaches it by chance only.
* The top-level AXI4-Lite agent runs one access at a time; a write and a read in flight
  together, a stopped core clock and a core reset during an access are tested in
  ``ita_ctrl_tb`` only.
* No test exercises the table access to queue state and descriptors (``TBL_QUEUE``,
  ``TBL_DESC``). The buffer tables are tested by ``buffer_tables``; cell and link writes there
  go to free cells only.
* ``ita_bufq_tb`` and ``ita_qm_tb`` test the buffer and queue managers apart (chained:
  ``ita_bufq_chain_tb``, below); more than two copies, releases and the buffer and queue tables
  are not exercised in ``ita_bufq_tb`` (releases and up to ``NA + 1`` copies are, in
  ``ita_buffer_refcount_tb``, without cells). ``ita_bufq_tb`` accepts an exhaustion abort
  outside its exhaustion phase within a
  72-cell margin, a weak bound in Lab-min.
* ``ita_exact_match_tb``: a lookup between a table access's request and response may see the
  old or the new entry (only the switch order is checked); a full learn queue is not exercised.
* ``ita_fifo_sync``: the proof (``make formal``) covers flop storage only; RAM-backed storage and
  ``ita_async_fifo`` are checked by simulation.
* ``sw_driver`` (top level) runs in Lab-min only; it provokes the table-access timeout with
  ``TBL_TRACE``, which has no owner in this release (the test must change table when the
  tracer answers it); insert indices are checked for range, uniqueness and
  consistency only (the model does not predict the hash placement).
* ``parser_corpus_check`` fails where its Python has no scapy (a check that cannot run fails);
  ``.ci/run`` installs scapy 2.8.0, the version the committed corpus was generated with.
* ``ita_ctrl_tb``: the table responder serves ``TBL_MAC`` and ``TBL_COUNTER`` and leaves one
  table silent; values the register reference leaves open (``TBL_STATUS`` while busy, read
  data after an error) are not checked; no control-clock reset during an access.
* ``ita_ram_1r1w`` with ``WR_PIPE``: a read of a row at the edge where a masked write to
  another entry of that row lands is assumed to return the old row (from the macro simulation
  model; the same assumption holds without ``WR_PIPE``).

Buffer and queue core: tests and figures
----------------------------------------

* ``ita_bufq_chain_tb.copies`` (chained buffer and queue managers with multicast copies,
  ``known-fail``): the queue manager stops serving its copy port while the join holds a
  multicast pair that waits for room in the hand-off FIFO (``o_rep``): the admission stage loads
  nothing behind the held pair, so the copies of earlier packets are never taken, the
  testbench's replicator (which queues up to four hand-offs while it sends copies) fills its
  queue and stops taking hand-offs, and the chained units deadlock after about 130 packets
  (``ita_bufq_chain_tb.copies_lab``: Lab-min, seed 1, with both redesigned units merged; the
  run ends at its watchdog). The queue manager chapter gives the copy port priority so that a
  replicator in the middle of a packet's copies is not held behind new packets; a replicator
  with a bounded queue needs that to hold whatever the hand-off FIFO's state. In Edge-switch
  (``ita_bufq_chain_tb.copies``, seed 1) the same phase passes: 1,498 copies of 344 multicast
  packets, 43 of them with eight copies, every cell free afterwards.
* Not exercised by a passing test: releases of refused copies into the buffer manager (only in
  the failing copies variant), copy-descriptor exhaustion (the testbench's replicator waits
  for free copy descriptors), and the occupancy outputs ``o_q_pkts``, ``o_q_bytes``,
  ``o_q_cells``.
* Interface mismatch: the buffer manager's release port has ``o_rel_ready`` and takes a release
  only while it is high; the queue manager has no input for it and presents releases freely
  (the top level leaves ``o_rel_ready`` unconnected). A burst of releases longer than the
  buffer manager's eight-entry release queue would be lost.
* ``incast_7to1`` programs the dynamic threshold with alpha = 1 on every queue index and
  leaves the other admission registers at their reset values; other settings are measured only
  at unit level (``ita_bufq_chain_tb`` phase ``admission``, one packet at a time with the egress
  held). Its idle-cycle figure samples the queue manager's non-empty flags of the core clock in
  the port clock without a synchronizer (testbench only), so a cycle at a flag change may count
  either way.
* ``line_rate_sweep`` in ``make test`` runs nine lengths (60, 64, 65, 66, 128, 129, 192, 193,
  1518); the whole sweep of 162 lengths runs only in ``make perf`` (eight parts, about four
  core-hours at this machine's simulation speed) and was not run for this release.
* CI time: ``incast_7to1`` takes about 8 minutes of one core (the drain of port 0's queue after
  the incast dominates), ``line_rate_65b`` about 4 and the ``line_rate_sweep`` sample about 5,
  on a machine shared with other builds.

Substitutions
-------------

* The register reference (``doc/register_map.inc``) and the register test's table
  (``dv/tests/cases/ita_reg_table.svh``) are written by ``sw/ita_reg_gen.py`` through the
  systemrdl-compiler API, because PeakRDL has no reStructuredText or SystemVerilog-table
  exporter on PyPI; the C header comes from the PeakRDL-cheader exporter.
