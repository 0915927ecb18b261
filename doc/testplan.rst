Test plan
=========

This chapter maps every feature, performance target and corner case of the requirements to
the test that checks it and the cover point that shows it was reached, with the state of each
test as last run. Status words: *passing* (the test ran and passed on the seeds given),
*failing* (it runs and fails; the reason is in the known-issues list), *exists, not run*
(written, not run on the current RTL), *not yet written*. The states below are those of single
runs of ``dv/top/ita_top_run.sh`` on seed 1 (and seed 2 where named) on the RTL of this
release; the full ``make test`` suite was not run in one pass. Coverage figures come from
``dv/sim/cov_summary.sh`` over the run's ``--coverage-user`` data; bins defined for
Edge-switch's eight ports and lanes cannot all be hit in Lab-min.

Verification environment
------------------------

The top-level environment (``dv/env``, ``dv/agents``, ``dv/model``, ``dv/top``) is a layered,
class-based SystemVerilog testbench with plain classes, explicit ``run()`` tasks and queues;
every top-level test is one class, selected by ``+TEST=<name>`` in one testbench binary per
configuration (``dv/top/ita_top_build.sh``; ``make test`` runs the lines of ``dv/tests.list``).

* Port agents (``ita_port_agent``): the ingress driver sends frames back to back or paced at
  25G wire timing (stream bytes plus 24 bytes of preamble, FCS and gap per frame, the fraction
  of a port cycle carried to the next frame, so that back-to-back frames average exactly
  ``L + 24`` byte-times), with random idle cycles between and inside frames, ``tuser`` on the
  last beat (an errored frame) or on an earlier beat (which the block must ignore); the ingress
  monitor hands every transferred frame to the model; the egress sink drives random ``tready``
  and pause intervals, and optionally takes frames at 25G wire timing (``tready`` low between
  frames for the preamble, FCS and gap, with the same carry rule); the egress
  monitor checks AXI4-Stream rules (valid held, beat stable while stalled, ``tkeep`` rules)
  and that no frame's first beat is newly offered once pause has been high for more than the
  one cycle the port's input register takes to see it, and hands frames to the scoreboard.
* CPU-port agent (``ita_cpu_agent``): injects frames behind an ``ita_inject_hdr_t`` beat; the
  trap monitor checks the ``ita_trap_hdr_t`` beat (length, reserved bits) and the scoreboard
  checks its source port, trap reason, mirror and trace bits and the timestamp steps.
* AXI4-Lite agent (``ita_axil_master``, ``ita_regs``): independent random delays on AW and W,
  random ``bready``/``rready``; checks the slave's side of the protocol. A valid is never
  withdrawn before its ready; an access not answered in time is an error while the handshake
  stays legal. ``pipelined`` issues a sequence of reads and writes with several in flight
  (``ita_axil_seq`` holds each access's expected answer); the end-of-test counter check of the
  environment reads through it: the snapshot window after a snapshot, else ``FAST_RDATA``
  rows (``+indirect_counters``, set for ``counters`` only, keeps one ``TBL_CMD`` read per
  counter). In Edge-switch the check reads its 550 counters in 2,124 control cycles (window)
  or 4,818 (live rows, ``snapshot_live``), about 6,800 and 15,400 core cycles: 9 % of a
  ``random_unicast`` run (it ends at about 74,000 core cycles, seeds 1 and 2). The indirect
  path takes 87 control cycles per counter, about 150,000 core cycles for the same check,
  twice the rest of such a run.
* Sequences (``ita_traffic_seq``, ``ita_hdr_stack``): constrained-random header stacks
  (Ethernet, 0-2 VLAN tags with either TPID, 0-2 MPLS labels, IPv4 with options or IPv6 with
  0-2 extension headers, TCP/UDP/other, fragments) and malformed variants (truncation, wrong
  IP version, IHL below 5, inconsistent IP length, a third tag, label or extension header,
  headers past the parse depth, bad TCP data offset or UDP length); destinations drawn from
  known stations, unknown addresses, CPU stations and the ingress port itself; runts,
  oversize frames and invalid source addresses. ``randomize()`` is used for a few header
  objects only; bulk traffic draws the same distribution with ``$urandom`` (simulator speed).
* Reference model (``ita_switch_model``): one transaction-level model of the pipeline: the
  aggregator's length drops, the parser (``ita_parse_model``), the MAC table
  (``ita_mac_table_model``, kept in step with every table write the test makes), the resolver's
  priority rules (``ita_resolver_model``), the join's drop-reason order, the queue of every
  frame and the counters it implies (``ita_counter_model``).
* Scoreboard (``ita_scoreboard``): byte-for-byte comparison, in order per (egress port,
  ingress port, queue). A frame passed over is *missing* and must be explained by the block's
  timing-dependent drop counters (ingress overflow, buffer full, abort on exhaustion,
  admission); strict tests allow no missing frame.
* Coverage (``ita_coverage``, read from the ``--coverage-user`` data, since the covergroup API
  returns 0 in this simulator): ``cg_stack`` (VLAN, MPLS, L3, extension headers, L4, malformed
  cause, size, port and their crosses), ``cg_fate`` (drop and trap reasons, delivered),
  ``cg_egress`` (back-pressure and pause per port), ``cg_bus`` (start lane and shared words at
  the parser's input).
* Probes (``dv/top/ita_tb_binds.sv``): passive monitors bound to the unit ports that the
  interfaces chapter names: the parser's bus input and result output, the exact-match request
  and the resolver's decision output, for rates and latencies in core cycles.

The unit testbenches are one per unit under ``dv/<unit>``. The buffer, queue, parser and
control benches share the unit-bench package ``ita_ub_pkg`` (``dv/common``): the verdict line
that ``dv/run_tests.sh`` reads (``PASS <name>`` / ``FAIL <name>: <reason>`` with the exit
code), the error count, the seed (``+SEED=<n>``, else ``+verilator+seed+<n>``) and the
simulation time limit, a cycle watchdog (``ita_ub::cycle_limit``, used by the control bench)
and the clock generator ``ita_ub_clock``; their resets and their stall watchdogs are their
own. The control bench is class-based like the top-level
environment (interface, AXI4-Lite driver, register model, table responder, one class per
phase).

Features and targets
--------------------

Figures named here are printed as ``FIGURE`` lines by the tests and collected by ``make perf``.

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Requirement
     - Test (``+TEST=``)
     - Cover point / figure
     - Status
   * - Unicast path end to end: random traffic with egress back-pressure and pause, tuser
       errors (last beat and earlier beats), runts, oversize, malformed stacks, unknown, CPU and
       same-port destinations, CPU injections, reset under traffic
     - ``random_unicast`` (Edge-switch, Lab-min; seeds 1, 2)
     - ``cg_stack``, ``cg_fate``, ``cg_egress``; every frame and counter against the model
     - passing (Edge-switch and Lab-min, seeds 1 and 2)
   * - Packet start on any lane, shared words
     - ``random_unicast``, ``line_rate``, ``sim``
     - ``cg_bus.cp_lane``, ``cg_bus.x_lane_shared``
     - reached: Edge-switch all 8 start lanes, 8 of 16 lane/shared pairs (a packet starting
       at lane 0 cannot share its word with the previous tail); Lab-min both lanes
   * - Full header stack, malformed and fragmented frames (decisions through the model)
     - ``random_unicast``, ``sim``, ``counters``
     - ``cg_stack.x_l2_l3`` (27/27), ``cg_stack.cp_mal`` (8/8), ``cg_stack.x_ext_l4`` (9/9)
     - passing (``sim`` both configurations, ``counters`` both)
   * - Line rate: back-to-back 64-byte frames on all 8 ports, uniform unicast, zero drops over
       20,000 packets
     - ``line_rate`` (Edge-switch)
     - ``line_rate_64b_packets`` 20000, ``line_rate_64b_drops`` 0
     - passing (seed 1: 20,000 packets in 42,400 core cycles at exact 25G wire pacing, 84
       byte-times per frame on average; strict counters)
   * - Line rate with shared words: eight ports at 25G wire timing, random lengths 60 to 200
       bytes, 20,000 packets, zero drops
     - ``line_rate_mixed`` (Edge-switch)
     - ``line_rate_mixed_small_drops``
     - passing (seed 1: 0 drops, 20,000 packets in 78,000 core cycles, exact wire pacing,
       strict counters)
   * - Parser on shared words at every lane (a backlog of the corpus frames of 60 to 128 bytes):
       no hold beyond the requirements' same-type rule, one word per cycle
     - ``ita_parser_tb.perf`` (unit, Edge-switch)
     - ``parser_holds_without_same_type_collision``, ``parser_accept_per_cycle_shared_words``
     - passing (seed 1: 0 hold cycles, 1.000 words per cycle; 754 shared words, 77 of them
       same-type)
   * - Same-type header collision in one word while egress applies back-pressure (directed)
     - ``ita_parser_tb.edge`` (unit): 60-byte frames in the last lane, every shared word
       carrying Ethernet bytes of both packets, 50 % pass-through and 30 % result
       back-pressure
     - every result against scapy, every word in order
     - passing (seeds 1, 2)
   * - Ingress: frames of 59, 60, 1522, 1523 bytes, tuser errors, tkeep violations, full
       descriptor and data FIFOs, a storm of one-beat runts, a port reset in the middle of a
       frame, a core reset alone, shared words at line rate at every lane
     - ``ita_ingress_tb`` (unit, Edge-switch and Lab-min, seeds 1, 2)
     - every packet byte for byte with tags and error marks; drops per port and reason
     - passing
   * - Parser and lookups accept one packet per core cycle (bound probes)
     - ``burst_accept`` (Edge-switch)
     - ``parser_accept_per_cycle``, ``parser_cycles_per_packet``, ``lookup_accept_per_cycle``
     - passing (seed 1: 1.000 packets per cycle at the parser and at the exact-match engine)
   * - Full-stack parse latency at most 10 core cycles
     - ``idle_latency`` (Edge-switch)
     - ``parse_latency_full_stack_cycles``
     - figure passes: at most 8 cycles from the sop word on the idle switch (7 from the last
       parse word for every stack, asserted by ``ita_parser_checker``)
   * - Idle switch: at most 40 core cycles from the last ingress word to the first egress word
     - ``idle_latency`` (Edge-switch)
     - ``idle_latency_cycles``
     - failing: 40.8 cycles (known issue)
   * - Registers: every register's address, reset value and access type from the table
       generated from the register description; byte strobes; SLVERR with zero data on every
       unmapped word address of 0x0000-0x0FFF and a sample above
     - ``registers`` (Edge-switch, Lab-min)
     - every entry of ``dv/tests/cases/ita_reg_table.svh``
     - passing (both configurations, seed 1)
   * - Counters equal the model's counts: port, queue and drop-reason counters, snapshot and
       snapshot with clear, miss policies, disabled port, invalid injections
     - ``counters`` (Edge-switch, Lab-min)
     - ``cg_fate.cp_drop``
     - passing (both configurations, seed 1)
   * - MAC table fill via the control unit
     - ``mac_fill`` (Lab-min)
     - ``mac_table_fill_at_first_insert_failure_pct`` (target 90 %)
     - passing (100 % at seeds 1 and 2; at seed 2 the sampled key was found at another index
       than its insert answered, moved by a later insert); Edge-switch not run at the top level
       (known issue)
   * - MAC table fill at the first failed insert (unit), random and sequential keys, with
       lookups in half the cycles checked against the inserted keys; the breadth-first search
       of up to three moves
     - ``ita_em_fill_tb``, ``ita_em_fill_tb.seq`` (unit, ``dv/lookup``; Edge-switch macro
       models, Lab-min behavioural and macro)
     - ``mac_table_fill_at_first_insert_failure_pct`` (target 97 % at Edge-switch),
       ``mac_table_fill_sequential_pct`` (target 95 %); ``em_insert_cycles_max``
     - passing (``make test TESTS=ita_em_fill``, seeds 1 and 7: Edge-switch 97.3 % and
       97.2 % random, 100 % and 99.7 % sequential; Lab-min 98.5 % and 95.6 % random)
   * - Exact-match engine (unit): random lookups every cycle against the model, CPU accesses
       under lookups with read-after-write windows, CAM overflow, hit bits, learning, learn
       limit, duplicate filter, aging, reset under traffic; one MAC under several VLANs in
       every way of both sub-tables and in the CAM (an entry of one VLAN never answers a
       lookup of another)
     - ``ita_exact_match_tb`` (unit, ``dv/lookup``; Edge-switch behavioural, Lab-min
       behavioural and macro)
     - every lookup response, every table response, the learn and age counters
     - passing (``make test TESTS=^ita_exact_match_tb$``, seeds 1 and 2, both configurations)
   * - Indirect access to queue state, queue pointers and descriptors while traffic runs;
       stop-and-flush per queue
     - ``queue_tables`` (Edge-switch, Lab-min)
     - stopped queues' packets, bytes and cells and a walk of the busiest queue (pointer view,
       link words, per-packet information) against the model; a pointer and a link write
       that swap two queued packets (the scoreboard checks the new order); flushes with the
       model's count, ``IRQ_RAW.queue_flush``; reads under traffic; counters with
       ``DROP_QUEUE_FLUSH``
     - passing (seed 1; Edge-switch: 37 frames to the stopped port, the busiest queue of 7
       entries walked and swapped, 30 entries flushed, 550 counters against the model;
       Lab-min: 23 frames, 12 entries walked and swapped, 11 flushed, 214 counters)
   * - Stop-and-flush of a deep queue under traffic: the free walker's done queue bounded
       (releases take slots of the release job queue by credit)
     - ``flush_deep_queue`` (Edge-switch); ``ita_buffer_rel_jobs`` (``make formal``, 8 and 3
       slots); ``ita_buffer_refcount_tb`` (release credits played by the bench)
     - three rounds: queue 0 of port 1 stopped and filled with 670 frames of 1,500 bytes (the
       buffer holds at most 682; the requirement's 2,000 are reached over the three rounds),
       flushed while the other ports exchange random traffic; released count equal to the
       model's, queue empty; counters with ``DROP_QUEUE_FLUSH``; after the drain
       ``FREE_CELLS`` all cells, ``ADM_USED_CELLS`` and ``ADM_TRAP_CELLS`` 0, every copy
       descriptor free (bound probe). Proof: entries plus reservations within the slots, no
       push while full; the done queue's occupancy asserted against ``(NA + 2) * 24``
     - passing (seed 1, 2,010 frames flushed, 550 counters against the model). Seen failing
       first on the design before the release job queue: ``a_done_queue_room`` (done queue
       overflow) fired at 97.1 us, in the first round's flush. The proof fails (BMC
       counterexample) with the credit's compare planted as ``<=`` in a copy
   * - Counter snapshots under line-rate traffic: miss drops of every port on one counter row
       in cycles close together across the snapshot point; ``SNAP_CTRL.go`` while a snapshot
       runs (SLVERR, no second start) and a ``TBL_SNAPSHOT`` read while it is copied
       (``TBL_ERR_BUSY``); snapshot counters read under traffic
     - ``snapshot_live`` (Edge-switch, Lab-min)
     - at every snapshot the miss-drop, port receive and transmit and port 0's queue enqueue
       counters equal the statistics events before the snapshot point (the cycle of the
       accepted go, from the bound probe); at least one snapshot point with miss-drop updates
       in the two cycles on each side; every counter against the model at the end
     - passing in Lab-min (seed 1: 16 snapshots under traffic, every checked counter equal to
       the events before its snapshot point; 11 with miss-drop updates in the four cycles on
       each side, none in the two adjacent cycles, since a 60-byte frame takes four words of
       the 128-bit bus; 16 go and 16 snapshot reads refused while busy; 214 counters against
       the model, live and snapshot); passing in Edge-switch (seed 1: 16 snapshots, 3 with
       updates on both sides, 1 with updates in the cycle before the snapshot point and in
       its cycle; 16 go and 16 reads refused; 550 counters against the model)
   * - Indirect access to every table at line rate: a read of entry 0 of each defined table,
       undefined table and operation codes, ``TBL_PORT_CFG`` against the per-port registers
       and a write of it, MAC ``SEARCH`` of every station, ``TBL_MAC_HIT`` with its clear on
       read
     - ``table_access_live`` (Edge-switch, Lab-min)
     - ``TBL_OK`` for every table (never a timeout) with the owner latency printed;
       ``TBL_ERR_OP`` without waiting for undefined codes; ``TBL_ERR_RANGE`` past the CPU
       port; hit bits set under traffic, clear on a second read and on an entry that is never
       a source; every frame and counter against the model
     - passing (seed 1; Edge-switch at full line rate: every table ``TBL_OK`` in three rounds,
       owner latency at most 5 control cycles beyond a plain write, 550 counters against the
       model; Lab-min with 30 % of the frames to unknown destinations: at most 4 control
       cycles, 214 counters). The Edge-switch run used the test's previous revision, the same
       for Edge-switch but for the destination selection moved into the environment; after its
       traffic set-up moved into a task that ``tbl_timeout`` shares, it was run again in Lab-min
       only (seed 1, passing)
   * - Table-access timeout, late response and one request outstanding at the top level
       under line-rate traffic (the control unit chapter, "Indirect table access", "One
       request outstanding" and "Interrupts"): the testbench keeps the next-hop table's
       answer to one ``READ`` from the control unit and gives it to it 40 core cycles after
       the next access has started (``ita_tbl_late_rsp``; the design unchanged)
     - ``tbl_timeout`` (Lab-min)
     - the held ``READ``: SLVERR after at least 4,096 core cycles and before the control
       side's timeout, ``TBL_STATUS`` done with ``TBL_ERR_TIMEOUT``, zero ``TBL_RDATA`` and
       ``TBL_RESULT_INDEX``; ``IRQ_RAW``/``IRQ_STATUS`` ``tbl_timeout`` and ``o_irq`` set, and
       clear after the write of 1; no request on the table bus from the held ``READ`` to its
       late answer; the late answer (the held access's tag) reaches the control unit while the
       next ``READ`` (another entry) waits with its request held, the last tag sent still the
       held one; that request follows the late answer with the next tag and returns its own
       entry and index, with no second timeout; a ``READ`` of the timed-out entry returns
       what was written; every frame and counter against the model
     - passing (Lab-min, seed 1: the held ``READ`` answered SLVERR after 4,153 core cycles;
       its answer, kept from core cycle 9,777, seen by the control unit at 14,652 while the
       next ``READ`` waited, whose request (tag 5 after 4) followed at 14,654; 214 counters
       against the model). With the engine before the one-request rule (on a copy of the RTL,
       with a constant ``held_r`` for the testbench's probe; ``dv/top/ita_top_build.sh`` and
       ``ita_top_run.sh``, seed 1) it failed: the next request was on the bus before the late
       answer, and the next ``READ`` timed out
   * - The same with the owner held: the next-hop table's grant forced low from the held
       ``READ`` until 40 core cycles after the next access has started, so that the table
       itself answers late
     - ``tbl_timeout_owner`` (Lab-min)
     - as ``tbl_timeout``, and the next-hop table's assertion ``a_one_access`` (no request
       while it holds one)
     - passing (Lab-min, seed 1: late answer at core cycle 14,655, the next request at
       14,657). With the engine before the one-request rule (copy, seed 1) the
       table's assertion ``a_one_access`` stopped the run
   * - AXI4-Lite slave with several accesses in flight (control unit chapter, "AXI4-Lite
       slave"; the AMBA AXI4-Lite ordering rules): random sequences of 16 to 64 reads and
       writes through the pipelined master, back to back or with random valid delays and
       random ready
     - ``axil_pipelined`` (Edge-switch, Lab-min)
     - every read's data and response and every write's response against the register
       reference (ID, VERSION, CFG_PORTS, SCRATCH, PORT_VLAN, unmapped addresses, ``TBL_CMD``
       reads of ``TBL_PORT_CFG`` and ``TBL_COUNTER`` followed by writes), the last write of
       each sequence read back; at least four reads and two writes in flight at once
     - passing (seed 1; Lab-min: 1,622 accesses, at most 10 reads and 10 writes in flight,
       eight in the response queues and two in the channel FIFOs; Edge-switch: 1,552). On
       the design before this release's slave (``dv/top/ita_top_build.sh`` of a copy of the
       tree with the previous ``rtl/``, Lab-min, seed 1) it failed: every answer was right,
       but at most one read and one write were in flight
   * - Control-clock reset in the middle of accesses, and accesses in a core reset (control
       unit chapter, "Timeouts and resets"): 60 pipelined sequences, each cut by a control
       reset of four to six control cycles at a random point while the core side holds or
       produces answers (register reads, ``TBL_CMD`` reads of ``TBL_COUNTER``), then a
       sequence of its own
     - ``ctrl_reset_midaccess`` (Edge-switch, Lab-min)
     - after each reset every access gets its own answer (ID and CFG_PORTS values, SCRATCH as
       written before the reset, SLVERR and zero for an unmapped address, OKAY for SCRATCH
       and ``TBL_CMD`` writes); a read and a ``TBL_CMD`` write in a core reset answer SLVERR
       within 128 control cycles
     - passing (seed 1): Lab-min and Edge-switch, 60 control resets, no wrong answer after
       them; two accesses in a core reset answered in 9 (Lab-min) and 11 (Edge-switch)
       control cycles. On the design before the fix (a copy of the tree with the previous
       ``rtl/``, Lab-min, seed 1) it failed with 110 wrong answers after the resets (from
       round 50: each read took the answer of the access before it, a read of ``CFG_PORTS``
       the old ``SCRATCH`` value), a write never answered, and the two accesses in the core
       reset took 16,398 control cycles (two control-side timeouts). The test first also
       found that a transfer started right after the release was lost in the slave's FIFOs
       still held in reset (fixed: readies low until the slave's reset has ended), and that
       the ``TBL_CMD`` go flag of an access abandoned at the reset survived it (assertion
       ``a_go_one_step``; fixed)
   * - Fast counter reads through the driver (register reference, "Table access, fast path"
       and "Snapshot window"; ``ita_counter_read_fast`` with reads in flight through the
       DPI-C glue's ``read_many``) and the figure ``counter_read_ctrl_cycles_per_counter``
     - ``counter_read`` (Edge-switch, Lab-min; also in ``make perf``)
     - random unicast, drained; the environment's strict counter check (snapshot window);
       the driver's snapshot and every counter of it (ports, queues, drop reasons) against
       the model; the live rows (``FAST_RDATA``) equal to the snapshot on the idle switch;
       control cycles per counter at most 12
     - passing (seed 1): Edge-switch 550 counters of the snapshot in 3,093 control cycles,
       5.62 control cycles per counter (target at most 12); Lab-min 214 counters in 1,133,
       5.29. The indirect path costs 87 control cycles per counter (five accesses of about 13
       cycles and the access's latency, one at a time). ``ita_stats_tb`` checks the row half
       of every counter read (the byte counter in bits 127:64 of a frame counter's read,
       live and snapshot); on the counter engine before the row read (copy, Lab-min,
       ``ita_stats_tb.carry``) it failed with 168 errors. On the previous design
       ``counter_read`` failed (the window answered SLVERR, 325 errors)
   * - Mixed random traffic summary (``make sim``)
     - ``sim`` (Edge-switch, Lab-min)
     - frames per port, drops by reason, throughput, latency, coverage printed
     - passing (both configurations, seed 1)
   * - Scenario runs through the software driver (``make sim SCENARIO=``), one committed
       scenario per feature area: routing (router MACs, IPv4 and IPv6 routes with default
       routes, next hops that forward with VLAN and MPLS edits, trap and drop, egress
       untagging), multicast (driver-built groups with an edited member, group MAC entries,
       per-port flooding, ingress mirroring), scheduler and admission (a DWRR group with a
       shaped queue placed under a strict-priority queue, a port shaper, global, trap, port and
       queue admission limits, back-pressure and pause), learning and aging (learning, the
       station-move trap and a learn limit, aging on), and ports and stations
     - ``scenario_routing``, ``scenario_mcast``, ``scenario_sched``, ``scenario_learn``,
       ``sim_scenario`` (Lab-min); ``scenario_check`` (each ``.cmd`` is the generator's output)
     - every set-up call through the C driver over DPI-C must succeed and the model follows
       it; a multicast group as the driver built it is read back and checked against the
       scenario's members; every frame's parse result and decision against the model;
       ``decisions.jsonl`` and ``counters.json`` read back: one record per input frame in
       order, none with a model mismatch, every counter equal to the model's (``exact``:
       routing, learning) or accounted (multicast, scheduler); learned entries and learn
       counters against the model where learning is on
     - passing (Lab-min, seed 1; the scheduler scenario with the admission limits of the
       committed file): ``scenario_routing`` 240 frames, 119 forwarded by a next hop (31 with a
       VLAN push, 50 with an MPLS push), every counter equal to the model's;
       ``scenario_mcast`` 200 frames, 120 replicated into 332 copies, 23 copies edited by a
       member's next hop; ``scenario_sched`` 240 frames, 8 admission and 2 trap-overflow drops;
       ``scenario_learn`` 160 frames, every counter equal to the model's; ``sim_scenario`` 240
       frames. Not run in Edge-switch (the scenarios name Lab-min ports and table sizes)
   * - Line rate at every frame length: stream lengths 60 to 1518 (every length from 60 to 200
       and 21 lengths above, at and just past cell boundaries), 2,000 packets each, all eight
       ports at exact 25G wire pacing, uniform unicast, strict counters
     - ``line_rate_sweep`` (Edge-switch; ``make test`` runs ``+sweep_lens=ci``: 60, 64, 65,
       66, 128, 129, 192, 193 and 1518; ``make perf`` runs ``+sweep_lens=all`` in eight
       parts)
     - ``line_rate_sweep_worst_drops`` (target 0), ``line_rate_sweep_worst_len``; per length
       the offered rate must reach 0.99 of ``40 / (L + 24)`` packets per core cycle
     - passing for the ``make test`` sample (seed 1: 0 drops at every sampled length, each
       offered at 0.996 of line rate or more); the whole sweep (``make perf``) not run
   * - Line rate at 65 bytes (the worst cell rate, 0.899 writes and reads per cycle), 20,000
       packets
     - ``line_rate_65b`` (Edge-switch)
     - ``line_rate_65b_drops`` (target 0)
     - passing (seed 1: 20,000 delivered, offered 0.4493 packets per core cycle against a
       line rate of 0.4494)
   * - 7-to-1 incast of 1500-byte frames: ports 1 to 7 at line rate into port 0, port 0 at
       line rate to ports 1 to 7, every egress MAC at 25G wire timing
     - ``incast_7to1`` (Edge-switch)
     - ``incast_7to1_congested_port_idle_cycles_while_queued`` (port-clock cycles of port 0's
       egress with the MAC ready, no beat offered and a port 0 queue non-empty, from the
       bound queue probe; target 0), ``incast_7to1_other_port_drops`` (target 0),
       ``incast_7to1_congested_port_drops`` (informative); admission: dynamic threshold with
       alpha = 1 on every queue index
     - passing (seed 1, with the redesigned buffer manager and the queue manager with
       admission: 0 idle cycles, 0 drops for other ports, 860 of 1,400 incast frames dropped
       by ``DROP_ADMISSION``); ``make test``'s sample of 100 frames per port passes too (seed
       1, ``dv/top/ita_top_run.sh`` on the testbench of a ``.ci/run``: 0 idle cycles, 0 drops
       for other ports, 260 of 700 incast frames dropped)
   * - 1-to-8 multicast at line rate
     - ``mcast_rate`` (Edge-switch), see "Multicast, flooding and mirroring"
     - ``multicast_1to8_256b_ingress_drops`` (target 0),
       ``multicast_1to8_256b_copies_per_packet`` (target 8)
     - passing (Edge-switch, seed 1, design before the queue manager's last merge: 0 drops,
       8.000 copies per packet, 32,000 copies of 4,000 frames in 224,400 core cycles)
   * - ``mcast_paused_port`` (Edge-switch): copy descriptor admission
     - 3,000 frames of 256 bytes from port 0 at 25G wire pacing to a group of every MAC port,
       port 3 paused from the start with ``ADM_DESC_PORT_LIMIT[3]`` = 300 (every other
       register at reset; more frames than the 2,048 copy descriptors). Predicted from the
       admission chapter's rule: port 3's first 300 copies admitted, every later one refused
       (``DROP_COPY_ADMISSION``); every copy to the seven other ports delivered in order, none
       of port 3 while paused; after the pause is lifted the held copies leave. Checks: each
       copy's fate against the rule, the ``DROP_COPY_ADMISSION`` counter equal to the
       predicted refusals and no other drop reason, every counter against the model,
       ``FREE_CELLS``, ``ADM_USED_CELLS`` and the free copy descriptors back at reset; the
       bound ``ita_copy_ts_check`` compares every dequeued copy's enqueue timestamp with the
       cycle of its enqueue event (at least the 21,000 copies of the running ports)
     - passing (seed 1: 300 copies held, 2,700 refused, 550 counters against the model).
       Seen failing first on the design before copy descriptor admission and per-copy
       timestamps (the test and the checker built on that design): the write of
       ``ADM_DESC_PORT_LIMIT[3]`` answered SLVERR, 956 copies to the running ports were
       missing while port 3 was paused (its copies had taken the pool), 22,104 errors in all
   * - Per-copy enqueue timestamps (queue manager chapter, "Queue entries")
     - ``ita_copy_ts_check``, bound into the queue manager in every top-level test; required
       in ``mcast_paused_port``
     - every dequeued copy's ``timestamp`` equal to the cycle of its enqueue event
       (``o_evt_enq``), counted on the checker's own time base; flushed entries taken off
       by their ``DROP_QUEUE_FLUSH`` events
     - passing in ``mcast_paused_port`` (seed 1). Seen failing first on the design before
       per-copy timestamps: ``mcast_rate`` (Edge-switch, seed 1) with 32,000 errors, every
       copy dequeued with its packet's join time (8148 for a copy enqueued at 8171)
   * - Hardware learning from traffic, errored frames not learned, station moves with and
       without the trap, static entries, the per-port learn limit, one MAC under eight VLANs in
       bucket places and CAM entries
     - ``learning`` (Edge-switch, Lab-min)
     - learned entries per port, ``LEARN_NEW``, ``LEARN_MOVES``, ``LEARN_LOST_LIMIT`` and a
       ``SEARCH`` of every model entry after each phase; every frame against the model
     - passing (Edge-switch and Lab-min, seed 1); ``learn_rx_error`` (both): known-fail until
       the parser drives ``rx_error``
   * - Aging with a short age time: silent stations deleted, talkers and static entries kept
     - ``aging`` (Edge-switch, Lab-min)
     - ``AGE_SWEEPS``, ``AGE_DELETED``, ``AGE_STATUS``; table against the model
     - passing (Edge-switch and Lab-min, seed 1; Edge-switch: 16 stations aged, 16 talkers and
       the static entries kept)
   * - Learning at line rate, learn-queue overrun with every lost learn counted and the
       ``learn_lost`` interrupt
     - ``learn_rate`` (Edge-switch)
     - ``learn_rate_mstations_per_s`` (target 50)
     - passing (seed 1, on the merged design with learns that probe in their start cycle:
       74.4 million stations per second; 9,600 new sources, 2,250 learned, 7,350 lost at the
       full queue and counted, ``learn_lost`` set)
   * - Egress scheduler (unit): strict priority, DWRR group at its level, queue, group and port
       shapers, holds and the dequeue gap; random weights, groups, levels, rates, bursts,
       overheads, quantum shift and time base; queues that empty and refill, pause intervals,
       back-pressure dips, dequeue latency 1 to 6; every decision against the eligible set of
       ``ita_sched_model``, work conservation, the tick period, ``TBL_SCHED`` read-back of
       deficits and token counts, the DWRR fairness bound of the chapter
     - ``ita_sched_tb`` (unit, ``dv/egress``; Edge-switch and Lab-min)
     - every grant checked; the corner case counted (below)
     - with the second attempt's decision cycle (registered choices, queue index encoded
       after the grant register, DWRR pointer moved from registers): ``ita_sched_tb``
       (Lab-min, seed 1), ``ita_sched_tb.cover`` (Lab-min and Edge-switch, seed 2) and
       ``ita_sched_tb.edge1`` (seed 1) pass, every grant in the legal set, reaching the corner
       case 30, 27 and 31, and 30 times (5 required); on the merged design before it, the
       same runs passed (29, 29 and 26 times for the last three)
   * - DWRR shares within 2 % of the weights over 20,000 mixed-size packets; shaper rates
     - ``ita_sched_tb`` with ``PERF=1`` (Edge-switch, ``make perf``)
     - ``dwrr_share_max_error_pct`` (target 2), ``shaper_rate_max_error_pct`` (target 1)
     - Edge-switch seed 1 on the merged design (the build and run of ``make perf``):
       ``dwrr_share_max_error_pct`` 0.607 (PASS), ``shaper_rate_max_error_pct`` 0.106 (PASS);
       the same two figures with the scheduler's second timing attempt
   * - Mixed-size traffic into one port's queues with mixed groups and weights (top level):
       frames of 60 to 1522 bytes from every other port into port 0, the queue from the PCP;
       the scheduler set up through the driver's ``ita_sched_*`` calls over DPI-C (each result
       read back and checked against the chapter); top queue strict priority above the DWRR
       group and shaped (2 Gb/s), queues below the group's level strict priority below it,
       port shaper (20 Gb/s) enabled under traffic; dequeues seen at the queue manager's
       interface by a bound probe
     - ``sched_top`` (Lab-min, ``make test``); ``sched_top_perf`` (Edge-switch, ``make perf``)
     - the chapter's DWRR fairness bound in every interval with all DWRR queues backlogged;
       frames below the group at most the replenish rounds of the interval; top-queue and
       port wire bytes within the chapter's shaper bound; no idle egress cycle while an
       unshaped queue is backlogged (port unshaped); every frame against the scoreboard and
       the counters; ``dwrr_share_max_error_pct_top`` (target 2, Edge-switch)
     - ``sched_top`` Lab-min seed 1 passes with the scheduler's second timing attempt (1,194
       frames out of port 0, 52 backlogged intervals, no frame below the group in any, top-queue
       shaper 0.31 % off its rate, 0 idle cycles; before it: 1,199 frames, 62 intervals,
       0.69 %); its share figure (27.6 %, informative; 41.9 % before) is taken over intervals of
       about 17 frames, see the known issues; ``sched_top_perf`` (seed 1): its first run
       measured 0.345 % and failed on 18,724 DWRR frames of the 20,000 asked (5,000 frames per
       port, now 5,600); with 5,600 frames per port and the scheduler's second timing attempt it
       passes: ``dwrr_share_max_error_pct_top`` 0.130 % (target 2) over 20,821 DWRR frames,
       ``shaper_rate_max_error_pct_top`` 0.054 %, 24,222 frames out of port 0, 0 idle cycles.
       ``sched_top`` stays Lab-min only: in Edge-switch the same class with every check runs as
       ``sched_top_perf`` (5,600 frames per source port), and a shorter Edge-switch copy in
       ``make test`` would add a long Edge-switch run for no check that ``sched_top_perf`` lacks
   * - Prefix match (unit): route sets of every length mix (realistic, nested, /0 with host
       lengths, every length) at random sizes up to the configured count, the realistic mix at
       the full count; the clustered sets (consecutive /24s from 10.0.0.0; /32 host routes four
       per /24, one in each quarter, the /24s consecutive from 10.1.0.0; random /64s in one
       /48; Lab-min also the other family's sets) at the configured count with a lookup in
       every other cycle, every insert accepted; the sequencer's worst cases (at every level
       the shortest internal prefix of a node on a host-route pair's path, inserted and
       deleted; and two prefixes of relative length 1 alone on a new path, one pushing the
       other down to that level, and their deletes); random and targeted lookups at one per cycle
       and during inserts and deletes, each equal to the plain longest-prefix model for the set
       before or after the update in progress; table-access statuses and result counts; every
       access answered within the control unit's table timeout (4,096 cycles; a later answer
       is an error); deletes of every route (reclamation) and refill; reset under lookups;
       node merge: each family filled to its configured count, 90 % deleted and filled to the
       count again, and chains of host-route pairs up to the deepest levels' node count, one
       more refused, one route of each pair deleted and as many chains again
     - ``ita_lpm_tb`` (unit, ``dv/lookup``; Lab-min behavioural and macro seeds 1 to 3,
       Edge-switch seed 2)
     - lookups checked, hits, lookups in an update's window whose two sets differ, longest
       INSERT or DELETE and accesses past the timeout (printed)
     - known-fail in both configurations (capacity of the clustered sets). Seen failing first
       on the engine of the previous release (Lab-min, seeds 1 to 3, single runs of the
       behavioural build): host routes refused at 8 or 9 of 32, clustered IPv4 /32s at 25 of
       32 (seed 1), seven IPv6 inserts per seed answered after 5,299 to 6,280 cycles (past the
       4,096-cycle timeout). On this release's engine (same runs): host routes refused at 8
       or 9 of 32 (the remaining miss; in ``make test`` also the random /32s in one /16 at 23
       of 32 in the macro build, seed 1), every access within the timeout, longest INSERT or
       DELETE 809 to 813 cycles. Seed 1 runs again (its clear-sweep assertion was fixed
       earlier; ``ita_lpm_tb.init`` ran the same build and seed and is folded into it)
   * - Prefix-match figures: one lookup per cycle, capacity for the realistic mix and for
       clustered sets, update time
     - ``ita_lpm_tb`` with ``PERF=1`` (Edge-switch, ``make perf``: seeds 1 to 4, each figure the
       worst seed's); each set inserted up to twice the configured count with a lookup in
       every other cycle, emptied by deletes after its first ``TBL_ERR_FULL``
     - ``lpm_lookup_accept_per_cycle`` (target 1.0),
       ``lpm_v4_prefixes_at_first_insert_failure`` (target 4096),
       ``lpm_v6_prefixes_at_first_insert_failure`` (target 1024),
       ``lpm_v4_sequential_24_at_first_insert_failure`` (target 4096),
       ``lpm_v4_host_routes_at_first_insert_failure`` (target 4096),
       ``lpm_v6_clustered_64_at_first_insert_failure`` (target 1024),
       ``lpm_update_max_cycles`` (target at most 1024: the longest INSERT or DELETE of all the
       runs, request to response)
     - On the engine of the previous release (single runs of the PERF build, seeds 1 to 4):
       accept 1.000 (PASS), IPv4 realistic 4,769 to 4,933 (PASS), IPv6 realistic 1,532 to
       1,547 (PASS), consecutive /24s 985 to 1,001 (FAIL), host routes 61 to 65 (FAIL), /64s in
       one /48 61 to 75 (FAIL), longest update 3,729 to 3,758 cycles (FAIL; an IPv6 /64 insert
       pushing a leaf down through every level). This release (same runs): accept 1.000
       (PASS), IPv4 realistic 4,785 to 4,907 (PASS), IPv6 realistic 1,467 to 1,630 (PASS),
       consecutive /24s 989 to 997 (FAIL), host routes 62 to 65 (FAIL), /64s in one /48 64 to
       91 (FAIL), longest update 842 to 852 cycles (PASS; the directed delete of a /57 that
       merges a seven-node path back). The aggregation of ``make perf`` (worst seed) was run
       on these four logs; the rest of ``make perf`` was not run
   * - Routed IPv4 and IPv6 traffic on all ports mixed with bridged traffic; TTL 0 and 1
       traps, router-address and IPv4-options traps, route miss (drop, then trap), default
       routes, next hops of every action; route updates under traffic
     - ``routing`` (top level, Lab-min and Edge-switch)
     - every frame and counter against the model (``ita_l3_model``)
     - passing (``make test TESTS=^routing$``: Lab-min seeds 1 and 2, 720 frames each, 461 and 429 routed, 232 and 235 forwarded by a route, 214 counters equal to the model's; Edge-switch seeds 1 and 2, 1,440 frames each, 887 and 913 routed, 537 and 490 forwarded by a route, 550 counters equal to the model's). With this release's prefix-match sequencer and without the timeout read-back (``CONFIG=lab_min`` and ``CONFIG=edge_switch``, seeds 1 and 2, now both configurations in ``dv/tests.list``): passing, Lab-min 437 and 414 routed of 720, Edge-switch 918 and 917 routed of 1,440
   * - Ternary ACL: random rules with overlapping masks and priorities in both key modes, every
       action (permit, deny, trap, mirror to a MAC port and to the CPU port, egress queue), a
       rule rewritten under traffic, rule read-back, hit counters
     - ``acl`` (top level, Lab-min and Edge-switch)
     - every packet's matched rule (bound probe at the resolver's ACL input), decision,
       delivery and counter against the model (``ita_acl_model``); every rule's hit counters;
       ``acl_rule_mismatches`` (target 0)
     - see "Ternary ACL" below
   * - ACL at line rate with every rule in use; lookups from a backlog
     - ``acl_line_rate`` (Edge-switch)
     - ``line_rate_64b_acl_drops`` (target 0), ``acl_lookup_accept_per_cycle`` (target 1.000)
     - see "Ternary ACL" below
   * - Routes through the C driver over DPI-C
     - not yet written (``sw_driver`` exercises the MAC table only)
     - --
     - not yet written
   * - Packet editor: every edit over the full, IPv4-only and simple-L2 stacks against scapy,
       routed and bridged copies with edits, untagging, frames that grow and shrink
     - ``edit`` (Lab-min), ``edit_corpus_check``, ``ita_edit_model_tb``, ``routing``,
       ``line_rate_edited`` (Edge-switch)
     - every corpus frame against scapy's; every frame and counter against the model;
       ``line_rate_64b_edited_drops``
     - see "Packet editor" below. The routed set-up of ``edit`` and ``routing`` no longer
       reads a route insert that ended with the control unit's timeout back as a pass: on the
       previous release's prefix-match engine ``edit`` failed with it (Lab-min seeds 1 and 2,
       ``TBL_ERR_TIMEOUT`` on its /64 inserts); on this release's engine ``edit`` passes
       (``make test TESTS='^(routing|edit)$' CONFIG=lab_min``, seeds 1 and 2)
   * - Trace records, capture buffer, interrupts
     - not yet written at the top level
     - --
     - not yet written

Corner cases
------------

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Corner case
     - Test
     - Cover point
     - Status
   * - Same-type header collision in one word while egress applies back-pressure
     - ``random_unicast`` (random; no directed test)
     - ``cg_collision.x_stage_bp`` (computed from the results' header offsets and start lanes
       at the parser probe)
     - reached by chance in Edge-switch (6 collisions in seed 1, 2 of 9 stages, all under
       back-pressure); not in Lab-min; no directed test (known issue)
   * - A learn or CPU write to the entry being looked up in the same cycle
     - ``cpu_write_race`` (Edge-switch, Lab-min): a CPU write; ``learning`` phase 6 (Edge-switch,
       Lab-min): a station move learned while a stream to the station runs (frames in the
       window may take either port)
     - race windows printed (frames that may take either port); per ingress port the switch
       from the old to the new port happens once
     - passing (Edge-switch and Lab-min, seed 1; Edge-switch: 507 frames in the race windows,
       273 to the old port, 234 to the new)
   * - A tuser error on the last beat after cells were allocated
     - ``rx_error`` (Edge-switch, Lab-min): 129..1522-byte frames, a third errored
     - ``cg_fate`` bin ``DROP_RX_ERROR``; buffer capacity while paused before and after
       (Lab-min); multicast references: ``mcast_exhaustion`` and ``multicast`` (errored group
       and flood frames make no hand-off and no copy)
     - passing (both configurations, seed 1)
   * - A tuser error on the last beat after cells were allocated (unit level)
     - ``ita_bufq_chain_tb`` phase ``error_after_cells`` (both configurations)
     - tuser aborts of records with cells counted (at least one required); every cell free
       afterwards; copy references not exercised (one copy per packet in this release)
     - see the chained testbench row below
   * - Enqueue and dequeue on a single-cell queue in one cycle while its shaper runs out of
       tokens
     - ``ita_sched_tb`` (unit): the highest SP queue of a port holds one packet, is refilled in
       the cycle of its dequeue request, and its shaper goes negative with the frame; lower
       queues stay backlogged, so an early grant would be seen. The queue manager's side of
       the same cycle is in ``ita_qm_tb``. Top level: ``sched_corner`` (both configurations):
       single-cell frames into one shaped queue of port 1 at about its rate, at most two cells
       held for the port (``ADM_PORT_LIMIT``), a burst so small that every frame takes the
       bucket negative; a probe bound into the queue manager counts the cycles with the
       queue's one cell, its enqueue (``o_evt_enq``) and its dequeue request (``i_deq_valid``);
       each next request of the queue after the refills the chapter requires, its rate within
       the shaper bound, every frame against the scoreboard and the counters
     - occurrences counted (at least 5 required in ``ita_sched_tb``, 10 in ``sched_corner``)
     - ``sched_corner`` seed 1 passes in both configurations: Lab-min 73 occurrences in 2,638
       dequeues (226,872 wire bytes in 113,539 cycles at 10 Gb/s, 227,078 expected), Edge-switch
       56 in 2,643; with the scheduler's second timing attempt, Lab-min seed 1 passes with 74
       occurrences in 2,637 dequeues (226,790 wire bytes in 113,495 cycles, at most 228,817),
       Edge-switch seed 1 with 48 in 2,646; ``ita_sched_tb``: see the row of the scheduler testbench
   * - Enqueue and dequeue on a queue holding one single-cell packet in one cycle (without a
       shaper)
     - ``ita_bufq_chain_tb`` phase ``single_cell`` (both configurations): each packet is
       dequeued at the edge after the next one's reference set is taken, which puts both in
       the queue manager's L stage
     - ``n_same_cycle_single`` (at least one required)
     - see the chained testbench row below
   * - Buffer exhaustion in the middle of a packet
     - ``exhaustion`` (Lab-min)
     - ``DROP_ABORT_EXHAUSTED`` and ``DROP_BUFFER_FULL`` counted
     - passing (Lab-min seed 1: over two floods 49 ``DROP_BUFFER_FULL``, 4
       ``DROP_ABORT_EXHAUSTED``; nothing leaked, unpaused traffic afterwards without drop)
   * - Buffer exhaustion in the middle of a packet (unit level)
     - ``ita_bufq_chain_tb`` phase ``exhaustion`` (both configurations): egress held, frames
       of 761 to 1522 bytes until aborts
     - ``ABORT_EXHAUSTED`` records (at least one required), ``BUFFER_FULL`` records; every
       cell free after the egress is released
     - see the chained testbench row below

Chained buffer and queue managers
---------------------------------

``ita_bufq_chain_tb`` (``dv/buffer``) instantiates ``ita_buffer_manager`` and
``ita_queue_manager`` connected as in the top level and plays the units around them with plain
classes and mailboxes (``ita_bufq_env_pkg``): the bus driver (the parser's pass-through: any
start lane, shared words, gaps, tags counting up), the decision driver (the action resolver:
tagged decisions, forward to any queue, trap, drop, offered only after the packet's first bus
word), and the egress agent (dequeues of non-empty queues at least ``DEQ_MIN_GAP`` apart, cell
reads of every copy along the chain, one done per copy, up to one per cycle). The reference
model ``ita_bufq_model`` (written from the interfaces chapter and the unit chapters) predicts
every stored record (tag, length, port, cell count, abort reason; exhaustion aborts only where
the held cells make them possible), the join's drop order and drop events, every reference
set, every enqueue event, and per queue the order and fields of the dequeued descriptors; the
egress agent compares every byte read with the bytes sent and checks that no cell read for a
live packet belongs to another. The checker ``ita_buffer_own_chk``, bound into the buffer
manager from ``dv/``, checks cell ownership on the free-list pops and pushes (no cell
allocated twice or returned while free; owned plus free cells equal the buffer in every
cycle), the bank choice in every cycle in which both banks can take the write (the bank with
more free rows by the counts registered one cycle earlier), and packet life on the unit's ports
(a reference set only for a stored packet, a done only for a packet with copies left).
Each phase ends with ``o_free_cells`` back at every cell and no queue flagged non-empty.

==========================  ===============================================================
Phase                       What it does
==========================  ===============================================================
``random``                  1,500 (Lab-min 600) packets of random length, 5 % tuser errors,
                            10 % decision drops, 5 % traps, random queues and gaps
``error_after_cells``       frames of 129 to 1522 bytes, half with a tuser error on the
                            last beat
``single_cell``             single-cell frames to one queue, dequeued in the enqueue's cycle
``exhaustion``              egress held until frames abort, then released
``reset``                   a reset of both units under traffic, then random traffic
``line_rate``               back-to-back words (65 bytes and 60 to 256), a cell read per
                            cycle: ``bufq_line_rate_bus_stall_cycles`` (bus words refused),
                            ``bufq_line_rate_reads_per_cycle`` and
                            ``bufq_bank_imbalance_max`` (largest difference of the banks'
                            free counts) printed, informative
``admission``               random admission registers (alpha codes, minimums, port, trap
                            and global limits), the egress held, one packet at a time into
                            two MAC queues and a CPU queue: every admission and refusal
                            (``DROP_ADMISSION``, ``DROP_TRAP_OVERFLOW``) against the rule of
                            the admission chapter (``ita_bufq_admission``), with the free
                            count each admission sees known exactly; at least one admission
                            and one refusal required
``copies``                  (variants ``ita_bufq_chain_tb.copies``, ``.copies_lab``) multicast
                            packets handed to the testbench's replicator, which answers with
                            up to eight copies each (or none) on the copy port and keeps up
                            to four hand-offs waiting; eight reader slots and a done in every
                            cycle they can; reference sets of N copies, copy entries and
                            their descriptors checked by the model; admission limits at
                            their largest value (the model cannot order refusals of copies)
``releases``                (variant ``ita_bufq_chain_tb.releases``) every port but port 0
                            refuses (limit 0); a backlog of single-cell packets on port 0 is
                            drained (a done per cycle where the core word is a cell) while
                            multicast packets arrive whose copies are mostly refused: every
                            release reaches the buffer manager once, and at least one cycle
                            with a release held by ``o_rel_ready`` is required
``copy_admission``          (variants ``ita_bufq_chain_tb.copy_adm``, ``.copy_adm_lab``)
                            random copy descriptor registers (alpha codes, guaranteed
                            descriptors, port limits), cell admission out of reach, the
                            egress held, small multicast packets with more copies than
                            descriptors: every copy admitted, refused
                            (``DROP_COPY_ADMISSION``) or dropped for want of a descriptor
                            (``DROP_BUFFER_FULL``) against ``ita_bufq_admission``'s copy
                            descriptor rule; at least one refusal required. The
                            testbench's replicator sends every packet's copies whatever the
                            descriptors in use (the multicast replicator chapter leaves
                            exhaustion to the queue manager), so the pool runs out with the
                            egress held. Both pass, seeds 1 and 2 (``make test
                            TESTS='^ita_bufq_chain_tb.copy_adm(_lab)?$'``): Edge-switch
                            2,178 copies of 500 packets, 143 refused, 2,035 of 2,048
                            descriptors in use at the end (2,141, 180, 1,961); Lab-min 147
                            copies of 40 packets, 20 refused, all 32 descriptors in use, the
                            other 95 copies dropped with ``DROP_BUFFER_FULL`` as predicted
                            (150, 17, 32). It failed first in Lab-min seed 1 with an
                            unexpected enqueue: the descriptor threshold used the unused
                            pool without the previous J's charge (fixed: ``alpha * (FD -
                            1)`` after a charge). Lab-min then stopped at the testbench's
                            watchdog (4,000,000 cycles), seeds 1 and 2, with no model error:
                            the testbench's replicator started a packet's copies only while
                            the descriptors in use left room for six more, so with the
                            egress held it held four hand-offs for good at 25 (seed 2: 26)
                            of 32 descriptors in use, ``o_rep_valid`` high, ``i_rep_ready``
                            low, ``o_cpy_ready`` high (the queue manager's copy port was
                            ready; the design did not stop). Fixed in the testbench (the
                            wait is kept for the phases whose egress drains). A planted
                            fault in a copy of the queue manager (a copy that finds the
                            pool empty dropped with ``DROP_COPY_ADMISSION`` instead of
                            ``DROP_BUFFER_FULL``) fails it, seeds 1 and 2, with a drop event
                            not expected at time 1,375 and 1,255 (10 a core cycle); one
                            in which J waits for a descriptor when the pool is empty (a
                            copy port that stops for good) stops at the watchdog with 32 of
                            32 descriptors in use, ``i_cpy_valid`` high and ``o_cpy_ready``
                            low, which the watchdog prints
==========================  ===============================================================

Status (Lab-min, seeds 1 and 2, with the redesigned buffer manager and the queue manager with
admission merged, before and with ``make test``): the default phases pass; the admission phase predicted every decision
exactly (seed 1: 10 admitted, 70 refused; seed 2: 17 and 63); the bank choice was checked in
1,768 and 2,542 cycles with both banks possible; the directed single-cell case met 299 times in
300 packets. ``make test TESTS=^ita_bufq_chain_tb`` on the merged units passed in Edge-switch
(behavioural), Lab-min (behavioural and macro models), seeds 1 and 2. ``ita_bufq_chain_tb.copies`` passes in
Edge-switch (seed 1: 1,498 copies of 344 multicast packets, 43 with eight copies);
``ita_bufq_chain_tb.copies_lab`` passes in Lab-min since the hand-off slot reservation (seed 1:
263 copies of 81 multicast packets); ``ita_bufq_chain_tb.releases`` passes in both
configurations, seeds 1 and 2 (Edge-switch 1,527 and 1,493 releases with 1,487 and 1,491 cycles
of a release held by ``o_rel_ready``; Lab-min 250 and 257 releases with one such cycle each).
A planted fault applied to a copy
of the redesigned buffer manager (the bank choice inverted when both banks can take the write,
the unit's own preference assertion disabled in the copy) is caught by the bound checker about
20 cycles into the run (Lab-min, seed 1). Copy-descriptor exhaustion is exercised by
``ita_bufq_chain_tb.copy_adm_lab`` (phase ``copy_admission``, above). After 802.1Q bridging
every unicast phase failed in both configurations with a dequeued packet's edit index 0 where
the model expected the next hop (random decisions with ``edit.bridged`` set): the models of
``ita_bufq_chain_tb`` and ``ita_qm_tb`` now follow the queue manager chapter, "Queue entries"
(edit index 0 for a bridged packet) and also check the descriptor's ``bridged`` and, for a
bridged decision without a next hop, ``vid``; ``make test TESTS='^(ita_bufq_chain_tb|ita_qm_tb)'``
then passed, 22 runs (every variant, seeds 1 and 2).

Multicast, flooding and mirroring
---------------------------------

The reference model's part (``dv/model/ita_mcast_model.sv``, written from the multicast
replicator and action resolver chapters) holds the group table, the list nodes and the
``0x0700`` registers as the tests wrote them, decides the group, flood and mirror fields of
every decision (rules 6g0, 6b0, 6g, 5e ``NH_GROUP`` and 10), and turns a replicated decision
into its copies in slot order: group nodes in list order (disabled ports and a pruned ingress
port skipped), or the enabled MAC ports but the ingress port in ascending order, or the one
forwarded copy, then the mirror copy (``MIRROR_CTRL`` port and queue, mirror flag). Each copy is
an expectation of its own; the scoreboard orders copies per (egress port, ingress port, queue)
apart from unicast frames, which the chapter allows to pass the copies of an older packet. A
copy to the CPU port is checked with its trap header (source port, the packet's trap reason,
``TRAP_MIRROR`` when its mirror goes to the CPU, the copy's mirror flag, trace). The
resolver's decision of every packet is compared at the resolver probe, now with ``mcast``,
``mcast_group``, ``flood``, ``mirror``, ``mirror_port`` and the forward's trap reason. A bound
probe of the replicator's ports (``ita_rep_probe``, ``ita_rep_check``) binds every hand-off
(bus tag, join order) to the model's replicated packet and compares the copy count ``N`` of
its first copy with the model's; a replicated packet without a hand-off was dropped at the
join (buffer full, abort on exhaustion) and is counted once. Counters: an enqueued copy as an
enqueue and a dequeue of its queue, a missing copy as one timing-dependent drop of the ingress
port (``DROP_BUFFER_FULL`` for an empty copy-descriptor pool, ``DROP_ADMISSION``,
``DROP_TRAP_OVERFLOW``), a packet without copies as one ``DROP_MCAST_EMPTY``.

Readings taken where the chapters leave a choice: a copy to the CPU port carries the packet's
trap reason (``TRAP_NONE``, or ``TRAP_MIRROR`` for every CPU copy of a packet mirrored to the
CPU port, its group copies included) and its own mirror flag; the ``DROP_MCAST_EMPTY`` drop
has no queue; ``ita_mcast_group_delete`` leaves the prune flag open (not checked).

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Test
     - What it does
     - Status
   * - ``multicast`` (Lab-min)
     - Groups of random members (distinct ports, the CPU port among them, random queues, with
       and without pruning, one empty group, a group index past the table), illegal group and
       node writes (``TBL_ERR_RANGE``), group MAC entries (one mirrored), a mirrored unicast
       station; a directed phase of several copies of one packet on one port in two queues
       and in one queue (one frame at a time); random mixes of unicast, group, broadcast and
       unknown-unicast frames with ``MISS_FLOOD`` under back-pressure, pause, tuser errors on
       the last and on earlier beats and runts, through ``FLOOD_ALL`` with ingress mirroring
       to a MAC port, ``FLOOD_PORT`` with mirroring to the CPU port, ``FLOOD_VLAN`` with
       several port VLANs, a group rewritten six times under traffic (each packet must take
       exactly one version: the queues and mirror flags of the copies the replicator sent, its
       copy count and the ports of its delivered copies; the copies of the versions not sent
       are withdrawn from the scoreboard), and a disabled port; tables read back, counters
       against the model, free count at its reset value
     - passing in Lab-min, seeds 1, 2 and 3 (``dv/top/ita_top_run.sh``; seed 1: 1,088 frames,
       595 replicated, 1,394 copies, 223 floods, 99 mirrors, 88 empty, 391 copies refused
       with ``DROP_BUFFER_FULL`` by the 32-entry copy-descriptor pool; in the group change 11
       packets matched to a version by their copies' queues, 116 copies of other versions
       withdrawn); Edge-switch, seed 1: passed run alone before the exact-match search landed
       (``make test`` runs Lab-min only). After that change seed 1 had failed on a scoreboard
       fault: in the group change a packet's copy to port 3 queue 1 (the version the
       replicator sent) was bound to another version's copy to port 3 queue 0 with the same
       bytes, passing over an older flood copy of that queue, which then came unexpected; the
       replicator probe now records each copy's queue, and the versions not sent are withdrawn
       (the test's fault, not the design's). Earlier test fixes: a hand-off seen before the
       first reset; a group copy beside the mirror copy on mirrored port 1
   * - ``mcast_driver`` (Lab-min)
     - The same through the software driver over DPI-C: ``ita_mcast_init``,
       ``ita_mcast_group_create``, ``ita_mcast_member_add``, ``ita_mcast_member_remove`` and
       ``ita_mcast_group_delete`` checked after every change through the table access and
       ``ita_mcast_group_read``; ``ita_mac_insert_action``, ``ita_flood_config``,
       ``ita_flood_group_set``, ``ita_mirror_config``; members removed and added under
       traffic; a deleted group's frames end as ``DROP_MCAST_EMPTY``
     - passing (Lab-min, seed 1: 24 driver calls, 453 register accesses, 247 replicated, 12
       empty; with the version check by the copies' queues). It had failed since the packet editor was merged: a group's member copy to the
       CPU port was refused (``DROP_BUFFER_FULL``) and its mirror copy delivered, and the
       group-change check bound the delivered copy by port alone to the member's queue; the
       check now keeps the scoreboard's binding (the test's fault, not the design's)
   * - ``mcast_full_group`` (Lab-min)
     - Packets that fill every copy slot: two groups of every MAC port and the CPU port
       (random order and queues, no pruning, nonzero edit indices), one mirrored by its MAC
       entry to the CPU port or to a MAC port, the other by ingress mirroring to the CPU port
       or not mirrored; one frame at a time from every port in turn; every copy delivered,
       the copy count ``NA + 1`` (6 in Lab-min) compared at the replicator probe, strict
       counters; at least one full packet with each mirror kind
     - passing (Lab-min, seed 1: 32 frames, 184 copies delivered, 24 packets of 6 copies,
       16 mirrored to the CPU port and 8 to a MAC port); kills ``m15`` (Mutants)
   * - ``mcast_exhaustion`` (Lab-min)
     - Every egress port paused, long frames from every port, four in ten to a group of every
       port and the CPU port, one in ten with a tuser error on its last beat: the buffer runs
       out (``DROP_BUFFER_FULL`` and ``DROP_ABORT_EXHAUSTED`` required, and group frames
       dropped at the join); errored group frames make no hand-off and no copy; two rounds,
       free count at its reset value after each; unpaused group traffic afterwards without loss
     - passing (Lab-min, seed 1: 8 ``DROP_BUFFER_FULL``, 6 ``DROP_ABORT_EXHAUSTED``, 4 group
       frames dropped at the join)
   * - ``mcast_rate`` (Edge-switch; ``make perf``)
     - 4,000 frames of 256 bytes from port 0 at exact 25G wire pacing to a group of eight
       nodes, one per MAC port; strict counters. Figures
       ``multicast_1to8_256b_ingress_drops`` (target 0) and
       ``multicast_1to8_256b_copies_per_packet`` (target 8)
     - passing (Edge-switch, seed 1, design before the queue manager's last merge: 0 drops,
       8.000 copies per packet, 32,000 copies of 4,000 frames in 224,400 core cycles)
   * - ``mcast_paused_port`` (Edge-switch): copy descriptor admission
     - 3,000 frames of 256 bytes from port 0 at 25G wire pacing to a group of every MAC port,
       port 3 paused from the start with ``ADM_DESC_PORT_LIMIT[3]`` = 300 (every other
       register at reset; more frames than the 2,048 copy descriptors). Predicted from the
       admission chapter's rule: port 3's first 300 copies admitted, every later one refused
       (``DROP_COPY_ADMISSION``); every copy to the seven other ports delivered in order, none
       of port 3 while paused; after the pause is lifted the held copies leave. Checks: each
       copy's fate against the rule, the ``DROP_COPY_ADMISSION`` counter equal to the
       predicted refusals and no other drop reason, every counter against the model,
       ``FREE_CELLS``, ``ADM_USED_CELLS`` and the free copy descriptors back at reset; the
       bound ``ita_copy_ts_check`` compares every dequeued copy's enqueue timestamp with the
       cycle of its enqueue event (at least the 21,000 copies of the running ports)
     - passing (seed 1: 300 copies held, 2,700 refused, 550 counters against the model).
       Seen failing first on the design before copy descriptor admission and per-copy
       timestamps (the test and the checker built on that design): the write of
       ``ADM_DESC_PORT_LIMIT[3]`` answered SLVERR, 956 copies to the running ports were
       missing while port 3 was paused (its copies had taken the pool), 22,104 errors in all
   * - Per-copy enqueue timestamps (queue manager chapter, "Queue entries")
     - ``ita_copy_ts_check``, bound into the queue manager in every top-level test; required
       in ``mcast_paused_port``
     - every dequeued copy's ``timestamp`` equal to the cycle of its enqueue event
       (``o_evt_enq``), counted on the checker's own time base; flushed entries taken off
       by their ``DROP_QUEUE_FLUSH`` events
     - passing in ``mcast_paused_port`` (seed 1). Seen failing first on the design before
       per-copy timestamps: ``mcast_rate`` (Edge-switch, seed 1) with 32,000 errors, every
       copy dequeued with its packet's join time (8148 for a copy enqueued at 8171)

Tests shown to fail on a fault: no one-line fault was run against these tests (not done, in
:doc:`known_issues`); ``multicast`` failed with 1,097 errors on the design before the
replicator existed (decisions without group, flood and mirror fields, no copies).

Header parser: parse depth, checksum, length checks, register masks
--------------------------------------------------------------------

Written from the header parser chapter ("Result rules") and the action resolver chapter (rules
3 and 5). Expected values: scapy's dissection in the corpus (``gen_corpus.py``; the IPv4
checksum from scapy's own Internet checksum) and the reference model (``ita_parse_model``,
``ita_l3_model``, ``ita_resolver_model``).

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Test
     - What it checks
     - Seen failing first, and state
   * - ``parser_corpus_check`` (script)
     - the committed corpus equals the generator's output: frames past the parse depth
       (``depth_*``, ``ex_three_vlan``), bad IPv4 checksums (``cksum_bad_*``, with options),
       UDP length and TCP data offset past the IP payload, extension headers past the IPv6
       payload, a first fragment whose UDP length covers the whole datagram (not malformed)
     - the new generator against the corpus of the design before the change: ``FAIL
       parser_corpus_check: ... differs``; passing after regeneration (361 packets)
   * - ``ita_parser_tb.edge``, ``ita_parser_tb.lab`` (unit, corpus against scapy, results
       field by field, both new flags compared)
     - every corpus frame at every lane, shared words, back-pressure, reset under traffic
     - on the design before the change (its result record given the two new fields, unset):
       248 mismatches at Edge-switch, seed 1 (every ``depth_*`` frame malformed with cause 5
       or 6, the length checks not made, no checksum flag); passing after (seeds 1, 2, both
       configurations)
   * - ``ita_parser_tb.m000``, ``.m0fc``, ``.m1ff`` and ``.lab_m000``, ``.lab_m0fc``,
       ``.lab_m1ff`` (unit, stage-register masks 0x000, 0x0FC, 0x1FF)
     - the corpus under each mask with the checker's constant-latency assertion
       (``ita_parse_latency`` of the mask) and the latency of every packet on an idle parser
     - ``m000`` (Edge-switch) failed first on the design of this change: the checker reported
       latency 2 instead of 1 for a one-word packet issued in a cycle in which the head result
       waited for the consumer (a wait the checker did not count for a packet taken in that
       cycle); the checker was corrected. With a planted fault in a copy (the checksum's
       registers fixed at the shipped mask's stages instead of following ``REG_MASK``),
       ``m1ff`` failed with 614 errors and ``m000`` with the checker's latency assertion.
       The corrected checker also holds back a result that an older queued result delays.
       Passing on this design: all six variants (seed 1)
   * - ``parse_depth`` (top level, Edge-switch and Lab-min)
     - the corpus frames of the kinds above sent bridged (unknown destination, flooded) and
       routed (the router MAC, both families enabled) under ``PARSE_CTRL.depth_drop`` 0 and 1;
       every frame, decision and counter against the model (strict counters); the model's
       parse of each frame against scapy's (presence, payload offset, malformed and cause,
       fragmented, both flags); ``PARSE_DEPTH_COUNT`` and ``PARSE_CKSUM_COUNT`` against the
       frames sent with the flags; each outcome (``TRAP_PARSE_DEPTH``, ``DROP_PARSE_DEPTH``,
       ``DROP_IPV4_CHECKSUM``, ``DROP_MALFORMED``) must occur
     - on the design before the change (its result record given the two new fields, unset),
       Lab-min, seed 1: 193 errors (``PARSE_CTRL`` answered SLVERR; every frame past the
       depth dropped as malformed instead of flooded or trapped). Passing on this design,
       Edge-switch and Lab-min, seed 1 (39 corpus frames, each configuration: 10 ``TRAP_PARSE_DEPTH``, 10 ``DROP_PARSE_DEPTH``, 8
       ``DROP_IPV4_CHECKSUM``, 18 ``DROP_MALFORMED``; ``PARSE_DEPTH_COUNT`` 30,
       ``PARSE_CKSUM_COUNT`` 12, equal to the frames sent with the flags)

Runs of this change (``make test``): the unit variants above and ``parser_corpus_check`` on
the final RTL; ``parse_depth`` and ``registers`` (both configurations), ``routing`` (Lab-min,
seeds 1 and 2), ``obs_capture``, ``obs_trace`` and ``random_unicast`` (Lab-min, seeds 1 and 2
for the last) passing on the RTL before the last restructure of the MPLS and extension-header
decoders (one offset add per decoder), which only the unit testbench ran. The rest of the
suite was not run.

Packet editor
-------------

The packet editor (:doc:`units/packet_editor`) is checked three ways, each against expectations
that do not come from the design:

* ``edit_corpus_check`` (script): ``dv/corpus/gen_edit_corpus.py`` builds the directed corpus
  ``dv/tests/cases/edit_corpus.hex`` with scapy and the check fails when the committed file
  differs from a new run. 899 cases: each of 16 edits (MAC rewrite alone, VLAN push with TPID
  0x8100 and 0x88A8, pop, VID/PCP rewrite, MPLS push of one and two labels with the TTL copied
  or set, swap, pop, and five combinations such as VLAN push with a two-label push) over ten
  stacks (the reference parser design's full IPv6 and IPv4, IPv4-only and simple-L2 stacks, and
  one- and two-tag, one- and two-label stacks over IPv4 with options, IPv6 with extension
  headers) at three lengths; every length from 60 to 200 bytes and a spread to 1522 for a
  frame that grows by 12 bytes and one that shrinks by 8; pops to 56 or 52 bytes (padding to 60);
  the swapped label's TTL at 2, 1, 0 and 255; the IPv4 TTL at 2, 3, 64 and 255 and eight header
  checksums at the end-around carry of the update (0x0000, 0x0001, 0x00FF, 0x0100, 0xFEFE,
  0xFEFF, 0xFF00, 0xFFFE); the IPv6 hop limit; egress untagging of bridged copies (outer VID
  equal to the default VID or not, two tags, no tag, untag_default clear) and of routed copies
  after each VLAN operation (a push cancelled, a rewrite to the default VID, a pop that leaves
  a second default-VID tag in place); and, for the model only, an edited copy with IP TTL 1 or
  0 and MPLS pops over a non-IP payload. The expected frame is built by scapy from the edited
  header list, the IPv4 checksum computed by scapy over the whole header.
* ``ita_edit_model_tb`` (unit, no RTL): the reference model's editor (``ita_edit_model``,
  written from the chapter, the checksum by RFC 1624 equation 3) on every corpus case, and the
  model's parser on every input frame (the header summary the editor is given).
* ``edit`` (top level, Lab-min): phase 1 sends every corpus case the switch can produce (893:
  routed with TTL 2 or more, or bridged) through the switch, four at a time, one per egress port,
  with the case's next-hop entry, ``EDIT_PORT`` and ``PORT_VLAN``, and compares each
  transmitted frame with scapy's byte for byte (and with the model through the scoreboard);
  phase 2 runs random next-hop edits (every VLAN and MPLS operation, random fields, pushes of a
  default VID), random ``untag_default`` and default VIDs on every port, routed IPv4 and IPv6
  frames (some over MPLS labels, a few with TTL 0 or 1, trapped) mixed with bridged traffic,
  tuser errors, runts and invalid sources, egress back-pressure on three ports and pause on two,
  in two rounds with new settings, every frame against the model and the counters at the end.
  The test fails unless routed copies were sent, some of them grown and some shrunk, and a
  bridged copy was untagged.
* ``routing`` and ``sw_driver`` compare against the model, which now expects edited frames:
  ``routing``'s next hops (no VLAN or MPLS operation) give every frame forwarded by a route a
  MAC rewrite and a TTL or hop-limit decrement.
* ``line_rate_edited`` (top level, Edge-switch): 20,000 routed 60-byte frames at 25G wire timing
  on all eight ports, each with a MAC rewrite, a TTL decrement and a checksum update; figure
  ``line_rate_64b_edited_drops`` (target 0).

Readings of the chapter taken by the model and the corpus: a label pushed with its TTL copied
from the IP header onto a copy with no IP header (only a multicast copy can be one) gets TTL 0
in the model; the corpus has no such case. Rule 3 (untagging) is skipped whenever the next
hop's VLAN operation is a pop, even one that had no tag to remove.

Status (runs of ``dv/top/ita_top_run.sh`` and of ``make test``'s unit and script lines on this
branch with the editor RTL merged): ``edit_corpus_check`` and ``ita_edit_model_tb`` pass (899
cases, no difference; with the model's checksum constant changed from ``0xFEFF`` to ``0xFEFE``
in a copy, ``ita_edit_model_tb`` fails on every routed IPv4 case). ``edit`` passes in Lab-min,
seeds 1 and 2, and in Edge-switch, seed 1: all 893 top-level corpus cases leave as scapy's
frames; random phase, Lab-min seed 1: 1,533 frames, 1,242 routed copies sent (583 grown, 324
shrunk), 44 bridged copies untagged, 214 counters equal to the model's (seed 2: 1,249 routed
copies, 560 grown, 338 shrunk, 34 untagged); Edge-switch seed 1: 1,853 frames, 1,488 routed
copies (589 grown, 407 shrunk), 49 untagged, 550 counters. With the swapped label's TTL
decrement removed from the RTL in a copy (``ita_edit_inplace``, the swap's ``ttl_dec``),
``edit`` fails at its first swap case (first difference at the label's TTL byte). ``routing``
passes in Lab-min with edited frames, seeds 1 and 2 (seed 2: 720 frames, 245 forwarded by a
route, each edited); ``sw_driver`` passes in Lab-min, seed 1. ``line_rate_edited`` passes in
Edge-switch: 20,000 routed and edited 60-byte frames in 42,300 core cycles,
``line_rate_64b_edited_drops`` 0 (target 0). ``idle_latency_routed`` measures 66.4 core cycles
(target 40, known issue; 65.7 on earlier builds). After the routing set-up of ``routing`` and ``edit`` moved into one
base class (``ita_test_l3_base``): ``routing`` passes in Lab-min and Edge-switch (seeds 1 and
2 each), ``edit`` in Lab-min (seeds 1 and 2). Not run: ``edit`` in Edge-switch,
the whole ``make test`` and ``make perf``.

Observability unit
------------------

The model of the unit (``dv/model/ita_obs_model.sv`` with ``ita_obs_wm_model``,
``ita_obs_hist_model``, ``ita_obs_cap_model`` and ``ita_obs_trace_model``) is written from the
observability chapter. Its inputs are the interfaces the chapter names as the unit's inputs, seen
by passive probes (``dv/env/ita_obs_qm_probe.sv`` bound into the queue manager,
``dv/env/ita_obs_bus_probe.sv`` into the parser, collected in ``ita_obs_probe``):

* watermarks: the queue manager's ``o_q_cells`` and ``o_q_bytes`` of every cycle; the model forms
  the port and buffer sums of each cycle and the maxima. A read's cycle is known only to lie
  within its table access, so each read is checked against a range (the maximum since the end
  of the previous read up to the maximum since its start); while the occupancy is constant
  around the reads the range is one value and the check is exact;
* histogram: the queueing delay of every dequeued copy, from the dequeue response's enqueue
  timestamp and the cycle of the response (the chapter's definition), with the time base kept
  by the probe as the queue manager counts its timestamp (zero in reset, one more per cycle);
  the binning, the freeze gating and the snapshot are the model's; configuration changes,
  freezes, releases and snapshots are placed at quiet moments (no dequeue near them);
* capture: the model's own parse result and decision of every frame (the action resolver
  chapter's rule 9 applied to the switch model's verdict: a drop with port and queue 0, a trap
  to the CPU port, group, flood and mirror fields, edit next hop), the frame's bytes and the
  packet tag of the core bus; the environment also compares the block's parse result and
  decision with the same model at the parser's and resolver's interfaces;
* tracer: every field of a record from the model: the parse fields and the decision as for the
  capture; the exact-match results from the model's MAC table (hits, ports, group entry and
  group), with the entry indices the table access answered at the inserts; the prefix-match hit,
  next hop and next-hop action and port from the routing model; admission on a quiet switch
  (queue, occupancy 0, threshold ``alpha * F`` with ``F`` the buffer's cells less the packet's,
  kept or refused with its reason); the number of copies and the dequeued copy's queue, copy and
  mirror flags from the multicast model; the editor's effective operations and edited length
  from the editor model; the verdict and the stages from the model's verdict. Taken from the
  interfaces where the block assigns them: the packet tag and start lane, the head cell (stored
  record) and the enqueue timestamp and dequeue cycle (dequeue response). The other cycle fields
  (start word, parse result, decision, stored record, transmit event) are compared exactly with
  the cycles of those handshakes at the probes.

Readings of the chapter taken by the model: in until-full mode, a full buffer's write index may
read as ``CAP_ENTRIES`` or 0; a capture-trigger freeze is checked by bounds (the frozen value of
every counter between the model's counts before and after the traffic that held the trigger)
and exactly after its release, since the testbench cannot place the trigger's cycle exactly; a
traced routed frame that reached rule 5 has an exact-match stage (every such frame issues the
lookup); a trapped frame has editor and egress stages like any dequeued copy; a capture-trigger
trace's buffer, admission and replication stage bits, decision cycle and stored-packet fields
are not compared (the chapter allows them to have passed before the trigger).

.. list-table::
   :header-rows: 1
   :widths: 30 22 26 22

   * - Requirement
     - Test (``+TEST=``)
     - Check
     - Status
   * - Queue, port and buffer watermarks, cells and bytes, read-and-clear
     - ``obs_watermark`` (Lab-min; Edge-switch ``+obs_per_port=8``)
     - reads under traffic within range; every watermark exact after the drain and zero on the
       second read; held queues of a paused port read twice, and twice more frozen; range and
       operation refusals
     - passing (Lab-min, seed 1: 136 reads, 50 above zero; Edge-switch, seed 1,
       ``+obs_per_port=8``: 370 reads, 74 above zero)
   * - Latency histogram with set bin edges under a congested port, snapshot with clear
     - ``obs_hist`` (Lab-min, seeds 1, 2)
     - every live and snapshot bin of every queue; bins per queue add up to the dequeue
       counters; at least three bins of the congested port used; refusals
     - passing (Lab-min, seed 1: every bin in 12 checks of 160 bins; the congested port used
       all 8 bins over 425 dequeues)
   * - Capture triggers on each field class with masks, both modes, read while traffic runs,
       interrupts on trigger and done
     - ``obs_capture`` (Lab-min; Edge-switch ``+obs_per_port=4``)
     - 28 captures (each field class of the key including both L4 ports and the queue alone,
       an empty mask, a reserved bit, three ring captures; then, with two groups named by MAC
       entries, one entry with the mirror action and ingress mirroring of port 1, the
       ``mcast`` bit, the ``mirror`` bit, both, mirror without mcast and a mask that ignores
       them, until full, and two ring captures on them, each required to see a match; arm then
       stop): CAP_STATUS, CAP_INDEX, CAP_MATCHES, every written entry's bytes and metadata
       (decision fields ``mcast``, ``mcast_group`` and ``mirror`` among them) against the
       model, IRQ_RAW bits 6 and 7, IRQ_STATUS and ``o_irq`` with bit 7 masked, cleared
     - passing (Lab-min, seed 1: 28 captures, 389 entries checked; Edge-switch, seed 1,
       ``+obs_per_port=4``: 279 entries checked). The key's ``mirror`` bit taken from
       ``mcast`` in ``ita_obs_cap_match``, applied to a copy, fails it (Lab-min, seed 1: 388
       errors from the ``mirror`` capture on)
   * - Counter freeze and release, by software and by the capture trigger in both modes
     - ``obs_freeze`` (Lab-min; Edge-switch ``+obs_per_port=8``)
     - every counter at the software freeze and after release exactly; bins while frozen;
       until-full trigger freeze: no counter moves, one freeze cycle for every counter and bin,
       bounds, exact after release; ring trigger freeze (3 frames after the trigger): no
       counter moves, bounds, capture state, interrupts, release
     - passing (Lab-min, seed 1: the counters fit a freeze 0 to 4 cycles after the trigger's
       decision, the chapter's 4 among them; ring freeze within bounds)
   * - Traced frames of every kind: bridged, routed (one with VLAN and two-label MPLS
       pushes), flooded, multicast group copies, a group without a copy, mirrored, refused at
       admission, trapped for five reasons, dropped for nine resolver reasons, bypass, two
       capture trigger frames; routed to an ``NH_GROUP`` next hop; routed with a VLAN pop, a
       VLAN rewrite, a rewrite to the egress port's untagged VLAN, an MPLS swap and an MPLS pop;
       a multicast frame with every copy and with one of two copies refused at admission; on a
       paused port a frame held past ``TRACE_TIMEOUT`` (``ALPHA`` 15, threshold off), and with
       the buffer filled, a frame that runs out of cells and one that finds none; missed;
       disabled; clear; a ``TBL_SNAPSHOT`` read, a ``TBL_HIST`` snapshot-bin read and a second
       ``SNAP_CTRL.go`` as the next accesses after a go
     - ``obs_trace`` (Lab-min; Edge-switch in ``make perf``)
     - every field of every record against the model (all eleven stages, verdicts 1 to 6, the
       count of refused copies, every editor field); the model's decision of the kind named;
       TRACE_STATUS; IRQ_RAW bit 8; SLVERR and ``TBL_ERR_BUSY`` of the snapshot reads, SLVERR
       of the second go; figure ``trace_record_mismatches`` (records that differ or did not
       come)
     - passing (Lab-min, seeds 1 and 2, and Edge-switch, seed 1, run alone: 60 records each,
       every field equal)
   * - Every counter, histogram bin and watermark after a random run, through the C driver
     - ``obs_counters`` (Lab-min, seeds 1, 2; Edge-switch ``+obs_per_port=16``)
     - the environment's counter check; ``ita_counter_snapshot``/``ita_counter_read`` of every
       counter; ``ita_hist_read`` and ``ita_watermark_read`` of every bin and watermark;
       ``ita_capture_status``; ring capture entries; figure
       ``counter_mismatches_after_random_run``
     - passing (Lab-min, seed 1, on the design before the tracer's new fields: 214 counters,
       320 bins, 26 watermarks, 0 mismatches; Edge-switch, seed 1, ``+obs_per_port=16``: 550
       counters, 576 bins live and in the snapshot, 82 watermarks, 0 mismatches)

One-line faults planted in copies of the unit (never committed), Lab-min, seed 1: the tracer's
decision destination taken from the source port (``obs_trace`` fails: word 5 differs); the
freeze gate left off the transmit events (``obs_freeze`` fails: transmitted counters move while
frozen); a watermark read restarting from zero instead of the occupancy (``obs_watermark``
fails: the frozen second read of a held port is 0, the model 17); the histogram bin without its
``+ 1`` (``obs_hist`` fails: bin 2 of queue 0 holds a copy the model puts in bin 1; ``obs_freeze``
fails on the live bins too); the
trigger mask inverted on the parse words (applied with the three faults above; ``obs_capture``
not run on that copy).

Statistics counters (unit testbench)
------------------------------------

``ita_stats_tb`` (``dv/observe``) instantiates ``ita_stats_counters`` and ``ita_obs_hist``
connected as ``ita_observe`` connects them (epoch, clear, copy start and done, busy and
valid; the two table responses ORed) and plays the event sources, the queue manager's
dequeue responses and the control unit's table bus. Its model (``ita_stats_tb_pkg``, class
``ita_stats_ref``) is written from the statistics chapter, the register reference and the
observability chapter: a 64-bit frame and byte count per row of each event source and
histogram bin, the snapshot copy at the accepted go (the bins two cycles earlier, their
snapshot point), zero after the core reset, and the decode of every index. Phases:

* from the random initial state: every snapshot entry and bin read first (zero: no snapshot
  yet), then every live counter and bin (zero);
* patterns: every source and the dequeues on one row every 1, 2, 3, 4 or 5 cycles and at
  random gaps of 1 to 5, with the cycles between idle or on other rows, live reads of the row
  in between, the row read quiet after each; then the same with random snapshots (with and
  without clear) inside the runs;
* random: 4,000 reads (hot rows, live and snapshot, every table of the engine, out-of-range
  indices, refused operations, other units' tables that must get no answer) under random
  traffic of 20 to 95 % per source on three hot rows, random snapshots, freeze of the
  dequeues, a random ``HIST_CFG`` set between dequeues;
* snapshots under 85 % traffic: reads refused with ``TBL_ERR_BUSY`` while the copy runs, a go
  while busy (ignored), every snapshot entry read under traffic, a go in the cycle of
  ``o_snap_done``;
* core reset: a snapshot, a reset with traffic during it, every snapshot entry and bin read
  before any other access (zero, although the snapshot memories still hold the old
  snapshot), then live reads; a second reset with traffic going on;
* ``+carry=1`` (``ita_stats_tb.carry``): every source on one row with 2,047-byte events for
  2.2 million cycles, the row read every 100,000 cycles, past the 32-bit carry of the byte
  counters and of the two-bank sums.

Checks: every response's tag, index, status and data, one response per request, all fields
zero outside the pulse, the answering unit; a live read equals one of the values its rows took
from the request to the response (for a two-bank counter the sum of one value of each bank;
exact when the rows took one value, 70 to 90 % of the live reads); a snapshot read equals
the model's snapshot; ``o_snap_busy`` equal to the model's busy in every cycle; a live read
of an idle bank within 16 cycles, a snapshot read within 12 (measured: 8 to 10 and 6, the
chapter's "about 10" and "about 6"). Cover points: updates of the receive bank and of the
histogram bank at every forwarding distance 1 to 4 (the run fails without one); at least ten
snapshots.

Results (``make test TESTS='^ita_stats_tb'`` with ``JOBS=2``): passing in
Lab-min and Edge-switch, behavioural and with the macro models, seeds 1 and 2 (Lab-min seed 1
behavioural: 172,364 cycles, 13,791 reads of which 5,594 exact live and 5,417 snapshot, 296
refused busy, 107 snapshots; receive-bank updates by distance none, 1, 2, 3, 4: 22,876,
15,063, 10,374, 7,513, 5,589; Edge-switch seed 1 behavioural: 361,353 cycles, 31,088 reads,
48 snapshots; builds 251 s and runs 32 s of wall clock with ``JOBS=2`` on a loaded machine;
seeds 3 to 8 in each of the four configurations, run from the same builds, pass too);
``ita_stats_tb.carry`` passing (seed 1). The mutant rows ``m16`` and ``m30`` are killed
(section "Mutants").

One-line faults planted in copies of the bank and the engine (never committed), Lab-min
behavioural, seed 1, each caught: the operation four ahead not forwarded (the RAM's stale row
taken: 5,451 errors); the low halves of the operation two ahead taken from the stage-1 value
(5,600); the live rows not cleared by a snapshot with clear (6,884); the epoch not toggled at
the go (every snapshot read wrong: 6,978); the copier stopping one row short (38); the high
halves of the operation just ahead not forwarded in stage 3, which only a carry across the
32-bit split shows: passes the main run, caught by ``ita_stats_tb.carry`` (a byte counter
2^32 short at cycle 2,110,989).

Egress scheduler and pause: planted faults
------------------------------------------

One-line faults planted in a copy of the tree (never committed; each switched on by a plusarg
in that copy, one at a time, and the RTL's own assertion on the faulty line switched off with
it, so that the verdict is the testbench's), Lab-min, seed 1, on the merged design. Top-level
runs through ``dv/top/ita_top_run.sh``; ``ita_sched_tb`` built with ``CONFIG_SEL=1``. "caught"
names the first check that failed.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - Fault
     - ``ita_sched_tb``
     - ``sched_top``
     - ``sched_corner``
     - ``random_unicast``
   * - Pause ignored at the frame start in ``ita_egress_port_tx``
     - not applicable (no port stage in the bench)
     - passes (no pause in the test)
     - passes (no pause in the test)
     - caught: the egress monitor, a frame offered 22 cycles into a pause
   * - Pause ignored in the scheduler's port selection (the dispatcher's eligibility without
       the synchronized pause)
     - not applicable (the eligibility is the bench's input)
     - passes (no pause in the test)
     - passes (no pause in the test)
     - caught: ``ita_pause_probe``, a dequeue 26 cycles into a pause
   * - DWRR deficit not charged (``ita_sched_port``)
     - caught: a DWRR grant of a queue that the model holds in debt
     - passes (missed, see below)
     - passes (no DWRR queue)
     - not run
   * - Shaper never out of tokens (``ita_sched_bucket``: every queue, group and port bucket)
     - caught: a grant of a port whose shaper the model holds negative
     - caught: the top-queue and port shaper bounds
     - caught: the corner queue requested before its refills
     - not run
   * - Strict priority inverted (lowest SP queue first, ``ita_sched_port``)
     - caught: a grant below the highest SP queue
     - caught: frames below the group beyond the replenish bound
     - passes (one queue active)
     - not run

``sched_top`` and ``sched_corner`` never pause the egress (their checks need the port busy),
and ``ita_sched_tb`` takes the port eligibility as an input, so the two pause faults are for
``random_unicast`` (random pause intervals on every port) and its monitors: the egress
monitor's check that no frame is newly offered once pause has been high for more than the
port's one-cycle lag (egress dispatcher chapter, "Pause"), and ``ita_pause_probe``, bound into
the dispatcher, which fails a dequeue request of a port whose pause has been high for more than
six core cycles (the synchronizer's two registers, the grant register and the dequeue register,
with two cycles of margin). The second was added for the fault in the scheduler's port
selection: every error of that run is the probe's (the frames wait in the egress FIFO until
pause falls, and the dispatcher's own assertion compares with the same faulty eligibility).
The copy without a fault switched on passes ``random_unicast`` and ``ita_sched_tb`` (seed 1).

The DWRR fault turns the group into a round robin of frames. ``sched_top`` misses it in Lab-min:
its fairness bound holds per interval with every DWRR queue backlogged, and Lab-min's 16 KiB
buffer makes those intervals a few frames long, inside the bound's two frames plus
``2 C_MAX / Q`` per queue; its informative share figure shows the fault (339 % against 42 %
without it) but is not a check. ``ita_sched_tb`` catches it; ``sched_top_perf`` (Edge-switch,
the 2 % figure) was not run against it.

A second set, on the tracer with its exact-match, prefix-match, admission, replication, editor
and egress fields, all four one-line faults in one copy, Lab-min, seed 1, each failure traced to
its fault by the test's messages: the tracer's exact-match source port taken from the
destination result (``obs_trace`` fails: word 4 differs in ``em_src_port`` on the 10 records
with a source hit, figure ``trace_record_mismatches`` 10, FAIL); the decision part of the
capture trigger compared without its mask (``obs_capture`` fails: the first capture, on the
destination MAC, holds 3 entries where the model has 10; ``obs_trace``'s two capture-trigger
traces never start); a watermark read that does not restart the cells watermark
(``obs_watermark`` fails: port 0 reads 22 cells where the model allows 0 to 2); the freeze gate
left off the ingress-drop events (``obs_freeze`` fails in its software freeze: an ingress-drop
counter reads 12 where the model, frozen, has 11).

A third set, on the tracer's count of refused copies and the cases added with it, Lab-min,
seed 1, in two copies, each failure traced to its fault by the test's messages (``obs_trace``
fails in both). First copy, eight faults: the count never incremented (the trace of the
multicast frame with every copy refused is not completed, as before the count, and the trace
left open makes the later traced frames missed); the editor tap's VLAN rewrite, untag and MPLS
operation (swap reported as pop) faults (word 7 differs in the rewrite, untag and swap
records); the snapshot-busy refusal removed from ``TBL_SNAPSHOT`` and from the snapshot bins of
``TBL_HIST`` (both reads answer OKAY and ``TBL_OK``); the threshold-off flag and the abort
reason faults were hidden there by the open trace. Second copy, three faults: the threshold-off
flag cleared (word 7 of the record held past ``TRACE_TIMEOUT``), the abort reason taken as
``DROP_RX_ERROR`` (word 5 of both exhaustion records), and the trace ended at the first refused
copy (the partly refused multicast frame ends with verdict 5, its dequeue, editor and egress
stages missing); figure ``trace_record_mismatches`` 4, FAIL.

Checks of the suite itself
--------------------------

A review of ``dv/`` found checks that could not fail, expectations taken from the design and
figures taken in a best window. What changed, and how each change was shown to matter: a
fault planted in a copy of the tree (never a switch in the product), the old check passing it
and the new one failing it. Runs are single runs of seed 1 unless named (``dv/top/ita_top_run.sh``
on a testbench built by ``dv/top/ita_top_build.sh``, unit benches built as ``dv/run_tests.sh``
builds them).

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Finding
     - Change
     - Shown to matter
   * - A known-fail line turned every failure of its test into XFAIL; an XPASS passed
     - ``dv/run_tests.sh``: ``known-fail <figure>=<value> <reason>``; XFAIL only when the
       run's one error is that figure's miss with that exact value (the only failing
       ``FIGURE`` line, verdict ``(1 errors)``, exit 1 from the test, no simulator error);
       anything else is a FAIL; an XPASS fails the suite (rule at the top of
       ``dv/tests.list``)
     - three stand-in script tests in a copy, each marked ``known-fail demo_cycles=45.6``: one
       failing by that miss alone, one by the miss and a scoreboard error, one passing. The
       old runner printed XFAIL, XFAIL, XPASS and exited 0; the new one XFAIL, FAIL ("the known
       fail tolerates only demo_cycles=45.6"), XPASS, and exited 1; with the line's value
       changed to 45.5 the first run is a FAIL too
   * - Functional top-level tests in Lab-min only; the strict ``rx_error`` branch nowhere
     - every top-level line of ``dv/tests.list`` runs in Edge-switch (lines of several seeds:
       seed 1 there), and in Lab-min where the feature exists; ``exhaustion``, ``sw_driver``,
       ``mcast_driver``, ``mcast_exhaustion`` and ``sched_top`` now build for Edge-switch too;
       ``rx_error`` in Edge-switch takes the strict branch (buffer over 64 KiB). The end-of-test
       counter check is cheaper: its reads are one task (``ita_env::read_counters``, the one
       place to switch to the control unit's faster counter reads), the MAC and CPU stream
       clocks stop while it reads an idle block (``ctl.port_run``), and the AXI4-Lite master
       reads without random delays there. The suite prints every run's CPU seconds and the sum
     - RESULT_EDGE
   * - Leaks hardly detected: no end-of-run free-cell check; ``exhaustion`` tolerated 24 cells
     - ``ita_drain_check`` after every closing drain and at the end of every top-level test:
       ``FREE_CELLS`` all cells, ``ADM_USED_CELLS`` and ``ADM_TRAP_CELLS`` zero, no queue with a
       cell charged (``o_q_cells``), no copy descriptor in use (the testbench's count of the
       descriptor list's handshakes, ``ita_desc_probe``; a release with none in use is an
       error); exactly, after up to 4,000 settling cycles. ``exhaustion``'s 24-cell tolerance
       is gone (each flood's drain ends with the exact check). In accounted mode a leak's extra
       buffer-full drops no longer hide it: the same drain ends with the check
     - planted: queue 0's admission count not discharged by a single-cell dequeue (a leak of
       the queue's occupancy, invisible to the cell free lists): ``random_unicast`` (Lab-min)
       passed with the old environment and failed with the new one ("queues holding cells
       1"); ``counters`` passed too with the old one. Every other Lab-min run of the suite's
       top-level lines that ran on the new environment passed the check (below). The first
       version of the copy-descriptor count kept a release counted during the random state
       before the first reset: every seed-2 run (``multicast``, ``edit``, ``obs_counters``)
       reported one release with none in use; the count now starts over at every reset
   * - ``burst_accept`` took the best 32-cycle window
     - the backlog at the restart is counted by the testbench (frames the ingress monitors saw
       end before the restart less packets the parser had taken); the figures are that many
       acceptances divided by the cycles from the first to the last of them
     - RESULT_BURST
   * - The incast "queued" came from ``o_q_nonempty``
     - the backlog of port 0 from the scoreboard after the run: a delivered frame is queued from
       40 core cycles (the idle-latency bound) after its last ingress byte until its first
       egress beat; an idle egress cycle with such a frame counts
     - RESULT_INCAST
   * - The top-level DWRR share came from the dequeue records and left out weight 1
     - shares from the bytes port 0's egress monitor saw in the all-DWRR-backlogged intervals
       (the dequeue-record share printed beside it); ``sched_top`` weights 1 and 127 in both
       configurations (Edge-switch with level 5: queues 5 and 6), ``sched_top_perf`` weights 1,
       16, 32, 64, 100 and 127
     - RESULT_DWRR
   * - ``cpu_write_race`` accepted either port for 800 cycles
     - every destination lookup of the target key is checked at the exact-match ports against
       the read-after-write rule: the port of the last write deposited in cycle ``d`` with
       ``d - 1`` at or before the lookup's request cycle; each rewrite must be exactly one
       deposit (``ita_em_write_probe``), learning off. The unit bench still accepts old or new
       until the response (not changed)
     - RESULT_RACE
   * - Admission exactly at ``alpha * F`` never tested
     - ``ita_bufq_chain_tb`` phase ``threshold``: alpha 1/64 on one queue, single-cell packets
       one at a time; at least one decision exactly at the threshold is required, each
       predicted by the model
     - passing on the design (Lab-min, seed 1: queue 0, 3 decisions exactly at the threshold,
       each refused). Planted ``q_occ <= j_thr_r`` (admit at the threshold): the old phases
       passed (Lab-min, seed 1; phase ``admission`` 13 admitted, 67 refused); the new phase
       failed ("reference set ... copies 1, expected 0 copies", "enqueue event on queue 0 ...
       not expected")
   * - Back-to-back admission decisions ran with the thresholds off
     - phase ``b2b``: port 0's limit 0, random guaranteed minimums per queue index, decisions
       of 8-packet bursts held back and then taken in consecutive cycles (for one queue and for
       two queues of the port, both required), every decision predicted by the model
     - passing on the design (Lab-min, seed 1: 34 admitted, 30 refused; 19 consecutive
       decisions on one queue, 16 on two queues of the port). Planted: the queue forwarding
       compared by port (``j_port_r == a_port``): the old phases passed (Lab-min, seed 1); the
       new phase failed (refusals and admissions the model did not predict, "drop event
       DROP_ADMISSION ... not expected")
   * - The DWRR round-robin order after the queue served last was a coverage goal only
     - ``ita_sched_model`` keeps the DWRR queue served last per port and names the queue the
       round robin must grant (the first ``dwrr_ok`` queue after it, else the lowest);
       ``ita_sched_tb`` checks every DWRR grant against it
     - passing on the design (Lab-min, seed 1). Planted: the "after" mask including the queue
       served last (``dwrr_last_r[q]`` for ``dwrr_last_r[q-1]``): the old bench passed
       (Lab-min, seed 1); the new one failed on the first DWRR grant out of order ("DWRR round
       robin on port 1 names queue 0 ...", 4,085 errors)
   * - Aging never aged a CAM entry at the top level
     - ``aging``: ten more stations whose keys select one bucket pair (the chapter's hash,
       ``ita_em_hash_model``), alternately talkers and silent; at least one silent station
       must sit in the CAM before aging, and every silent one must be gone after it
     - RESULT_AGING
   * - Coverage: a point passed with one bin; ``cg_fate`` from the model; no bins for the
       newer reasons; back-pressure bins from counters never reset; ``cg_collision``'s
       back-pressure from the knobs
     - ``make coverage`` requires every bin, or an exclusion with its reason in
       ``dv/cov/cover_exclusions.txt`` (a stale exclusion fails too); ``cg_fate`` sampled from
       the resolver's decision of every packet and from the drop counters the block counted
       at every counter check; drop reasons 0 to 25 and trap reasons 0 to 13 binned (21 to 25,
       12 and 13 excluded until their features land); egress back-pressure and pause per frame;
       a collision's back-pressure is the egress state in the cycle of its start word
     - not run (``make coverage`` runs the whole suite)
   * - Register addresses in four files beside the address package
     - every ``A_*`` address in ``ita_reg_addr_pkg`` (the tests import it)
     - lint and the runs above

Make targets
------------

* ``make test`` (``dv/run_tests.sh``, every line of ``dv/tests.list``): each testbench is built
  once per configuration and every run starts as soon as its build is done, the longest first.
  Configurations: every top-level test runs in Edge-switch, and in Lab-min where its feature
  exists there (the tests of the requirements' Edge-switch figures run in Edge-switch only);
  a line of several seeds runs them in Lab-min and seed 1 in Edge-switch. ``incast_7to1``
  sends 100 frames per port in ``make test`` (``+incast_frames=100``, the same checks and
  figures) and 200 in ``make perf``. Known fails: see "Checks of the suite itself". The
  summary prints the CPU seconds of every run (largest first, also in
  ``<build>/tests/cpu.txt``) and the sums of builds and runs.
* ``make perf`` (``dv/perf/run_perf.sh``): builds Edge-switch, runs ``line_rate``,
  ``line_rate_mixed``, ``burst_accept``, ``idle_latency``, ``line_rate_65b``, ``incast_7to1``,
  the whole ``line_rate_sweep`` (``+sweep_lens=all`` in ``SWEEP_PARTS`` = 8 parts),
  ``ita_em_fill_tb`` and ``ita_parser_tb.perf``, ``sched_top_perf`` and the other top-level
  figure tests, and ``ita_lpm_tb`` and ``ita_sched_tb`` built with ``PERF=1``, at most
  ``PERF_JOBS`` = 4 simulations at a time, and prints every figure against its target; fails
  if a run fails, a target is missed or an expected figure is not measured. Its observability figures: ``trace_record_mismatches`` from ``obs_trace`` (records
  of the 60 traced frames that differ from the model in any field, or did not come; the test
  fails unless it is 0) and ``counter_mismatches_after_random_run`` from ``obs_counters``
  (counters, histogram bins and watermarks that differ from the model after the random run,
  read twice, by the environment and through the C driver; the test fails unless it is 0).
  Its control-unit figure: ``counter_read_ctrl_cycles_per_counter`` from ``counter_read``
  (5.62 in Edge-switch, seed 1, by ``make test``; ``make perf`` as a whole was not run).
* Runs on this release's control unit (fast path, pipelined slave, control-reset fix; seed 1
  unless named), all passing: ``ita_ctrl_tb`` (both configurations, seeds 1 and 2),
  ``ita_stats_tb`` (all four builds, seeds 1 and 2), ``make formal``, and at the top level in
  Lab-min ``axil_pipelined``, ``ctrl_reset_midaccess``, ``counter_read``, ``registers``,
  ``counters`` (indirect path), ``snapshot_live``, ``table_access_live``, ``tbl_timeout``,
  ``tbl_timeout_owner``, ``random_unicast`` (seeds 1 and 2), ``sw_driver`` (seeds 1 and 2),
  ``obs_counters`` (seeds 1 and 2), ``obs_hist``, ``sim``, ``sim_scenario``,
  ``scenario_routing``, ``learning``, ``routing``, ``multicast``, ``mcast_driver``,
  ``queue_tables``, ``buffer_tables``; in Edge-switch ``axil_pipelined``,
  ``ctrl_reset_midaccess``, ``counter_read``, ``registers``, ``snapshot_live``,
  ``table_access_live``, ``random_unicast`` (seeds 1 and 2), ``obs_counters``,
  ``line_rate_65b``. Some of these ran on the RTL before its last two changes (readies held
  low in the first cycle after reset, the go flag cleared with an abandoned access): those
  after them are ``ctrl_reset_midaccess``, ``counter_read`` and ``snapshot_live`` (Lab-min),
  ``ctrl_reset_midaccess`` and ``counter_read`` (Edge-switch), ``ita_ctrl_tb``, and the
  Lab-min and Edge-switch runs named after ``learning`` and ``obs_counters`` above. The rest of
  the suite was not run on it.
* ``make formal``: besides the common cells' proofs, ``ita_ctrl_tbl_engine`` (the table
  engine's request rule: no request on the bus while one is outstanding, against the bus's
  own count of outstanding requests; the stale flag and the held request consistent with
  it). All ten tasks passed. With the engine's stale-flag term removed from the request's
  valid (a copy), the proof did not close (induction counterexample on
  ``f_one_outstanding`` and ``f_out_state``: UNKNOWN, which ``make formal`` counts as a
  failure).
  Both seen at 0 in Edge-switch, seed 1, run alone (``obs_counters`` with
  ``+obs_per_port=16``, 16 frames per port instead of ``make perf``'s 60); the trace figure
  read 10, FAIL, with a planted tracer fault (above); the counter figure was not probed.
* ``make pnr`` (``syn/run_pnr.sh``): the OpenROAD flow on Lab-min or one unit of it, checked
  for routed nets, the router's DRC count and setup and hold slack at both corners
  (integration chapter, "Sign-off: place and route").
* ``make gate`` (``dv/gate/run_gate.sh``, ``dv/gate/ita_gate_reset_tb.sv``): the Lab-min
  netlist of ``make synth`` in Icarus, every register and memory starting from X, out of reset
  after the chapter's reset length and a few hundred idle core cycles; fails on any X or Z on a
  control output, on a netlist cell without a model, or when the netlist is missing
  (integration chapter, "Sign-off: gate level").
* ``make sim`` (``dv/sim/run_sim.sh``): builds Edge-switch (Lab-min with ``CONFIG=lab_min``)
  and runs ``sim``: frames in and out per port, drops by reason, throughput, latency minimum,
  mean and maximum; with ``PCAP=`` or ``SCENARIO=`` also the egress pcaps, ``decisions.jsonl``
  and (scenario) ``counters.json`` (integration chapter, "Simulation runs").

Last ``make perf`` figures (``dv/perf/run_perf.sh``, Edge-switch, seed 1):

==================================  ==========  =========  =======
Figure                              Measured    Target     Verdict
==================================  ==========  =========  =======
line_rate_64b_packets               20000       20000      PASS
line_rate_64b_drops                 0           0          PASS
parser_accept_per_cycle             1.000       >= 1.0     PASS
parser_cycles_per_packet            1.000       <= 1.0     PASS
lookup_accept_per_cycle             1.000       >= 1.0     PASS
parse_latency_full_stack_cycles     9           <= 10      PASS
idle_latency_cycles                 42.4        <= 40      FAIL
==================================  ==========  =========  =======

Last ``make sim`` run (``dv/sim/run_sim.sh``, Edge-switch, seed 1): 3,200 frames offered,
2,496 delivered and matched, drops by the block's counters 29 runt, 35 oversize, 43 receive
error, 445 malformed, 152 same port; latency 44.4 / 185.3 / 2172.9 core cycles (min, mean,
max) under random egress back-pressure. ``make sim PCAP=`` of a 50-frame pcap of mixed
lengths (60 to 1,514 bytes, a runt and an oversize frame among them) spread over the ports,
in Edge-switch and Lab-min: 50 records in pcap order, the runt and the oversize frame with
their drop reasons; a pcap of another link type: its frame recorded with that reason, none
sent; an unreadable pcap and a scenario with an unknown key: the run ends with a message and a
non-zero exit before the build. ``make sim SCENARIO=`` of ``scenario_lab.json`` in
Edge-switch and ``make sim CONFIG=lab_min SCENARIO=`` of ``scenario_routing.json``: passing.

Mutants
-------

``make mutants`` (``dv/mutants/run_mutants.sh``) runs the 30 deliberate test bugs of
``dv/mutants/mutants.tsv``: one-line faults of the RTL, each with its old and new text and the
test that must catch it, in the smallest configuration that has the line (a unit testbench
where one holds the line, else a Lab-min top-level test), on the first seed of that test's
``dv/tests.list`` line (``m13`` in Edge-switch: in Lab-min its line's value reaches no
output for any frame the bus may carry; see the results).

Pool and draw. The pool is every logic line of ``rtl/*/*.sv`` at the commit named in the
table's header (``dv/mutants/pool.sh``: statements and expressions; no comments, declarations,
ports, instance connections, loop headers, elaboration checks or assertions): 6,390 lines of
every unit, the common cells and their technology wrappers included. One fixed permutation
(``shuf`` with an ``openssl`` key stream as its random source; the command is in the table's
header) was walked from the top, each line classed control (state machines, handshakes,
arbiters, counters, pointers, flags) or data. Its first 30 lines held 13 control and 17 data
lines; the draw went on down the same permutation for control lines only, dropping the data
lines past the fifteenth, so the table holds 15 of each (permutation lines 1-25, 27-29, 33 and
36). Each line got one fault of the usual kinds: an operator, a constant, an inverted
condition, a wrong index or operand.

How it runs. The runner copies the repository and never touches the product. In the copy each
table line holds both texts, selected at run time (a mutant schema: the old text, or the new
one when the run has ``+MUTANT=<row>``; ``dv/mutants/ita_mut_pkg.sv``, listed first in the
copy's file lists only); a row whose line no longer holds its old text, or is not one whole
statement, is reported invalid. The copy's test list holds every named test once without
``+MUTANT`` (its baseline, which must pass) and once per mutant, and ``dv/run_tests.sh`` runs it,
so each testbench and configuration is built once: nine unit-testbench builds (eight
testbenches, the parser's in both configurations), the Verilator runtime once, and the Lab-min
top level. A mutant is killed
when its test fails with a verdict of its own (a check, an RTL assertion, the cycle watchdog); a
build error, a wall-clock time-out, a crash without an error
message or a failing baseline is no kill. The target passes when every mutant is killed but
at most two survivors that the table waives with a reason.

Results (``BUILD=<dir> JOBS=2 make mutants``, seed 1 of each test, run as a whole on the RTL
of this release before the tracer's count of refused copies and the table engine's rule of one
outstanding request, which touch none of the table's lines; ``MUTANTS_CHECK=1`` confirms that
every row still applies): 28 killed, 0 survived, 2 waived survivors, 0 invalid, of 30; the
target passes. The run took 2,681 s on a machine shared with other jobs (load about 18 on 8
cores): eleven builds (the Lab-min top level 1,512 s, nine unit testbenches, the Verilator runtime) and 47 runs
(17 baselines, all passing, and 30 mutants). An earlier whole run, before the tests of the
control, parser, multicast and statistics rows were extended, had 21 killed, 5 survived, 2
waived and 2 invalid (``m09`` and ``m29``: the control testbench hung up to the 300 s
wall-clock limit, which is no kill).
Checks added so that the table's faults are caught: ``learning`` reads ``IRQ_RAW.learn_lost``
after every phase (no phase may lose a learn; ``m12`` was caught before that by the learn
queue's assertion); ``multicast`` reads every group entry and list node after reset (the clear
sweep), which caught ``m17`` (a sweep that starts at entry 1), since the test's own set-up
writes entry 0 before any use; the control testbench's register model now predicts the RW bits
of the other units' registers (routing, scheduler, observability, multicast, queue manager and
editor blocks) from their reset values and writes, where it read them unchecked before, which
caught ``m01`` and ``m14`` (the seven control-unit rows were run again with it, 577 s;
``ita_ctrl_tb`` passes with it in both configurations on seeds 1 and 2).
``m05``'s line (the sequencer's read-outstanding flag, cleared on the read data) was removed
when the memory port learned to issue an operation at the grant of the one before; the row now
faults the same port's issue condition (``o_can_issue`` always high), the nearest control line
of the same file. Run alone on a copy (Lab-min behavioural build, seed 1, not through
``make mutants``): killed, the level's assertion that a held sequencer request is not changed
before its grant. The read-data capture (``if (i_mem_rvalid)`` to ``if (i_mem_grant)``) was
tried first and ran into the 600 s limit without a verdict (no kill under the runner's rules).
How the rows that survived or were invalid in the earlier run are caught now (each also run
alone first: ``MUTANTS='^m(02|09|13|29)$'``, ``'^m15$'``, ``'^m(16|30)$'``). ``m02``: 24 errors
of ``ita_ctrl_tb`` (Lab-min), each a read of ``L3_STATUS`` against the register model, which now
predicts the status registers of the other units' blocks from status inputs that the bench
drives with random values (phase ``status inputs`` and a new draw before every phase).
``m09``: the control bench's access watchdog (``read 0bb0: RVALID not within 2048 control
cycles``; every access is answered only by the control-side timeout of 8,192 control cycles,
which a phase now accepts only where it expects it). The one-access tracker of ``m09`` was
replaced by the in-order response queue (``ita_ctrl_axil_rspq``); the row now names the same
fault there (the request's tag one ahead of the one the queue waits for) and was run alone on
a copy of the tree: ``ita_ctrl_tb`` failed in both configurations on seeds 1 and 2 (``read
0500: RVALID not within 2048 control cycles``); the rows ``m01``, ``m27``, ``m29`` and
``m30`` name their unchanged lines at their new line numbers. ``m29``: the RTL assertion
``a_go_one_step`` of ``ita_ctrl_tbl_regs`` in the first phase (with the RTL assertions compiled
out, a probe, the access watchdog ends the run at 10.5 us). ``m13``: the parser checker's
assertion ``result out of packet order`` of ``ita_parser_tb.edge`` (Edge-switch); the row was
moved from Lab-min, where its line's value never reaches a parse result (a 16-byte word never
holds a whole 60-byte minimum frame, and only a packet whose parse bytes end in its first word
takes its result from that word; the Lab-min bench does check the tag of every result, shared
words included). The whole control test also has a cycle watchdog (500,000 control cycles; the
passing runs take 102,000 to 123,000). ``m15``: ``mcast_full_group``, added for it (the
replicator check finds 5 copies of a packet for which the model makes 6). ``m16`` and ``m30``:
the statistics counters' unit testbench ``ita_stats_tb`` (Lab-min, behavioural); ``m16`` by the
reads after the every-third-cycle pattern (a row updated three cycles after its last update
counts from zero: 5,820 errors), ``m30`` by the snapshot bins read before any snapshot, which
return the snapshot memory's random initial content (215 errors), and by the bins read after a
core reset that follows a snapshot, which return the old snapshot (shown apart on a copy with
the fault, Lab-min with the macro models, from a zero initial state,
``+verilator+rand+reset+0``: the first reads pass, the reads after the reset fail). Waived:
``m22`` (harmless: the link_b packet's input fields reach only fields the stage drops) and
``m28`` (the walker's busy flag without its drop queue: no test reaches the one- or two-cycle
window).

===  =============================  =======  ============================================  ========
Id   Module, line                   Kind     Test (configuration)                          Result
===  =============================  =======  ============================================  ========
m01  ``ita_ctrl_regfile`` 612       data     ``ita_ctrl_tb`` (Lab-min)                     killed
m02  ``ita_ctrl_l3_regs`` 83        data     ``ita_ctrl_tb`` (Lab-min)                     killed
m03  ``ita_stats_bank`` 366         data     ``counters`` (Lab-min)                        killed
m04  ``ita_fifo_sync`` 194          control  ``ita_fifo_sync_tb.ram_beh`` (depth 16, RAM)  killed
m05  ``ita_lpm_update_mem`` 45      control  ``ita_lpm_tb`` (Lab-min)                      killed
m06  ``ita_action_resolver`` 310    data     ``random_unicast`` (Lab-min)                  killed
m07  ``ita_em_ctrl`` 749            data     ``ita_exact_match_tb`` (Lab-min)              killed
m08  ``ita_buffer_manager`` 149     control  ``ita_bufq_tb`` (Lab-min)                     killed
m09  ``ita_ctrl_axil_rspq`` 62      control  ``ita_ctrl_tb`` (Lab-min)                     killed
m10  ``ita_egress_port_tx`` 76      data     ``random_unicast`` (Lab-min)                  killed
m11  ``ita_obs_regs`` 183           control  ``obs_freeze`` (Lab-min)                      killed
m12  ``ita_em_learn_in`` 60         control  ``learning`` (Lab-min)                        killed
m13  ``ita_parse_issue`` 118        data     ``ita_parser_tb.edge`` (Edge-switch)          killed
m14  ``ita_obs_regs`` 159           data     ``ita_ctrl_tb`` (Lab-min)                     killed
m15  ``ita_rep_walk`` 319           data     ``mcast_full_group`` (Lab-min)                killed
m16  ``ita_stats_bank`` 262         control  ``ita_stats_tb`` (Lab-min)                    killed
m17  ``ita_rep_tables`` 68          control  ``multicast`` (Lab-min)                       killed
m18  ``ita_ctrl_l3_regs`` 64        control  ``ita_ctrl_tb`` (Lab-min)                     killed
m19  ``ita_action_resolver`` 184    data     ``learning`` (Lab-min)                        killed
m20  ``ita_action_resolver`` 143    control  ``random_unicast`` (Lab-min)                  killed
m21  ``ita_em_hitbits`` 140         data     ``aging`` (Lab-min)                           killed
m22  ``ita_parse_stage`` 54         data     ``ita_parser_tb.lab`` (Lab-min)               waived
m23  ``ita_lpm_pkg`` 105            data     ``ita_lpm_tb`` (Lab-min)                      killed
m24  ``ita_egress_reader`` 234      data     ``random_unicast`` (Lab-min)                  killed
m25  ``ita_res_pkg`` 121            data     ``routing`` (Lab-min)                         killed
m26  ``ita_parse_result_queue`` 54  control  ``ita_parser_tb.lab`` (Lab-min)               killed
m27  ``ita_ctrl_regfile`` 325       control  ``ita_ctrl_tb`` (Lab-min)                     killed
m28  ``ita_buffer_walker`` 231      control  ``ita_bufq_chain_tb`` (Lab-min)               waived
m29  ``ita_ctrl_tbl_regs`` 163      control  ``ita_ctrl_tb`` (Lab-min)                     killed
m30  ``ita_stats_counters`` 322     control  ``ita_stats_tb`` (Lab-min)                    killed
===  =============================  =======  ============================================  ========

Ternary ACL
-----------

``acl`` (``dv/top/ita_test_acl.sv``) runs the IPv4 key (every rule index in Lab-min, about 60
spread over the table including the last at Edge-switch), then, after a reset, the IPv6 key
(half the rules). Rules come from sample frames of the traffic with each key field taken whole,
as a prefix or not at all, so that several rules of different priority match the same frames;
one in five has a random value and seldom matches; one in eight is invalid. Range checkers and
profiles are random; the mirror goes to a MAC port in the first mode and to the CPU port in the
second. The atomicity check: one rule alternates, under traffic, between version A (L4
destination port P) and version B (L4 source port S), both deny, while port 0 sends frames of
two classes: *both* (destination P, source S: each version denies them) and *neither*
(destination 0x0001, source 0xFFFF: their destination chunks are below and their source chunks
above most entries the update passes, so a rule half rewritten from A to B, new chunks below
the entry being rewritten, old ones above, would deny them). The model holds the rule as A
throughout, which is exact for both classes. ``acl_line_rate`` (``dv/top/ita_test_acl_line_rate.sv``)
fills every rule (all but the last a deny that no frame matches, the last a permit of every
frame), stops the core clock to build a backlog, and counts drops, the last rule's hit counter
and the parse results taken per cycle with one offered.

Seen failing first: on the design before the ACL stage the ``acl`` test fails at its first rule
write (every ``TBL_ACL_RULE`` access ``TBL_ERR_OP``; the model's denies and traps then differ
from every decision). An intermediate state of this change, with the control unit still
refusing table codes past ``TBL_HIST``, failed the same way (Lab-min, seed 1). Planted faults in
a copy of the tree (never committed), Lab-min, seed 1: the override of the rule under update
switched off (``o_ovr_active`` tied to 0 in ``ita_acl_update``): result below.

Runs of this change (single runs of ``make test TESTS=... CONFIG=...``, seed 1): results below.

Not covered at the top level
----------------------------

Unit testbenches (``dv/ingress``, ``dv/parser``, ``dv/lookup``, ``dv/buffer``, ``dv/control``,
``dv/observe``) and the common-cell testbenches are listed in ``dv/tests.list`` and described with their units. The
control unit's testbench (``ita_ctrl_tb``) covers what the top-level AXI4-Lite agent does not:
a write and a read in flight at once in every issue order, response back-pressure, a stopped
core clock, a core reset during an access, and ``FREEZE.frozen`` (phase ``counter freeze``:
software freeze and release, the capture trigger's freeze input driven by the bench, a release
and a set together, strobes, random writes and pulses, predicted by the register model; two
faults of ``ita_obs_regs`` applied to a copy, the freeze input ignored and a release winning
over a set, each fail it in both configurations on seeds 1 and 2). The top-level test ``sw_driver`` (Lab-min) runs
the C driver of ``sw/`` unchanged through DPI-C (``dv/top/ita_sw_dpi.c``: each driver call on a
worker thread whose register accesses are handed one at a time to the AXI4-Lite master): MAC
inserts, reads by index and by key, deletes, a counter snapshot against the model's and the
egress monitors' counts, an access to an undefined table code (``TBL_ERR_OP`` at once, the
timeout interrupt stays clear), and interrupt service of a snapshot and an insert failure.
Every defined table has an owner that answers in time, so the table-access timeout, the tag
that keeps a late response from being taken for the next access's and the one request
outstanding after a timeout are tested at the top level with a response made late by the
testbench (``tbl_timeout``, ``tbl_timeout_owner``, above) and in ``ita_ctrl_tb`` (phases
``tables``, ``late_response``, ``go_while_busy`` and ``core_reset``; with the engine before
the one-request rule, on a copy, all four runs of ``dv/tests.list`` failed with 17 errors
each). The scapy corpus
(directed full, IPv4-only and simple-L2 stacks with their dissections) is used by the parser's
unit testbench; the top-level ``sim`` test can replay it (``+PCAP=``) but no test in
``dv/tests.list`` does so yet.
