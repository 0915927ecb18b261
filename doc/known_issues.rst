Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning, a line and a reason each. A test marked ``known-fail`` in
``dv/tests.list`` still runs in ``make test`` (it prints XFAIL) and is listed here.

Missed targets and failing tests
--------------------------------

* ``idle_latency`` (top level, Edge-switch, ``known-fail``; ``make perf``): last ingress word to
  first egress word on an idle switch measures 43.3 core cycles, the limit is 40. Split at the
  parser's probe: ingress 9.9, parse 9.0, parse result to first egress beat 24.4 (22.8 before
  the buffer manager registered its cell-read response, ``RD_LATENCY`` 2 to 3, and took its
  bank accesses one cycle ahead). The excess is
  in the two clock-domain crossings: the packet-mode ingress FIFO's commit publication (6.7 to
  7.5 cycles against a budget of 5) and the egress FIFO into the port clock (about 8 against 6).
  Earlier figures of the same test: 44.9 and 43.3 cycles; not recovered in this release.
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
  The buffer manager, redesigned since and timed alone (``make synth UNIT=ita_buffer_manager``),
  meets 625 MHz in both configurations (worst slack +155.8 ps Edge-switch, +285.4 ps Lab-min);
  the whole configurations have not been synthesized again with it.
* CI time: ``.ci/run`` (``make lint test elab formal``, 158 test runs) took 988 s on a clean
  clone with 8 cores, while two synthesis runs shared the machine; the aim is ten minutes. The longest runs are the Edge-switch top-level tests (``counters``, ``line_rate``,
  ``random_unicast``, ``sim``) and ``mac_fill`` in Lab-min.

Features not built yet
----------------------

* Multicast replicator and flooding (``MISS_FLOOD`` drops
  like ``MISS_DROP`` with ``DROP_DMAC_MISS``), packet editor, hardware learning is built but no
  test enables it (``PORT_CTRL`` learn enable resets to 0), aging sweeper, queue watermarks
  and latency histograms, the capture buffer and the packet tracer.
* The decision's mirror and multicast fields are zero;
  ``TRAP_STATION_MOVE`` is never raised.
* A table access to a table whose unit is not built answers nothing and ends with
  ``TBL_ERR_TIMEOUT`` and SLVERR after the timeout, instead of an immediate ``TBL_ERR_OP``.
* Top-level tests not written, because their units are not built: DWRR shares,
  1-to-8 multicast, enqueue and dequeue on a single-cell queue while its shaper runs out of
  tokens, learning and aging, trace records, capture, interrupts at the top level.
* ``make pnr``, ``make coverage`` and ``make mutants`` are not implemented (they fail with a
  message).

Routing (prefix-match engine, next-hop table, routed forwarding)
----------------------------------------------------------------

* Routed frames leave unedited until the packet editor exists: the decision carries
  ``l3_routed``, the next-hop index and the next hop's VLAN and MPLS fields, but no MAC rewrite,
  TTL or hop-limit decrement or checksum update is applied yet. The editor's second read port of
  the next-hop table (destination MAC, second label) is not built.
* Router MACs are per port only; no per-VLAN router MAC.
* Memory budget: the two tries take 4.62 Mbit at Edge-switch (a quarter of it update-only slot
  memory), of the order of the packet buffer. A compressed node format (tree bitmap) would need
  about a third of the entry bits; not built.
* Route updates use the cycles in which no lookup is at a level; under a lookup in every core
  cycle an update waits and can end with the control unit's timeout (line rate leaves at least
  half of the cycles free). A route or next-hop access within ``LPM_INIT_CYCLES`` of the core
  reset (16,384 core cycles at Edge-switch) is held until the clear sweep ends and can time out
  the same way; software waits for ``L3_STATUS`` (``ita_l3_wait_ready``).
* Reclamation frees a node only when it is empty; a node left holding one leaf after deletes is
  not merged back into its parent, so a table after many deletes can fail an insert earlier
  than a freshly filled one.
* Latency: a bridged frame is decided in 7 cycles (6 before the decision register in front of
  the decision FIFO's RAM was added), a routed frame, and any frame behind one in the routed
  path, in 27 at Edge-switch; ``idle_latency`` was not rerun with either.
* Capacity figures (``lpm_v4_prefixes_at_first_insert_failure``,
  ``lpm_v6_prefixes_at_first_insert_failure``) and ``lpm_lookup_accept_per_cycle`` come from the
  prefix-match testbench, which is not part of this change. The designer's smoke checks
  (outside the repository, no make target, not figures of the project) inserted 4,096 IPv4 and
  1,024 IPv6 prefixes of a realistic mix at Edge-switch and 32 and 8 at Lab-min without a
  failed insert, checked lookups against a plain search after inserts, deletes and 300 updates
  under lookups in every other cycle (each result equal to the set before or after the update),
  and checked the routed rules of the resolver on directed frames with a stand-in exact match.
* ``ita_lpm_update``, the update sequencer's state machine, still has about 550 lines of logic
  and 90 of submodule connections after request capture, the memory port, the push-down words
  and reclamation moved into their own modules; its next-state block is one case over all
  twenty states. ``ita_lpm_update_node`` has no assertion of its own (combinational words and
  datapath registers only).
* ``make test TESTS='^(ita_lpm_tb|routing|random_unicast)'`` fails in 7 of 10 runs, with the
  same logs before and after the update sequencer's split: ``ita_lpm_tb`` behavioural Lab-min
  seed 1 and Edge-switch seed 1 stop in the first 130 cycles on ``a_leaf_length`` (a leaf length
  beyond the key width, as from an entry not yet cleared; cause not traced), and Edge-switch
  seed 2 refuses an IPv6 insert at 880 of 1,024 routes and reports three IPv6 lookups that hit
  where the model misses; ``random_unicast`` fails in all four runs (seed 2 on the buffer's
  ownership check at cycle 800, seed 1 on a bus packet that matches no received frame).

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

* Exact match: table accesses, learns and age steps use idle lookup slots only; under a lookup
  in every core cycle they wait until the control unit's timeout (line rate leaves at most 0.48
  lookups per cycle at Edge-switch, so slots exist). Learns that find the 16-entry learn queue
  full are lost and counted (``LEARN_LOST_QUEUE``, ``IRQ_RAW.learn_lost``); the station's next
  frame asks again. A source hit of a lookup in flight while its entry is moved may set the hit
  bit of the old place. A source hit between an age step's hit-bit read and its deletion is
  lost with the entry (the station is learned again by its next frame).
* Learning and aging, not built: the MAC table fill at the first failed insert stays at the
  two-move cuckoo search (95.0 % for random keys at Edge-switch, target of this work 97 %: a
  deeper breadth-first search over alternative buckets is not built); the port and reason
  counters are still in flops, not in SRAM behind the RAM wrapper; the AXI4-Lite slave's write
  and read trackers are not folded into one module; the snapshot read while a snapshot is in
  progress is not refused; indirect access to the buffer and queue tables while traffic runs is
  as before (read-only tables stay read-only); the driver still packs the MAC entry itself (the
  register description has no table layouts). ``ita_em_ctrl`` is 879 lines, past the
  600-line guide, because the learn rules and the age step were added to it.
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

* ``ita_bufq_chain_tb.copies`` (chained buffer and queue managers, ``known-fail``): with
  multicast packets handed to the testbench's replicator and up to eight copies each, the
  chained units stop after a few dozen packets (the bus, the join and the copy port no longer
  advance; the run ends at its 4,000,000-cycle watchdog). Run in Lab-min, seed 1 only; the
  cause is not yet found. This release's buffer manager has no release port and its reference
  counts are not safe with several copies (the redesigned buffer manager is not merged yet), so
  the stall is first to be rerun against the redesigned unit.
* Queue manager, copy port: a replicator that takes no new hand-off while it sends a packet's
  copies deadlocks with the queue manager (probe with ``+rep_one_at_a_time``, Lab-min, seed 1):
  the join holds a multicast pair waiting for room in the hand-off FIFO, the admission stage
  loads nothing behind it, and the copy port is never served, although the queue manager
  chapter gives the copy port priority so that a replicator in the middle of a packet's copies
  is not held behind new packets. The chained testbench's replicator therefore queues up to four
  hand-offs while it sends copies (the default).
* Not exercised by any test: releases of refused copies into the buffer manager (this release's
  buffer manager has no release port; the bound checker's release input is tied off), copy
  descriptor exhaustion (the testbench's replicator waits for free copy descriptors), and the
  occupancy outputs ``o_q_pkts``, ``o_q_bytes``, ``o_q_cells``.
* ``ita_buffer_own_chk`` (bound into ``ita_buffer_manager`` from ``dv/``) reads the manager's
  free-list pop and push signals, its blocked banks and its per-bank free counts by their
  internal names in this release; the bind follows the redesigned unit when it lands (its
  ``o_bank_free`` port then replaces the internal counts).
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
