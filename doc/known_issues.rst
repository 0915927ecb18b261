Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning, a line and a reason each. A test marked ``known-fail`` in
``dv/tests.list`` still runs in ``make test`` (it prints XFAIL) and is listed here.

Missed targets and failing tests
--------------------------------

* ``idle_latency`` (top level, Edge-switch, ``known-fail``; ``make perf``): last ingress word to
  first egress word on an idle switch measures 45.6 core cycles with the packet editor in the
  path (seed 1, ``make test TESTS=^idle_latency$``; 41.7 to 43.3 before it), the limit is 40.
  The editor's three stages between the cell-read response and the egress FIFO write (slot and
  record register, in-place edits, rotation and overlay; the FIFO's write data from a register)
  account for the difference. Split at the
  parser's probe: ingress 8.0 to 9.0, parse 7.0, parse result to first egress beat 26.1 to 27.6.
  The front end takes 3.3 cycles less than before this release (ingress 9.9 and parse 9.0
  before: parse results are offered when finished and the packet-mode FIFO lost two
  registers), and the part after the parser grew by about four cycles: the resolver's decision
  register in front of its RAM-backed FIFO, the queue manager's three-cycle join and dequeue,
  and the buffer manager's registered cell-read response (``RD_LATENCY`` 3), each added for the
  625 MHz timing rule. Earlier figures of this test: 44.9, 43.3, 42.4 and, on the front end
  alone, 40.8 cycles; the target is not reached in this release.
* 625 MHz (``make synth UNIT=<module>``, OpenROAD flow synthesis for ASAP7, slow corner,
  before placement): every unit redesigned in this release was timed alone, and all met the
  clock when timed. Figures: buffer manager
  +155.8 ps (Edge-switch) and +285.4 ps (Lab-min), queue manager +19.5 ps (Edge-switch) and
  +88.3 ps (Lab-min), header
  parser +48.3 ps and +58.5 ps, exact-match engine +80.9 ps and +215.1 ps (with the
  breadth-first insert search), prefix-match engine
  +314.5 ps and +373.5 ps (after its node merge), egress scheduler +22.2 ps and +305.6 ps.
  Control unit (``make synth UNIT=ita_ctrl``, core clock 625 MHz and control clock 200 MHz):
  +748.0 ps (Lab-min) and +749.9 ps (Edge-switch), worst path an input of the register file
  into its response register; its queue and multicast register blocks alone
  (``UNIT=ita_ctrl_qm_regs``, ``UNIT=ita_ctrl_mcast_regs``, core clock): +381.5 ps and
  +387.2 ps, +359.5 ps and +341.4 ps (Lab-min, Edge-switch).
  Timed again on the merged design, the egress scheduler misses the clock in Edge-switch:
  **-9.5 ps**, one failing endpoint (a port-index bit of the grant's queue register, through
  the 9-port round robin and its index encoding; ``make synth UNIT=ita_egress_scheduler
  CONFIG=edge_switch``, first attempt, the fix planned in the egress scheduler chapter,
  "Synthesis", not made); Lab-min was not timed again. The whole egress dispatcher
  (``make synth UNIT=ita_egress_dispatcher``) was not timed alone in either configuration: the
  runs did not fit this release's time on the shared machine (the scheduler's alone took 56
  minutes). Units not timed alone in this release either: the ingress aggregator, the action
  resolver and the statistics counters. The
  whole configurations, timed again at the end of this release (integration chapter, "Sign-off:
  synthesis"): Lab-min meets 625 MHz before placement with the units above and all the others
  in place, worst slack +103.0 ps (parser, a slot register of stage 0 through the unregistered
  stage 1 into stage 2), no failing endpoint, 621,432 cells (``make synth CONFIG=lab_min``);
  Edge-switch, the main configuration, was not synthesized and timed as a whole in this
  release (a run was stopped in synthesis after 13 minutes to leave the machine to the Lab-min
  run), so the requirement's "the main configuration is synthesized and timed" is not met; its
  last whole figure (-6,087 ps, ``make synth``) was of the previous buffer and queue core and
  no longer describes the design.
* ``make pnr`` (Lab-min, unit by unit): no unit of the top level has a checked layout in this
  release. ``ita_replicator``, the smallest, was started first and had not finished detailed
  routing (setup +709.1 ps and hold +3.9 ps, the worst of both corners, after global routing).
  Not run: ``ita_action_resolver``, ``ita_buffer_manager``, ``ita_queue_manager``, ``ita_lpm``,
  ``ita_parser``, ``ita_ingress_aggregator``, ``ita_exact_match``, ``ita_egress_dispatcher``,
  ``ita_ctrl`` and ``ita_observe`` (integration chapter, "Sign-off: place and route"; about
  30,000 cells route in an hour, one layout at a time).
* Gate level (``make gate``, integration chapter, "Sign-off: gate level"): passes on the
  Lab-min netlist (every control output known for 400 core cycles after a four-control-cycle
  reset from X), after ``tlast`` was made low while the egress FIFO offers no entry; before
  that change ``o_tx_tlast`` and ``o_cpu_tx_tlast`` stayed X out of reset. The change was
  checked by ``random_unicast`` (seeds 1 and 2, both configurations), ``line_rate``
  (Edge-switch), ``sim_scenario``, ``multicast``, ``sched_top``, ``edit``, ``obs_trace``,
  ``rx_error``, ``exhaustion`` and ``sw_driver`` (Lab-min), seed 1 unless named, not by the
  whole suite. The check holds the inputs idle: no frame and no register access runs at gate
  level. Not done: the synthesized Lab-min netlist in one top-level test (the requirement's
  "passes one top-level test"). The top-level testbench binds its probes into the units'
  modules (parser, exact match, resolver, queue manager, replicator, observability unit,
  egress dispatcher), which the netlist keeps only under other names
  (``ita_parser$ita_switch_top.u_parser``) with their ports flattened to bit vectors, and its
  scoreboard binds every parsed packet to its frame through the parser probe; a netlist build
  needs a testbench variant without those binds, and a Verilator build of about 620,000 cells
  was not tried in this release.
* CI time: the aim of ten minutes on eight cores is missed, after two attempts. First: one
  jobserver for the builds and the runs (a top-level build compiles its C++ in eight groups on
  the free slots, and gets half of the slots until both top-level testbenches are built), model
  functions split at 1,000 statements (one sequential block of the top level had made a
  function of 20,000 lines that took the compiler most of 20 minutes), ``-O1`` for the C++ of
  every testbench (the Lab-min testbench: 375 s of CPU to compile against 431 s with
  Verilator's ``-Os``, ``random_unicast`` 20 to 23 s against 25 s), the functional top-level
  tests in Lab-min only (the test plan's "Make targets" names them) and ``incast_7to1`` at 100
  frames per port. Second: each unit testbench compiled as one C++ file (``ita_bufq_chain_tb``:
  87 s of CPU against 122 s), and a run's limit counted in CPU time with four times as much
  wall-clock time. One ``.ci/run`` was made, on a clean clone with the first attempt's
  scheduling and the second's unit builds (8 jobs, on a machine shared with seven other
  sessions, load average 26 to 46 on eight cores, so that a process got a tenth to a quarter
  of a core); it had not ended when this release was cut (after some 100 minutes: both
  top-level builds, 4 of the 84 unit builds, the 14 Edge-switch runs and 22 of the 36 Lab-min
  runs done, all passing but the known fails and three Edge-switch runs): ``incast_7to1``,
  ``line_rate_sweep`` and ``mcast_rate`` stopped at their wall-clock limits with less than
  170 s of CPU each (hence the CPU-time limit); all three then passed on its
  Edge-switch testbench with the CPU-time limit (``dv/top/ita_top_run.sh``: ``incast_7to1`` at
  100 frames per port 156 s of CPU, ``line_rate_sweep`` 157 s, ``mcast_rate`` 188 s). CPU
  times measured in that run: top-level builds 451 s (Lab-min) and 588 s
  (Edge-switch); a large unit testbench 108 to 125 s (``ita_bufq_chain_tb``,
  ``ita_exact_match_tb``); the 14 Edge-switch runs about 1,900 s together, 90 to 200 s each;
  the 22 Lab-min runs 1,215 s, 22 to 89 s each (``learn_rx_error`` to ``obs_counters``).
  Every Edge-switch run is long whatever its traffic: ``idle_latency`` (a few dozen frames) ends 269 us of simulated time
  after its start with 93 s of CPU, ``line_rate`` (20,000 frames) at 349 us with 117 s; what
  takes the time is not analysed. Estimated from these figures, the test stage needs about
  8,800 s of CPU (builds about 4,800 s: 30 unit-testbench builds of about 110 s, 54
  common-cell builds, the two top-level builds; 231 runs about 4,000 s), so on
  eight idle cores it cannot end in less than about 1,100 s; the rest of ``.ci/run`` runs
  beside it (lint 188 s, elab 222 s, formal 11 s in the last complete run; in this one, on the
  loaded machine, 1,515 s, 1,277 s and 82 s, all three passing). ``make test`` now
  prints the sums of its build and run times and its longest chain. Not done: fewer unit
  builds (the unit and common-cell testbenches are built once per parameter set, 84 builds),
  a compiler cache across builds, finding what makes every Edge-switch run long.

Simulation runs (make sim)
--------------------------

* A scenario's scheduler and admission settings (``scheduler``, ``admission``) go through the
  driver, but the reference model does not predict their effect frame by frame: admission
  drops are accounted as timing-dependent drops (``"check": "accounted"``), and the grant
  order and shaped rates are not checked by a scenario run (``sched_top`` and ``ita_sched_tb``
  check the scheduler).
* ``aging`` takes the age time in seconds (the driver's unit); a simulated run lasts far less
  than one second, so no entry ages during a scenario and the model does not age entries.
* The ``"queue"`` and ``"edit_index"`` of a copy in ``decisions.jsonl`` are those of the
  model's copy that the scoreboard bound the delivered frame to (matched by egress port and
  bytes); the egress port and latency are observed. The block's own queue of each copy is
  checked through the per-queue counters at the end of the run, not per record.
* The committed scenarios run in Lab-min only (``scenario_routing``, ``scenario_mcast``,
  ``scenario_sched``, ``scenario_learn``, ``sim_scenario``); a scenario names ports and table
  indices of one configuration.
* Routed traffic of a scenario (``"routed"``) draws IP frames of the test's mixes with TTL 64;
  TTL traps and router-address traps are not drawn (the ``routing`` test covers them).
* ``make sim WAVES=1`` (run once, Lab-min, ``WAVE_FROM=20000 WAVE_CYCLES=2000``): the tracing
  build and the run pass and ``waves.fst`` opens (read back with ``fst2vcd``), but the window's
  end is not applied: the file starts at core cycle 20,000 and holds every change to the end
  of the run (51 MB; 18,319 time steps inside the window, 837,246 after it). The testbench ends
  the window with ``$dumpoff``, which the Verilator build here does not honour; the window's
  end is to be set through the trace object instead. ``make test WAVES=1`` was not run.

Deliberate test bugs (``make mutants``)
---------------------------------------

The 30 one-line faults of ``dv/mutants/mutants.tsv`` and their results are in the test plan
(Mutants). Not killed, or not run as listed:

* ``m13`` (``ita_parse_issue``, a new packet's tag taken from the packet before) runs in
  Edge-switch (``ita_parser_tb.edge``), not in the Lab-min configuration that the table's rule
  names, where it survived: the line's value reaches a parse result only for a packet whose
  parse bytes end in the word it starts in, and a 16-byte Lab-min word never holds a frame of
  ``FRAME_MIN_BYTES`` (60), so no frame the bus may carry shows the fault in Lab-min. This is
  reasoning; no eqy or mcy proof of the Lab-min case was run (without the bus's minimum frame
  length the two texts differ, so an equivalence check of the unconstrained module cannot
  pass).
* ``m16`` (``ita_stats_bank``, the forwarded value of the operation three ahead taken as a row
  never written) survived ``counters`` (Lab-min, seed 1): the count of a row is lost only when
  the same row is updated by operations exactly three cycles apart with other rows between,
  which random traffic at the top level did not produce. No test drives that forwarding case;
  the statistics bank has no testbench of its own.
* ``m30`` (``ita_stats_counters``, the snapshot-valid flag forced on) survived ``obs_hist``
  (Lab-min, seed 1): the test's read of every snapshot bin after reset, which the observability
  chapter requires to be zero before the first snapshot, still reads zero with the fault, so
  those reads do not depend on the flag. A case where they would (a snapshot read after a core
  reset that follows a snapshot) is not tested; not analysed further.
* ``m28`` (``ita_buffer_walker``, its busy flag without the drop queue) survived
  ``ita_bufq_chain_tb`` (Lab-min, seed 1) and is waived: with the fault, exhaustion of a later
  cell is declared in the one or two cycles in which a drop-queue job waits for an idle walker,
  which the buffer manager chapter forbids (an avoidable abort). No test aims at that window;
  the chained testbench's model accepts any exhaustion abort that the held cells make possible.
* ``m22`` (``ita_parse_stage``, the link_b packet's input fields) is waived as harmless by
  reasoning: the value reaches only that packet's decoder fields, which the stage drops, and no
  decoder reads its input fields for its link. An eqy proof of one stage (``STAGE_ETH``,
  Lab-min) did not finish its partitioning in 20 minutes and was stopped; no proof is in the
  repository.
* ``make mutants`` therefore fails in this release (2 survivors, ``m16`` and ``m30``,
  besides the two waived; the full table was last run before the control, parser and
  multicast rows were rerun, see the test plan). Each mutant ran on the first seed of its test only, on
  the RTL of this release; the rows were last checked to apply with ``MUTANTS_CHECK=1``. The
  learning and multicast checks added for the table ran in Lab-min only (seed 1), not in
  Edge-switch.

Features not built yet
----------------------

* ``make coverage`` is implemented and
  was run on a part of the suite only (89.6 % of the RTL's lines, 90.8 % of its branches, from
  ``random_unicast`` and two unit tests); it is not part of ``.ci/run``. Its cost, measured on the
  Lab-min top-level testbench: line and branch coverage add 43 % to the compile (537 s of CPU
  against 375 s) and about 10 % to a run (``random_unicast``: 23.7 s against 20 to 23 s); run in
  place of ``make test`` (the same runs, the same verdicts) it would add roughly 2,500 s of CPU to
  the test stage (about 0.43 of the builds' 4,800 s and 0.1 of the runs' 4,000 s) plus the merge
  of the runs' data: about 11,300 s, some 1,400 s on eight idle cores, inside the half-hour aim;
  as a second pass beside ``make test`` about 20,100 s, some 2,500 s, outside it. These are
  estimates from the figures under "CI time"; ``make coverage`` was not run in ``.ci/run``.
* The unit-bench package (``ita_ub_pkg``: verdict, errors, seed, time limit, clock)
  serves the buffer, queue, parser and control benches only; their resets and stall watchdogs
  stay in each bench, and the other unit benches (common cells, ingress, exact match, prefix match,
  scheduler, buffer reference count and chain) keep their own harness.

Packet editor
-------------

* Next-hop entry 0 never edits: the edit index 0 means "no edit", so a route through next hop 0
  forwards its frames unedited (no MAC rewrite, no TTL decrement). Software keeps entry 0 as a
  drop.
* A copy with a non-zero edit index is always edited as a routed copy (MAC rewrite, TTL
  decrement): a multicast copy cannot get a VLAN or MPLS operation alone.
* The editor drops nothing: a swapped label whose TTL is 0 or 1 leaves with TTL 0, and a
  multicast copy with an edit index and an IP TTL of 0 or 1 leaves with 0 (routed frames with
  TTL 0 or 1 are trapped by the action resolver).
* ``idle_latency_routed`` (top level, Edge-switch, ``known-fail``; ``make perf``): a routed
  frame with a MAC rewrite, TTL decrement and checksum update, last ingress word to first
  egress word on an idle switch, measures 65.7 core cycles (seed 1), the limit is 40. The
  action resolver's routed path takes 20 cycles more than the bridged one (27 against 7: the
  route lookup and the next-hop read), the editor the same three cycles as for a bridged frame.
  ``line_rate_edited`` (every frame routed and edited, same length) passes:
  ``line_rate_64b_edited_drops`` 0 of 20,000 (seed 1).
* Extra read-port slots (Edge-switch): a frame that may change length (VLAN push or pop, MPLS
  push or pop, or a tagged frame to a port with ``untag_default``, whose VID is only known from
  the frame) takes one more slot of the one-read-per-cycle port; such edits at line rate fit at
  64 bytes on eight ports (0.91 slots per cycle) but not at lengths just above a word (65 bytes:
  1.35). Lab-min takes two extra slots for every frame (no throughput target there). Not
  measured; ``line_rate_64b_edited_drops`` keeps the length.
* The egress scheduler charges DWRR deficits and shaper tokens with the stored length, not the
  edited one (the edit is not known at the dequeue).
* A next-hop table write waits for a cycle in which neither copy is read (routed read or the
  editor's read at every dequeue); under a read in every cycle it can end with the control
  unit's timeout (SLVERR). Line rate leaves free cycles; not measured.
* Latency: the editor adds three cycles between the cell-read response and the egress FIFO
  write (stages E0, E1, E2), and a frame that shrinks, or grows past a word, writes its last
  word from an extra slot (about six cycles later for a one-word frame in Edge-switch).
  ``make elab`` was not run on the design with the editor; lint (Verilator ``-Wall``, slang) of
  the top level in both configurations was.
* Timing: the editor's modules, the egress reader, the next-hop table and the editor's control
  registers were timed alone and meet 625 MHz before placement (figures in the packet editor
  chapter, "Timing"); the whole egress dispatcher was not timed alone, Lab-min as a whole,
  editor included, meets 625 MHz before placement (integration chapter, "Sign-off:
  synthesis"), Edge-switch was not synthesized as a whole, and nothing was placed.

Routing (prefix-match engine, next-hop table, routed forwarding)
----------------------------------------------------------------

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
  ``PERF=1`` in ``make perf`` (Edge-switch, seed 1, on the merged design: 0.607 %, target 2,
  weights 1, 2, 5, 10, 20, 40, 80 and 127 over 20,000 frames of 60 to 1522 bytes; 0.106 %,
  target 1, queue shapers 10 Mb/s to 25 Gb/s and port shapers 2, 10 and 20 Gb/s). They were
  measured with the build and run commands of ``dv/perf/run_perf.sh``; the whole of
  ``make perf`` was not run.
* ``sched_top_perf`` (Edge-switch, ``make perf``, ``dwrr_share_max_error_pct_top``, target 2):
  its first run (seed 1, ``dv/top/ita_top_run.sh`` on the Edge-switch testbench of the
  scheduler's branch before the last merges, the scheduler's RTL unchanged since) measured a
  largest byte-share error of 0.345 % (weight 8; 0.024 % to 0.097 % for weights 16 to 127) and
  failed, because its 5,000 frames per source port put 18,724 frames through the DWRR queues
  against the requirements' 20,000. The test now sends 5,600 frames per source port; its run
  on the merged design was started and its result is not in this text.
* A planted DWRR fault (deficits never charged: a round robin of frames) passes ``sched_top`` in
  Lab-min: the per-interval fairness bound is loose for intervals of a few frames, which is all
  Lab-min's buffer gives. ``ita_sched_tb`` catches it (test plan, "Egress scheduler and pause:
  planted faults"); ``sched_top_perf`` was not run against it.
* ``sched_top`` runs in Lab-min only. Its Edge-switch run is ``sched_top_perf`` (the same test
  class with every check, weights 8 to 127 over six DWRR queues and 5,600 frames per source
  port), in ``make perf``; a second Edge-switch run of the class in ``make test`` would add the
  cost of a long Edge-switch top-level run for no check that ``sched_top_perf`` lacks.
* ``ita_pause_probe`` (no dequeue of a port paused longer than six core cycles) ran in Lab-min
  only (``random_unicast`` seed 1, passes; it catches the planted fault in the scheduler's port
  selection); the Edge-switch testbench was not rebuilt with it.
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
  a weight-1 queue about 60 frames, so one frame is 1.7 % of its share). ``sched_top_perf``:
  see above.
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

* Coding standard: no module is past its guide of about 600 lines of logic (counted without
  comments and blank lines, assertions included) in this release: ``ita_ctrl_regfile`` was split
  into the file (532 lines), ``ita_ctrl_port_regs``, ``ita_ctrl_tbl_regs`` and
  ``ita_ctrl_irq_regs``; the exact-match sequencer ``ita_em_ctrl`` (739 before) into
  ``ita_em_op_in``, ``ita_em_search``, ``ita_em_learn_rules`` and a 556-line ``ita_em_ctrl``;
  ``ita_queue_manager`` into ``ita_queue_join``, ``ita_queue_refset``, ``ita_queue_flush`` and a
  557-line top. The shared package ``ita_pkg``
  (698 lines) holds types and constant functions only.

* Exact match: table accesses, learns and age steps use idle lookup slots only; under a lookup
  in every core cycle they wait until the control unit's timeout (line rate leaves at most 0.48
  lookups per cycle at Edge-switch, so slots exist). Learns that find the 16-entry learn queue
  full are lost and counted (``LEARN_LOST_QUEUE``, ``IRQ_RAW.learn_lost``); the station's next
  frame asks again. A source hit of a lookup in flight while its entry is moved may set the hit
  bit of the old place. A source hit between an age step's hit-bit read and its deletion is
  lost with the entry (the station is learned again by its next frame).
* Exact match: the breadth-first search of an insert that finds no path within three moves
  probes all 170 nodes; in a nearly full table such an insert takes up to about 450 cycles
  under lookups in half the cycles (``ita_em_fill_tb``), and a learn in that state holds the
  sequencer as long, so learns queued behind it may find the learn queue full (counted).
* Aging: the sweep visits every index, one probe per bucket entry, so an Edge-switch sweep
  takes about 132,000 cycles on an idle table (``ita_exact_match_tb``: 395,870 cycles for three
  back-to-back sweeps); probing a bucket once for its four ways would make it four times
  shorter. Both are far below the shortest age time of use (one second).
* Exact match, Lab-min: fill at the first failed insert is 67 and 65 of 68 places (98.5 % and
  95.6 %, seeds 1 and 7 of ``ita_em_fill_tb``); the small table varies from seed to seed, close
  to the 90 % bound at its worst (62 of 68, 91.2 %, over seeds 1 to 40 with the two-move search;
  not measured again over 40 seeds).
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
  * Table access to the queues takes slots without a dequeue, an enqueue or an info write;
    under dequeues and enqueues in most cycles an access can wait until the control unit's
    timeout (SLVERR). A ``TBL_QUEUE`` pointer write replaces the pointers only (the counts are
    not writable) and relies on software to keep the list consistent with the link words
    (queue manager chapter, "Table access"); the hardware checks only that the queue is
    stopped and not being flushed.
  * Stop and flush: a flush releases one entry about every five core cycles (one dequeue in
    flight, ``DEQ_MIN_GAP`` apart); its settle time of eight cycles assumes that the egress
    scheduler issues no dequeue of a queue later than eight cycles after the queue's flag
    fell (asserted: no scheduler dequeue of a queue being flushed). The flush is tested at the
    top level by ``queue_tables`` only; the unit testbenches tie it off.
  * ``make synth UNIT=ita_queue_manager`` (ASAP7, slow corner, before placement, 625 MHz):
    Edge-switch worst slack +19.5 ps (182,902 cells), Lab-min +88.3 ps (45,412 cells), from the
    decision input through the A-stage pick (which now also checks the hand-off slot) into the
    admission registers; the Edge-switch margin is thin. The info RAM has no
    write bypass (``RD_BYPASS = 0`` of the RAM wrapper, its reads never meet a pending write,
    asserted), so its read-address register drives only the macro pins.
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
  robin into the grant register) misses 625 MHz at Edge-switch by 9.5 ps before placement on
  the merged design (+22 ps before the merge; ``make synth UNIT=ita_egress_scheduler
  CONFIG=edge_switch``); no placed run exists. A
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
* The buffer tables are tested by ``buffer_tables``; cell and link writes there go to free
  cells only. The queue tables are tested by ``queue_tables`` (queue, pointer view and
  descriptor reads against the model, a pointer and a link write that swap two queued
  packets, flushes); copy descriptors (``TBL_DESC`` index ``0x10000 + k``) are read by no test
  because no copy exists until the replicator lands.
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
* ``sw_driver`` (top level) runs in Lab-min only; insert indices are checked for range,
  uniqueness and consistency only (the model does not predict the hash placement).
* Table-access timeout and tag at the top level: every defined table has an owner in the
  design, so no top-level test provokes a timeout or a late response (``sw_driver`` and
  ``table_access_live`` check the immediate ``TBL_ERR_OP`` of undefined codes and that the
  timeout interrupt stays clear); the timeout and the tag that keeps a late response from being
  taken for the next access's are tested in ``ita_ctrl_tb`` only.
* ``snapshot_live`` (seed 1) placed miss-drop updates within four cycles on both sides of 11 of
  its 16 snapshot points in Lab-min and 3 in Edge-switch, and on both adjacent cycles (the
  cycle before the snapshot point and its own) in Edge-switch only, once (a 60-byte frame
  takes four words of Lab-min's 128-bit bus, so its drops at the join come at least four
  cycles apart); the snapshot points fall where the AXI4-Lite accesses put them, so these
  numbers change with the seed. No deliberate fault (a snapshot that is not atomic) was run
  against it.
* Lab-min at line rate: four ports of 60-byte frames at 25G wire timing, each to the next
  port's stations, with the table accesses of ``table_access_live`` running, filled the buffer
  (seed 1: 1,814 frames dropped with ``DROP_BUFFER_FULL``); the test therefore sends 30 % of
  Lab-min's frames to unknown destinations. Not analysed (Lab-min has no throughput target).
* ``ita_queue_state`` and ``ita_mac_insert_action`` of the driver (whose layouts now come from
  the generated header) are run by no passing test: the DPI-C glue has no call for the first,
  and the second runs only in ``mcast_driver`` (``known-fail``).
* The driver takes the MAC entry, ``TBL_PORT_CFG``, ``TBL_MAC_HIT`` and ``TBL_QUEUE`` state
  layouts and the interrupt bits from the generated header; the layouts of the other tables
  (``TBL_SCHED``, routes, next hops, multicast groups and nodes, capture and trace records)
  are still typed in the driver from their chapters, not generated from the register
  description.
* ``parser_corpus_check`` fails where its Python has no scapy (a check that cannot run fails);
  ``.ci/run`` installs scapy 2.8.0, the version the committed corpus was generated with.
* ``ita_ctrl_tb``: the table responder serves ``TBL_MAC`` and ``TBL_COUNTER`` and leaves one
  table silent; values the register reference leaves open (``TBL_STATUS`` while busy, read
  data after an error) are not checked; no control-clock reset during an access.
  ``FREEZE.frozen`` is not predicted (the capture trigger's freeze input is held idle and no
  phase writes the freeze or release bits; ``obs_freeze`` tests it at the top level); the
  learn and age status inputs keep the random values set at the start of a run.
* ``ita_ram_1r1w`` with ``WR_PIPE``: a read of a row at the edge where a masked write to
  another entry of that row lands is assumed to return the old row (from the macro simulation
  model; the same assumption holds without ``WR_PIPE``).

Multicast, flooding and mirroring: verification
-----------------------------------------------

* Two copies of one packet on one MAC port in different queues (two group nodes on one port, a
  flood or group copy and the mirror copy to the same port) carry the same bytes, and a MAC
  port frame carries no queue: the scoreboard can bind such a copy to the other queue's entry
  of its packet and then report it unexpected or missing. The random phases of ``multicast``
  therefore keep one copy per port and packet (groups of distinct ports, mirror destinations
  apart from the other copies, copies to the CPU port told apart by the trap header's mirror
  flag); several copies on one port run one frame at a time (its directed phase and
  ``mcast_full_group``). A packet of a group in change may copy to one port in the queue of one
  version or of another, with the same bytes: the replicator check takes the packet's version
  from the queues and mirror flags of the copies the replicator sent and withdraws the other
  versions' copies from the scoreboard before any copy leaves the block (an error if the
  scoreboard had already bound a frame to one). Per-queue order between two copies of one
  packet on one port is not checked.
* A group changed under traffic is checked only when the test gives the model every version
  beforehand (``ita_mcast_model::add_version``): each packet must fit one version by the
  block's copy count and the ports of its delivered copies; node-by-node rewrites of a named
  list (which the chapter allows, copies changing node by node) are not tested.
* Lab-min's copy-descriptor pool (32 descriptors) refuses many copies under back-pressure
  (``multicast``, Lab-min seed 1: 541 of 1,515 copies dropped with ``DROP_BUFFER_FULL``): in
  Lab-min the random phases check refusals more than deliveries.
* The requirements' corner case of a tuser error on the last beat after multicast references
  were allocated: references are set only after the join, which follows the frame's last beat,
  so an errored frame is aborted before any reference exists; ``mcast_exhaustion`` and
  ``multicast`` check that errored group and flood frames make no hand-off and no copy and that
  every cell is free afterwards.
* Each copy is expected edited through its own edit index (a group node's, the forwarded
  copy's next hop, 0 for flood and mirror copies) by the editor model; the multicast tests give
  their nodes random edit indices but leave the next-hop entries at their reset value, so a
  group copy's edit is a MAC rewrite to zero addresses with the TTL or hop-limit decrement.
  ``scenario_mcast`` gives one group member a next hop with a MAC rewrite and a VLAN push (23
  such copies in Lab-min, seed 1, on IP and non-IP frames); no test sets an MPLS edit on a
  group copy.
* No unit testbench of the multicast replicator (random groups, lists edited under traffic
  against the model at the unit's ports): the replicator is tested at the top level only.
* ``make test`` runs ``multicast`` in Lab-min only; in Edge-switch it passed seed 1, run
  alone, before the exact-match engine's breadth-first insert search landed, and was not run
  there since. ``mcast_rate`` ran on the Edge-switch design before the queue manager's last
  merge.
* Two deliberate one-line faults of the replicator were run against the multicast tests
  (mutants ``m17``, killed by ``multicast``, and ``m15``, killed by ``mcast_full_group``; test
  plan, Mutants); besides them, that the tests can fail is shown by ``multicast`` failing on
  the design before the replicator.

Buffer and queue core: tests and figures
----------------------------------------

* ``ita_bufq_chain_tb`` copy phases (``copies``, ``releases``): every copy is charged its
  packet's cells, so the admission model, which admits a unicast packet when its record arrives
  and a copy when the copy port takes it, cannot predict refusals at the global limit in the
  order the queue manager's J stage makes them; these phases set the limits to the largest
  register value (Lab-min reached the global limit of 256 cells with the reset values and
  failed on the refusal order). Admission with copies is therefore not checked against the
  model; phase ``admission`` checks it for unicast packets, one at a time.
* ``ita_bufq_chain_tb.releases`` provokes the release back-pressure only briefly in Lab-min
  (a done at most every fourth cycle there, one core word per cell read of four): 1 cycle with
  a release waiting for ``o_rel_ready`` in 250 and 257 releases (seeds 1 and 2); the test
  requires at least one. Edge-switch holds a release in 1,487 and 1,491 cycles of 1,527 and
  1,493 releases.
* Not exercised by a passing test: copy-descriptor exhaustion (the testbench's replicator waits
  for free copy descriptors), and the occupancy outputs ``o_q_pkts``, ``o_q_bytes``,
  ``o_q_cells``.
* ``incast_7to1`` programs the dynamic threshold with alpha = 1 on every queue index and
  leaves the other admission registers at their reset values; other settings are measured only
  at unit level (``ita_bufq_chain_tb`` phase ``admission``, one packet at a time with the egress
  held). Its idle-cycle figure samples the queue manager's non-empty flags of the core clock in
  the port clock without a synchronizer (testbench only), so a cycle at a flag change may count
  either way.
* ``line_rate_sweep`` in ``make test`` runs nine lengths (60, 64, 65, 66, 128, 129, 192, 193,
  1518); the whole sweep of 162 lengths runs only in ``make perf`` (eight parts, about four
  core-hours at this machine's simulation speed) and was not run for this release.
* CI time: ``incast_7to1`` took about 8 minutes of one core at 200 frames per port (the drain
  of port 0's queue after the incast dominates); ``make test`` sends 100 frames per port, with
  the same checks and figures, and ``make perf`` 200.

Multicast, flooding and mirroring
---------------------------------

* Per-VLAN flooding (``FLOOD_CTRL.mode`` 2) maps VLAN ``v`` to group ``v mod G``: VLANs that
  differ by a multiple of the group count (1,024 in Edge-switch, 8 in Lab-min) share a flood
  group. There is no per-VLAN flood table.
* One mirror destination, ingress mirroring only (no egress mirroring); a dropped or trapped
  frame is never mirrored (the resolver chapter's rule 10).
* A unicast packet can be enqueued before the copies of a replicated packet joined ahead of it
  on the same ingress port (by at most the replicator's latency, ``max(nodes, 1) + 8`` cycles
  plus its queue); frames of one flow keep their order while the flow stays unicast or stays
  replicated, not when mirroring of a flow is switched on or off.
* The bound on how long a unicast pair waits behind a replicated pair (the replicator
  chapter's cycle budget) is computed, not measured.
* A ``TBL_MCAST`` write waits until no walk uses the old list; if the queue manager stopped
  taking copies for longer than the table-access timeout (4,096 core cycles) the write would end
  with ``TBL_ERR_TIMEOUT`` after it has landed.
* The queue manager's file carries the hand-off of flood and mirror decisions and the new
  ``ita_rep_req_t`` fields (a few lines in the A and J stages, no port change).
* The replicator is tested at the top level only (``multicast``, ``mcast_full_group``,
  ``mcast_driver``, ``mcast_exhaustion``, ``mcast_rate``; see the test plan and "Multicast,
  flooding and mirroring: verification" above).
* ``mcast_rate`` (Edge-switch, seed 1) was run on this design with an earlier version of the
  test and the model: ``multicast_1to8_256b_ingress_drops`` 0 (target 0),
  ``multicast_1to8_256b_copies_per_packet`` 8.000 (target 8), all 32,000 copies delivered in
  order, latency 68.8 / 73.0 / 76.0 core cycles (min / mean / max); that run failed on the
  model's counters (the copy to the group's explicitly named ingress port counted as a drop).
  The current version of the test was not run on this branch.
* ``duplicates``: the replicator's table-request capture and memory port repeat the next-hop
  table's shape (the same access protocol), and its two RAM ports (group and list) repeat one
  shape; not factored into a shared cell.
* A next-hop entry has no mirror action (its 128 bits hold the forwarding and editing
  fields; an ``NH_GROUP`` entry names its group in the destination-MAC field): routed frames
  are mirrored by ingress mirroring only. Routed multicast (``NH_GROUP``) is exercised by no
  top-level test.

Packet editor verification
--------------------------

* The packet editor has no unit testbench of its own: ``ita_editor``'s ports carry the
  dispatcher's internal slot and edit-record types, which the chapter does not specify, so a
  testbench would have to be written from the RTL. Its corpus (every edit, stack and length of
  ``edit_corpus.hex``) runs at the top level instead (``edit``, phase 1), where the start lane of
  every egress frame is byte 0 of its cell; frames of different ports interleave in every
  corpus batch (four egress ports at once) and in the random phase.
* ``edit`` sees one IPv6 route insert (the second ``/64`` into an IPv6 trie that
  holds one, Lab-min and Edge-switch, seed 1) end with ``TBL_ERR_TIMEOUT`` although the route is
  then installed (``SEARCH`` answers it with its next hop): the prefix-match engine takes longer
  than the control unit's timeout for it. ``edit`` reads the route back and goes on; the cause
  is not investigated.
* Reading taken by the model where the chapter is silent: a label pushed with its TTL copied
  from the IP header onto a copy without an IP header gets TTL 0; no test produces such a copy
  (only a multicast copy could be one).
* ``idle_latency_routed`` (top level, Edge-switch, ``known-fail``; ``make perf``): a routed
  60-byte frame (MAC rewrite, TTL and checksum edit) measures 64.8 to 65.7 core cycles from its
  last ingress beat to its first egress beat (seed 1), the limit is 40. Split at the parser's
  probe: ingress 8.1 to 8.7, parse 7.0, parse result to first egress beat 49.7 to 50.5, against
  31.2 to 32.3 for the bridged full stacks of the same run (editor in the path for both): the
  route lookup (prefix-match engine, ``LPM_LATENCY`` 21 cycles) before the decision makes the
  difference, not the editor.
* ``routing`` passes in Edge-switch, seeds 1 and 2 (with its set-up in the shared routing base
  class); ``edit`` runs in Lab-min only (``dv/tests.list``).

Substitutions
-------------

* The register reference (``doc/register_map.inc``) and the register test's table
  (``dv/tests/cases/ita_reg_table.svh``) are written by ``sw/ita_reg_gen.py`` through the
  systemrdl-compiler API, because PeakRDL has no reStructuredText or SystemVerilog-table
  exporter on PyPI; the C header comes from the PeakRDL-cheader exporter.

Observability unit
------------------

* A traced frame handed to the replicator whose copies are all refused at admission leaves its
  trace open until ``TRACE_TIMEOUT`` (verdict 4): the tracer records the first copy's admission
  only and does not count the refusals against the number of copies. While a trace waits,
  every other traced frame is counted as missed.
* The editor and egress stages of a trace are recognised by the dequeued copy's head cell and
  egress port: should a packet send two copies to one port (a mirror copy to a member port of
  its group), the first of the two to reach the editor is recorded, whichever was dequeued.
* A trace of the capture trigger frame records no exact-match or prefix-match stage, and no
  admission stage when the admission came before the trigger (the trigger is decided after the
  decision).
* A trace of the capture trigger frame whose stored record passed before the trigger
  recognises its dequeue by queue, ingress port and frame length only; another frame with the
  same three dequeued first is taken for it.
* The capture records frames at the resolver's output; drops decided later (admission, buffer
  exhaustion, aborts) are not in the capture record's decision fields.
* The header staging has 128 rows (Edge-switch) and 64 (Lab-min) indexed by the packet tag;
  should more frames than that be between the core bus and the decision, the record is kept
  with ``hdr_lost`` set (reasoned bound: the resolver holds at most 32 frames and the parser
  fewer than ten; not measured).
* Memory macros of the unit (``make synth UNIT=ita_observe CONFIG=lab_min``): 108 at Lab-min,
  of which 26 ``fakeram_32x46`` hold the 16-entry capture memory (one 1,152-bit record written
  per cycle needs the full width), 16 ``fakeregfile_64x64`` the header staging and 54 the
  counter banks (every bank in SRAM). A narrower capture memory written over several cycles
  would need fewer macros but could not record a frame per decision.
* Timing of the unit alone (``make synth UNIT=ita_observe``, slow corner, before placement),
  with the tracer's new stages and the shared table-access sequencer: both configurations meet
  625 MHz, worst slack +258.3 ps on the register read path (``i_reg_addr`` to
  ``o_reg_rdata``), 122,200 cells at Lab-min and 191,433 at Edge-switch. The units that gained
  a trace tap were not all timed again: the queue manager (admission tap), the one with the
  thinnest margin, meets 625 MHz at Edge-switch with +35.6 ps (``make synth
  UNIT=ita_queue_manager CONFIG=edge_switch``, 184,430 cells, the decision input into the
  admission's occupancy registers); the action resolver (exact-match and prefix-match taps), the
  packet editor (edit tap) and the exact-match engine (destination index) were not timed after
  the change.

Observability verification
--------------------------

* Not exercised by a test: ``TBL_ERR_BUSY`` for a snapshot read (``TBL_SNAPSHOT``, snapshot bins
  of ``TBL_HIST``) and the SLVERR of ``SNAP_CTRL.go`` while a snapshot runs (the window is a few
  hundred core cycles and the AXI4-Lite agent cannot place an access in it reliably); trace
  verdicts 3 (aborted by the buffer: a CPU injection carries no tuser error, and a trigger frame
  with one ends with verdict 2) and 4 (not transmitted within ``TRACE_TIMEOUT``); the trace of a
  frame routed to an ``NH_GROUP`` next hop; the editor's pop, rewrite, untag, swap and MPLS pop
  fields (the traced next hops have no such operation; push and two-label push are traced);
  ``adm_threshold`` with a dynamic threshold switched off (``ALPHA >= 10``: every traced frame
  runs with ``ALPHA = 6``); ``hdr_lost``; a capture trigger on the ``mcast`` and ``mirror`` key
  bits (``obs_capture`` sets up no group or mirror).
* The trace records of ``obs_trace`` are predicted on a quiet switch (one traced frame at a
  time, drained before the next): admission occupancy 0 and the free-cell count are exact only
  there; a traced frame under load is not checked field by field.
* A capture-trigger trace's buffer, admission and replication bits, decision cycle and stored
  fields are not compared (the chapter lets them have passed before the trigger), and its
  dequeue is taken as the one the probes recognise by the stored head cell.
* During a freeze by the capture trigger the watermarks are not checked: the model follows the
  occupancy cycle by cycle and cannot place the freeze cycle until the counters are read. The
  counters and histogram bins of the until-full trigger freeze are checked exactly (the one
  freeze cycle), those of the ring-mode trigger freeze by bounds only, the watermarks only
  under the software freeze.
* In until-full mode the tests accept a write index of ``CAP_ENTRIES`` or 0 once the buffer is
  full (the chapter names "the next entry", which does not exist then).
* Edge-switch runs every observability test but ``obs_trace`` in ``make test``, with short
  traffic phases (``+obs_per_port``, 4 to 16 frames per port): at Edge-switch no until-full
  capture fills its 256 entries, so interrupt 7 and a full buffer are checked in Lab-min only.
  ``obs_trace`` runs in Lab-min in ``make test`` (its Edge-switch run, seed 1, passes alone but
  takes about 13 minutes of wall time on the loaded machine: a frame refused at admission stays
  expected until the end, so each later drain waits its idle limit). In the clean-clone
  ``.ci/run`` of this release every Edge-switch observability test passed (``obs_hist`` and
  ``obs_freeze`` in 1,226 s and 1,057 s of wall time on a machine shared with other jobs).
  ``make perf`` was not run as a whole; its two observability figures come from ``obs_trace``
  and ``obs_counters`` at Edge-switch, run alone with the same binary.
