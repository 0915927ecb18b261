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
* 625 MHz (``make synth UNIT=<module>``, OpenROAD flow synthesis for ASAP7, slow corner, before
  placement): every unit redesigned in this release was timed alone, and all met the clock when
  timed. Figures: buffer manager +155.8 ps (Edge-switch) and +285.4 ps (Lab-min), queue manager
  +19.5 ps (Edge-switch) and +88.3 ps (Lab-min), header parser +48.3 ps and +58.5 ps,
  exact-match engine +80.9 ps and +215.1 ps (with the breadth-first insert search), prefix-match
  engine +314.5 ps and +373.5 ps (after its node merge), egress scheduler +22.2 ps and +305.6
  ps. Control unit (``make synth UNIT=ita_ctrl``, core clock 625 MHz and control clock 200 MHz):
  +705.9 ps (Lab-min) and +723.5 ps (Edge-switch), worst path an input of the register file into
  its response register (earlier +748.0 ps and +749.9 ps); its table-access engine alone
  (``UNIT=ita_ctrl_tbl_engine``, Lab-min) +793.3 ps; its queue and multicast register blocks
  alone (``UNIT=ita_ctrl_qm_regs``, ``UNIT=ita_ctrl_mcast_regs``, core clock): +381.5 ps and
  +387.2 ps, +359.5 ps and +341.4 ps (Lab-min, Edge-switch). Egress scheduler: timed again on
  the merged design, its first attempt missed the clock in Edge-switch by 9.5 ps (the 9-port
  round robin and its index encoding into the grant's queue register). The second attempt (the
  egress scheduler chapter, "Timing and cycle budget": one-hot grant and per-port choices
  registered, queue index formed after the edge, DWRR pointer moved from registers one cycle
  after the grant; no added latency) meets it: ``make synth UNIT=ita_egress_scheduler
  CONFIG=edge_switch`` 93,921 cells, 12,038 um2, worst slack +283.0 ps (``i_q_nonempty`` through
  a port's request and the 9-port round robin into a hold register); ``CONFIG=lab_min`` 32,419
  cells, 4,117 um2, +483.5 ps (the same path). Before placement only; no placed run. The whole
  egress dispatcher, timed alone for the first time: ``make synth UNIT=ita_egress_dispatcher
  CONFIG=lab_min`` 78,589 cells, 14,885 um2, worst slack +196.2 ps in the core clock (a port
  FIFO's write pointer through the credit logic and the reader's port state into the scheduler's
  port round robin) and +709.3 ps in the port clocks; ``CONFIG=edge_switch`` 221,008 cells,
  38,463 um2, +63.9 ps in the core clock (the same path, with the 9-port round robin) and +614.2
  ps in the port clocks. That Edge-switch margin is small before placement: the port FIFO's
  credit is formed from its pointers in the cycle it feeds ``i_port_eligible``, in front of the
  scheduler's whole decision. Also timed alone, with no failing endpoint (Edge-switch, then
  Lab-min): ingress aggregator +108.8 ps and +98.8 ps (``make synth
  UNIT=ita_ingress_aggregator``), action resolver with its trace taps +409.0 ps and +420.5 ps
  (``UNIT=ita_action_resolver``), statistics counters +822.5 ps and +826.1 ps
  (``UNIT=ita_stats_counters``), packet editor with its edit tap +420.2 ps and +315.5 ps
  (``UNIT=ita_editor``), exact-match engine with the tracer's destination index +80.9 ps and
  +215.1 ps (``UNIT=ita_exact_match``; the same worst path as before, the ``i_learn`` input into
  the learn counters). The whole configurations, timed again at the end of this release (integration chapter, "Sign-off:
  synthesis"): Lab-min meets 625 MHz before placement with the units above and all the others
  in place, worst slack +103.0 ps (parser, a slot register of stage 0 through the unregistered
  stage 1 into stage 2), no failing endpoint, 621,432 cells (``make synth CONFIG=lab_min``);
  Edge-switch, the main configuration, also meets it before placement: worst slack +98.9 ps
  (parser, a slot register of stage 2 into stage 4), no negative slack in any clock,
  1,404,367 cells, 1,089,210.8 um2 (``make synth CONFIG=edge_switch``, on the final RTL of this
  release, after its ``.ci/run``).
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
* CI time: the aim of ten minutes on eight cores is missed, after three attempts. First: one
  jobserver for the builds and the runs (a top-level build compiles its C++ in eight groups on the
  free slots, and gets half of the slots until both top-level testbenches are built), model
  functions split at 1,000 statements (one sequential block of the top level had made a function of
  20,000 lines that took the compiler most of 20 minutes), ``-O1`` for the C++ of every testbench
  (the Lab-min testbench: 375 s of CPU to compile against 431 s with Verilator's ``-Os``,
  ``random_unicast`` 20 to 23 s against 25 s), the functional top-level tests in Lab-min only (the
  test plan's "Make targets" names them) and ``incast_7to1`` at 100 frames per port. Second: each
  unit testbench compiled as one C++ file (``ita_bufq_chain_tb``: 87 s of CPU against 122 s), and a
  run's limit counted in CPU time with four times as much wall-clock time. The ``.ci/run`` made
  after the second attempt (clean clone, 8 jobs, load average 26 to 46 on eight cores) had not ended
  after some 100 minutes; its CPU times gave the estimate of about 8,800 s of CPU for the test stage
  (builds about 4,800 s, runs about 4,000 s), so at least about 1,100 s on eight idle cores.

  Third attempt. Why every Edge-switch run is long: ``idle_latency`` (Edge-switch, seed 1, the
  testbench run alone with the command of ``dv/top/ita_top_run.sh``) lasts 167,600 core cycles:
  reset and start 221, the 16 MAC inserts of its stations through AXI4-Lite 7,700 (the exact-match
  clear sweep, 2,048 core cycles after reset, ends behind the first of them), its 24 frames 9,300,
  the drain 300, and the strict counter check at the end 150,100 (90 %). That check reads 550
  counters with five AXI4-Lite accesses each (``TBL_INDEX``, ``TBL_CMD``, ``TBL_STATUS``, two
  ``TBL_RDATA`` words): 87 control cycles per counter, about 13 of them per access the control
  unit's own latency (the control unit chapter, "Latency"), 3 to 4 the master's random valid delays
  and ready. Every Edge-switch test that reads the counters pays these 150,000 core cycles whatever
  its traffic, and the observability tests read counters, bins and watermarks several times
  (``obs_freeze``: 649 s of CPU). The testbench runs about 3,000 core cycles per second of CPU
  (Edge-switch). A profile of that run before the changes below (``perf record``, CPU-clock samples)
  puts 45 % of the time in the design's clocked logic, about 35 % in work the simulator does at
  every time step (evaluating the triggers 16 %, copying the values the concurrent assertions sample
  15 %, the assertion-control calls of its run-time library 4 %), 8 % in the testbench classes and 3
  % in copies of the synchronous FIFOs' shadow queues; the eight MAC clocks have eight phases, so
  that about ten of the 14 time steps of a core cycle are MAC-clock edges (not changed: the phases
  are stimulus). The clear sweeps after reset are short against this (exact match 2,048 core cycles
  in Edge-switch; the prefix-match levels sweep their largest memory) and stay as specified.
  Changes, each measured on this machine under load (CPU seconds of runs made side by side): the
  FIFO assertions read the shadow queue's size and head from two registers (``idle_latency`` 58.7 s
  against 54.7 s); Verilator's run-time library of the top-level testbench compiled with ``-O2``
  (56.7 s against 54.9 s); unit testbench loops whose unrolled body would pass 1,000 statements kept
  as loops (``ita_exact_match_tb`` in Edge-switch: 16.3 MB of C++ against 4.6 MB, 83 s of compiler
  CPU against 34 s, runs of seeds 1 and 2 in 1.9 and 2.2 s against 1.6 and 2.7 s); the C++ of every
  testbench through ccache, which ``.ci/run`` installs, in ``/var/tmp/ita_ccache`` shared by every
  clone on the machine (six common-cell builds: 31 s of CPU, 3 s the second time; a clean clone
  gains only on a machine that has built the same testbenches before); one top-level build at a time
  (memory), started before any run. Measured and not taken: ``-O2`` for the top-level C++
  (Edge-switch in two groups: 295 s of compiler CPU against 462 s, ``idle_latency`` 59.8 s against
  55.4 s, one pair of runs, about the spread between two pairs, for 167 s more of compiler CPU at
  the head of the longest chain); ``-O0`` for a unit testbench (``ita_exact_match_tb``: 41 s of
  compiler CPU against 83 s, each run 17 s against 2 s). Not tried: ``--threads`` (the stage is
  bound by its sum of CPU time, not by its longest chain); ``--x-assign fast`` (Verilator's default
  already). Not done: the common-cell parameter sets in fewer builds (54 builds of about 7 s of CPU
  each from a cold cache, about half a second each from a warm one); a register access of the
  control unit in fewer control cycles, or a counter read in fewer accesses (a specification matter:
  the counter check is what makes the Edge-switch runs long); the two ``ita_sched_tb`` builds (318 s
  and 246 s of CPU with the unroll limit, 441 s and 361 s in the clean-clone run below; 9.8 MB of
  C++ against 11.6 MB): its cycle task is inlined into each caller's initial-block coroutine (up to
  21,700 lines, which a coroutine cannot be split into), and Verilator takes no module task that
  uses module variables out of line; the bench's cycle in a class would shrink them.

  Runs of this attempt, in CPU seconds on the loaded machine (load about 22 on eight cores): ``make
  test`` in a work tree (4 jobs, 80 minutes of wall time) ended with 241 runs passed, 3 known fails
  and none failed; builds 1,672 s (some unit builds taken from the cache of a second run beside it,
  whose cold figures are counted below), runs 5,364 s, longest chain 1,630 s (``top_edge``, then
  ``obs_hist``). Its 21 Edge-switch runs took 3,563 s, the four observability tests 2,111 s of them
  (``obs_hist`` 754 s, ``obs_freeze`` 649 s, ``obs_counters`` 432 s, ``obs_capture`` 276 s); the 18
  that also ended in the clean-clone ``.ci/run`` below took 1,729 s against 1,814 s there. The 42
  Lab-min runs took 1,626 s, all passing but the known fail (``multicast`` seed 1), the 13 that
  failed in the clean-clone run included; the 29 that ended there took 1,004 s against 1,160 s. Unit
  and script runs: 175 s. Builds from a cold cache: top-level 325 s (Edge-switch) and 359 s
  (Lab-min) in four groups; the 30 unit builds 1,799 s against 2,510 s there (``ita_sched_tb`` 318
  and 246 s against 441 and 361 s, ``ita_exact_match_tb`` 39 to 47 s against 68 to 76 s,
  ``ita_bufq_chain_tb`` 41 to 67 s against 50 to 83 s, ``ita_em_fill_tb`` 25 to 28 s against 40 to
  42 s, ``ita_ctrl_tb`` 42 and 44 s against 56 and 57 s, ``ita_lpm_tb`` 96 to 128 s against 119 to
  123 s); the 54 common-cell builds 277 s against 383 s. From a warm cache a unit build takes 6 to 7
  s (Verilator and the link) and a top-level build about 40 s (Lab-min: 39 s against 359 s, the
  binary then passing ``counters``). The ``.ci/run`` of a clean clone of the release before this
  attempt, started beside it (8 jobs): test stage 5,871 s of wall time, 225 runs passed, 3 known
  fails, and 16 failed with no output and no CPU time after seconds (processes ended from outside on
  the shared machine: ``obs_hist``, ``obs_freeze`` and ``obs_counters`` in Edge-switch and 13
  Lab-min runs, all passing above); builds 3,460 s of CPU (top-level 556 s in eight groups, the 30
  unit builds 2,510 s, the 54 common-cell builds 383 s), runs 3,234 s without those 16. Estimate for
  eight idle cores, at this machine's loaded rates: about 8,100 s of CPU for the test stage from a
  cold cache (runs 5,364 s, builds about 2,760 s), so not less than about 1,020 s on eight cores;
  from a warm cache (unchanged testbenches, the same machine) about 6,000 s, not less than about 750
  s. The CPU time of one run grows with the load (``idle_latency``: 93 s in the run before, under a
  load of 26 to 46, and 55 to 60 s in this attempt's measurements, under about 22), so an idle
  machine needs less; an eight-core ``.ci/run`` on an idle machine was not made, and ten minutes
  were not measured. The largest share left is the Edge-switch observability tests (2,100 s of the
  5,400 s of runs), whose table reads through the control unit take their cycles.

  Measured at the end of the third attempt: ``.ci/run`` of a clean clone of this release, eight
  jobs, with an empty compiler cache (``/var/tmp/ita_ccache`` removed first) on a machine
  running nothing else, passed in 1,151 s (setup 14 s, test 1,137 s: 255 passed, 0 failed, 2
  known fails; lint 119 s, elab 112 s and formal 6 s beside it): 91 builds 2,393 s (2,712 s of
  CPU, the longest ``ita_sched_tb`` 267 s), 257 runs 5,316 s (5,287 s of CPU, the longest
  ``obs_hist`` in Edge-switch 711 s), longest chain 855 s (the Edge-switch build 144 s, then
  ``obs_hist``). The aim of 600 s is missed by 551 s; the best time is this 1,151 s.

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
* The waveform window (``WAVES=1``, integration chapter, "Simulation runs"): ``make test
  WAVES=1`` was run in Lab-min only (``random_unicast``); in Edge-switch only the test ``sim``
  was run on the tracing build. ``make test WAVES=1`` builds the tracing testbench anew at
  every call (the suite's build directory is made anew); ``make sim WAVES=1`` keeps its own.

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
* ``make mutants`` passes (28 killed, 2 waived survivors, test plan, Mutants); each mutant ran
  on the first seed of its test only. The learning and multicast checks added for the table
  ran in Lab-min only (seed 1), not in Edge-switch.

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
  serves the buffer, queue, parser, control and statistics benches only; their resets and
  stall watchdogs stay in each bench, and the other unit benches (common cells, ingress,
  exact match, prefix match, scheduler, buffer reference count and chain) keep their own
  harness.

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
  egress word on an idle switch, measures 66.4 core cycles (seed 1, in the clean-clone ``.ci/run``
  of this release; 65.7 on earlier builds), the limit is 40. The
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
  chapter, "Timing"); the whole egress dispatcher, timed alone, meets it too (625 MHz item
  above); both configurations as a whole, editor included, meet 625 MHz before placement
  (integration chapter, "Sign-off: synthesis"); nothing was placed.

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
  target 1, queue shapers 10 Mb/s to 25 Gb/s and port shapers 2, 10 and 20 Gb/s; the same
  figures again with the scheduler's second timing attempt). They were
  measured with the build and run commands of ``dv/perf/run_perf.sh``; the whole of
  ``make perf`` was not run.
* ``sched_top_perf`` (Edge-switch, ``make perf``, ``dwrr_share_max_error_pct_top``, target 2):
  its first run (seed 1, ``dv/top/ita_top_run.sh`` on the Edge-switch testbench of the
  scheduler's branch before the last merges, the scheduler's RTL unchanged since) measured a
  largest byte-share error of 0.345 % (weight 8; 0.024 % to 0.097 % for weights 16 to 127) and
  failed, because its 5,000 frames per source port put 18,724 frames through the DWRR queues
  against the requirements' 20,000. The test now sends 5,600 frames per source port; run
  again (seed 1, ``dv/top/ita_top_run.sh`` on the Edge-switch testbench built with the
  scheduler's second timing attempt, the commands of ``make perf``) it passes: 20,821 DWRR
  frames, ``dwrr_share_max_error_pct_top`` 0.130 % (target 2; weights 8 to 127, 0.001 % to
  0.130 %), ``shaper_rate_max_error_pct_top`` 0.054 %, no frame below the group, 0 idle
  cycles with an unshaped queue backlogged. The whole of ``make perf`` was not run.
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
  so these intervals are short (52 intervals, about 17 frames each, in seed 1 with the
  scheduler's second timing attempt; 62 and 41.9 % before it) and the byte
  shares taken over them are far from the weights (``dwrr_share_error_pct_lab_min`` 27.6 %,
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
    admission registers; the Edge-switch margin is thin. With the admission trace tap:
    +35.6 ps (184,430 cells) and +108.7 ps (46,457 cells), the same path. The info RAM has no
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
  one-cycle decision (``i_q_nonempty`` through the port requests and the 9-port round robin
  into the grant, hold and gap registers) meets 625 MHz at Edge-switch before placement with
  +283.0 ps since its second attempt (``make synth UNIT=ita_egress_scheduler
  CONFIG=edge_switch``; the first missed by 9.5 ps); no placed run exists, and the queue
  index is now encoded after the grant register, in the queue manager's cycle (a few gates in
  front of its dequeue selects, within the input delay it was timed with; the queue manager
  was not timed again with it). A
  port is held from its grant until its frame's charge is written (5 cycles at
  ``DEQ_LATENCY = 2``). With quanta smaller than a frame, a DWRR group whose candidates are
  all in debt spends up to ``ceil(C_MAX / Q_min)`` cycles replenishing (28 at weight 1 and the
  reset unit of 64 bytes) before it is served again; the SP group is served meanwhile. The
  deficit bound ``deficit < Q`` holds only while weights and the quantum shift are unchanged
  (a lowered weight leaves a deficit above its new quantum until it is spent); the assertion
  checks the bound of the largest quantum.

Verification gaps
-----------------

* No unit testbench for the action resolver or the egress dispatcher (the ingress aggregator
  has ``ita_ingress_tb``): they are tested through the top-level tests (and, for the control
  unit, ``ita_ctrl_tb``).
* The statistics counters' unit testbench (``ita_stats_tb``) does not cover: a carry of a frame
  counter past 2^32; a source presenting an event in every cycle for longer than the
  table-access timeout (a live read of its bank waits that long, as the statistics chapter
  says); events naming a port or queue that does not exist (an RTL assertion, never driven);
  the counter freeze (gated in the observability unit, outside the bench: ``obs_freeze``); a
  ``HIST_CFG`` change while dequeues are being binned (the bench changes it between
  dequeues only); a table request in the cycle of the previous response (the observability
  table port's assertion forbids it; the bench leaves one cycle). A live read is checked
  against every value its rows took between its request and its response, exactly only when
  they took one value (70 to 90 % of the live reads of a run).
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
* After a table-access timeout the control unit sends no table request until the timed-out
  request's late answer has arrived (control unit chapter, "One request outstanding"). An
  owner that never answered a request (a fault: the interfaces chapter has every owner answer
  once) would therefore make every later access on the table bus end in its own timeout until
  a core reset; software has no other way to clear the outstanding request.
* Late answers at the top level come from the next-hop table only (``tbl_timeout``,
  ``tbl_timeout_owner``, Lab-min in ``make test``, seed 1; both also pass in Edge-switch, seed
  1, run alone with ``dv/top/ita_top_run.sh``); that the other owners never see a second request
  after a timeout rests on the control unit's engine, checked by ``ita_ctrl_tb`` (its table
  responder fails a request while another is unanswered) and by the engine's assertion
  ``a_one_outstanding``.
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
* ``ita_queue_state`` of the driver is run by no test (the DPI-C glue has no call for it);
  ``ita_mac_insert_action`` runs in ``mcast_driver`` (Lab-min, seed 1, passing on this
  release's driver).
* The driver takes every table entry layout it uses from the generated header
  (``ITA_TABLES__*``); the index layouts (counter, scheduler, watermark, histogram, capture and
  trace indices) are still written in the driver from their chapters, since the register
  description holds entry layouts only. ``ita_capture_read`` and ``ita_trace_decode`` are
  called by no test (the DPI-C glue has no call for them; the observability tests read
  captures and traces through the testbench's own register helpers). Their new code was
  compared with the code it replaces by a throwaway harness outside the repository (random
  arguments and read data through a stub bus: the same register accesses and results), not
  by a test.
* ``parser_corpus_check`` fails where its Python has no scapy (a check that cannot run fails);
  ``.ci/run`` installs scapy 2.8.0, the version the committed corpus was generated with.
* ``ita_ctrl_tb``: the table responder serves ``TBL_MAC`` and ``TBL_COUNTER`` and leaves one
  table silent; values the register reference leaves open (``TBL_STATUS`` while busy, read
  data after an error) are not checked; no control-clock reset during an access.
  The capture trigger's freeze input is driven only in the ``counter freeze`` phase (one to
  three core cycles at a time, or held across a whole ``FREEZE`` release write), never during a
  table access, a stopped core clock or a core reset. The learn and age status inputs keep the
  random values set at the start of a run.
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
* ``make test`` runs ``multicast`` in Lab-min only; in Edge-switch it passes seed 1, run alone
  with the scoreboard's version check of this release (``dv/top/ita_top_run.sh``: 1,448 frames,
  821 replicated into 4,566 copies, 21 packets of changed groups matched to a version, 0
  missing). ``mcast_rate`` ran on the Edge-switch design before the queue manager's last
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
  60-byte frame (MAC rewrite, TTL and checksum edit) measures 64.8 to 66.4 core cycles from its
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

* The editor and egress stages of a trace are recognised by the dequeued copy's head cell and
  egress port: should a packet send two copies to one port (a mirror copy to a member port of
  its group), the first of the two to reach the editor is recorded, whichever was dequeued.
* A trace of the capture trigger frame records no exact-match or prefix-match stage, and no
  admission stage when the admission came before the trigger (the trigger is decided after the
  decision).
* A trace of the capture trigger frame whose stored record passed before the trigger
  recognises its dequeue by queue, ingress port and frame length only; another frame with the
  same three dequeued first is taken for it.
* A snapshot's histogram bins and its queue dequeue counters are not of the same dequeues:
  with the go in cycle ``g`` the bins hold the dequeue responses before ``g - 2`` (three
  binning stages) and the dequeue counters the statistics events before ``g``, which the queue
  manager presents one cycle after the dequeue response, so the responses before ``g - 1``. A
  response in cycle ``g - 2`` is in the counters and not in the bins: the sum of a queue's
  snapshot bins can be one copy short of its snapshot dequeue count (found by reasoning; the
  observability chapter now states the bins' snapshot point; no test compares the two).
* The histogram's binning stages take ``HIST_CFG.base`` one cycle after the dequeue response
  and ``shift`` two cycles after it: a dequeue in the cycle two before a change of
  ``HIST_CFG`` is binned with the old base and the new shift (found by reasoning; not tested).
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
  ``o_reg_rdata``), 122,200 cells at Lab-min and 191,433 at Edge-switch. With the tracer's
  count of refused copies (``make synth UNIT=ita_observe``): +258.3 ps on the same path in
  both, 122,390 cells at Lab-min and 191,460 at Edge-switch. The units that gained a trace tap
  were timed again alone: the queue manager (admission tap), the one with the thinnest margin,
  meets 625 MHz at Edge-switch with +35.6 ps (``make synth UNIT=ita_queue_manager
  CONFIG=edge_switch``, 184,430 cells, the decision input into the admission's occupancy
  registers; Lab-min +108.7 ps, ``CONFIG=lab_min``); the action resolver (exact-match and
  prefix-match taps), the packet editor (edit tap) and the exact-match engine (destination
  index) meet it in both configurations (``make synth UNIT=ita_action_resolver``,
  ``UNIT=ita_editor``, ``UNIT=ita_exact_match``; figures in the 625 MHz item of "Missed targets
  and failing tests").

Observability verification
--------------------------

* Not exercised by a test: trace verdict 3 with ``abort_reason`` ``DROP_RX_ERROR`` (not
  reachable from the chapter's stimuli: a CPU injection carries no tuser error, and a capture
  trigger frame that ends with one is dropped by the resolver, verdict 2, which comes first);
  verdict 3 is reached by buffer exhaustion (``DROP_ABORT_EXHAUSTED`` and ``DROP_BUFFER_FULL``);
  a partly refused multicast trace that ends by the timeout rather than by a transmit (its
  ``refused`` then counts the refusals seen until the timeout); ``hdr_lost``; a capture trigger
  on the ``mcast`` key bit of a flood or of a routed group (``obs_capture`` sets up groups named
  by MAC entries only, and no flooding), and on the ``mirror`` bit of a mirror to the CPU port
  (its mirror port is a MAC port).
* The snapshot-busy checks of ``obs_trace`` (``TBL_ERR_BUSY`` of a ``TBL_SNAPSHOT`` read and of
  a snapshot bin of ``TBL_HIST``, SLVERR of a second ``SNAP_CTRL.go``) rely on the snapshot
  lasting longer than the two AXI4-Lite accesses after the go; in Lab-min it does (the checks
  pass), and a shorter snapshot would make them fail, not pass.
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
  With the cases added for the tracer's count of refused copies (the exhaustion cases fill the
  whole buffer), ``obs_trace`` passes in Edge-switch, seed 1, run alone, in about 11 minutes of
  wall time on the loaded machine (60 records).
  ``make perf`` was not run as a whole; its two observability figures come from ``obs_trace``
  and ``obs_counters`` at Edge-switch, run alone with the same binary.
