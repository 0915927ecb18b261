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
  withdrawn before its ready but in a control reset, where every valid falls (AXI reset rule);
  an access not answered in time is an error while the handshake stays legal. ``pipelined``
  issues a sequence of reads and writes with several in flight (``ita_axil_seq`` holds
  each access's expected answer); the end-of-test counter check of the environment reads
  through it: the snapshot window after a snapshot, else ``FAST_RDATA``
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
  admission); strict tests allow no missing frame. Every buffer-full and exhaustion drop event
  must follow a cycle with no free cell or no free copy descriptor (``ita_obs_evt_probe``),
  and every ingress overflow drop must have met a full or resetting FIFO at its port
  (``ita_ingress_words_check``).
  The drain (``ita_env::drain``) waits for the expected frames until the block holds no frame
  that can still leave it ("Verification closure: checks that can fail").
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
   * - Ingress aggregator: drop on overflow with a counted reason
     - ``ingress_overflow`` (Edge-switch, Lab-min); the ingress ports' checker in every
       top-level test
     - every ``DROP_INGRESS_OVERFLOW`` drop against the FIFOs' readiness at its beats
       (``ita_ingress_words_check``), the block's count at most the drops checked; per port,
       the overflow drops equal the frames the block did not take
     - passing (Edge-switch and Lab-min, seed 1; "Verification closure: checks that can
       fail")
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
   * - Ingress: frames of 59, 60, 1522, 1523 bytes, tuser errors, tkeep violations, oversize
       frames of 1,523 to 4,000 bytes one at a time, full descriptor and data FIFOs, a storm of
       one-beat runts, a port reset in the middle of a frame, a core reset alone, shared words
       at line rate at every lane
     - ``ita_ingress_tb`` (unit, Edge-switch and Lab-min, seeds 1, 2)
     - every packet byte for byte with tags and error marks; drops per port and reason; each
       oversize frame's drop bytes ``min(L, 2047)``
     - passing
   * - Parser and lookups accept one packet per core cycle (bound probes)
     - ``burst_accept`` (Edge-switch)
     - ``parser_accept_per_cycle``, ``parser_cycles_per_packet``, ``lookup_accept_per_cycle``,
       over the whole backlog at the restart
     - known fail (seed 1: 0.960 packets per cycle at the parser and at the exact-match engine
       over a backlog of 121 frames, 0.961 over 124 before the idle-latency changes; the parser never stalled, the aggregator offered no word
       in 5 of the first 100 cycles; the best 32-cycle window, the figure before, read 1.000)
   * - Full-stack parse latency at most 10 core cycles
     - ``idle_latency`` (Edge-switch)
     - ``parse_latency_full_stack_cycles``
     - figure passes: at most 7 cycles from the sop word on the idle switch (6 from the last
       parse word for every stack, asserted by ``ita_parser_checker``)
   * - Idle switch: at most 40 core cycles from the last ingress word to the first egress word,
       at every frame size
     - ``idle_latency``, ``idle_latency_routed`` (Edge-switch), see "Idle latency by frame
       size"
     - ``idle_latency_<N>b_cycles``, ``idle_latency_routed_<N>b_cycles`` (every size N),
       ``idle_latency_cycles``, ``idle_latency_routed_cycles`` (every frame)
     - known fail: bridged 39.3 cycles at 60 and 64 bytes, 43.3 to 59.3 from 65 bytes;
       routed 70.5 to 75.3 (seed 1)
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
     - ``mac_fill`` (Lab-min; Edge-switch: a sample and one bucket pair with the CAM to
       ``TBL_ERR_FULL``, no figure)
     - ``mac_table_fill_at_first_insert_failure_pct`` (target 90 %)
     - passing (100 % at seeds 1 and 2; at seed 2 the sampled key was found at another index
       than its insert answered, moved by a later insert); Edge-switch, seed 1: passing, 40
       keys of one bucket pair into its eight ways and the 32 CAM entries, the 41st
       ``TBL_ERR_FULL`` (no figure there)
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
       lookup of another); the learn input's timing (exact-match chapter, "Learn input:
       duplicate filter and queue"): a burst of eight equal learns and 32 learns of new
       stations in consecutive cycles on a port with learn limit 0 (the queue overflows, the
       table does not change)
     - ``ita_exact_match_tb`` (unit, ``dv/lookup``; Edge-switch behavioural, Lab-min
       behavioural and macro)
     - every lookup response, every table response, the learn and age counters;
       ``LEARN_FILTERED`` in every cycle of the burst (grown by ``c - 2`` in cycle ``t + c``
       after the first pulse in ``t``); in every cycle ``LEARN_LOST_QUEUE`` steps by
       ``o_learn_lost`` and each pulse follows a learn pulse by two cycles; the 32 learns
       all lost at the limit or at the queue, at least one at the queue, none filtered, as
       many ``o_learn_lost`` pulses as losses at the queue
     - passing (``make test TESTS=^ita_exact_match_tb$``, seeds 1 and 2, both configurations).
       The learn timing checks, on the design before the learn input register (the filter
       deciding in the pulse's cycle, ``o_learn_lost`` combinational), fail in all six runs
       (13 errors in each Lab-min run, 11 in each Edge-switch run): ``burst of 8 learns:
       LEARN_FILTERED grown by 1 in cycle t + 2, expected 0`` and the six cycles after it,
       ``LEARN_LOST_QUEUE stepped by 0 in a cycle with o_learn_lost 1`` and ``... stepped by 1
       in a cycle with o_learn_lost 0``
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
       Lab-min: 23 frames, 12 entries walked and swapped, 11 flushed, 214 counters). With the
       count write, writes of a running queue answer ``TBL_ERR_BUSY`` (was ``TBL_ERR_OP``) and
       the test expects that: passing (seed 1, Lab-min and Edge-switch)
   * - Table repair through AXI4-Lite: a stopped queue's counts written (queue manager
       chapter, "Table access") and cells leaked on purpose returned to their free lists
       (buffer manager chapter, "Returning a cell to its free list"), one of them while
       traffic runs
     - ``table_repair`` (Edge-switch, Lab-min)
     - frames of 200 bytes to the stopped queues of port 1; the other queues flushed; the head
       entry's cell count rewritten to one (pointer view) and the queue flushed: FREE_CELLS
       three short (the three cells after the head, found through ``TBL_CELL_LINK``) and the
       queue's cells three; count writes: a running queue ``TBL_ERR_BUSY`` (raw and through
       ``ita_queue_set_counts``), the stopped queue's test value (5, 1234, 7) read back with
       ``ADM_USED_CELLS`` 7, zero through the driver with ``ADM_USED_CELLS`` 0; returns: the
       free head cell and a cell returned already ``TBL_ERR_FULL``, two leaked cells ``TBL_OK``
       (one through ``ita_free_list_return``), the second read back as the last entry of its
       bank's list, FREE_CELLS one short; the last leaked cell returned under random traffic
       on every port; after the drain the counters against the model, FREE_CELLS every cell
       and the run's leak check (cells, admission usage, copy descriptors); the bound cell
       checker sees every return and the rewritten count
     - passing (seed 1, ``make test TESTS='^(table_repair|queue_tables|buffer_tables|random_unicast)$'``
       with ``CONFIG=lab_min``, on the tree merged with the main line, the admission checker
       following the count write: queue 7, two frames flushed with it, cells 1, 2 and 4 leaked
       and returned; Edge-switch seed 1 on the tree before the last merge, with the admission
       checker, and ``flush_deep_queue``: passing). Its first Lab-min run failed by an error
       of the test (it counted the cells of the other stopped queues as leaked:
       ``FREE_CELLS 233, expected 253``), which flushing those queues first removed.
       Seen failing first: on the design before the change (the main line's RTL in a copy
       of the tree with these tests, the checkers' new observation points tied off; Lab-min,
       seed 1) it fails with 18 errors: ``TBL_QUEUE TBL_OP_WRITE of 0: TBL_ERR_OP, expected
       TBL_ERR_BUSY``, the count writes refused, every return ``TBL_ERR_OP``, and the leak
       check at the end (``FREE_CELLS 253 of 256, ADM_USED_CELLS 3``)
   * - Free-list return of a leaked cell (buffer manager chapter, "Returning a cell to its free
       list") in the buffer manager alone, against the bench's model of allocated cells
     - ``ita_bufq_tb`` (unit, ``dv/buffer``; Edge-switch behavioural, Lab-min behavioural and
       macro), phase "free-list returns"
     - the egress side leaks the last cell of every single-copy packet of two cells or more
       (a done one cell short) for a phase of random traffic; each leaked cell is returned
       while more random traffic runs (``TBL_OK``) and again at once (``TBL_ERR_FULL``, when
       its bank has more than 32 free rows), returns of free cells (never used or listed) with
       the buffer idle are refused (``TBL_ERR_FULL``, the free count unchanged), a returned
       cell reads back as the last entry of its bank's list, a read of the return index and a
       write of an entry or a status word answer ``TBL_ERR_OP``, a write past the table
       ``TBL_ERR_RANGE``; the free count back to every cell after the phase (a leaked cell not
       returned, or returned twice, breaks it) and every byte read back as sent
     - passing (``make test TESTS=^ita_bufq_tb$``, seeds 1 and 2, all three builds: Lab-min 60
       to 62 cells leaked, 62 to 65 returns accepted and 76 to 78 refused per run; Edge-switch
       115 and 122 cells leaked, 116 and 127 accepted, 131 and 138 refused). Seen failing first: the bench on the design
       before the return (the main line's RTL in a copy, all three builds, seeds 1 and 2)
       fails in every run, with 147 to 166 errors in Lab-min and 256 and 259 in Edge-switch (``read of the return index: TBL_ERR_RANGE``,
       ``return of cell 85 (free, idle): TBL_ERR_OP, expected TBL_ERR_FULL``, ...); with the
       ring check removed from the free test (a fault in a copy, ``ret_free`` without the live
       part's compare; Lab-min behavioural, seed 1) the first return of a free cell is
       accepted and the free list's assertion ``a_push_room`` (row returned to a full list)
       stops the run
   * - Free-list return of a cell that the allocator pops while the return runs (buffer
       manager chapter, "Returning a cell to its free list": a pop of the row from the request
       cycle on makes it free)
     - ``ita_bufq_tb`` (all three builds), phase "return and pop"
     - with the buffer quiet, the cell the allocator takes next (entry 0 of the list of the
       bank with more free rows, read through ``TBL_FREE_LIST``) is returned while a one-cell
       frame arrives whose cell is popped 0, 1, 2 and 3 cycles after the return's request
       cycle (the bus-to-pop latency measured first, each pop's cycle and cell checked against
       the plan), twice each, the frame's packet kept until the answer; the cell was free in
       the request cycle, so every return must answer ``TBL_ERR_FULL``; with 0 and 1 the pop
       comes before the list's live part is registered, where only the compare with the pops
       finds the cell free
     - passing (``make test TESTS=^ita_bufq_tb$``, seeds 1 and 2, all three builds: 8 returns
       refused per run), on the design with the pop compare counted one cycle late and on
       the tree before that change (its free list in a copy). Seen failing first: with the
       pop compare removed (a fault in a copy, ``ret_hit`` without ``pop_hit_r``) all six
       runs fail at the first return popped in its request cycle (``return of cell 78
       (popped 0 cycles after the request): TBL_OK, expected TBL_ERR_FULL``), then the free
       list's ``a_push_room``; before the frame's packet was kept until the answer, one of
       the six (Lab-min behavioural, seed 2) passed with that fault, the cell freed and
       pushed back by the walker within the return and refused by the push's compare. The
       same fault passes the bench without this phase (all six runs): no earlier test made
       a pop meet a return of its cell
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
   * - Every writable table written through the control unit and read back (register
       reference, "Table data layouts"; each owner's chapter), an index at each range's size
       and the read-only tables' writes refused
     - ``tbl_write_all`` (Edge-switch, Lab-min)
     - first, last and three random indices of each range, the first entry at every field's
       largest legal value, all written before any is read back, every bit against the layout
       or the owner's rule; routes by ``INSERT``, ``SEARCH`` and ``DELETE``; ``TBL_ERR_RANGE``
       and ``TBL_ERR_OP`` answers ("Verification closure: checks that can fail")
     - passing (seeds 1 to 3, both configurations) after the scheduler's response index fix;
       seen failing first on the design (``TBL_SCHED`` answered index 0) and with two planted
       faults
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
       late answer but exactly one ``TBL_OP_ABORT`` pulse with its tag (the owner's answer to
       the abort is kept from the control unit too); the late answer (the held access's tag)
       reaches the control unit while the
       next ``READ`` (another entry) waits with its request held, the last tag sent still the
       held one; that request follows the late answer with the next tag and returns its own
       entry and index, with no second timeout; a ``READ`` of the timed-out entry returns
       what was written; every frame and counter against the model
     - passing (Lab-min, seed 1, with the abort in every owner: the held ``READ`` answered
       after 4,147 core cycles, its answer kept from core cycle 8,462 and seen at 13,293, the
       next request, tag 5, at 13,295. It failed on this design before the test counted the
       abort apart: "1 table requests on the bus while the held READ was outstanding").
       Before the abort (Lab-min, seed 1: the held ``READ`` answered SLVERR after 4,153 core cycles;
       its answer, kept from core cycle 9,777, seen by the control unit at 14,652 while the
       next ``READ`` waited, whose request (tag 5 after 4) followed at 14,654; 214 counters
       against the model). With the engine before the one-request rule (on a copy of the RTL,
       with a constant ``held_r`` for the testbench's probe; ``dv/top/ita_top_build.sh`` and
       ``ita_top_run.sh``, seed 1) it failed: the next request was on the bus before the late
       answer, and the next ``READ`` timed out
   * - The same with the owner held: the next-hop table's grant forced low from the held
       ``READ`` until the table's answer to the abort, so that the table drops the ``READ``
     - ``tbl_timeout_owner`` (Lab-min)
     - as ``tbl_timeout``, but the late answer is the table's answer to the abort, within
       four core cycles of it, before the next access starts; and the next-hop table's
       assertion ``a_one_access`` (no request while it holds one)
     - passing (Lab-min, seed 1, with the abort in every owner: the held ``READ`` answered
       after 4,147 core cycles, the abort's answer at core cycle 12,555, the next request,
       tag 5, at 13,254). It failed on this design with the test of the previous rule (the
       grant held until after the next access's start): "the late response carries tag 5,
       not the held READ's 4". Before the abort: passing (Lab-min, seed 1: late answer at
       core cycle 14,655, the next request at
       14,657). With the engine before the one-request rule (copy, seed 1) the
       table's assertion ``a_one_access`` stopped the run
   * - One table owner silent while the others are used (control unit chapter, "Request
       tracking per owner"), an owner of each kind in turn under line-rate traffic: the
       testbench (``ita_tbl_owner_stall``; the design unchanged) holds low the one signal
       that lets the access take its step: the buffer manager's link-read request of its
       table port (``TBL_CELL_LINK``), the exact-match probe take (``TBL_MAC``), the queue
       manager's descriptor slot (``TBL_DESC``), the counter engine's bank read requests
       (``TBL_COUNTER``), the next-hop, VLAN and ECMP tables' and the replicator's slot grants
       (``TBL_NEXTHOP``, ``TBL_VLAN``, ``TBL_ECMP_GROUP``, ``TBL_MCAST``), the ACL hit
       counters' read request (``TBL_ACL_COUNTER``); ``+stall_only=<code>`` runs one phase
     - ``tbl_owner_stall`` (Edge-switch, Lab-min)
     - for each: the silent READ: SLVERR after at least 4,096 core cycles and before the
       control side's timeout, ``TBL_ERR_TIMEOUT`` with zero data and index, the timeout
       interrupt set and cleared; one ``TBL_OP_ABORT`` pulse with its table and tag exactly
       4,096 core cycles after its request, and exactly one answer of the owner with that tag,
       ``TBL_OK``, within four cycles of the abort, while the owner is still silent;
       meanwhile a READ of entry 0 of every other table with an owner (buffer manager; codes
       0 to 24) or of one table of another owner (the others) ``TBL_OK`` within twice its
       normal latency (the worst of two rounds before) plus 32 control cycles; after the
       release a READ of the same entry within that bound and with its own index; after the
       drain a link WRITE and READ of a free cell; every frame and counter against the model
     - Lab-min, seed 1: every owner's phase passes alone (``+stall_only``; each silent READ
       answered after 4,144 to 4,150 core cycles, one abort and one answer to it); the
       buffer manager's phase alone and the whole run fail by refused frames (known issues).
       Seen failing first on a copy of the design before the abort in every owner (the same
       test, Lab-min, seed 1): "0 abort pulses with the silent request's tag, expected 1" for
       ``TBL_MAC`` and then every phase (its counter phase never recovered). Seen failing on
       this design before a fix: the queue manager's abort was ignored while its held
       descriptor read looked granted ("0 answers of the owner"). Edge-switch, seed 1: passing
       (every phase, every frame and counter against the model); ``tbl_timeout``,
       ``tbl_timeout_owner`` and ``table_access_live`` also pass in Edge-switch on this
       change
   * - Fast-path row reads of a table other than the counters (register reference, "Table
       access, fast path"): the last eight next-hop entries written with random data through
       ``TBL_CMD``, then read through ``FAST_RDATA0..3`` under line-rate traffic
     - ``fast_table_read`` (Edge-switch, Lab-min)
     - one word at a time (step 1, last word 3): every word against the data written, OKAY,
       ``FAST_STATUS`` ``TBL_OK``, ``FAST_INDEX`` advanced by eight; the same 32 reads
       pipelined (several in flight); step 2, last word 1: words 0 and 1 of every second
       entry, the index advancing after word 1; ``FAST_CTRL`` = ``TBL_PORT_CFG`` and code 27:
       SLVERR with zero data, ``TBL_ERR_OP``, no index step from word 0; every frame and
       counter against the model
     - passing in Lab-min (seed 1). Seen failing first on a copy of the design with a planted
       fault in ``ita_ctrl_fast_regs`` (the index advanced after word 3 whatever
       ``last_word``): "step 2: row 2 word 0" read the previous row (7 errors). Not run in
       Edge-switch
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
       but at most one read and one write were in flight. Passing again with the assertions
       that take the control reset input (``make test``, seed 1): Lab-min 1,708 accesses,
       Edge-switch 1,528, at most 10 reads and 10 writes in flight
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
       ``a_go_one_step``; fixed). With the master dropping its valids in the reset (AXI),
       Lab-min and Edge-switch (``make test``, seed 1): passing, 60 control resets, no wrong
       answer; the two accesses in a core reset answered in 14 and 17 control cycles
   * - Control reset while an AXI4-Lite channel is stalled, the master following the AXI
       reset rule (AMBA AXI and ACE Protocol Specification, "Reset"; control unit chapter,
       "AXI4-Lite slave"): twelve reads of ``ID`` posted back to back with ``RREADY`` low
       until ``ARVALID`` is high and ``ARREADY`` low for four cycles, then ``i_ctrl_rst_n``
       low and ``ARVALID`` low in the same cycle, the reset held 8 control cycles; the same
       with write addresses alone (AW) and write data alone (W)
     - ``axil_reset_stall`` (Edge-switch, Lab-min)
     - no assertion fires (the slave's channel checks ``a_ar_hold``, ``a_aw_hold``,
       ``a_w_hold`` among them); each channel stalls; after each reset an ``ID`` read OKAY
       with its value and a ``SCRATCH`` write OKAY and read back
     - passing (``make test``, seed 1): Lab-min and Edge-switch, AR stalled after 10 of the 12
       reads, AW and W after 2 each. Seen failing first on the design before the assertions
       took the control reset input (``make test`` of a copy of the tree, Lab-min and
       Edge-switch, seed 1): ``a_ar_hold`` stopped the run in the first cycle after the reset
       input fell; run again with ``+verilator+error+limit+100``, ``a_ar_hold``,
       ``a_aw_hold`` and ``a_w_hold`` each fired once, in its channel's case, and every
       access after the resets was answered correctly. On that design ``ctrl_reset_midaccess``
       with the master dropping its valids in the reset (Edge-switch, seed 1) stopped in its
       first round at ``a_aw_hold``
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
       order, each with ``"model_agrees"`` (``true`` for every parsed frame), none with a
       model mismatch, every counter equal to the model's (``exact``:
       routing, learning) or accounted (multicast, scheduler); learned entries and learn
       counters against the model where learning is on
     - passing (Lab-min, seed 1; the scheduler scenario with the admission limits of the
       committed file): ``scenario_routing`` 240 frames, 119 forwarded by a next hop (31 with a
       VLAN push, 50 with an MPLS push), every counter equal to the model's;
       ``scenario_mcast`` 200 frames, 120 replicated into 332 copies, 23 copies edited by a
       member's next hop; ``scenario_sched`` 240 frames, 8 admission and 2 trap-overflow drops;
       ``scenario_learn`` 160 frames, every counter equal to the model's; ``sim_scenario`` 240
       frames (with ``"model_agrees"``: 240 records, every one ``true``, each line read by
       Python's ``json``; the field's check was not seen failing first). Not run in
       Edge-switch (the scenarios name Lab-min ports and table sizes)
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
       egress with the MAC ready, no beat offered and a frame delivered to port 0 queued by
       the scoreboard: from 40 cycles after its last ingress byte to its first egress beat;
       target 0), ``incast_7to1_other_port_drops`` (target 0),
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
   * - Copy descriptor admission (admission chapter)
     - ``mcast_paused_port`` (Edge-switch), see "Multicast, flooding and mirroring"
     - each copy's fate against the admission rule; the ``DROP_COPY_ADMISSION`` count
     - passing (seed 1: 300 copies held, 2,700 refused)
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
     - ``AGE_SWEEPS``, ``AGE_DELETED``, ``AGE_STATUS``; table against the model; ten stations
       of one bucket pair, at least one silent one in the CAM
     - Lab-min passing (seed 1: 2 silent stations and 1 talker in the CAM, 9 aged, 9 kept);
       Edge-switch failing (seed 1: 1 silent station and 1 talker in the CAM; 22 entries aged
       for 21 silent stations: a talker of the bucket pair, MAC 0e:b4:ed:4a:a6:f6 on port 1,
       was aged while it sent every 4,000 cycles, and frames to it then missed)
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
       every other cycle, every insert accepted; the sequencer's worst cases (a /1, the short
       table's longest range, and at every level
       the shortest internal prefix of a node on a host-route pair's path, inserted and
       deleted; and two prefixes of relative length 1 alone on a new path, one pushing the
       other down to that level, and their deletes); random and targeted lookups at one per cycle
       and during inserts and deletes, each equal to the plain longest-prefix model for the set
       before or after the update in progress; table-access statuses and result counts; every
       access answered within the control unit's table timeout (4,096 cycles; a later answer
       is an error); deletes of every route (reclamation: after reset and after every emptied
       set, each level's free-node count read through the table access equals the plan's node
       count, a level past the plan is refused) and refill; reset under lookups;
       node merge: each family filled to its configured count, 90 % deleted and filled to the
       count again, and chains of host-route pairs up to the deepest levels' node count, one
       more refused, one route of each pair deleted and as many chains again
     - ``ita_lpm_tb`` (unit, ``dv/lookup``; Lab-min behavioural and macro seeds 1 to 3,
       Edge-switch seed 2)
     - lookups checked, hits, lookups in an update's window whose two sets differ, longest
       INSERT or DELETE and accesses past the timeout (printed)
     - passing in both configurations since the level plans are sized from the chapter's
       worst-case bound. Seen failing first on the previous plan (sized from a uniform model;
       Lab-min seeds 1 to 3, single runs of the behavioural build): host routes refused at 8 or
       9 of 32 (and, macro build seed 1, random /32s in one /16 at 23 of 32); Edge-switch seed
       2: consecutive /24s refused at 996, host routes at 64, /64s in one /48 at 86. The
       free-node check was seen failing on a copy of the design whose deepest level drops the
       nodes freed into it (``ita_lpm_alloc``, Lab-min behavioural, seed 1: "IPv4 level 4 after
       deleting every route: TBL_OK, 15 nodes free of 16", 58 errors). With the new plans
       (``dv/run_tests.sh``, the three lines above): Lab-min seeds 1 to 3 behavioural and macro
       passing, longest INSERT or DELETE 808 to 834 cycles. Edge-switch seed 2 with the
       IPv4 refill and pair chains at the bound's 2,048 nodes: stopped by its 2,400 CPU-second
       limit without a verdict (2,766 s of wall clock); Edge-switch now runs the refill and
       pair chains for IPv6 only (IPv4's run at Lab-min), not yet run to its verdict. With the
       update rule built (the same three lines, Edge-switch with ``+short``): passing, longest
       INSERT or DELETE at Lab-min 1,714 to 1,742 cycles (the directed IPv6 /57 insert whose
       range goes through the spare node), at Edge-switch 887 (the short table's /1 delete)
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
       on these four logs; the rest of ``make perf`` was not run. With the level plans sized
       from the worst-case bound (the ``PERF`` build of ``run_perf.sh`` run by hand, seeds 1 to
       4; the aggregation and the rest of ``make perf`` not run): accept 1.000, IPv4 realistic
       6,942 to 7,048, IPv6 realistic 2,048 (none refused), consecutive /24s 7,923 to 7,965,
       host routes 7,933 to 7,963, /64s in one /48 2,048 (none refused), longest update 518 to
       531 cycles (a /1 in the short table): every figure PASS. With this release's abort and
       root grant cut (the same build and runs by hand, seeds 1 to 4): accept 1.000, IPv4
       realistic 6,902 to 7,080, IPv6 realistic 2,048, consecutive /24s 7,918 to 7,958, host
       routes 7,921 to 7,944, /64s in one /48 2,048, longest update 657 cycles on every seed
       (the directed /1 in the short table, added after the runs above): every figure PASS
   * - Prefix-match update rule: a lookup sees the route set before or after the whole
       update, never a mix (the chapter's "Update rule")
     - ``ita_lpm_tb`` (every line of ``dv/tests.list``): for every lookup whose window overlaps
       an update and whose result differs between the model's sets before and after it, the
       responses in issue order: once one has seen the set after, a later one that sees only
       the set before marks the update as seen mixed
     - ``lpm_updates_seen_mixed`` (target 0), the first five such updates printed (``MIXED``)
     - passing since the rule is built (spare nodes, two banks of the root and the short
       table; ``dv/run_tests.sh``, every ``ita_lpm_tb`` line: Lab-min behavioural and macro
       seeds 1 to 3, ``ita_lpm_tb.init``, Edge-switch seed 2 with ``+short``): 0 updates seen
       mixed. Seen failing first on the engine that rewrote an internal prefix's range in place
       (the design it targets; its known-fail line): Lab-min behavioural and macro seeds 1 to
       3, 18 to 23 updates (the deletes of /17s, /25s and /9s of Lab-min's stride-8 levels and
       the short table's /1), ``ita_lpm_tb.init`` 18, Edge-switch seed 2 (``+short``) 4 (the /1
       inserted and deleted in both families, 128 short-table entries). On copies of the built
       engine with one planted fault each: the parent entry left on the node by the swap to the
       spare (``ita_lpm_tb.init``, Lab-min seed 1): 9 updates seen mixed (deletes of a /17, a /25
       and a /9); the first pass of a root or short-table range written into the live bank
       (``ita_lpm_tb.edge``, seed 2, ``+short``): 4 (the /1 in both families); the drain after
       the swap and the flip cut to one cycle (``ita_lpm_tb.init``): passing, as it must: a
       lookup reads a node two cycles after its parent entry (the root one cycle after its
       request), and the second pass's first write comes at least six cycles after the swap's
       grant or the flip, so the drain of ``LPM_LATENCY + 2`` cycles is a margin at these writes
   * - Prefix-match abort: ``TBL_OP_ABORT`` of the control unit after a timeout
     - ``ita_lpm_tb`` (every line): an abort while idle; an ``INSERT`` held during the clear
       sweep after reset, then its abort; a ``SEARCH`` and an ``INSERT`` of a /32 whose walk
       waits for the root while IPv4 lookups come in every cycle (no answer in 200 cycles),
       then their aborts; after them a ``SEARCH`` (``TBL_ERR_MISS``: nothing installed) and an
       ``INSERT`` and ``DELETE`` that succeed
     - each abort answered exactly once within three (six at the root) cycles, ``TBL_OK``, the
       abort's tag, no data, and no other response
     - passing on this release's engine (Lab-min behavioural and macro seeds 1 to 3, Edge-switch
       seed 2). Seen failing first on a copy of the tree with the engine before the abort was
       added (``ita_lpm_tb.init``, Lab-min seed 1, 7 errors): the idle abort answered
       ``TBL_ERR_OP`` as an unknown operation; the abort in the sweep took the held
       ``INSERT``'s place and was answered only after the sweep (``TBL_ERR_OP``, taken by the
       next access as a wrong tag); the aborts at the root never answered
   * - Prefix-match reset out of a random initial state: no property judges a register before
       the first reset edge has set it
     - ``ita_lpm_tb.rand_init`` (``+rand_init``; Lab-min behavioural and macro, Edge-switch
       behavioural, seeds 1 to 32): the reset from time 0, the clear sweep, every level's
       free-node count through the table access, lookups back to back during the sweep and
       for 200 cycles after it
     - no assertion or simulator error, both tables ready within the sweep's bound, every free
       count the plan's node count, every lookup the empty model's miss
     - Seen failing first on the design it targets (the merged update rule, whose sequencer's
       range and node modules had properties without ``disable iff``): the Lab-min behavioural
       and macro builds of this test, seeds 4 to 31, fail at seeds 13, 18 and 25, at the first
       clock edge (5 ps), each with one assertion on the random initial state: ``a_merge_prefix``
       (``ita_lpm_update_node``, IPv6) at 13, ``a_batch_complete`` (``ita_lpm_update_range``,
       IPv4) at 18, ``a_range_bound`` (IPv6) at 25; the full ``ita_lpm_tb`` (macro build)
       fails the same way at seeds 13, 18 and 25 of 4 to 40 (the Edge-switch build of the
       test was not run on that tree). Passing with every property of
       those two modules disabled in reset (``make test TESTS='^ita_lpm_tb(\..*)?$'``): all
       96 runs of this test (about 0.1 s of CPU each), and ``ita_lpm_tb`` Lab-min behavioural
       and macro seeds 1 to 3, ``ita_lpm_tb.init`` and ``ita_lpm_tb.edge`` (seed 2,
       ``+short``; longest INSERT or DELETE 887 cycles) with it, 0 updates seen mixed;
       ``routing`` Lab-min seeds 1 and 2 on the same tree (the Edge-switch top level was not
       rebuilt with it)
   * - Routed IPv4 and IPv6 traffic on all ports mixed with bridged traffic; TTL 0 and 1
       traps, router-address and IPv4-options traps, route miss (drop, then trap), default
       routes, next hops of every action; route updates under traffic
     - ``routing`` (top level, Lab-min and Edge-switch)
     - every frame and counter against the model (``ita_l3_model``)
     - passing (``make test TESTS=^routing$``: Lab-min seeds 1 and 2, 720 frames each, 461 and 429 routed, 232 and 235 forwarded by a route, 214 counters equal to the model's; Edge-switch seeds 1 and 2, 1,440 frames each, 887 and 913 routed, 537 and 490 forwarded by a route, 550 counters equal to the model's). With this release's prefix-match sequencer and without the timeout read-back (``CONFIG=lab_min`` and ``CONFIG=edge_switch``, seeds 1 and 2, now both configurations in ``dv/tests.list``): passing, Lab-min 437 and 414 routed of 720, Edge-switch 918 and 917 routed of 1,440. With the prefix-match level plans sized from the worst-case bound (``LPM_LATENCY`` 31 at Edge-switch; ``dv/run_tests.sh``, Lab-min seeds 1 and 2, Edge-switch seed 1): passing, Lab-min 475 and 458 routed of 720, Edge-switch 936 of 1,440; ``edit`` in Edge-switch (seed 1) passing, 1,421 routed copies of 1,853 frames. With the prefix-match abort and the root's grant cut (``dv/run_tests.sh``, Lab-min seeds 1 and 2): passing, 470 and 441 routed of 720; ``ecmp`` seeds 1 and 2 and ``scenario_routing`` passing; Edge-switch seed 1 (under the Edge-switch build lock, once): passing, 906 routed of 1,440, ``ecmp`` seeds 1 and 2 and ``scenario_routing`` passing, ``idle_latency_routed`` its known fail at 72.1 cycles
   * - Ternary ACL: random rules with overlapping masks and priorities in both key modes, every
       action (permit, deny, trap, mirror to a MAC port and to the CPU port, egress queue), a
       rule rewritten under traffic, rule read-back, hit counters
     - ``acl`` (top level, Lab-min and Edge-switch)
     - every packet's matched rule (bound probe at the resolver's ACL input), decision,
       delivery and counter against the model (``ita_acl_model``); every rule's hit counters;
       ``acl_rule_mismatches`` (target 0)
     - see "Ternary ACL" below
   * - Ternary ACL unit: random rules and lookups in both key modes, rule read-back, rules
       rewritten under traffic (a lookup in every cycle with the direct compare), the result
       latency; both match structures (ACL chapter, "Structure")
     - ``ita_acl_tb`` (``dv/acl``; Lab-min: direct compare; Edge-switch: chunk memories,
       behavioural and macro RAMs)
     - every result's hit, rule and action against the model (``ita_acl_model``), exactly
       five cycles after its parse result; under an update the old rule with its old profile
       or the new one with its new profile, never a mix, and never the old after the new;
       every word of every written rule read back; with the direct compare the update's busy
       time (two cycles after the answer, three with the IPv6 key); every result's mirror
       fields (``mirror_ok``, ``mirror_port``) against rule 10's mirror-port condition at its
       cycle A under changing mirror and port settings; every rule's hit counters
       (``TBL_ACL_COUNTER``, frames and bytes) after each mode's run against the commits of
       the model's hits, the last rule of the mode hit
     - see "Ternary ACL" below
   * - ACL at line rate with every rule in use; lookups from a backlog
     - ``acl_line_rate`` (Edge-switch)
     - ``line_rate_64b_acl_drops`` (target 0), ``acl_lookup_accept_per_cycle`` (target 1.000)
     - see "Ternary ACL" below
   * - ACL hit counters' table port, every operation (ACL chapter, "Hit counters")
     - ``acl_counter_status`` (Edge-switch, Lab-min)
     - ``WRITE`` at 0, 1, 100 and 511 (Lab-min 0, 1, 8 and 15) and at ``R4``, ``INSERT``,
       ``DELETE`` and ``SEARCH``: SLVERR and ``TBL_ERR_OP``; ``READ`` at ``R4``, ``R4`` + 1
       and 0xFFFFFF: SLVERR and ``TBL_ERR_RANGE``; ``READ`` in range: OKAY, ``TBL_OK`` and the
       model's count, also after the refused writes; every expected status from the ACL
       model (``ita_acl_model::counter_status``)
     - passing (``make test``, seed 1): Lab-min and Edge-switch, 15 accesses each. Seen failing
       first on the design before the read-only status (seed 1, 5 errors in each
       configuration): every ``WRITE`` (Lab-min at 0, 1, 8, 15 and 16, Edge-switch at 0, 1,
       100, 511 and 512) answered SLVERR with ``TBL_ERR_RANGE``; the other operations and the
       reads were answered as expected
   * - The ACL through the C driver over DPI-C: profiles, ``ACL_CTRL``, rules and hit
       counters (``ita_acl_config``, ``ita_acl_profile_set``, ``ita_acl_profile_get``,
       ``ita_acl_wait_idle``, ``ita_acl_rule_write``, ``ita_acl_rule_read``,
       ``ita_acl_counter_read``), both key modes, scapy frames
     - ``acl_driver`` (top level, Lab-min and Edge-switch); ``acl_corpus_check`` (the frames'
       file against its generator)
     - every profile read back through the driver and as the register (the register
       reference's field layout, computed in the test), ``ACL_CTRL`` read back, out-of-range
       arguments ``ITA_ERR_ARG``; every written rule read back through the driver; every
       frame's decision, matched rule and delivery against the model; every written rule's
       hit counters through the driver against the model's count, a read past the rules
       ``TBL_ERR_RANGE``; ``acl_driver_mismatches`` (target 0)
     - see "Ternary ACL through the software driver" below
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
     - ``collision_bp`` (Edge-switch, directed): pairs of frames A then B from two ports,
       packed by the aggregator into one shared word from a stopped-core backlog (a leading
       frame that ends one lane before A's lane, so that A starts at the lane that puts the
       stage's header of both in one word, chosen from the reference model's header offsets);
       B's stack before the stage is shorter than A's. Stage 3 (first MPLS label: A with two
       tags and one label at lane 6, B with one label), stage 4 with stage 5 (second label and
       the IPv4 header: two tags and two labels at lane 5, B with two labels) and stage 8 (UDP:
       two tags and two labels at lane 2, B untagged), each once with every sink ready and once
       with the destination port paused across the backlog; then one 1522-byte IPv4 frame with
       no TCP or UDP header (ICMP). ``random_unicast`` also reaches collisions by chance
     - ``cg_collision.x_stage_bp`` (computed from the results' header offsets and start lanes
       at the parser probe); the test requires each case's collision at its stage with its
       back-pressure flag, and none with the other flag, in the probe's counts
       (``ita_probe::n_collision_at``); ``cg_stack.x_l3_l4_size`` ``ipv4_x_none_x_max``
     - passing (seed 1, Edge-switch: A at lanes 6, 5 and 2 as planned; stages 3, 4, 5 and 8
       each collided once without and once with back-pressure; 25 frames against the model,
       strict counters). Seen failing on faults planted in a copy ("Verification closure",
       ``collision_bp``). Stages 0 to 2 cannot collide (their header offset is the same in
       every packet and B starts at least 64 bytes after A); 6 and 7 are not reached (excluded
       with their reason). Lab-min: the collision cannot occur in a 128-bit word (header
       parser chapter, "Where the second extractor is built"); no Lab-min run
   * - A learn or CPU write to the entry being looked up in the same cycle
     - ``cpu_write_race`` (Edge-switch, Lab-min): CPU writes and learns (station moves), each
       deposited while a stopped-core backlog of frames to the key is looked up at the bus
       rate; ``learning`` phase 6 (Edge-switch, Lab-min): a station move learned while a stream
       to the station runs (frames in the window may take either port)
     - every destination lookup of the key against the read-after-write rule at the
       exact-match ports (the port of the last write deposited in cycle ``d`` with ``d - 1`` at
       or before its request cycle); the lookups read in the deposit cycle (same-cycle) and
       from the pending register before its drain are counted per deposit, at least three
       same-cycle reads for each kind; at the frame level, per ingress port the switch from the
       old to the new port happens once
     - passing; same-cycle reads counted and required ("Verification closure: checks that can
       fail"), and the test fails with the forwarding removed in a copy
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
     - ``exhaustion`` (Edge-switch, Lab-min; every flood's drain ends with the exact leak check)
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
       ``PARSE_CKSUM_COUNT`` 12, equal to the frames sent with the flags). The policy is now set
       through the driver (``ita_parse_depth_policy``) and read back: passing in Lab-min
       (seed 1); with the driver's bit inverted on a copy it failed ("PARSE_CTRL 00000001
       after the trap policy", 49 errors); Edge-switch not run again

Runs of this change (``make test``): the unit variants above and ``parser_corpus_check`` on
the final RTL; ``parse_depth`` and ``registers`` (both configurations), ``routing`` (Lab-min,
seeds 1 and 2), ``obs_capture``, ``obs_trace`` and ``random_unicast`` (Lab-min, seeds 1 and 2
for the last) passing on the RTL before the last restructure of the MPLS and extension-header
decoders (one offset add per decoder); on the final RTL ``parse_depth`` (both
configurations) and ``random_unicast`` (Lab-min, seeds 1 and 2) were run again and pass. The rest of
the suite was not run.

The parser's last-cycle timing change (header parser chapter, "Register mask and latency" and
"Timing": ``STAGE_L4``'s unwritten fields from its register, the L4 room registered before
its decoders) changes no result, latency or handshake; the tests above check it. Its two
new assertions in ``ita_parse_stage`` were each seen failing first on a fault planted in a copy
of the tree, with the unit testbench: ``a_l4_fields`` (the last stage changes no field but its
own) with the TCP decoder also clearing ``ip_ttl`` (``ita_parser_tb.lab``, seeds 1 and 2: both runs
stopped by the assertion); ``a_checks_reg`` (the registered room equals that of the
registered link; first written for the room and the fixed-part checks together) with the
register loading in every cycle instead of with the chain's ``advance`` (``ita_parser_tb.edge`` and ``.lab``, seeds 1 and 2: all four runs stopped by
the assertion). On the tree of the change: every ``ita_parser_tb`` line (seeds of
``dv/tests.list``: ``edge`` and ``lab`` seeds 1 and 2, ``perf``, the six mask variants) and
``parser_corpus_check`` pass; no top-level test was run on it.

The parser's word compare of a late position (header parser chapter, "Timing": the word step
taken off the word index, not added to the position, in the extractors whose position follows
the previous stage's decoder in the same cycle, ``ita_parse_late_pos``: ``STAGE_MPLS1`` and
``STAGE_L4`` at the shipped mask) changes no result, latency or handshake and adds no test or
assertion; the tests above check it. With a fault planted in a copy of the tree (the step
added to the word index instead of taken off it in that compare), ``ita_parser_tb.edge`` and
``.lab`` failed, seeds 1 and 2 (551 and 554 errors at Edge-switch, 1,628 and 1,640 at Lab-min).
Outside the suite, a Yosys SAT equivalence check (``miter -equiv``, ``sat -prove``, run by
hand) of ``ita_parse_getbyte`` with the late-position compare against the compare with the
add, for ``STAGE_MPLS1``, ``STAGE_L3`` and ``STAGE_L4`` in both configurations, found no
difference; with the planted fault it found one (Lab-min, ``STAGE_L4``). Mutant ``m05``'s line
in ``ita_parse_stage`` had moved with the earlier last-cycle change (its row no longer applied);
its row names the line again (425), and ``MUTANTS='^m05$' make mutants`` kills it (the
stage's assertion on the second packet's start, ``ita_parser_tb.lab``, baseline passing).
On the tree of the change: every ``ita_parser_tb`` line (seeds of ``dv/tests.list``: ``edge`` and
``lab`` seeds 1 and 2, ``perf``, the six mask variants) and ``parser_corpus_check`` pass; at the
top level ``parse_depth`` (Edge-switch and Lab-min, seed 1) and ``acl`` (Edge-switch, seed 1)
pass; ``make lint`` passes. The rest of the suite was not run on it.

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

The corpus also holds, for the reference model only (``top`` 0: the ``edit`` replay programs
neither the ACL nor the VLAN table), 135 cases of the DSCP rewrite (rule 7: every stack,
bridged and routed copies with a MAC-only edit, a VLAN push, a VLAN pop with a two-label push,
an MPLS pop and a swap, DSCP 0, 63, the received DSCP and random ones; six IPv4 checksums at the
end-around carry, bridged and routed; TTL 1 and 0 beside the rewrite; a non-IP copy) and 56
cases of the VLAN table's tagging (rule 2b: no tag, one tag with TPID 0x8100 or 0x88A8, two
tags, a tag over a label, a non-IP frame, each to an untagged and a tagged member port, with
and without a DSCP rewrite, at 60 bytes and longer), 1,090 cases in all. scapy builds their
expected frames (the IPv4 checksum recomputed over the header); ``ita_edit_model_tb`` checks the
model's rules 2b and 7 against them, and the ``acl`` and ``vlan_bridging`` tests check the
switch against that model. Seen failing first (planted faults in copies of the model, never
committed): without rule 7 ``ita_edit_model_tb`` fails on 116 of the 135 DSCP cases (the other
19 rewrite to the received DSCP or have no IP header); with the VLAN table's pushed tag given
TPID 0x88A8 it fails on the 12 cases that push a tag.

MPLS TTL models of a pop (rule 4, ``EDIT_CTRL.mpls_ttl_uniform``): 132 corpus cases, each under
the pipe and the uniform model: the pop of the last label over IPv4 (0 to 2 tags, with
options) and IPv6 (0 to 2 tags, with extension headers) and of one of two labels over IPv4 and
IPv6, with the popped label's TTL at 0, 1, 2, above, below and one above the IP TTL; and with a
DSCP rewrite (both checksum terms, model only), a VLAN push and a VLAN pop. scapy builds the
expected frames (the IP TTL or hop limit, or the second label's TTL, set to the label's TTL
less one, the IPv4 checksum recomputed); 126 of them are top-level cases, replayed by ``edit``
with ``EDIT_CTRL`` written before each batch (a batch holds cases of one model), and ``edit``'s
random phase sets the model at random in each round. Seen failing first: with the model's
TTL-model input held at pipe (a copy of ``ita_edit_model_tb``), ``ita_edit_model_tb`` fails on
the 66 uniform cases (66 edited frames differ); the new ``edit`` on the design before the
change (Lab-min, seed 1) fails: the ``EDIT_CTRL`` write is answered with SLVERR and the first
uniform case (``mttl_uniform_m1_ipv4_l0``) leaves with the pipe model's IP TTL, unmatched.

``edit`` sets the TTL model, in both phases, through the software driver over DPI-C
(``ita_edit_ctrl_set``) and reads it back (``ita_edit_ctrl_get``, checked against the value
set); the pop cases then check the driver's setting against scapy's frames. Seen failing first:
with the setter writing bit 1 instead of bit 0 (a copy of ``sw/ita_driver.c``, Lab-min, seed 1,
stopped after the first uniform cases), the read-back returns 0 after every uniform setting
and every uniform case (``mttl_uniform_m1_ipv4_l0`` first) leaves with the pipe model's IP TTL
(first difference at byte 22, the IPv4 TTL), unmatched. With the driver as committed ``edit``
passes (``make test``): Lab-min seeds 1 and 2, Edge-switch seed 1, every one of the 1,053
top-level corpus cases equal to scapy's frame.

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
(target 40, known issue; 65.7 on earlier builds; 76.0 with the prefix-match level plans sized
from the worst-case bound, ``LPM_LATENCY`` 31). After the routing set-up of ``routing`` and ``edit`` moved into one
base class (``ita_test_l3_base``): ``routing`` passes in Lab-min and Edge-switch (seeds 1 and
2 each), ``edit`` in Lab-min (seeds 1 and 2). Not run: ``edit`` in Edge-switch,
the whole ``make test`` and ``make perf``.

802.1Q bridging and multicast list sizing
-----------------------------------------

Written from :doc:`units/action_resolver` ("802.1Q bridging", rules 4a, 6 and 8),
:doc:`units/packet_editor` (rule 2b and the end-step rule) and
:doc:`units/multicast_replicator` ("Sizes"). The reference model holds the VLAN table as
written through ``TBL_VLAN`` and ``VLAN_CTRL.enable`` (``ita_resolver_model``): the ingress
filter before the routing rules, per-VLAN learning, the flood domain of a flood, the VLAN of
every bridged forward; the editor model (``ita_edit_model::vlan_tagged``) removes the outer
tag for an untagged port or pushes {0x8100, PCP 0, DEI 0, VID} for a tagged one; the
multicast model copies a flood only to the ports of its domain and sizes the list at one node
per port and group. The scoreboard compares every transmitted frame with the model's byte for
byte and the bus probe every decision's ``flood_ports``, ``edit.bridged`` and
``edit.vlan_vid``.

* ``vlan_bridging`` (top level, both configurations): VLANs 5, 6 and 7 written and read back
  through ``TBL_VLAN`` (a VID past the table answers ``TBL_ERR_RANGE``); access ports (untagged
  members, the VLAN as default VID) and trunk ports (tagged members of two VLANs); VLAN 6 with
  learning off; known unicast between every pair of stations of a VLAN (access to trunk leaves
  tagged, trunk to access untagged, trunk to trunk unchanged) at lengths 60 to 199; broadcast
  and unknown unicast from every member port, flooded in the VLAN's members only; ingress
  filtering (a VLAN without members, a trunk's frame of a VLAN it is not in, an access port's
  tagged frame of another VLAN); a group MAC entry of VLAN 5 with an access port, a trunk and the
  CPU port as members, copies tagged per port; counters, learned entries and the free count at
  the end. The test fails unless tags were pushed and removed, frames filtered, floods and
  copies made and sources learned.
* ``line_rate_vlan_untag`` (Edge-switch): 64-byte frames arriving tagged on all eight ports at
  25G wire timing, every port an untagged member of the stations' VLANs, so every frame leaves
  as 60 bytes; figure ``line_rate_64b_vlan_untag_drops`` (target 0; 20,000 packets in
  ``make perf``, 4,000 in ``make test``).
* ``line_rate_vlan_tag_sweep`` (Edge-switch): untagged frames, every port a tagged member, so
  every frame leaves 4 bytes longer, offered at the egress wire rate of the tagged frame (the
  drivers book ``L + 28`` byte-times per frame); figure
  ``line_rate_vlan_tag_sweep_worst_drops`` (target 0): every length from 60 to 200 bytes with
  2,000 packets each in ``make perf`` (in ``SWEEP_PARTS`` parts), lengths 60, 64, 65, 125,
  128, 192 and 200 in ``make test``.
* ``line_rate_vlan_untag_sweep`` (Edge-switch): tagged frames on all eight ports at 25G wire
  timing (the drivers book ``L + 24`` byte-times per frame), every port an untagged member of
  the stations' VLANs, so every frame leaves 4 bytes shorter (padded to 60); figure
  ``line_rate_vlan_untag_sweep_worst_drops`` (target 0): every length from 60 to 200 bytes with
  2,000 packets each in ``make perf`` (in ``SWEEP_PARTS`` parts), in ``make test`` the lengths
  whose copies keep their word count (69, 95, 128, 133, 135: above one read-port slot per cycle
  at line rate if each took an extra slot) and those beside them that end a word earlier (65,
  68, 132). At every length the frames untagged by the VLAN table (the model's count) must be
  all those sent, and the editor's extra slots (``ita_edit_slot_probe``) must equal the
  reference model's rule (``ita_edit_model::extra_slots``, from the packet editor chapter,
  "Slots") summed over the length's frames: none for a frame that leaves shorter.
  ``line_rate_vlan_untag`` and ``line_rate_vlan_tag_sweep`` run the same per-length checks
  (a tag pushed: one extra slot for a frame that grows into one more word).
  Seen failing first: on a copy of the tree with this test and today's editor, reader and
  edit record (a frame of two words or more that shrank and kept its word count took the end
  step), Edge-switch, seed 1, ``make test`` form: the run fails with 5 errors, one per length
  whose copies keep their word count, each ``length <L>: 2000 extra editor slots, the rule
  gives 0`` (69, 95, 128, 133, 135; 65, 68 and 132, which end a word earlier, took none and
  passed); no packet was lost (``line_rate_vlan_untag_sweep_worst_drops`` 0), so the failure is
  the slot count, not drops. ``vlan_bridging`` on the same copy (Edge-switch, seed 1)
  fails with one error, ``scapy cases: 8 extra editor slots, the rule gives 5``.
  Status on the committed tree (``make test``, seed 1): ``line_rate_vlan_untag_sweep`` passes
  (every length 0 extra slots, 0 drops, each offered at 0.995 or more of line rate; 54 s of
  CPU); ``line_rate_vlan_untag`` and ``line_rate_vlan_tag_sweep`` pass with their per-length
  slot checks (the tag sweep: 2,000 extra slots at each of 64, 125, 128 and 192 bytes, none at
  60, 65 and 200, as the rule gives). The ``make perf`` form (``+vlan_lens=all
  +sweep_part=<i> +sweep_parts=8`` for ``i`` 0 to 7, run one after another by
  ``dv/top/ita_top_run.sh`` on the Edge-switch testbench, seed 1) passes in every part:
  ``line_rate_vlan_untag_sweep_worst_drops`` 0 at all 141 lengths (282,000 packets), no extra
  slot at any length, each length offered at 0.9956 or more of line rate (the lowest at 169
  bytes); the figure as the script's ``sweep_figure`` forms it from the eight part logs: 0,
  PASS (the whole ``make perf`` was not run).
* ``mcast_full_groups`` (Edge-switch): all 1,024 groups with all nine ports (every MAC port
  and the CPU port) at once, 9,216 list nodes, a group MAC entry each, one frame to every group;
  every packet must make nine copies, all delivered, strict counters, free count back at reset.
* ``multicast`` (Lab-min): phase 3 (``FLOOD_VLAN``) now writes the VLAN table's member sets of
  its VLANs and expects floods inside them; the group-entry layout of the test's set-up follows
  the wider node index.

Status (``make test TESTS=... CONFIG=...`` and ``dv/top/ita_top_run.sh`` on this branch):
``vlan_bridging`` passes in Lab-min (seeds 1 and 2) and Edge-switch (seeds 1 and 2).
``line_rate_vlan_untag`` passes in Edge-switch (4,000 packets, every one untagged by the
editor): ``line_rate_64b_vlan_untag_drops`` 0, offered 0.4536 packets per core cycle (line rate
0.4545). ``line_rate_vlan_tag_sweep``: at lengths 60, 65, 95, 100, 130, 135, 165, 170 and 200,
2,000 packets each (``+vlan_lens=all +sweep_part=0`` and ``5`` of ``+sweep_parts=35``), no
packet lost (``line_rate_vlan_tag_sweep_worst_drops`` 0), every frame tagged, offered at 0.99
or more of the tagged frame's wire rate; its first short form (13 lengths of 800 packets) lost
nothing either but failed its premise check (offered 0.968 of the rate: 100 frames per port
are too few for the measurement), hence 2,000 packets per length now; the short form was not
run. The full forms of ``make perf`` (its plusargs, run by ``dv/top/ita_top_run.sh`` on the
Edge-switch testbench, seed 1, two runs at a time), on the tree with the fold (packet editor
chapter, "Slots"): ``line_rate_vlan_untag +vlan_full`` passes, ``line_rate_64b_vlan_untag_drops``
0 of 20,000, offered 0.4544 packets per core cycle (line rate 0.4545), 43.9 s of CPU;
``line_rate_vlan_tag_sweep +vlan_lens=all +sweep_part=<i> +sweep_parts=8`` for ``i`` 0 to 7
passes, ``line_rate_vlan_tag_sweep_worst_drops`` 0 in every part (141 lengths, 282,000
packets, each length offered at 0.9957 or more of the tagged frame's wire rate, the lowest at
165 bytes), 773.3 s of CPU in all (81 to 108 s a part). ``mcast_full_groups`` (Edge-switch,
seed 1, 4,319 s): all 1,024 groups of nine members and their MAC entries were written and taken (9,216 list
nodes), 550 counters equal the model's (strict), but only 1,015 of the 1,024 frames made nine
copies (9,135 copies in all), so the test fails on its own count (known-fail); the nine other
frames were not looked into. In Lab-min after the
change: ``edit`` (seeds 1, 2), ``routing`` (1, 2), ``mcast_driver``, ``mcast_exhaustion``,
``registers``, ``table_access_live``, ``sw_driver`` (1, 2) and ``random_unicast`` (1, 2) pass;
``multicast`` (seeds 1 to 3) and ``mcast_full_group`` first failed on a layout left in the
tests' table check (the group entry's old bit positions); after that fix both pass (seeds 1 to
3, and 1). Unit testbenches after the change: ``ita_ctrl_tb`` (both configurations, seeds 1 and
2; its undefined table codes are now 27 to 31), ``ita_qm_tb`` and ``ita_bufq_chain_tb`` (all
their configurations) pass; ``make lint-top lint-format``, ``make elab`` and ``make -C sw
check`` pass.

Seen failing first: on a copy of the tree with ``VLAN_CTRL.enable`` tied to 0 in
``ita_ctrl_vlan_regs`` (the design's behaviour before the VLAN table: no filter, no per-VLAN
flooding or learning, no tagging by the table), ``vlan_bridging`` fails in Lab-min, seeds 1 and
2, with 227 errors: the first is an untagged 60-byte frame on trunk port 2 where the model
expects it tagged with VLAN 5, then tagged frames on access ports. On the first RTL of this
change the test failed at its first ``TBL_VLAN`` write (``TBL_ERR_OP``: the control unit still
took code 20 as undefined). The same copy also carries the list sizing of the previous design
(``4 * G`` nodes) and its end-step rule: in Edge-switch ``line_rate_vlan_untag`` fails there
(64-byte frames leave still tagged where the model expects them untagged) and so does
``line_rate_vlan_tag_sweep`` (14,068 errors, frames leave untagged); both failures show the
missing tagging, not the end-step rule, whose effect on drops was not isolated. Its ``mcast_full_groups``
run (the list of ``4 * G`` nodes) had not ended when this was written.

Scapy cases of ``vlan_bridging`` (its first phase, both configurations) and
``vlan_corpus_check`` (script): ``dv/corpus/gen_vlan_cases.py`` builds with scapy, for the
test's VLAN set-up, the input frames and the frame each egress port must send, into
``dv/tests/cases/vlan_bridging.hex`` (generated, checked against the generator by
``vlan_corpus_check``): 21 cases for Lab-min and 29 for Edge-switch. Access to trunk (the tag
pushed with the port's default VID; 60, 64, 124, 127 and 200 bytes), trunk to access (the tag
removed: 64 to 60 bytes, 60 padded back to 60, 65 to 61, 130, an 0x88A8 outer tag, a second tag
kept), trunk to trunk and access to access (unchanged), broadcasts and unknown unicast flooded
(each copy tagged or untagged per egress port), the VLAN A group's copies (the CPU port a
tagged member), and ingress-filter drops (a VLAN without members, a VLAN without the ingress
port, an access port's tagged frame of another VLAN, a trunk's untagged frame of its default
VLAN 1). The test sends every case of its configuration; each case's verdict must name
scapy's ports (or drop with ``DROP_VLAN_FILTER``), and each copy must leave byte for byte as
scapy's frame. Over the phase, the editor's extra slots (``ita_edit_slot_probe``, bound into
``ita_editor``) must equal the packet editor chapter's rule ("Slots") summed over the copies,
as the reference model gives it (``ita_edit_model::extra_slots``): one for a copy that grows into
one more word, else none, and one more per copy in Lab-min (the look-ahead flush).

Seen failing first: (1) Edge-switch, seed 1, on a copy with the editor of the tree before the
fold (every frame that shrank and kept its word count took the end step) and a tracer fault of
its own (below), never committed: the run fails with one error, ``scapy cases: 15 extra editor
slots, the rule gives 8`` (the seven one-word copies untagged to 60 bytes took an extra slot
each); all 47 copies left as scapy's frames and the 5 filtered cases were dropped. A first run
of the test, before its group set-up was fixed, on an earlier copy with the same editor, also
failed on the group's copies, which did not match scapy's frames (zero MAC addresses, an IP
TTL decremented): ``set_group`` had given the group's nodes random edit indices, so its copies
were routed copies edited by those next hops and never tagged by the VLAN table, as the model
agreed; phase 4 had not checked tagging of group copies. The set-up now gives the group's nodes
edit index 0. (2) Lab-min, seed 1, on a copy with the VLAN's untagged bit inverted for port 2
in ``ita_edit_rec`` (never committed): ``7 of 28 copies and drops differ from scapy's`` (every
copy to the trunk port 2 left wrong: ``port 2 sent no copy`` that matched), 63 errors in all
with the scoreboard's.
Status (``make test``, the committed tree): ``vlan_bridging`` passes in Edge-switch (seeds 1
and 2: 29 cases, 5 extra slots as the rule gives) and Lab-min (seeds 1 and 2: 21 cases, 26
copies, 26 extra slots as the rule gives), and ``vlan_corpus_check`` passes (50 cases).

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
       ``SNAP_CTRL.go`` as the next accesses after a go; with the ternary ACL on, a frame
       that matches a permit rule with a queue and a DSCP rewrite, one that matches a deny
       rule and one that matches no rule (the record's ACL fields, word 6)
     - ``obs_trace`` (Lab-min; Edge-switch in ``make perf``)
     - every field of every record against the model (all eleven stages, verdicts 1 to 6, the
       count of refused copies, every editor field); the model's decision of the kind named;
       TRACE_STATUS; IRQ_RAW bit 8; SLVERR and ``TBL_ERR_BUSY`` of the snapshot reads, SLVERR
       of the second go; figure ``trace_record_mismatches`` (records that differ or did not
       come)
     - passing (Lab-min, seeds 1 and 2, and Edge-switch, seed 1, run alone: 60 records each,
       every field equal). With the ACL fields of the record (every record's ``acl_seen``,
       ``acl_hit``, ``acl_rule``, ``acl_action`` against the ACL model) and the three ACL
       records: passing in Lab-min, seed 1 (63 records, 1,347 s; again on the committed tree,
       794 s); ``trace_under_load`` passing
       in Lab-min, seed 1; not run in Edge-switch. Seen failing first: with the tracer's ACL
       hit tied to 0 in a copy (never committed), ``obs_trace`` fails at its first record
       (word 6 differs in ``acl_seen``) and at every record after it (run stopped after three).
       With the load-balancing fields (word 0 ``flow_hash`` to ``ecmp_group``, word 5 ``lag``
       to ``lag_member``): passing in Lab-min and Edge-switch, seed 1, 63 records each
       (section "Packet trace of load balancing")
   * - Every counter, histogram bin and watermark after a random run, through the C driver
     - ``obs_counters`` (Lab-min, seeds 1, 2; Edge-switch ``+obs_per_port=16``)
     - the environment's counter check; ``ita_counter_snapshot``/``ita_counter_read`` of every
       counter; ``ita_hist_read`` and ``ita_watermark_read`` of every bin and watermark;
       ``ita_capture_status``; ring capture entries; figure
       ``counter_mismatches_after_random_run``
     - passing (Lab-min, seed 1, on the design before the tracer's new fields: 214 counters,
       320 bins, 26 watermarks, 0 mismatches; Edge-switch, seed 1, ``+obs_per_port=16``: 550
       counters, 576 bins live and in the snapshot, 82 watermarks, 0 mismatches)
   * - Live counter rows, histogram bins and watermarks written by index while traffic runs
       (statistics chapter, "Table writes"; observability chapter, "Queue watermarks" and
       "Latency histogram")
     - ``counter_write`` (Lab-min and Edge-switch)
     - random row writes (even index), byte-counter writes (odd index), writes of the
       two-bank port and reason drop counters, of zero and of random values, biased to two
       ports at line rate; bins of their queues; watermarks (zero and random values). Each
       answer is the written value plus the model's increment of one cycle of the access
       window, and after the drain each written counter and bin is that value plus the model's
       increments from that cycle on (never-written counters: the model's count); a watermark
       write's answer within the written value maxed with the window's occupancy, later reads in
       the model's range; writes answered above the written value (an increment or an occupancy
       in their cycle) required for counters and watermarks; then quiet: exact read-back of a
       row, a byte counter alone that keeps the frame counter, a bin, a watermark, the three
       driver calls over DPI-C, and the refusals (``TBL_SNAPSHOT`` and a snapshot bin
       ``WRITE``, ``INSERT``: ``TBL_ERR_OP``; a port past the last, watermark 0x300:
       ``TBL_ERR_RANGE``)
     - passing (Lab-min, seed 1: 26 counter, 13 bin and 17 watermark writes under traffic, 4
       counter and 6 watermark answers above the written value; 214 counters (28 written) and
       13 written bins, 0 differ). Edge-switch, seed 1: 115 counter, 35 bin and 35
       watermark writes under traffic, 3 counter and 12 watermark answers above the written
       value; 550 counters (80 written) and 34 written bins, 0 differ. The first Edge-switch
       run, with 1,500 frames on each busy port, failed its cover point alone (38 counter
       writes, none met an increment in its cycle: a busy port's row has an event about every
       17 cycles at 25G, and a write takes the first cycle without an event on another row);
       the Edge-switch form sends 4,000 frames on each. No bin write under traffic met a
       dequeue in its cycle in either run (not required; ``ita_stats_tb`` reaches it). Seen
       failing first: with a two-bank counter's second bank given the written value instead
       of zero (planted in a copy of ``ita_stats_counters``,
       never committed) it fails in Lab-min, seed 1: 5 errors, the written port and reason
       drop counters (``0x00c``, ``0x00d``, ``0x82b``, ``0x83d``, ``0x83f``) at about twice
       the written value, no cycle of the window fits. A write that loses the increment of its
       own cycle passes this test (the write's cycle is known only to lie in its access
       window, and a cycle without an increment explains the same answer); ``ita_stats_tb``
       catches that fault (section "Statistics counters (unit testbench)")

With the table writes (``make test``, ``JOBS=2``): ``obs_hist`` (Lab-min, seeds 1 and 2;
Edge-switch, seed 1), ``obs_watermark`` (Lab-min and Edge-switch, seed 1) and
``random_unicast`` (both configurations, seeds 1 and 2) pass; their refused-operation checks
now use ``INSERT`` (``WRITE`` of a live bin and of a watermark is served).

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
  indices, refused operations, other units' tables that must get no answer; one access in six
  a live ``TBL_COUNTER`` or ``TBL_HIST`` ``WRITE`` of a row, a byte counter alone or a
  two-bank drop counter, a quarter of them of zero) under random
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
chapter's "about 10" and "about 6"). A write (statistics chapter, "Table writes"): its answer
equals the written value plus the increment of the events presented nine cycles before the
answer (for a bin the dequeues binned then), a byte-counter write keeps the frame counter, a
two-bank counter's second bank restarts from zero, and the model goes on from the written
value plus every later increment, so every later read checks the write too. Cover points:
updates of the receive bank and of the histogram bank at every forwarding distance 1 to 4 (the
run fails without one); at least ten snapshots; writes that meet an event of their row in
their cycle, of a one-bank and of a two-bank counter (the run fails without one).

Table writes (``make test TESTS='^ita_stats_tb$'``, ``JOBS=2``, the four configurations, seeds 1
and 2): passing, 883 to 940 writes a run, 258 to 337 of them meeting an event in their cycle
(98 to 142 of a two-bank counter). Seen failing first: on the design before the writes (the
bench on the engine that refuses ``WRITE``) every run fails, 939 to 1,060 errors (``TBL_ERR_OP``
where ``TBL_OK`` was expected); with the write's own-cycle increment dropped in
``ita_stats_bank`` (the event of the write's cycle lost, planted in a copy, never committed)
every run fails, 928 to 1,336 errors (the answer one event short, and every later read of the
row).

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
     - ``dv/run_tests.sh``: ``known-fail <figure>=<value>[,...] <reason>``; XFAIL only when
       the run's errors are exactly those figures' misses with those values (the only failing
       ``FIGURE`` lines, the verdict's error count their number, exit 1 from the test, no
       simulator error); anything else is a FAIL; an XPASS fails the suite (rule at the top
       of ``dv/tests.list``)
     - three stand-in script tests in a copy, each marked ``known-fail demo_cycles=45.6``: one
       failing by that miss alone, one by the miss and a scoreboard error, one passing. The
       old runner printed XFAIL, XFAIL, XPASS and exited 0; the new one XFAIL, FAIL ("the known
       fail tolerates only demo_cycles=45.6"), XPASS, and exited 1; with the line's value
       changed to 45.5 the first run is a FAIL too. On the design (Edge-switch, seed 1) the
       rule holds the known fails as XFAIL: ``idle_latency`` (45.6, its only error),
       ``idle_latency_routed`` (66.4), ``burst_accept`` (its three figures); checked by the
       runner's function on those logs, the whole suite was not run
   * - Functional top-level tests in Lab-min only; the strict ``rx_error`` branch nowhere
     - every top-level line of ``dv/tests.list`` runs in Edge-switch (lines of several seeds:
       seed 1 there), and in Lab-min where the feature exists; ``exhaustion``, ``sw_driver``,
       ``mcast_driver``, ``mcast_exhaustion`` and ``sched_top`` now build for Edge-switch too;
       ``rx_error`` in Edge-switch takes the strict branch (buffer over 64 KiB). The end-of-test
       counter check is cheaper: its reads are one task (``ita_env::read_counters``, the one
       place to switch to the control unit's faster counter reads), the MAC and CPU stream
       clocks stop while it reads an idle block (``ctl.port_run``), and the AXI4-Lite master
       reads without random delays there. The suite prints every run's CPU seconds and the sum
     - runs of the new lines made (seed 1, CPU seconds of the simulator, machine load 30 to
       50): Edge-switch ``idle_latency`` 25 (54.7 in the last measurement before the change,
       the known-issues list), ``burst_accept`` 27, ``cpu_write_race`` 31, ``rx_error`` 29
       (strict branch: 550 counters exact), ``aging`` 142, ``exhaustion`` 122 (each flood
       exact: 16,384 cells back; over both floods 319 buffer-full, 9 aborted in the middle),
       ``incast_7to1`` 70, ``learning`` 73, ``queue_tables`` 51, ``buffer_tables`` 53,
       ``routing`` 62, ``idle_latency_routed``; ``mcast_exhaustion`` (153) fails in
       Edge-switch: admission refuses 2,448 copies (``DROP_ADMISSION``) before the 16,384 cells
       run out, so neither exhaustion corner is reached (its set-up is Lab-min's);
       ``sw_driver`` in Edge-switch had no verdict after 1,302 CPU seconds (stopped; its line's
       limit is 1,200); Lab-min
       ``cpu_write_race`` 7, ``aging`` 10, ``obs_watermark`` 12, ``sched_top`` 36,
       ``multicast`` (seed 2) 25. The
       other new Edge-switch lines were not run, and the whole suite's CPU time was not
       measured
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
       1"); ``counters`` passed too with the old one. On the design the check passed in every run
       made: Lab-min ``snapshot_live``, ``table_access_live``, ``tbl_timeout``,
       ``tbl_timeout_owner``, ``learning``, ``aging``, ``learn_rx_error``, ``multicast``
       (seeds 1 to 3), ``edit`` (seed 1), ``counters``, ``obs_counters`` (seed 1),
       ``random_unicast``, ``exhaustion``, ``cpu_write_race``, ``obs_watermark``,
       ``sched_top``; Edge-switch ``idle_latency``, ``burst_accept``, ``cpu_write_race``,
       ``rx_error``, ``aging``, ``exhaustion``, ``incast_7to1``, ``learning``,
       ``queue_tables``, ``buffer_tables`` (seed 1). The first
       version of the copy-descriptor count kept a release counted during the random state
       before the first reset: every seed-2 run (``multicast``, ``edit``, ``obs_counters``)
       reported one release with none in use; the count now starts over at every reset
   * - ``burst_accept`` took the best 32-cycle window
     - the backlog at the restart is counted by the testbench (frames the ingress monitors saw
       end before the restart less packets the parser had taken); the figures are that many
       acceptances divided by the cycles from the first to the last of them
     - not planted: the design itself. The best-window figure read 1.000 (last ``make perf``);
       over the whole backlog (Edge-switch, seed 1: 124 frames waiting at the restart) the
       parser and the exact-match engine take 0.961 packets per cycle (1.040 cycles per
       packet): in the first 100 cycles 95 packets, the parser never stalled, the aggregator
       offered no bus word in 5 cycles. Known fail (the three figures and values in
       ``dv/tests.list``)
   * - The incast "queued" came from ``o_q_nonempty``
     - the backlog of port 0 from the scoreboard after the run: a delivered frame is queued from
       40 core cycles (the idle-latency bound) after its last ingress byte until its first
       egress beat; an idle egress cycle with such a frame counts
     - passing (Edge-switch, seed 1, 100 frames per port: 6,486 idle egress cycles of port 0
       with tready high, none with a frame of the scoreboard's backlog; 0 drops for other
       ports, 260 of 700 incast frames dropped; 70 CPU seconds). No fault planted
   * - The top-level DWRR share came from the dequeue records and left out weight 1
     - shares from the bytes port 0's egress monitor saw in the all-DWRR-backlogged intervals
       (the dequeue-record share printed beside it); ``sched_top`` weights 1 and 127 in both
       configurations (Edge-switch with level 5: queues 5 and 6), ``sched_top_perf`` weights 1,
       16, 32, 64, 100 and 127
     - ``sched_top`` passes in Lab-min (seed 1; weight 1: 4,979 egress bytes, share 0.0145
       against 0.0078, the informative figure 85.6 %, from a handful of frames; weight 127
       0.674 %; 425 frames in 13 intervals). ``sched_top`` in Edge-switch and
       ``sched_top_perf`` (the 2 % figure with weight 1) were not run. No fault planted
   * - ``cpu_write_race`` accepted either port for 800 cycles
     - every destination lookup of the target key is checked at the exact-match ports against
       the read-after-write rule: the port of the last write deposited in cycle ``d`` with
       ``d - 1`` at or before the lookup's request cycle; each rewrite must be exactly one
       deposit (``ita_em_write_probe``), learning off. The unit bench still accepts old or new
       until the response (not changed)
     - passing on the design: Edge-switch seed 1, 1,143 lookups of the target, 6 deposits, 0
       against the rule (449 frames in the frame-level windows); Lab-min seed 1, 671 lookups,
       0 against the rule. Only 2 lookups in each run fell within 4 cycles of a deposit
       (deposit cycles). Planted: no read-after-write forwarding at all in the bucket memory
       (and its assertions taken out of the copy): both the old and the new ``cpu_write_race``
       passed (Lab-min, seed 1; new: 671 lookups, 0 against the rule). The rule is checked
       exactly, but that traffic put almost no lookup of the key between a deposit and its
       drain (the drain takes the next idle slot). The test's stimulus is now a stopped-core
       backlog with a minimum of same-cycle reads ("Verification closure: checks that can
       fail"), which the same fault fails
   * - The exact-match unit bench accepted old or new until the response
     - ``ita_exact_match_tb`` records, per access, the first and the last deposit that touches
       the access's key (a row deposit into one of its two buckets, or a CAM write) and judges
       every lookup of the key by the chapter's rule once the access has ended: the old entry
       for a request before cycle ``d - 1`` of the first deposit, the new one from cycle
       ``d - 1`` of the last (the old one when the access did not commit), the old one until
       the new one between the two (an insert that moves entries); at least one such lookup
       must read within 3 cycles of the deciding deposit
     - passing on the design (all three builds, seeds 1 and 2; Lab-min behavioural seed 1:
       259,666 lookups judged, 972 within 3 cycles of the deposit). Planted in copies, with the
       bucket memory's assertions taken out: no forwarding at all (``fwd_r`` 0) failed with
       902 errors, no forwarding of a same-cycle deposit (``fwd_r <= fwd_pend``) with 277
       errors (Lab-min, seed 1; first: a request in cycle 41 with the deposit in 42 got the
       old entry). The old bench's rule (old until the new one is first seen) passes both:
       a read that misses the deposit returns the old entry, which that rule accepts
   * - Enqueue timestamps of unicast packets checked only as non-decreasing
     - ``ita_copy_ts_check`` (bound into the queue manager, every top-level test) compares a
       dequeued unicast packet's timestamp with the cycle of its enqueue event: the join's A
       stage is two cycles before the enqueue's L stage at the earliest (queue manager
       chapter, "Pipeline"), so the timestamp must lie two or more cycles before the event;
       ``obs_hist`` prints the count and requires at least one exactly two cycles before.
       ``queue_tables`` turns the check off once it reorders a queue through its pointers
     - passing (Lab-min, ``obs_hist`` seed 1: 482 unicast packets checked, all exactly two
       cycles before their enqueue event). Planted in a copy: the join's timestamp one cycle
       late (``timestamp_r + 1``): ``obs_hist`` failed (Lab-min, seed 1, 483 errors, "packet
       of head cell 0 dequeued with timestamp 15852, enqueue event at 15853"), and only by
       this check (the histogram model takes the design's timestamps). ``queue_tables`` with
       the check off was not run
   * - A learned entry's hit bit was read by no check before a source hit set it
     - ``ita_exact_match_tb`` phase ``learn_hit`` (exact-match chapter, "Hit bits": a placement
       sets the bit of the place it fills): lookups of random keys only, the table at most half
       full, one learn of a new key; once ``LEARN_NEW`` counted it, its place's hit bit must
       read set
     - passing on the design (Lab-min behavioural, seeds 1 and 2). Planted in a copy: the
       placement's maintenance value taken from the access's hit-bit data (mutant ``m15``):
       failed on both seeds ("hit bit of index 25 after its placement by a learn: ... rdata 0,
       expected 1"); the old bench passed it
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
     - passing (Lab-min, seed 1: 2 silent stations and 1 talker in the CAM; 9 aged, 9 kept).
       No fault planted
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
   * - ``ita_lpm_tb`` seed 1 excluded under a stale comment
     - seed 1 back in its line
     - passing (Lab-min, behavioural, seed 1: 49,654 lookups checked)
   * - Register addresses in four files beside the address package
     - every ``A_*`` address in ``ita_reg_addr_pkg`` (the tests import it)
     - lint and the runs above
   * - The environment's stop at 100 errors (``ita_log::max_errors``) skipped the drain and
       the end-of-run leak check without saying so
     - at the limit the run prints "leak check at the end not run" as an error and its verdict
       ends "(100 errors; stopped at the error limit, leak check not run)"; a run ended by the
       cycle watchdog says the same in its log (its verdict is the watchdog's)
     - on the mutants ``m09`` (``buffer_tables``) and ``m30`` (``acl``), Lab-min, seed 1: both
       runs stopped at the limit with the verdict "... (100 errors; stopped at the error
       limit, leak check not run)" (before: "... (100 errors)", nothing about the leak
       check); both still count as killed

CI CPU budget
-------------

The whole ``.ci/run`` aims at about 10,000 CPU seconds (a two-core machine stays within its
120-minute limit) and prints each stage's CPU seconds and their sum; the suite prints every
run's CPU seconds (``<build>/tests/cpu.txt``) and the sums of builds and runs. The last whole
run of the main branch on the check machine printed ``builds 413, runs 10129, total 10541``
for the suite alone (the coverage build), so the mutants, lint, elab and formal stages come on
top. What this release changed to cut the suite's cost, with no test, seed or configuration
dropped:

* Bulk reads through the control unit's fast path: the histogram bins (``TBL_HIST`` rows through
  ``FAST_RDATA0..3``, one ``FAST_INDEX`` write, the index advancing by one bin, every read
  pipelined; ``ita_regs::rows_fast``, which the counter rows of ``counters_fast`` use too)
  instead of one indirect ``TBL_CMD`` access per bin; ``obs_hist``'s sums of bins against the
  queues' dequeue counters through ``ita_env::read_counters`` instead of one indirect access
  per counter.
* The port clocks stopped while the block is idle and only registers are accessed
  (``ita_env::bulk_begin`` and ``bulk_end``, which the counter check already used, and
  ``port_clocks_stop``): around the histogram, watermark and capture reads of the
  observability tests, the MAC table set-up of every test (``install_stations``), the table
  fill of ``mac_fill`` and ``sw_driver`` and the whole ``registers`` test. The MAC and CPU
  stream clocks are most of a cycle's simulation time in Edge-switch.
* Coverage builds count the RTL only: ``dv/cov/coverage_rtl.vlt`` (``coverage_off`` for
  ``dv/*``, read before the sources) takes the line and branch counters out of the
  testbench's own code, which ``make coverage`` never reported (it counts ``rtl/`` only);
  covergroups and cover properties keep theirs (checked on a small bench: the covergroup bins
  and the cover property are in the data file with the rule, the testbench's line points are
  not).

Measured (user CPU seconds of the simulator, seed 1, Lab-min, builds without coverage, on the
shared machine at a load of 40 to 46 on 8 cores, so the figures carry some noise): *before*
is the main branch's tree (the testbench of the ``make mutants`` copy, every mutant off),
*after* this branch (the first four rows from a build taken before the last two changes of
the environment, the counter check's split into its own file and ``port_clocks_stop`` in
``registers``; the last four from a build with them).

===================  =======  =======  ==================================================
Test                 Before   After    What changed for it
===================  =======  =======  ==================================================
``obs_hist``         127.7    18.7     bins and counter sums through the fast path
``obs_watermark``    13.9     12.7     port clocks stopped around the watermark reads
``mac_fill``         5.7      4.1      port clocks stopped and no AXI delays in the fill
``sw_driver``        11.2     12.1     the same (Lab-min's 68-place fill: no gain seen)
``registers``        44.1     39.8     port clocks stopped for the whole test
``random_unicast``   -        12.6     none (passing with the changes)
``counters``         -        26.0     none (``+indirect_counters``; passing)
``queue_tables``     -        14.2     failing there before the fix below (see text)
===================  =======  =======  ==================================================

``queue_tables`` failed on that build by the new unicast timestamp check ("packet of head cell
35 dequeued with timestamp 20399, enqueue event at ..."): the test reorders a queue through its
pointers, so the enqueue events no longer name the dequeued packets; it now turns the check
off before that rewrite (not run since).

Edge-switch: ``obs_hist`` took 838 CPU seconds in the last whole CI run of the main branch
(coverage build), ``registers`` 143.5 in a run of the main branch on this
machine (coverage build); ``mac_fill`` and ``sw_driver`` reach their CPU limits there (600 and
300 s, known fails by that verdict). None of these was run in Edge-switch with this change.
With 72 queues
(Lab-min 20) the histogram reads are 3.6 times as many there, and the fills 240 times as
long, so those runs gain more than the Lab-min ones; whether ``mac_fill`` and ``sw_driver``
now end within their limits (their known-fail lines would then print XPASS) is not known. The
coverage rule was measured on one unit bench only (``ita_bufq_chain_tb``, Lab-min, its full
phases: 2.1 to 2.4 s with and without it, no difference above the noise); its effect on the
top-level runs was not measured. The whole suite and ``.ci/run`` were not run on this branch.

Later cuts, each measured on this machine (shared, load 10 to 21 on 8 cores; CPU seconds of
the simulator from the runner's ``times.txt``, builds without coverage, seed 1):

* ``.ci/run`` adds the set-up's CPU seconds (tool checks, ``apt-get``, ``pip``) to the sum of
  the stages' CPU seconds that it prints (it printed every stage's already).
* ``mac_fill`` and ``sw_driver`` in Edge-switch no longer fill the whole table of 16,416 places
  through AXI4-Lite: they fill one pair of buckets and the CAM to ``TBL_ERR_FULL`` (keys from
  the exact-match chapter's hash functions, ``ita_em_hash_model``; ``mac_fill`` first inserts
  a sample of random keys, whose buckets the pair avoids), so the full-table answer is checked
  exactly (the eight ways and the free CAM entries take the keys, the next insert fails, every
  key is found after it) and the fill figure stays ``ita_em_fill_tb``'s. Each passes within
  its cycle watchdog (1,200,000 and 400,000 core cycles, about three and five times the
  cycles measured), which comes before its CPU limit (1,200 and 600 s) at this machine's
  speed with room to spare, so the verdict no longer depends on the machine's speed.
* ``ita_env::drain`` ends its wait once the block holds no frame that can still leave it
  (the exact condition of "Verification closure: checks that can fail"); the frames still
  expected are missing and must be explained by the counters. The measurements below were
  made with the condition it replaces: no queue holding a cell and no copy descriptor in use
  for 3,000 idle core cycles.

.. list-table::
   :header-rows: 1
   :widths: 22 20 14 44

   * - Run
     - Before
     - After
     - Measured on
   * - ``mac_fill`` (Edge-switch)
     - 600 (its CPU limit; a known fail)
     - 226.2
     - the committed test (1,024 random keys, then 40 keys of one bucket pair and the CAM),
       431,600 core cycles
   * - ``sw_driver`` (Edge-switch)
     - 300 (its CPU limit; a known fail; 1,302 with no verdict earlier)
     - 42.2
     - the committed test (its fill: 40 inserts, 32 CAM and 8 bucket reads), 86,524 core
       cycles

The drain's cut in Lab-min (41 runs of 30 top-level tests that use the drain or the table
access, all passing): 95 drain waits ended by the new rule (each up to 17,000 idle core cycles
shorter), 3 at 20,000 idle cycles as before (cells still held). ``random_unicast`` seed 1 ends
at core cycle 34,808 (56,227 before), 6.7 CPU seconds (7.0 to 11.1 in three runs before, at
other loads). Not measured: the drain's cut in Edge-switch (``random_unicast``, 42 CPU
seconds there, has no drain that waits; ``queue_tables`` 35.2), the whole suite and
``.ci/run`` (integration chapter, "Continuous integration", has their run). Not shown failing on a fault: the bucket-pair fills of
``mac_fill`` and ``sw_driver`` (no fault planted; they pass in both configurations).

Runs of these changes (``dv/run_tests.sh``, ``JOBS=2``): Lab-min, the 41 runs above (every
seed of ``random_unicast``, ``counters``, ``rx_error``, ``exhaustion``, ``cpu_write_race``,
``learning``, ``aging``, ``routing``, ``edit``, ``obs_trace``, ``obs_hist``, ``obs_counters``,
``acl``, ``ecmp``, ``fast_table_read``, ``table_access_live``, ``tbl_timeout_owner``,
``snapshot_live``, ``sched_top``, ``dwrr_sporadic``, ``vlan_bridging``, ``parse_depth``,
``mcast_driver``, ``mcast_exhaustion``, ``learn_rx_error``, ``mac_fill``, ``sw_driver``,
``queue_tables``, ``buffer_tables``, ``multicast``) and ``tbl_timeout`` and ``registers``,
all passing; then ``obs_watermark``, ``obs_capture``, ``obs_freeze``, ``sim``,
``counter_read``, ``axil_pipelined``, ``ctrl_reset_midaccess``, ``mcast_full_group``,
``mcast_full_groups``, ``trace_under_load``, ``scenario_routing``, ``scenario_mcast``,
``scenario_learn``, ``cpu_write_race``, ``tbl_timeout`` and ``registers`` passing,
``sched_corner`` and ``port_reset_midframe`` their known fails, and ``tbl_owner_stall``
passing (XPASS: its known-fail mark taken out, known issues). Edge-switch, seed 1 unless named: ``random_unicast`` (seeds 1 and 2),
``queue_tables``, ``mac_fill`` and ``sw_driver`` passing, on a testbench built while these
changes were made (before the watchdog values, the fold of ``sw_driver``'s insert checks into
one task and, possibly, the drain's rule); the committed tree was not built for Edge-switch
again.

Cuts of this release (integration chapter, "Continuous integration", has the build changes and
the estimate of the whole run). The tests below changed only in when the MAC and CPU stream
clocks run: each phase that accesses registers alone on an idle block (no frame to send, none
expected: ``ita_env::port_clocks_stop`` checks it and leaves the clocks running otherwise) now
runs with them stopped, and a stopped clock takes no time step (``ita_tb_top``: it waits for
``ctl.port_run`` and starts again at its next own edge time; before, it woke every half period
and skipped its toggle). Every check, frame and set-up value is as before; the AXI4-Lite master
keeps its random delays in these phases, apart from the bulk reads (``ita_env::bulk_begin``),
which drop them as the counter check's reads already did (the delays are exercised by every
other access, and the master's protocol checks stay on).

* ``acl``: the rule set-up, and the hit-counter reads with the counter check after the drain.
* ``acl_line_rate``: the table fill before the line-rate traffic.
* ``edit``: each batch's settings and stations (after the last batch drained), and the routing
  set-up before the corpus.
* ``multicast``: the group set-up with its refused writes and table read-backs; the clear check
  after reset and the table check (``ita_mcast_cfg``, also used by the other multicast tests)
  as bulk reads.
* ``mcast_full_groups``: the writing of every group.
* ``aging``: each round of talker frames runs with the port clocks until the block has taken
  every frame and 400 core cycles more (the frames' way through the ingress FIFOs, the parser
  and the lookup, which sets their hit bits), then stopped for the rest of the round's 4,000
  core cycles (the age sweeper runs on the core clock); the rounds, the sweeps counted and every
  check are as before.
* ``obs_freeze``: the live counter reads as bulk reads.

Runs (coverage build, ``ITA_COVERAGE=1 dv/run_tests.sh`` with ``JOBS=2``, seed 1 unless named,
CPU seconds; the shared machine at a load of 27 to 39 on eight cores):

* Lab-min, all passing: ``acl`` 41.8, ``multicast`` 29.0, 26.6 and 25.3 (seeds 1 to 3), ``edit``
  148.7 and 148.6 (seeds 1 and 2), ``mcast_full_groups`` 18.4, ``aging`` 14.0, ``obs_freeze``
  85.6, and beside them ``obs_hist`` (seeds 1 and 2), ``obs_counters`` (seeds 1 and 2) and
  ``random_unicast`` (seeds 1 and 2). The tree before the change (its parent commit, the same
  runner, built and run about 40 minutes later at a load of about 38): ``acl`` 52.0,
  ``multicast`` 32.4, 33.0 and 31.1, all passing; its testbench took 635 s to build against 535 s
  for the same compile, so the load alone moved CPU time by about a fifth, and the runs' 16 to
  20 % difference is not above that noise: the change's saving is not measured.
* Edge-switch (``dv/top/ita_top_run.sh`` on the coverage testbench): ``acl`` 254,
  ``obs_freeze`` 419 and ``aging`` 285, all passing; ``edit``, ``multicast``,
  ``mcast_full_groups`` and ``acl_line_rate`` were not run to their end in Edge-switch on this
  tree.

Not seen failing first: these changes add no check. Not run on this tree: the other top-level
tests (the clock change runs in all of them: a phase with the clocks stopped existed before in
every test that reads counters or installs stations, ``ita_env::bulk_begin``), the unit benches
and scripts, the whole suite and ``.ci/run``.

Cuts of the profiled round (integration chapter, "Continuous integration", has the profile, the
measured runs and the estimate). They change no test, check, frame, seed or set-up value:

* The stream links' settings (role, pacing, ``tready`` and pause generation, monitor options)
  live in an ``ita_axis_knobs`` object held by each ``ita_axis_if``, set by the agents as before
  (``ita_port_driver``, ``ita_port_sink``, the two monitors): the same values and defaults, read
  by the interface's processes at the same edges.
* ``dv/top/ita_top_sched.vlt`` splits two variables of the packet editor for the simulator's
  scheduler (no RTL change).
* The stream clocks come from one process with their rising edges unchanged and one common
  falling edge per period; a clock stopped by ``ctl.port_run`` now keeps its rising edges on
  their times after the stop (before, an odd number of skipped edges moved them by half a
  period).

The kept phases move figures that sample the stream clocks' phase against the core clock
(Edge-switch, seed 1, before and after): ``idle_latency`` by up to 0.8 core cycles a frame size
(65 bytes 43.3 to 44.0, 129 and 576 bytes 44.1 to 43.3, 1,024 bytes 50.5 to 51.3, 1,518 bytes
58.5 to 59.3; 60 and 64 bytes 39.3 to 39.2, within the target of 40 as before),
``idle_latency_routed`` likewise (65 to 128 and 256 bytes 74.5 to 75.3, 129 and 1,024 bytes 74.5
to 74.4), ``burst_accept`` 0.960 to 0.968 packets per cycle. The two idle-latency lines of
``dv/tests.list`` take the worse of the two values as each size's known-fail bound; the
targets are unchanged.

Runs (coverage testbenches, seed 1, the plusargs and limits of ``dv/tests.list`` through
``dv/top/ita_top_run.sh``):

* Edge-switch, on the tree before the merge of the packet editor's and the sequencer's splits:
  ``line_rate``, ``flush_deep_queue`` and ``aging`` pass with the first two changes, with logs
  identical to the tree before them line for line; ``line_rate``, ``flush_deep_queue``,
  ``aging``, ``obs_freeze``, ``mcast_paused_port``, ``port_reset_midframe``,
  ``core_reset_egress``, ``incast_7to1``, ``ingress_overflow``, ``random_unicast``, ``rx_error``,
  ``sched_top``, ``line_rate_65b``, ``line_rate_mixed``, ``dwrr_sporadic`` and ``mcast_rate``
  pass with all three; ``burst_accept``, ``idle_latency`` and ``idle_latency_routed`` fail by
  their known misses alone (within the bounds above).
* Edge-switch, on this branch merged with the main branch: ``line_rate``, ``random_unicast``,
  ``flush_deep_queue``, ``core_reset_egress``, ``port_reset_midframe``, ``mcast_paused_port``,
  ``sched_top``, ``counter_write``, ``rx_error``, ``ingress_overflow``, ``incast_7to1``,
  ``mcast_rate``, ``line_rate_65b``, ``dwrr_sporadic``, ``obs_trace`` and ``trace_under_load``
  pass; ``burst_accept``, ``idle_latency`` and ``idle_latency_routed`` fail by their known misses
  alone, with the same figures as on the earlier tree above.
* Lab-min, on this branch merged with the main branch: ``random_unicast``, ``multicast``,
  ``acl``, ``obs_freeze`` and ``edit`` (beside the main branch's testbench, integration
  chapter), ``sched_top``, ``sched_corner``, ``port_reset_midframe``, ``core_reset_egress``,
  ``ingress_overflow``, ``rx_error``, ``drain_held_frame``, ``counters``, ``aging``,
  ``learning``, ``vlan_bridging`` (seeds 1 and 2), ``trace_under_load``, ``registers``,
  ``counter_write``, ``exhaustion``, ``obs_hist``, ``obs_counters``, ``ecmp``, ``lag``,
  ``routing``, ``mac_fill`` and ``sw_driver`` (seeds 1 and 2 each), ``obs_watermark``,
  ``obs_capture``, ``obs_trace``, ``mcast_exhaustion``, ``mcast_driver``, ``mcast_full_group``,
  ``tbl_owner_stall``, ``snapshot_live`` and ``table_access_live`` pass.
* ``ita_acl_tb`` (its three builds, seeds 1 and 2) and ``ita_edit_model_tb``, whose file lists
  take the new package, pass (``make test``).

Not seen failing first: these changes add no check. Not run: the other top-level tests in
either configuration, ``make mutants`` (whose top-level mutant runs see the new clocks too),
the whole suite and ``.ci/run``.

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
* ``make elab`` (``lint/elab.sh``, Yosys with ``read_slang`` on the common cells and on the top
  level in both configurations): fails on a latch, a logic loop, an undriven or multiply driven
  net, and on an array that is reset through memory write ports (an unpacked array given a
  constant by a register write, which synthesis maps to flops that keep the reset only inside
  their data logic, unknown from X at gate level). Seen failing on the tree before the queue
  manager's counters were packed (``make elab-top CONFIGS=lab_min``: "arrays reset through
  memory write ports", ``u_queue_manager.u_admit`` ``dp_cnt_r``, ``dq_cnt_r``, ``p_cnt_r``,
  ``q_cnt_r``, ``u_bytes.count_r``, ``u_lists.cnt_r``) and passing after it (Lab-min; the
  same check on a toy module fails with the array unpacked and passes with it packed).
* ``make pnr`` (``syn/run_pnr.sh``): the OpenROAD flow on Lab-min or one unit of it, checked
  for routed nets, the router's DRC count and setup and hold slack at both corners
  (integration chapter, "Sign-off: place and route").
* ``make gate`` (``dv/gate/run_gate.sh``, ``dv/gate/ita_gate_reset_tb.sv``,
  ``dv/gate/ita_gate_top_tb.sv``): the Lab-min netlist of ``make synth`` in Icarus, every
  register and memory starting from X. ``reset``: out of reset after the chapter's reset length
  and a few hundred idle core cycles; fails on any X or Z on a control output. ``top``: the
  top-level test through the ports alone (AXI4-Lite set-up, 18 frames on every MAC port and the
  CPU port, every egress frame against scapy's, counters against the generator's counts,
  ``dv/tests/cases/gate_top_lab.hex``); fails on a frame or count that differs, a missing
  frame, a non-OKAY response, a time-out or an unknown control output. Both fail on a netlist
  cell without a model or a missing netlist or cases file (integration chapter, "Sign-off: gate
  level"). ``gate_corpus_check`` (``make test``) regenerates the cases and fails when the
  committed file differs.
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

Sign-off runs: synthesis and gate level
---------------------------------------

The whole-top runs of this release (integration chapter, "Sign-off: synthesis" and "Sign-off:
gate level", with the figures), on the tree of commit 497e9d0 and on the changes below:

* ``make synth CONFIG=lab_min`` (``NUM_CORES=2``): no negative slack in any clock on the tree
  of commit 497e9d0 (803,546 cells, core clock +195.8 ps), on that of commit 9b75e46 (804,730
  cells, +168.5 ps, inside the egress dispatcher) and on that of commit 000b3e5 (804,541
  cells, the same +168.5 ps); no path between two units within 160 ps of the period.
  ``CONFIG=edge_switch`` (tree of commit 9b75e46): no negative slack in any clock, 1,882,996
  cells, core clock +143.5 ps inside the parser (stage 6's slot register into stage 8), below
  the design margin of 160 ps; no core-clock path between two units below 160 ps.
* ``make gate GATE_TESTS=reset`` (Lab-min): FAIL on the netlist of commit 497e9d0 (every
  MAC port's and the CPU trap stream's ``tvalid`` and ``tlast`` unknown from core cycle 23
  or 24 after the release: the queue manager's reset counters, unpacked arrays, synthesized
  as memories whose flops keep the reset only in their data logic); PASS on the netlist of
  commit 9b75e46 (those arrays packed).
* ``make gate GATE_TESTS=top`` (Lab-min): FAIL on the netlist of commit 497e9d0 (the
  control outputs unknown from core cycle 22, then "write 0800 8000010c: BVALID unknown" at
  core cycle 2,310, the next-hop table write of the set-up); FAIL on the netlist of commit
  9b75e46: the whole AXI4-Lite set-up passes (its polls done at core cycles 2,079, 2,663 and
  2,700, as on the RTL), but no frame leaves: every ingress data FIFO's read valid is unknown
  from reset on (the packet-mode FIFO's send rule compared the held bus's register, which has
  no reset), so the ingress scheduler's pops, ``o_cpu_rx_tready`` (from core cycle 2,733)
  and the pipeline behind it go unknown; 18 of 18 expected frames not seen, then "read
  1210: RVALID unknown" at core cycle 9,316 among the counter reads. ``GATE_TESTS=rtl``
  (seed 1, commit 497e9d0): PASS, 136 records, 18 of 18 frames, 6,079 core cycles.
  The FIFO's change at gate level, by hand: the netlist of commit 9b75e46 with its five
  ingress data FIFOs replaced by the changed FIFO's Yosys netlist on the same cells: reset
  check PASS, top-level test PASS (136 records, 18 of 18 frames, 6,079 core cycles).
  On the netlist of ``make synth CONFIG=lab_min`` of commit 000b3e5 (the FIFO's change):
  ``make gate GATE_TESTS=reset`` PASS and ``make gate GATE_TESTS=top`` PASS (136 records, 18
  of 18 frames, 6,079 core cycles, every control output known), the sign-off of the
  requirements' gate-level rule for Lab-min; the planted-fault run was not repeated at gate
  level.
* New check ``make elab``: an array reset through memory write ports fails (the bullet of
  ``make elab`` under "Make targets": seen failing on the tree of commit 497e9d0, passing
  after the change).
* New test ``gate_xreset_fifo`` (``make test``, ``dv/gate/xreset_check.sh``,
  ``dv/gate/ita_xreset_fifo_tb.sv``): ``ita_async_fifo`` synthesized by Yosys onto the ASAP7
  cells and run in Icarus from X (packet mode with and without the output register, stream
  mode): the read and write sides' valid, ready, counts and in-reset flags known from the
  reset release, one entry written and read back. Seen failing on a copy of the tree before
  the FIFO's change (packet mode, both output styles: "read side unknown at 21.17 ns: valid 0
  in_reset 0 count xxxxx", 324 unknown samples, the entry not offered in 100 read cycles;
  stream mode passing) and passing after it. With the change: ``ita_async_fifo_tb`` (every
  variant of ``dv/tests.list``), ``ita_cdc_bus_tb`` and ``ita_ingress_tb`` (both
  configurations, seeds 1 and 2) pass, and ``make lint-common`` passes.
* Runs on the tree with both changes (the packed counters and the FIFO's send flag), seed 1
  unless named: ``ita_qm_tb``, ``ita_bufq_chain_tb`` (with ``releases``) and ``ita_ctrl_tb``
  (both configurations, seeds 1 and 2; before the FIFO's change), and at the top level in
  Lab-min ``random_unicast`` (seeds 1 and 2), ``rx_error``, ``ingress_overflow``,
  ``drain_held_frame``, ``queue_tables``, ``exhaustion``, ``multicast`` (seeds 1 to 3),
  ``sw_driver`` (seeds 1 and 2), ``port_reset_midframe``, ``core_reset_egress``,
  ``counters``, ``registers`` and ``routing`` (seeds 1 and 2): all pass; ``make lint-top``
  and ``make elab-top`` pass in both configurations. The rest of
  the suite and the Edge-switch top-level tests were not run on these changes.

Faults of the release review: tracer, scheduler, editor, crossings, age
------------------------------------------------------------------------

Each fault below has a test written from its chapter that was first run on the design before
the fix (or, for a new cell, on a copy with a planted fault) and seen failing there; the
commands were ``make test TESTS=... [CONFIG=...]`` on a copy of the tree before the fix, and on
this branch after it.

.. list-table::
   :header-rows: 1
   :widths: 24 22 30 24

   * - Fault and fix
     - Test
     - Seen failing first
     - Status after the fix
   * - Packet tracer: the parser and resolver stages matched the 12-bit tag alone and were
       overwritten by a later frame with the same tag (observability chapter, "Stages")
     - ``trace_under_load`` (top, Edge-switch and Lab-min): a traced frame held in a paused
       port's queue while 4,400 frames of 64 bytes (one in four dropped by the resolver) pass;
       in Edge-switch it is also queued behind 4,300 frames of 64 bytes in the same paused
       queue (``TBL_QUEUE`` must count all of them when it is injected; alpha 1 lets one
       queue hold half the buffer, admission chapter)
     - Lab-min, seed 1, before the fix: after the 4,400 frames ``TRACE_STATUS`` read
       ``0x110`` (the trace had ended, done count 1) while the frame was still held; the
       record carried another frame's addresses and parse fields (words 2 to 4) and a drop
       decision; ``trace_record_mismatches`` 2. Edge-switch form, seed 1, on a copy with
       the ``!w0_r.stages[TR_STAGE_PARSE]`` guard of ``hit_parse`` removed (never
       committed): 4,300 frames queued ahead of the traced frame, its record's words 2 to 4
       (addresses and parse fields) and its parse cycle (``w4[32]`` 65,173, the probe's
       52,908) were another frame's, ``trace_record_mismatches`` 1 (2 errors)
     - passing: Lab-min, seed 1 (the record equal to the model's, 214 counters matching);
       Edge-switch, seed 1 (``trace_record_mismatches`` 0); with the fix, ``obs_trace``
       (Lab-min, seed 1) still passes. The Edge-switch form behind 4,300 frames: passing,
       seed 1 (95 s of CPU); its first version failed on the fixed design on word 7 alone,
       the admission's occupancy (4,300) and threshold (12,080 free cells) against the trace
       model's empty queue: the model now takes the cells queued ahead as a setting of the
       test (``queue_cells``, with ``held_cells``); Lab-min form unchanged, passing (12 s)
   * - DWRR: the reset on empty fired during the dequeue hold, before the frame's charge, so a
       queue that emptied ended at minus the charge; the model copied the rule (egress
       scheduler chapter, "DWRR"); the model rewritten from the DRR definition (reset after
       the queue's charge, ``min(deficit - charge, 0)``)
     - ``ita_sched_tb`` (unit, every line): new phase ``phase_sporadic`` (a weight-127 queue
       with bursts of 2 to 4 frames against backlogged queues of weights 1 to 4, deficits
       read back after each burst, every byte offered served within 600 cycles); every
       ``read_back`` of the other phases also compares deficits with the new model
     - ``ita_sched_tb`` (Lab-min, seed 1) on the scheduler before the fix, with the new model
       and phase: 352 errors, from the first read-back of the sporadic phase (queue 8, the
       weight-127 queue, ``deficit -904, model 0``, and the three other queues of the port
       below the model), then grants the model refuses (``port 2 does not request``) and
       cycles without a grant where the model has the sporadic queue eligible at deficit 0
     - ``ita_sched_tb`` (Lab-min, seed 1) passing: every grant legal against the new model,
       every read-back equal; the sporadic queue (queue 8, weight 127) served all 20,765
       bytes of its 24 frames in 8 bursts, 3.8 % of the port's charged bytes;
       ``ita_sched_tb.edge1`` (Edge-switch, seed 1) passing, the sporadic queue 64 serving all
       19,831 bytes of its 26 frames; ``ita_sched_tb.cover`` was not run with the fix
   * - ``a_work_conserving`` restated the round robin's own rule (a request implies a grant)
       and could not fail; it now derives the ports with work from the inputs and the state
       (port eligible, a backlogged queue with its shaper passing, strict priority or a DWRR
       queue with a non-negative deficit and the group shaper passing)
     - ``ita_sched_tb`` (the assertion runs in every test of the scheduler)
     - a copy with a planted fault (a port whose DWRR group wins does not request:
       ``o_req = i_port_ok && (sp_any || (dwrr_any && !dwrr_win))``): ``a_work_conserving``
       fires in the first DWRR phase of ``ita_sched_tb`` (Lab-min, seed 1: ``ports with work
       00010, grant valid 0``); the former form (a request implies a grant) is true of that
       fault too
     - passes with the design (every ``ita_sched_tb`` line above)
   * - MPLS swap also decremented the IP TTL and updated the IPv4 checksum under the labels
       (packet editor chapter, rule 5: a swap edits the label's TTL only)
     - ``edit`` (top, Lab-min; the scapy corpus regenerated with the rule: 56 cases changed,
       every swap case), ``edit_corpus_check``, ``ita_edit_model_tb``; the tracer's editor
       fields (``ed_ttl``, ``ed_cksum``) in ``obs_trace``
     - ``edit`` (Lab-min, seed 1) on the editor before the fix, with the regenerated corpus and
       model: the swap cases fail (``corpus case full_ipv6_mswap_60: no frame matched the
       model``, the same for ``full_ipv6_mswap_139``), their frames, hop limit decremented,
       reported as unexpected on their ports (188 errors)
     - ``edit`` (Lab-min, seed 1), ``edit_corpus_check`` and ``ita_edit_model_tb`` passing
       (seed 2 of ``edit`` was not run)
   * - Ingress drop counts crossed as a 129-bit hand-built handshake outside the common cells;
       now the common cell ``ita_cdc_bus``, shared with the async FIFO's packet mode
     - ``ita_cdc_bus_tb`` (unit, both clock ratios, 12 and 129 bits): every load captured
       once, in order, within its bound; resets of either side and of both under traffic;
       ``ita_async_fifo_tb`` (every line) and ``ita_ingress_tb`` for the users
     - a copy with a planted fault (the hold register loaded whenever the source sends, also
       during a transfer): ``ita_cdc_bus_tb`` fails on seeds 1 to 3 (``capture 0: held ece,
       loaded e15``) and ``a_hold_stable`` fires
     - ``ita_cdc_bus_tb`` 5 of 5 runs pass; ``ita_async_fifo_tb`` 16 of 16 runs pass with the
       cell in packet mode; ``ita_ingress_tb`` (both configurations, seeds 1 and 2, the runt
       storm with every drop counted and the port reset among its phases) passes, also with the
       drop record registered before the counts (both configurations, seeds 1 and 2)
   * - Latency histogram and trace latency wrapped at 2^24 cycles; now the age tracker
       (observability chapter, "Age of the queued copies") saturates an aged copy into bin 7
       and the trace latency at ``2^24 - 1``
     - ``ita_obs_age_tb`` (unit, both configurations): waits from a few cycles to four wraps,
       many within 2^20 of 2^24, directed joins just before an epoch start with the enqueue
       event after it; the verdict against the bench's 64-bit time; ``ita_stats_tb`` with a
       random age verdict per dequeue (an aged dequeue in bin 7)
     - the design before the fix has no age tracker and a histogram without the verdict
       input (the benches do not build there); a copy with a planted fault (the epoch-3 rule
       ``d <= u`` instead of ``d < u + 2^22``) fails ``ita_obs_age_tb`` (Lab-min, seed 1, 4
       errors, all in the epoch-start phase; before that phase was added the fault survived,
       so the phase was written for it)
     - ``ita_obs_age_tb`` passes (Lab-min and Edge-switch, seeds 1 and 2: about 65,000
       dequeues each, half of them aged); ``ita_stats_tb`` (Lab-min, behavioural, seed 1,
       run alone) and ``obs_hist`` (Lab-min, seed 1) pass with the verdict input
   * - Egress dispatcher's FIFO credit: now the cell ``ita_egress_credit`` with a SymbiYosys
       proof and the same properties as concurrent assertions
     - ``make formal`` (``dv/formal/ita_egress_credit.sby``, tasks ``d8`` and ``d4``)
     - a copy with a planted fault (credit while the free count equals the slots in flight):
       ``f_credit_bound`` fails in the base case and the induction
     - both tasks pass (k-induction, depth 4; ``make formal``: 11 of 11 tasks pass); the
       concurrent forms ran in ``trace_under_load`` and ``edit`` (Lab-min) without firing

Not done here: the register-selected pipe and uniform TTL models of RFC 3443 (``EDIT_CTRL``);
see :doc:`known_issues`. The top-level
``dwrr_sporadic`` and ``port_reset_midframe`` are in the next section.

Faults of the release: exhaustion, aging, DWRR at the top level, full multicast groups
--------------------------------------------------------------------------------------

Each test below was run with ``dv/top/ita_top_run.sh`` (the runner that ``make test`` uses for
top-level tests) on a testbench built from this tree, first as it was before the change (or on a
copy with a planted fault) and then with it. The shared machine ran at a load of about 45 during
this work, and an Edge-switch simulation got about 13 % of a core: the Edge-switch runs named
"not made" below did not run to a verdict (those of ``mcast_exhaustion`` and of the old
``aging`` were started and stopped unfinished, the others not started).

.. list-table::
   :header-rows: 1
   :widths: 24 22 30 24

   * - Fault and fix
     - Test
     - Seen failing first
     - Status after the fix
   * - ``mcast_exhaustion`` never reached buffer exhaustion: admission counts a copy's cells
       once per copy, so at the reset limits (the number of cells) the sum of the charges
       reached the global limit first and copies were refused (admission chapter, "Rule");
       the test now sets the global, trap and port limits to the largest value of their
       fields (``0x7FFF``), and in Edge-switch names one MAC port and the CPU port in the group
     - ``mcast_exhaustion`` (top, both configurations): two paused rounds of long frames, four in
       ten to the group, one in ten with a tuser error; drain check (cells, admission usage,
       copy descriptors back to reset) after each round; counters against the model
     - Lab-min, seed 1, with the reset limits: ``no frame hit exhaustion in its middle`` (3
       errors): the drops were ``DROP_ADMISSION`` (23 and 46 in the two rounds) and
       ``DROP_TRAP_OVERFLOW`` (13 and 21), no ``DROP_BUFFER_FULL`` or
       ``DROP_ABORT_EXHAUSTED``, no group frame dropped at the join
     - Lab-min, seed 1: passes; 30 frames refused at their start (``DROP_BUFFER_FULL``), 18
       aborted in their middle (``DROP_ABORT_EXHAUSTED``), 2 tuser errors, 7 group frames
       dropped at the join, 214 counters equal the model's (accounted), the drain check passes
       after both rounds and at the end. Edge-switch not made
   * - ``aging`` (Edge-switch) aged a talker: the test stopped its talkers at the disable, while
       the sweep in progress runs to its end after it (exact-match chapter, "Aging sweeper") and
       deletes entries whose hit bit is clear; with back-to-back Edge-switch sweeps of about
       132,000 cycles, the CAM entries (visited last) had their previous visit a few thousand
       cycles before the disable. The test now keeps the talkers sending until
       ``AGE_STATUS.busy`` clears; a silent learned entry is also written into a free CAM place
       by index, so that a CAM entry is aged directly in both configurations
     - ``aging`` (top, both configurations); ``ita_exact_match_tb`` (unit, every line): its
       aging phase now keeps a CAM entry alive through three sweeps besides a bucket entry
       (source lookups of the two keys in turn, every 100 cycles) while the other non-static
       entries, a CAM entry among them, are aged
     - the Edge-switch fail was seen in the release's earlier runs (verdict ``AGE_DELETED 22,
       expected 21 (11 errors)``); its cause was found by reading the test against the
       chapter, not by a new run (the Edge-switch rerun of the old test was stopped
       unfinished). The unit bench's CAM entry kept alive passes on the design (the design has
       no fault there)
     - ``aging`` Lab-min, seed 1: passes (direct CAM entry written into CAM place 3 and aged,
       2 silent spill stations in the CAM aged, every talker kept, strict counters);
       ``ita_exact_match_tb`` 6 of 6 runs pass (Edge-switch: 163 and 129 entries aged, one in
       the CAM, the CAM key kept alive). Edge-switch ``aging`` not made
   * - ``mcast_full_groups`` counted 9 short packets of 1,024 (Edge-switch, seed 1): not data
       loss but frames the model and the design both drop as malformed (random header stacks
       with bytes starting with 4 or 6 under an MPLS label and no room for the IP header); the
       test now sends Ethernet, IPv4 and UDP frames of random lengths; +full_groups and
       +full_groups_frames give shorter runs, each short packet is printed with the model's
       verdict, Lab-min drains every 2 frames
     - ``mcast_full_groups`` (top): Edge-switch with 128 groups and Lab-min with 256 frames in
       ``make test``, all 1,024 groups in ``make perf``
     - Lab-min, seed 1, 1,024 frames, with the old frames (and a drain every 64 frames): 3 short
       packets, each printed as ``-> drop DROP_MALFORMED`` (MPLS frames of 60, 65 and 78
       bytes); the strict run also failed on 3,399 copies lost to buffer exhaustion (64 frames
       of five copies between drains overfill 256 cells), hence the drain every 2 frames there.
       Edge-switch with 128 groups and the old frames: passes (no malformed frame drawn)
     - Lab-min, seed 1: passes with 1,024 frames (1,024 packets of five copies, 5,120
       copies, strict counters, free count back at reset) and with the 256 frames of ``make
       test``. Edge-switch not made with the new frames
   * - DWRR at the top level: a sporadic high-weight queue's deficit and share against the DRR
       definition (the scheduler's fix of this release, egress scheduler chapter, "Empty
       queues")
     - ``dwrr_sporadic`` (top, both configurations): port 0 with three DWRR queues of weights
       1, 2 and 127; the two low-weight ones kept backlogged with paced long frames from ports 2
       and up, the weight-127 one given 8 bursts of 2 to 4 frames from port 1, each after the
       previous one left port 0; after each burst the queue's deficit
       (``ita_sched_queue_state``) must be 0; from the egress monitor of port 0: the sporadic
       queue's bytes equal those offered, and inside each burst (its first to its last frame
       at the egress) every other DWRR queue sends at most ``2 * (Q + C_MAX)`` bytes
     - a copy with a planted fault (the reset on empty without its charge-in-flight term,
       ``clear = !is_dwrr[q] || (!i_backlogged[q] && !def_neg[q])``, the rule before the
       fix): Lab-min, seed 1, 8 errors, one per burst: deficits -1184, -215, -1354, -1228,
       -1192, -428, -1003 and -1455 (minus the last frame's charge) where DRR has 0.

       Each burst waits whole in its queue: port 0 paused and the backlog ports held from
       before the burst until 500 core cycles after its last ingress beat (at port 1's line
       rate a burst arrives no faster than port 0 serves it); with it, a copy with the reset
       on empty taken out (``clear = !is_dwrr[q]``): Lab-min, seed 1, 8 errors, deficits
       6215, 4084, 2449, 1299, 6687, 4876, 2838 and 1225 after the bursts where DRR has 0;
       the design itself passes (8 bursts, 20 frames, 15,031 of 15,031 bytes, 214 counters
       equal the model's, accounted)
     - Lab-min, seed 1: passes (deficit 0 after each of the 8 bursts, 23 frames, 18,912 of
       18,912 bytes offered left port 0, 214 counters equal the model's, accounted), also
       after its set-up was shared with ``sched_top`` (``probed_setup``, ``traffic_setup`` of
       ``ita_test_sched``), with which ``sched_top`` (Lab-min, seed 1) passes. Edge-switch not
       made
   * - A port reset in the middle of a frame: the frame is marked errored only at its end,
       after the resolver has looked it up and learned from it (ingress aggregator chapter,
       "Reset"); each learn now waits for its packet's end on the bus and a cut packet's is
       dropped (action resolver chapter, "Learning", ``ita_res_learn_hold``)
     - ``port_reset_midframe`` (top, both configurations): learning on, a 1,500-byte frame from
       a new source on port 1 to a station on port 2; the MAC ports' reset asserted about 16
       core cycles after the frame's last beat (inside the core side's read of its words) for
       four control cycles; the frame must not be learned (SEARCH misses, ``LEARN_NEW``
       unchanged), must not leave port 2, and must be counted as one drop. The bus check binds
       a cut packet (``eop_err`` without ``sop_err``) to the oldest frame of its port with its
       length and the bytes of its first bus word
     - Lab-min, seed 1, on the design before the hold: fails (4 errors): the bus check finds the
       cut packet (``err 1``) unlike the frame, then ``the frame cut by the reset was learned
       (SEARCH TBL_OK, index 44)`` and ``LEARN_NEW 1 after the reset, 0 before``; the drop was
       counted once and nothing left port 2. With the bus check's cut-packet rule on the same
       design: fails with ``the frame cut by the reset was learned (SEARCH TBL_OK, index 44) (2
       errors)`` (the learn and ``LEARN_NEW``)
     - with the hold: Lab-min seed 1 passes (``dv/run_tests.sh``, and again on the final
       tree); ``make lint-top`` and ``make elab-top`` (Yosys: no latch, loop, undriven or
       multiply driven net) pass in both configurations; the other learning and lookup tests
       pass with it in Lab-min, seed 1 (``learning``, ``cpu_write_race``, ``rx_error``,
       ``random_unicast``, ``aging``, ``scenario_learn``; ``acl``, ``vlan_bridging`` and
       ``obs_trace`` too); Edge-switch not run
       (see the known-issues list)
   * - A port reset in the middle of a frame, the lookups' other effects: the exact-match
       engine set the source entry's hit bit at the lookup and the ternary ACL counted the
       rule's hit at its match, so a cut frame kept a station alive and counted a hit for an
       aborted frame; both are now commits of the resolver after the packet's end, none for a
       cut packet (action resolver chapter, "Learning", ``ita_res_commit_hold``; exact-match
       chapter, "Hit bits"; ACL chapter, "Hit counters")
     - ``port_reset_midframe`` (top, both configurations), after the learn case: one ACL rule
       (rule 3, permit, profile 0) on the ingress port field matching every frame of port 1;
       the station installed on port 1 sends a 1,500-byte frame to port 2, cut by the same
       reset: its hit bit, cleared first by ``TBL_MAC_HIT READ`` (a second read must return 0),
       must still read 0, and ``TBL_ACL_COUNTER`` of the rule must equal the model's count
       (``ita_acl_model.cut`` takes a cut frame's hit back); then a whole frame of the same
       kind must leave port 2, set the bit and count one frame of its bytes (the model's count
       must have grown by one, so the check can fail). ``ita_exact_match_tb`` (unit): a source
       hit without its commit leaves the bit clear, with it sets it
     - Lab-min, seed 1, on the design before the commits: fails (4 errors): ``source hit bit 1
       after the cut frame, expected 0`` and ``ACL rule 3 hit counter 1 frames 1500 bytes after
       the cut frame, model 0 0`` (the whole frame then set the bit and counted a second hit,
       2 frames against the model's 1)
     - with the commits: Lab-min and Edge-switch, seed 1 (``make test``): pass. In Lab-min, seed 1
       (``dv/top/ita_top_run.sh`` on the same build), ``learning``, ``aging``, ``acl``,
       ``cpu_write_race`` and ``random_unicast`` (seeds 1 and 2) pass; in Edge-switch, seed 1,
       ``learning``, ``aging``, ``acl``, ``cpu_write_race`` and ``random_unicast`` (seeds 1 and 2)
       pass. ``ita_exact_match_tb`` (every line, seeds 1 and 2) and ``ita_em_fill_tb`` (every
       line) pass. The bench's commit-less check, on a copy whose engine also sets the bit at
       the lookup (stage 4 loading ``set_valid_r`` and ``set_index_r`` from a source hit, as
       before the commits), fails in all six runs of its list line: ``hit bit of index 28
       after a source hit without its commit: TBL_OK rdata ...1, expected 0`` (Lab-min, seed
       1). ``make lint-top`` and ``make elab-top`` pass in both configurations
   * - The requirements' corner case at the top level in Lab-min (enqueue and dequeue on a
       single-cell queue in one cycle while its shaper runs out): not reached on the merged
       tree. Cause: the core and port clocks (625 and 390.625 MHz) repeat their phase every 8
       core cycles; with one source port the enqueues fall on 5 of the 8 phases (0, 1, 3, 5, 6)
       and with the refill period of 8 the shaper-gated dequeue requests on one (2,573 of 2,621
       on phase 2), which the merged tree's pipeline latency puts outside the enqueue phases
     - ``sched_corner``: refill period 9 (prime to 8), so the requests move over every phase;
       ``+corner_period=8`` gives the old traffic. The probe counts a queue whose lists hold
       one entry of one cell (``o_q_pkts`` and the head's cell count) instead of the
       admission's cell count (the two agreed in every occurrence of the run below)
     - Lab-min, seed 1, with ``+corner_period=8``: fails, ``corner case reached 0 times``
       (2,621 dequeues; no cycle with an enqueue and a dequeue request of the queue at all);
       with period 9: passes, 45 occurrences in 2,622 dequeues (225,459 wire bytes in 112,762
       cycles, at most 227,353), dequeue requests on every phase (293 to 360 each)
     - final tree, Lab-min seed 1: passes, 45 occurrences. Edge-switch not run with period 9
       (see the known-issues list)
   * - The VLAN table's tagging (rule 2b) and the ACL's DSCP rewrite (rule 7) through the
       switch against scapy's frames
     - ``edit`` (top, both configurations): the corpus's replay cases (``rp_vt_*``: every
       received tagging against an untagged and a tagged member, VIDs 2 to 15, half with a
       DSCP rewrite; ``rp_dscp_*``: bridged and routed copies with a MAC rewrite, a push, a pop
       with a swap over the reference stacks). ACL rule ``s`` matches slot ``s``'s ingress
       port with profile ``s``, which carries the case's DSCP; the VLAN-table cases run with
       ``VLAN_CTRL`` on, each VLAN holding its cases' ingress and egress ports. Every frame
       byte for byte against scapy's and against the model. No retag case: a VID translation
       is not a rule of the VLAN table (the next hop's VLAN rewrite, rule 2, is in the routed
       corpus)
     - on a copy with two planted faults (the editor's ``vlan_untagged`` tied to 0, every
       port a tagged member; bit 2 of the IPv4 TOS written as 0 by the DSCP rewrite), Lab-min
       seed 1: fails (86 errors), 911 of 927 top-level cases equal to scapy's frame, VLAN
       table 4 of 14, DSCP rewrite 17 of 26 (every older case equal). The first run on the
       design failed by the test: two cases of one batch shared a VID and the second entry
       write took the first case's ingress port out (dropped by the ingress filter in the
       model and the switch alike); the batch now writes one entry per VID with the ports of
       all its cases
     - on the design, Lab-min seeds 1 and 2 (``dv/top/ita_top_run.sh``): pass, 927 of 927
       top-level cases equal to scapy's frame (VLAN table 14 of 14, DSCP rewrite 26 of 26);
       ``acl`` (Lab-min, seed 1) passes with its register and rule access moved into
       ``ita_acl_cfg``; ``edit_corpus_check`` and ``ita_edit_model_tb`` pass on the new corpus
       (1,124 cases). Edge-switch not run (see the known-issues list)

Idle latency: the cells and units of the cycle budget
------------------------------------------------------

Each check below was written from the architecture chapter's cycle budget and the common
cells chapter, and run first on the design before the change (or on a copy with a planted
fault), where it failed; commands ``dv/run_tests.sh '<regex>'`` (``JOBS=2``).

.. list-table::
   :header-rows: 1
   :widths: 24 22 30 24

   * - Change
     - Test
     - Seen failing first
     - Status after the change
   * - ``ita_async_fifo``: stream mode fetches on the synchronized Gray pointer; ``OUT_REG = 0``
       offers the RAM word while the output buffer is empty
     - ``ita_async_fifo_tb`` phase ``idle latency`` (every line; new lines ``.bypass`` and
       ``.packet_bypass`` with ``OUT_REG = 0``, behavioural and macros)
     - the design before (with an unused ``OUT_REG`` parameter added so that the bench
       elaborates): the stream-mode lines fail (``o_rd_valid after 5 read-clock edges, at
       most 4``; ``at most 3`` for ``.bypass``), ``.packet_bypass`` fails (``after 4 ... at
       most 3``); the packet-mode lines with the output register pass (unchanged)
     - all 24 runs of ``ita_async_fifo_tb*`` pass
   * - ``ita_fifo_sync`` with ``WR_REG = 1`` (the resolver's decision FIFO)
     - ``ita_fifo_sync_tb.wr_reg`` (behavioural and macros, seeds 1 to 3), with the bench's new
       check that a push into an empty FIFO is on ``o_valid`` in the next cycle
     - copies with planted faults: the bypass turned off with ``WR_REG`` (``o_valid low in
       the cycle after a push into an empty FIFO``, all six runs); the bypass allowed with a
       write in the RAM's write register (``a_order``: head entry is not the oldest word
       pushed)
     - all ``ita_fifo_sync_tb*`` runs pass (20)
   * - Parser result queue falls through while empty (``ita_parse_latency`` = stage registers)
     - ``ita_parser_tb`` (every mask line) with ``ita_parser_checker``'s constant-latency rule
     - the queue before the change with the new latency rule: ``ita_parser_tb.edge`` fails on
       seeds 1 and 2 (``latency 7 from the last parse word, expected 6``)
     - ``ita_parser_tb.edge``, ``.lab`` (seeds 1 and 2), ``.m000``, ``.m0fc``, ``.m1ff``,
       ``.lab_m000`` pass; ``.perf``, ``.lab_m0fc`` and ``.lab_m1ff`` not run
   * - Idle latency within 40 cycles: the ingress fast path and FIFO words, the result queue,
       the resolver's decision path, the Gray fetch of the egress FIFOs
     - ``idle_latency`` (Edge-switch, seed 1), with its split printed in four parts (probe of
       the decisions' cycles)
     - the design before: 45.6 cycles (known fail)
     - 39.2 cycles, passing; ``idle_latency_routed`` 59.3 (66.4 before). With the changes:
       ``ita_ingress_tb`` and ``ita_ctrl_tb`` (whose crossings are stream-mode
       ``ita_async_fifo``; both configurations, seeds 1 and 2) pass; Lab-min top level,
       seed 1: ``random_unicast`` (seeds 1 and 2), ``cpu_write_race``, ``counters``,
       ``rx_error``, ``routing``, ``multicast``, ``learning``, ``obs_trace``, ``obs_hist``,
       ``trace_under_load``, ``sched_top``, ``vlan_bridging``, ``edit``, ``exhaustion`` pass;
       Edge-switch, seed 1: ``line_rate``, ``line_rate_mixed``,
       ``incast_7to1`` (``+incast_frames=100``) pass, ``burst_accept`` fails by its known
       figures alone (0.960 over 121 frames; 5 cycles with no bus word in the first 100, as
       before). The top-level runs used a testbench built before the parser checker's last
       change (the order of its queue rule; no RTL), which the parser benches ran

Idle latency by frame size
--------------------------

``idle_latency`` and ``idle_latency_routed`` (``dv/top/ita_test_idle_latency.sv``, Edge-switch,
seed 1) send one frame at a time on the idle switch, from every port to a station on the next
port, each frame queued at a random point of the 12.8 ns period in which the core and port
clock edges repeat (a random port phase), the next one 300 idle core cycles after its delivery.
Sizes 60, 64, 65, 100, 127, 128, 129, 192, 256, 512, 576, 640, 1024 and 1518 bytes. Bridged
stacks at every size: Ethernet/IPv4/TCP, and two VLAN tags, two MPLS labels, IPv4, UDP; from
106 bytes also the full stack (two tags, two labels, IPv6 with two extension headers, TCP): 16
frames per size up to 100 bytes, 24 above. Routed: the two IPv4 stacks addressed to the router
and routed to the next port's /24 (MAC rewrite, TTL decrement, checksum update), 16 frames per
size, every one forwarded by a route. Every frame sent is in the figures: per size N the
largest time from its last ingress beat at the MAC port to its first egress beat at the
destination port, in core cycles (``idle_latency_<N>b_cycles``,
``idle_latency_routed_<N>b_cycles``), and the largest of every frame (``idle_latency_cycles``,
``idle_latency_routed_cycles``), each against the limit of 40; a size with a frame not
delivered reads ``not-measured`` and fails. ``parse_latency_full_stack_cycles`` stays (7,
passing). Each frame's time is also printed in four parts at the parser's and the resolver's
probes (in, parse, resolve, out). About 110 CPU seconds per test.

Measured with ``make test TESTS='^idle_latency(_routed)?$' CONFIG=edge_switch`` on this design,
core cycles: the worst frame of each size over two runs, the sweep without 576 and 640 bytes
and the sweep above (its random draws differ from 576 bytes on; it measured 50.5 and 58.5
bridged at 1024 and 1518 bytes, 74.5 routed at 1024), the least frame in brackets:

==========  ==================  ==================
Bytes       Bridged             Routed
==========  ==================  ==================
60          39.3 (37.6)         70.5 (68.9)
64          39.3 (37.7)         70.5 (68.9)
65          43.3 (42.4)         74.5 (73.7)
100         44.1 (42.4)         74.5 (72.9)
127         44.0 (42.4)         74.5 (72.9)
128         44.1 (42.4)         74.5 (72.9)
129         44.1 (42.4)         74.5 (73.7)
192         44.1 (42.5)         75.3 (73.7)
256         44.1 (42.4)         74.5 (72.9)
512         44.1 (42.4)         75.3 (72.9)
576         44.1 (42.4)         75.3 (72.9)
640         44.9 (43.3)         75.3 (72.9)
1024        51.3 (48.9)         75.3 (72.9)
1518        59.3 (56.9)         75.3 (72.9)
Every size  59.3                75.3
==========  ==================  ==================

In this form the test was first run on the design it measures and failed there at every size
past 64 bytes (bridged) and at every size (routed); both lines are known fails with these
bounds (``dv/tests.list``). The 60- and 64-byte bridged figures pass. The steps, from the
printed parts (means over the frames of a size) and the unit chapters:

* 65 bytes and more (a second core word): 4.4 cycles more on average, 1.0 in the header
  parser and 3.5 in the egress dispatcher. The parser gives its result a fixed 6 cycles after
  the packet's last word within the 128-byte parse depth, so 7 after the sop word for a frame
  of two words (parse 6.0 to 7.0). The dispatcher's ``ita_egress_port_tx`` starts a frame of
  two or more words only once the port FIFO's count shows two entries (``START_ENTRIES`` = 2),
  and ``ita_egress_reader`` writes the second word 5 core cycles after the first: each
  Edge-switch word is a cell of its own, and the next cell's address comes with the previous
  cell's read response (request register, ``RD_LATENCY`` 3, the wait register). A one-word
  frame waits instead for its word in the FIFO's output register, one port cycle (1.6 core
  cycles) after the count, so the step is about 5 - 1.6 = 3.4 cycles (out 21.1 to 24.6).
* From 10 words (577 bytes and more): the ingress aggregator puts a frame on the core bus only
  after its last beat has been committed, one word a cycle, and the buffer manager's stored
  record follows the packet's last bus word by 4 cycles; the queue manager's join waits for
  both the record and the decision (13 cycles after the sop word), and from 10 words the record
  is the later one, by one cycle more for each further word (out 24.6 at 576 bytes, 25.4 at
  640, 31.4 at 1024, 39.5 at 1518, in the sweep above).
* Routed, every size: the routed decision leaves the action resolver at its merge stage F,
  ``LPM_LATENCY`` (31) cycles after the bridged exit, for the prefix-match engine's lookup
  (resolve 37.0 instead of 6.0); it is later than the stored record of the longest frame, so
  the routed figure has the 65-byte step and no growth with length.

Mutants
-------

``make mutants`` (``dv/mutants/run_mutants.sh``) runs the 30 deliberate test bugs of
``dv/mutants/mutants.tsv``: one-line faults of the RTL applied to a copy of the tree, never to
the product, each with its old and new text and the test that must catch it, in the smallest
configuration that has the line (a unit testbench where one holds the line, in Lab-min or, for
a common cell, the parameter set whose tiling has the line; else a Lab-min top-level test), on
the first seed of that test's ``dv/tests.list`` line.

Draw. This release drew the 30 lines again, once, over every unit
(``dv/mutants/draw.sh f9a0d8a itasca-mutants-2026-12-20``, the command in the table's header):
the pool is every logic line of ``rtl/*/*.sv`` at that commit (``dv/mutants/pool.sh``:
statements and expressions; no comments, declarations, ports, instance connections, loop
headers, elaboration checks or assertions) that holds one whole statement and is no lint sink
(an ``unused_*`` name), 6,205 lines of every unit folder, the common cells, the shared package
and the top level. One permutation of it (``shuf`` with an ``openssl`` key stream as its random
source, key ``itasca-mutants-2026-12-20``) is walked from the top, and in each of 15 units
(ingress aggregator, header parser, exact match, prefix match, ACL, action resolver, buffer
manager, queue manager, replicator, egress scheduler, editor and dispatcher, observability,
control unit, common cells, shared package and top level) its first control line and its first
data line are taken: 15 control and 15 data lines, every unit with two. A line is control when
a name of its statement has a part that names a handshake, state, counter, pointer, enable or
flag (the script's word list), data otherwise; the rule is the script's, applied before the
draw, not a judgement of each line. Each line got one fault of the usual kinds: an operator, a
constant, an inverted condition, a wrong index or operand. The earlier table (drawn in an
earlier release, 15 control lines taken only after 15 data lines were reached, none in the
ingress aggregator, the queue manager or the scheduler) is replaced.

How it runs. The runner copies the repository and never touches the product. In the copy each
table line holds both texts, selected at run time (a mutant schema: the old text, or the new
one when the run has ``+MUTANT=<row>``; ``dv/mutants/ita_mut_pkg.sv``, listed first in the
copy's file lists only); a row whose line no longer holds its old text, or is not one whole
statement, is reported invalid (``MUTANTS_CHECK=1`` checks that every row applies: 30 of 30 on
this tree). The copy's test list holds every named test once without ``+MUTANT`` (its
baseline, which must pass, or fail by its known-fail line's named miss alone) and once per
mutant, and ``dv/run_tests.sh`` runs it, so each testbench and configuration is built once. A
top-level mutant run ends at its first error (``+max_errors=1``, the error limit of
``ita_log``), unless its test's line is a known fail (whose named miss is an error of the
baseline too). A mutant is killed when its test fails with a verdict of its own (a check, an
RTL assertion, the cycle watchdog); a build error, a wall-clock time-out, a crash without an
error message or a failing baseline is no kill. The target passes when every mutant is killed
but at most two survivors that the table waives with a reason.

Results (the mutants stage of the last ``.ci/run``, on a clean clone of this release's final
tree, ``JOBS=8``, seed 1 of each test): 50 runs in 199 s, 850 CPU seconds; every baseline
passed; 29 of 30 killed, ``m03`` waived (below), none survived and no row invalid. How each was
killed (the verdict line of ``build/mutants/tests.log``): ``m01`` the statistics bank's
forwarding assertion, ``m02`` the resolver's assertion of one decision per packet, ``m04`` a
decision against the model (``parse_depth``), ``m05`` the parser stage's assertion on the
second packet's start, ``m06`` and ``m23`` the buffer ownership checker, ``m07`` and ``m13``
the control bench's register model (reset values of the port configuration and of an
interrupt register), ``m08`` a list-node write refused (``TBL_ERR_RANGE``), ``m09`` the
scoreboard (an unexpected frame), ``m10`` a RAM read against the wrapper bench's model,
``m11`` the egress monitor (a beat changed while stalled), ``m12`` the replicator check (no
copies of a group frame), ``m14`` the table response's result index, ``m15`` the exact-match
bench, ``m16`` no trace of the capture-trigger frame, ``m17`` and ``m28`` ``ita_acl_tb``
(42,100 errors; a clear sweep that did not end), ``m18`` and ``m19`` the prefix-match range
assertions (``a_batch_complete``, ``a_range_bound``), ``m20`` the synchronizer bench's check,
``m21`` a transmitted-frame counter against the model, ``m22`` the aggregator's assertion on
its bus ranges, ``m24`` ``AGE_DELETED`` against the model, ``m25`` the ingress data-word check,
``m26`` the scheduler's assertion that a dequeue response is for a held port, ``m27`` the
scheduler model (7,282 errors), ``m29`` the buffer bench's check of the abort reasons,
``m30`` an ACL rule read answered ``TBL_ERR_TIMEOUT``.

Waived: ``m03`` (``ita_parse_in_buf``, ``ready_r`` high in reset) survived
``ita_parser_tb.lab`` and is harmless by reasoning: the buffer is empty in reset, so a word
taken in the first cycle after it passes through or goes into a free entry, and from the second
cycle on ``ready_r`` is ``count < DEPTH`` either way; only ``o_ready`` in that one cycle
differs (no eqy proof run). Marked ``killed*``: ``m15``, see below.

Killed by checks added for them, each run alone (``MUTANTS='m14|m25' make mutants``, Lab-min,
seed 1, both baselines passing): ``m14`` (``ita_queue_tbl``, the table response's index zero)
had passed ``queue_tables``, which never read ``TBL_RESULT_INDEX`` after a queue-table access.
The environment's table access (``ita_regs::tbl``) now reads ``TBL_RESULT_INDEX`` after every
access of every test (with the data words, back to back) and checks it where the registers
chapter defines it: the request's index after a ``READ`` or ``WRITE`` by index answered
``TBL_OK``, zero after a timeout (an insert, delete or search by key finds its index, and an
error answer leaves it undefined: not checked). Killed: "table 6 op 0 index 0x000001 status 0:
TBL_RESULT_INDEX 0x000000, expected 0x000001 (83 errors)". ``m25`` (``ita_ingress_port``, the
CPU port's header beat also taken as a data beat) had passed ``random_unicast``: that test
injects from the CPU port in Lab-min and the scoreboard checks the injected frames' bytes, but
the mutated line changes nothing that leaves the block for a frame with data (the header beat
is lane 0 of no finished word, its assembly-register copy is overwritten by the first data
beat, and the drop and commit rules give the header beat priority); only a frame that is the
header alone (a runt) differs: its header beat, with ``tlast``, is written into the data FIFO
in the cycle of the frame's rewind, which discards it. ``random_unicast`` now injects one frame
in eight as the header alone (the ingress aggregator chapter: a runt of 0 bytes, dropped and
counted on the CPU port), the CPU stream monitor hands such a frame to the model as 0 bytes,
and a checker bound into every ingress port (``ita_ingress_words_check``, from the chapter's
"Word assembly" and "CPU inject port": a frame writes at most ``ceil(data beats / lanes)``
words, the header none) counts the data FIFO writes of every frame against its stream beats;
the test requires at least one header-only frame checked. Killed: "...g_port[4].u_port.
u_tb_words_check...: a frame of 0 data beats wrote 1 data FIFO words, at most 0 (2 errors)"
(the message now ends at "words"). The committed tree run again with ``m09``, ``m14``,
``m25`` and ``m30`` (``MUTANTS='^(m14|m25|m09|m30)$' make mutants``, Lab-min, seed 1): every
baseline passing, all four killed (``m14`` and ``m25`` with the messages above, ``m09`` and
``m30`` as in the table's run, at the error limit).
``m15`` (``ita_em_ctrl``, the maintenance value of a placement taken from the access's hit-bit
data, which is 0 for a learn) passes ``aging`` (its stations are installed through the table
access, whose data word has bit 0 set) and ``ita_exact_match_tb`` (Lab-min, seed 1, run alone
in a copy): no check read a learned entry's hit bit before a source hit set it. A check for
it was added to ``ita_exact_match_tb`` (phase ``learn_hit``, written from the chapter's "Hit
bits": with lookups of random keys only and the table at most half full, one learn of a new
key, then the hit bit of its place must read set): it passes on the design (Lab-min,
behavioural, seeds 1 and 2) and fails with ``m15`` planted in a copy (seeds 1 and 2: "hit bit
of index 25 after its placement by a learn: ... rdata 0, expected 1"). ``m15``'s row now names
``ita_exact_match_tb`` (it survived ``aging``, the test first named, in the run above).

===  ============================  =======  ===========================================  ========
Id   Module, line                  Kind     Test (configuration)                         Result
===  ============================  =======  ===========================================  ========
m01  ``ita_stats_bank`` 301        data     ``ita_stats_tb`` (Lab-min)                   killed
m02  ``ita_res_route`` 93          control  ``routing`` (Lab-min)                        killed
m03  ``ita_parse_in_buf`` 54       control  ``ita_parser_tb.lab`` (Lab-min)              waived
m04  ``ita_res_l3`` 61             data     ``parse_depth`` (Lab-min)                    killed
m05  ``ita_parse_stage`` 425       data     ``ita_parser_tb.lab`` (Lab-min)              killed
m06  ``ita_egress_reader`` 168     control  ``random_unicast`` (Lab-min)                 killed
m07  ``ita_ctrl_port_regs`` 78     data     ``ita_ctrl_tb`` (Lab-min)                    killed
m08  ``ita_rep_tables`` 105        control  ``multicast`` (Lab-min)                      killed
m09  ``ita_buffer_manager`` 352    control  ``buffer_tables`` (Lab-min)                  killed
m10  ``ita_ram_1r1w`` 172          control  ``ita_ram_1r1w_tb.macro_16384x14`` (4 rows)  killed
m11  ``ita_switch_top`` 160        data     ``multicast`` (Lab-min)                      killed
m12  ``ita_rep_walk`` 135          data     ``multicast`` (Lab-min)                      killed
m13  ``ita_ctrl_vlan_regs`` 34     control  ``ita_ctrl_tb`` (Lab-min)                    killed
m14  ``ita_queue_tbl`` 263         data     ``queue_tables`` (Lab-min)                   killed
m15  ``ita_em_ctrl`` 323           data     ``ita_exact_match_tb`` (Lab-min)             killed*
m16  ``ita_obs_tracer`` 394        control  ``obs_trace`` (Lab-min)                      killed
m17  ``ita_acl_match`` 318         data     ``ita_acl_tb`` (Edge-switch, behavioural)    killed
m18  ``ita_lpm_update_range`` 176  control  ``ita_lpm_tb`` (Lab-min)                     killed
m19  ``ita_lpm_update_range`` 127  data     ``ita_lpm_tb`` (Lab-min)                     killed
m20  ``ita_sync_2ff`` 34           data     ``ita_sync_2ff_tb`` (behavioural)            killed
m21  ``ita_egress_port_tx`` 197    data     ``random_unicast`` (Lab-min)                 killed
m22  ``ita_ingress_pack`` 210      control  ``ita_ingress_tb`` (Lab-min)                 killed
m23  ``ita_queue_lists`` 313       control  ``multicast`` (Lab-min)                      killed
m24  ``ita_em_hitbits`` 140        control  ``aging`` (Lab-min)                          killed
m25  ``ita_ingress_port`` 127      data     ``random_unicast`` (Lab-min)                 killed
m26  ``ita_egress_scheduler`` 236  control  ``ita_sched_tb`` (Lab-min)                   killed
m27  ``ita_egress_scheduler`` 166  data     ``ita_sched_tb`` (Lab-min)                   killed
m28  ``ita_acl_update`` 241        control  ``ita_acl_tb`` (Edge-switch, behavioural)    killed
m29  ``ita_buffer_alloc`` 127      data     ``ita_bufq_tb`` (Lab-min)                    killed
m30  ``ita_switch_top`` 671        control  ``acl`` (Lab-min)                            killed
===  ============================  =======  ===========================================  ========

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
switched off (``o_ovr_active`` tied to 0 in ``ita_acl_update``): ``acl`` fails within the first
mode: *neither* frames of port 0 matched the rule under update (block rule 10, model none) and
were dropped with ``DROP_ACL_DENY`` instead of forwarded (10 errors by 140 us of simulated time,
when the run was stopped).

Runs of this change (single runs of ``make test TESTS=... CONFIG=...``, seed 1), on the stage
before its configuration register (a one-cycle register of the quasi-static ACL registers added
for timing afterwards; not rerun since):

* ``acl_line_rate`` (Edge-switch): passing; 20,000 frames, ``line_rate_64b_acl_drops`` 0,
  ``acl_lookup_accept_per_cycle`` 1.000, the last rule's hit counter equal to the frames.
* ``acl`` (Edge-switch): failed with 4 errors, all of them the test's rule read-back meeting the
  update of the rule it had just written (``TBL_ERR_BUSY``); the read-back now waits the update
  out, not rerun at Edge-switch. Otherwise every packet's rule, decision and counter equal to the
  model's: ``acl_rule_mismatches`` 0 (IPv4 key: 59 rules written, 1,068 lookups; IPv6 key: 55
  rules, 1,419 lookups, 15 rewrites of the hot rule under 287 *both* and 280 *neither* frames).
* ``idle_latency`` (Edge-switch, same build): 45.6 core cycles, as before the ACL stage
  (known-fail, limit 40).

With the configuration register and the final test (hot frames at the port's rate, five A-B-A
rounds per key mode, counters with the drops of oversubscribed egress ports accounted):

* ``acl`` (Lab-min): passing; IPv4 key: 15 rules written, 1,685 lookups, 10 rewrites of the hot
  rule under 519 *both* and 566 *neither* frames; IPv6 key: 7 rules, 1,675 lookups, 10
  rewrites, 1,056 and 1,104 frames; ``acl_rule_mismatches`` 0, every rule's hit counters equal
  to the model's. An earlier state of the test with strict counters failed on the frames that
  mirror copies and the hot traffic lose at admission (183 frames, no decision or rule
  mismatch).
* ``registers`` and ``table_access_live`` (Lab-min, same build): passing (the register table
  with the ACL registers; the table codes without an owner).
* ``ita_ctrl_tb`` (both configurations, seeds 1 and 2): passing.
* ``acl`` (Edge-switch): passing; IPv4 key: 59 rules written, 2,306 lookups, 10 rewrites of the
  hot rule (449) under 682 *both* and 664 *neither* frames; IPv6 key: 47 rules, 2,295 lookups,
  10 rewrites, 1,349 and 1,332 frames; ``acl_rule_mismatches`` 0.
* ``acl_line_rate`` (Edge-switch): passing; ``line_rate_64b_acl_drops`` 0,
  ``acl_lookup_accept_per_cycle`` 1.000.
* The planted override fault with the final test (Lab-min, seed 1): ``acl`` fails with 25
  errors, the first a *neither* frame matched by the rule under update (rule 10) and dropped
  with ``DROP_ACL_DENY``.

Ternary ACL unit testbench and the direct compare
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ita_acl_tb`` (``dv/acl/ita_acl_tb.sv``) is written from the ACL chapter and takes its expected
results from the reference model's ACL part (``ita_acl_model``, compiled with the environment
package). Per key mode, after a reset: random range checkers and profiles; rules written
through ``TBL_ACL_RULE`` from the keys of eight sample parse results with byte masks (so that
several rules of different priority match one sample), random bits outside the mask, one in
five with a random value, one in eight invalid (every rule in Lab-min, about 40 spread over
the table with the last at Edge-switch); every word of every written rule read back; 2,000
cycles with a lookup in 60 % of them, then 2,000 with one in every cycle; a hot rule rewritten ten times in Lab-min (four at
Edge-switch) between a version that matches the hot parse result and one that does not (one
key bit flipped), with different profiles, while the hot parse result is looked up in every
cycle (Lab-min; half the cycles at Edge-switch, whose update needs idle cycles), then other
rules rewritten under mixed traffic. A result under an update must be the old rule with its
old profile or the new one with its new profile, and never the old once the new was seen; with
the direct compare the update must end two cycles after its answer (three with the IPv6 key)
even with a lookup in every cycle.

Seen failing first: the first run on the direct compare (Lab-min, seeds 1 and 2) stopped at
the match stage's assertion that the update port never takes the memories from a lookup,
which the direct compare's registers do not need (they take a write in a cycle with a lookup);
the assertion now holds for the chunk memories only. A planted fault in a copy of the tree
(never committed), the row compare of ``ita_acl_direct`` with its mask shifted by one bit
(``& (mask_r[j] >> 1)``), Lab-min, seed 1: ``ita_acl_tb`` fails with 2,565 errors, the first a
lookup that rule 2 matches answered as a miss (IPv4 key: 1,353 hits of 4,300 results against
3,123 on the design; IPv6 key: no hit).

Mirror fields and hit counters. Between lookups the testbench changes, now and then,
``MIRROR_CTRL.enable``, ``MIRROR_CTRL.port`` (any 4-bit value, past the CPU port too, or one
up to it) and one port's enable; every result must carry ``mirror_port`` and ``mirror_ok`` as
rule 10's mirror-port condition (action resolver chapter: enable set, port at most the CPU
port, that port enabled) gives them at the result's parse result (cycle A), computed in the
testbench. The testbench commits every hit as the action resolver does (ACL chapter, "Hit
counters": the rule that the result agreed with in the model, old or new under an update, and
the parse result's ``frame_len``, one cycle after the result, at most one a cycle), leaving one
in sixteen out as for a packet cut by a port reset; after each mode's run it reads
``TBL_ACL_COUNTER`` of every index below ``R4`` (both modes) and compares frames and bytes
with the commits. The mode's last rule is a whole-key rule of its own parse result, which no
lower rule matches and which is looked up in about one cycle in twenty, so that the last rule
is hit (a run where it is not, or where the mirror-port condition never changes, fails as a
check that did not run).

Seen failing first, on planted faults in copies of the tree (never committed), ``make test
TESTS='^ita_acl_tb$'`` (all three builds, seeds 1 and 2):

* the hit counter does not count the last rule (``hit_valid_r <= i_hit_valid && (i_hit_rule
  != R4 - 1)`` in ``ita_acl``): every run fails with 1 error, the IPv4 key's last rule
  (Lab-min: rule 15 read 0 frames and 0 bytes, expected 166 frames and 294,816 bytes, seed 1;
  Edge-switch, macro RAMs: rule 511, 0 against 759 frames and 1,347,984 bytes, seed 1; the
  behavioural-RAM build the same way); the IPv6 key's last rule (``W - 1``) is counted and
  passes;
* the mirror-port condition without the port's enable (``mirror_ok`` of ``ita_acl`` with the
  ``i_port_cfg[...].enable`` term dropped): every run fails (Lab-min 1,328 and 1,438 errors,
  Edge-switch macro RAMs 22,764 and 23,320, behavioural RAMs 24,226 and 22,978, seeds 1 and
  2), the first at step 52 (Lab-min, seed 1): ``mirror_ok`` 1 for the mirror port 1 while
  that port was disabled.

Runs on this tree (``make test TESTS='^ita_acl_tb$'``, seeds 1 and 2, all three builds):
passing. Lab-min: IPv4 key 16 rules, 4,266 and 4,317 results, 3,068 and 3,078 commits over 11
rules, 735 and 659 results with the mirror-port condition; IPv6 key 8 rules, 4,023 and 4,021
results, 2,439 and 2,487 commits over 8 and 7 rules. Edge-switch, macro RAMs: IPv4 key 35 and
33 rules, 57,502 and 54,836 results, 30,801 and 32,165 commits over 21 rules; IPv6 key 37 and
47 rules, 58,000 and 70,010 results, 37,353 and 42,358 commits over 20 and 24 rules.
Edge-switch, behavioural RAMs: IPv4 key 45 and 28 rules, 67,867 and 49,194 results, 41,998 and
25,891 commits over 20 and 16 rules; IPv6 key 36 and 41 rules, 57,945 and 62,819 results,
33,420 and 37,598 commits over 26 and 24 rules.

A second planted fault in a copy (never committed), the profile index passed on one cycle
after the rule write instead of three (``prof_*_r[0]`` at the outputs of ``ita_acl_direct``),
Lab-min, seed 1: the run stops at the first rule write on ``ita_acl_direct``'s assertion
``a_prof_after_rule``; the testbench's own old-or-new check was not run on that fault without
the assertion.

Runs of the direct compare (single runs of ``make test TESTS=... CONFIG=...``):

* ``ita_acl_tb``, seeds 1 and 2, all three builds: passing. Lab-min (direct compare): IPv4 key
  16 rules, 4,300 and 4,260 results checked, 3,123 and 3,166 hits, 135 and 123 of them under an
  update; IPv6 key 8 rules, 4,014 and 4,033 results, 829 and 859 hits, 124 and 123 under an
  update. Edge-switch, behavioural RAMs: IPv4 key 37 and 33 rules, 59,819 and 54,407 results;
  IPv6 key 32 and 41 rules, 54,409 and 63,008 results; macro RAMs: IPv4 key 44 and 47 rules,
  66,715 and 71,715 results; IPv6 key 34 and 31 rules, 56,454 and 52,890 results. Run again
  after the testbench's stop at the first hang: the same figures in every run.
* ``acl`` (Lab-min, seed 1): passing; IPv4 key: 15 rules written, 10 rewrites of rule 10 under
  499 *both* and 542 *neither* frames, 1,641 lookups; IPv6 key: 7 rules, 20 rewrites of rule 7,
  1,015 and 1,084 frames, 1,658 lookups; ``acl_rule_mismatches`` 0. ``acl_counter_status``
  (Lab-min, same build): passing. Both on the RTL before its formatting (``make format``, no
  change of logic), not run again after it.
* ``acl`` (Edge-switch, seed 1): passing; IPv4 key: 64 rules written, 10 rewrites of rule 449
  under 614 *both* and 683 *neither* frames, 2,257 lookups; IPv6 key: 46 rules, 20 rewrites of
  rule 147, 1,233 and 1,348 frames, 2,244 lookups; ``acl_rule_mismatches`` 0.
  ``acl_line_rate`` (same build): passing, ``line_rate_64b_acl_drops`` 0,
  ``acl_lookup_accept_per_cycle`` 1.000. ``acl_counter_status`` (same build): passing.
* Mutants ``m17`` and ``m28`` (chunk memories, absent in Lab-min, so they now run in
  ``ita_acl_tb`` at Edge-switch with behavioural RAMs; ``MUTANTS='^(m17|m28)$'
  dv/mutants/run_mutants.sh``): both killed, ``m17`` with 36,529 errors (7 s), ``m28`` at the
  clear sweep after reset, which does not end (1 s; 201 s and the testbench's watchdog before
  the testbench ended a run at its first hang).
* After a merge of the main line (changes outside the ACL, the top-level environment's among
  them): ``ita_acl_tb`` (all three builds, seeds 1 and 2), ``acl`` and ``acl_counter_status``
  (Lab-min, seed 1) passing, ``acl`` with ``acl_rule_mismatches`` 0 (IPv6 key: 20 rewrites of
  rule 5); the Edge-switch top-level tests were not run again after the merge.

Ternary ACL through the software driver
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``acl_driver`` (``dv/top/ita_test_acl_driver.sv``) sets the ACL up and reads it only through
the software driver over DPI-C (``ita_sw_port``; the DPI-C side's ACL calls take the rule's
value and mask words from ``ita_sw_acl_word`` and return a read rule's by
``ita_sw_acl_read_word``). Per key mode (IPv4 key, then after a reset the IPv6 key):
``ita_acl_wait_idle``; ``ita_acl_config`` with lookups off (``ACL_CTRL`` read back);
``ita_acl_profile_set`` of the sixteen profiles (0 permit, 1 deny, 2 trap, 3 a queue with the
DSCP rewrite, 4 mirror, 5 kind 3 with a queue, 6 to 15 random fields), each read back by
``ita_acl_profile_get`` and as the register against the field layout of the register
reference (kind 1:0, mirror 2, queue_set 3, egress_queue 6:4, dscp_set 7, dscp 13:8, computed
in the test), and ``ITA_ERR_ARG`` for profile 16, DSCP 64 and queue 8; ``ita_mirror_config``
(a MAC port, then the CPU port). ``ita_acl_rule_write`` installs rule 0 (UDP and L4
destination port of the ``udp_deny`` class, IPv6 key ``v6_deny``: deny), rule 1 (protocol and
destination port of ``tcp_trap``: trap), rule 2 (IPv4 flag and the destination's /24 of
``qos``; IPv6 key: IPv6 flag and the /64 of ``v6_qos``: queue and DSCP), rule 3 (ingress port
and L4 source port of ``mirror``: mirror), rule 4 invalid with an empty mask (it would take
every frame), rules from random frames of the file with random masks and their frame's L4
source port (every remaining index of Lab-min; rules 5 to 7 and each other index with a
chance of 5 in ``nr`` at Edge-switch, one in eight invalid),
and at the mode's last rule a permit of every frame of the mode's IP version; every written
rule is read back by ``ita_acl_rule_read`` after ``ita_acl_wait_idle``. The model takes the
rules and profiles as the test wrote them. The frames are scapy's
(``dv/tests/cases/acl_driver.hex``, written by ``dv/corpus/gen_acl_cases.py`` and checked by
``acl_corpus_check``: 30 frames of ten classes, ingress and station ports 0 to 3, so that one
file serves both configurations); each is sent twice per mode on its ingress port and
checked by the scoreboard (decision, matched rule at the resolver's bound probe, delivered
frames with the DSCP rewrite). After the drain ``ita_acl_counter_read`` reads every written
rule, every hit rule and one in eight of the others (frames and bytes against the model's
count over the frames the block saw), and index ``R4`` must end ``ITA_ERR_TBL_RANGE`` with
``TBL_ERR_RANGE``; the counters as in ``acl`` (``check_counters``, not strict). Figure
``acl_driver_mismatches`` (target 0): ACL result mismatches, counter mismatches and failed
driver calls; a run in which rule 0 or the last rule has no hit, or no counter or rule was
read, fails as a check that did not run.

Seen failing first, on planted faults in copies of the tree (never committed), ``make test
TESTS='^acl_driver$' CONFIG=lab_min``, seed 1:

* ``ita_acl_rule_write`` with the profile index one bit off (``ACL_W0_PROFILE_BP`` 5 in
  ``sw/ita_driver.c``, read and write): 100 errors (the run stopped at the error limit), the
  first ``ita_acl_rule_read`` of rule 7 (profile 7 read back for a profile of 8 or more), then
  the decisions (frame 1 of port 0, model trap by rule 1, block drop: the block took profile
  4 for the rule's profile 2);
* ``ita_acl_counter_read`` taking the frames' low word from the high word (``rdata[1]`` for
  ``rdata[0]``): 11 errors, the first ``ACL rule 0 hit counter: status TBL_OK, 0 frames 1632
  bytes, model 18 1632``;
* the hit counter of ``ita_acl`` not counting the last rule (as for ``ita_acl_tb`` above):
  2 errors, ``ACL rule 15 hit counter: status TBL_OK, 0 frames 0 bytes, model 6 684``, and the
  figure ``acl_driver_mismatches`` 1.

The last two were run again on the final test, whose counter check is ``acl``'s
(``check_hit_counters`` with the driver's read in place of the table access), with the
messages above; the first on the test before that change.

``acl_corpus_check`` on a copy of the frames' file with one destination address byte changed
(the first frame's station 02:aa:00:01 made 02:aa:00:02): ``FAIL acl_corpus_check:
dv/tests/cases/acl_driver.hex differs from the generator's output``, exit 1.

Runs on this tree, seed 1:

* ``make test TESTS='^(acl|acl_driver|acl_counter_status)$' CONFIG=lab_min``: all passing.
  ``acl_driver``: IPv4 key 16 rules written, 5 of them hit (rule 0 18 frames, the last rule
  6), IPv6 key 8 rules, 5 hit (18 and 6), 60 frames per mode, 176 driver calls, 24 rules read
  back, 24 counters read, ``acl_driver_mismatches`` 0, 15.9 CPU seconds. ``acl``: IPv4 key 15
  rules, 1,647 lookups; IPv6 key 7 rules, 1,651 lookups; ``acl_rule_mismatches`` 0, 18.1 CPU
  seconds. Before the counter check was shared with ``acl`` (same figures):
  ``TESTS='^(acl|acl_driver|acl_counter_status|mcast_driver|sw_driver|acl_corpus_check)$'``,
  all passing, ``sw_driver`` seeds 1 and 2.
* ``make test TESTS='^(acl|acl_driver|acl_line_rate)$' CONFIG=edge_switch``: all passing.
  ``acl_driver``: IPv4 key 16 rules written, 8 hit (rule 0 18 frames, the last rule, 511, 4),
  IPv6 key 14 rules, 7 hit (18 and 6), 285 driver calls, 30 rules read back, 115 counters
  read, ``acl_driver_mismatches`` 0, 48.0 CPU seconds. ``acl``: IPv4 key 66 rules, 10 rewrites
  of rule 449, 2,242 lookups; IPv6 key 48 rules, 20 rewrites of rule 234, 2,234 lookups;
  ``acl_rule_mismatches`` 0, 107.5 CPU seconds. ``acl_line_rate``: ``line_rate_64b_acl_drops``
  0, ``acl_lookup_accept_per_cycle`` 1.000. The same figures before the shared counter check.
* Not run: ``acl_driver`` with other seeds; rule writes through the driver under traffic (the
  driver's retry on ``TBL_ERR_BUSY`` was not counted); the range checkers have no driver call
  and stay at their reset values in ``acl_driver``.

Flow hash and ECMP
------------------

Written from :doc:`units/load_balancing`. The model's part (``dv/model/ita_hash_model.sv``,
the ECMP part of ``dv/model/ita_l3_model.sv``) builds the 40-byte key field by field from the
chapter's table and computes the CRC-32 bytewise, least significant bit first, with the
reflected polynomial; the RTL uses XOR trees over masks computed from the polynomial at
elaboration, so the two share no code.

* ``ita_flow_hash_tb`` (``dv/resolver``): the model against values of Python's
  ``zlib.crc32`` typed in (the CRC-32 check value of "123456789"; IPv4 TCP with two seeds; both
  directions of a flow under the symmetric option; a frame that is not IP; IPv6 UDP under a
  field select), the same frames through the design, then 20,000 random frames (IPv4, IPv6,
  other, TCP, UDP, fragments; random seed, field select and symmetric bit sampled with each
  frame) at a random rate and back to back: each hash LATENCY cycles after its frame, equal to
  the model's. LATENCY 5 (the resolver's) and 2.
* ``ita_lb_select_tb`` (``dv/resolver``, Edge-switch ECMP sizes, behavioural and macro RAMs;
  ``.lab`` Lab-min sizes): random groups written through the table access while forwarding
  reads of other groups run, member-disable bits changing; every choice against the chapter's
  rule (``ita_hash_model::choose``), every table read against the testbench's copy, range and
  operation errors, tags; reads during the clear sweep; failover on full groups: only the
  buckets of the disabled member change, by its disable bit and by its entry's enable bit.
* ``ecmp`` (top level, both configurations): routed IPv4 and IPv6 flows (120 in Lab-min, 400 in
  Edge-switch, three frames each, with bridged frames between) through a full group (members on
  every port), a two-member group and a group without an enabled member; the hash registers with
  a random seed and, in some seeds, the symmetric option; every frame's decision, port and
  edits against the model (the member next hop's MAC rewrite and TTL decrement), each flow's
  frames in order, strict drop accounting; a member disabled under traffic (not member 0's
  predecessor; its frames may take the old or the new member, every other frame its own, none
  lost); only members 0 and ``members / 2`` enabled (failover forward and with the wrap to member
  0); one member left. Frames are sent in batches that the Lab-min buffer holds.
* ``line_rate_ecmp`` (top level, Edge-switch, ``make perf``): 40,000 flows of 64-byte frames at
  line rate on all eight ports, every frame through an eight-member group: figures
  ``line_rate_64b_ecmp_drops`` and ``ecmp_share_max_error_pct`` (bytes sent per member port from
  the block's counters).

Seen failing first: ``ita_flow_hash_tb`` on a copy of ``ita_flow_hash`` with the symmetric
option's second port field kept (4,237 errors); ``ita_lb_select_tb`` on a copy of
``ita_lb_select`` whose failover skips one member (58 errors, the first a bucket given member 0
for member 12). ``ecmp`` on a copy of the tree whose failover takes the lowest enabled member
instead of the first one after the bucket's (an enabled member, so no assertion fires): an
earlier form of the test, with a random victim and a random half of the members disabled,
passed on it in Lab-min with seeds 1 and 2 (for 4 members most random sets give both rules the
same member); with the victim and the enabled set chosen as above it fails (Lab-min, seed 1:
frames of a failed-over bucket on port 0, the model's member on port 2). ``line_rate_ecmp`` has
not been run (known issues).

Runs of this change: ``ita_flow_hash_tb`` (both variants), ``ita_lb_select_tb`` (behavioural and
macro RAMs) and ``ita_lb_select_tb.lab``, seeds 1 and 2, passing; ``ita_ctrl_tb`` (both
configurations, seeds 1 and 2), ``registers`` (Lab-min, seed 1) and ``routing`` (Lab-min,
seeds 1 and 2) passing, on the first commit of the change and again on the last; ``ecmp``
(Lab-min, seeds 1 and 2) passing: 1,733 and 1,739 frames, 1,212 and 1,236 of them through ECMP
members on all four ports, 120 and 108 dropped at the empty group. Not run: every Edge-switch
top-level test of this change and ``make perf``.

Link aggregation
----------------

Written from :doc:`units/load_balancing`, "Link aggregation". The model's part
(``dv/model/ita_lag_model.sv``, and the hooks in ``dv/model/ita_resolver_model.sv`` and
``ita_l3_model.sv``) keeps the member entries and buckets as written, the member disables, the
member port map (lowest group first), the member choice on hash bits 16 and up
(``ita_hash_model::choose``, the hash from the chapter's polynomial), the flood mask and the
station-port comparison; rules L1 to L3 are applied to the destination of rule 6d and to the
ports of rules 5e2, 5f and 5g.

* ``ita_lag_select_tb`` (``dv/resolver``, Edge-switch and Lab-min sizes): 300 rounds of random
  member entries (enable bits, MAC ports, the CPU port and ports past it, ports in two groups),
  buckets, disable bits and port enables written with no frame in flight, then frames of random
  hashes and ingress ports at random rates and back to back; every value of the port field of
  every frame's map (resolved port where the group has an enabled member, its egress enable,
  empty, ingress group, flood mask) against the model, every table read against the model's
  entry, range and operation errors and tags, two cycles after each request.
* ``lag`` (top level, both configurations; the hash seed, the group tables and the member
  disables written by the software driver through its DPI port, each table entry read back
  through the table access): group 0 of the lower half of the MAC ports (every
  entry in use; two shares per port at Lab-min), group 1 of the next quarter (half its entries
  enabled, random buckets that fail over), lone ports above; stations on every port, unknown
  destinations flooded, routes to a next hop on a member port and to one on a lone port; flows
  (100 in Lab-min, 300 in Edge-switch, three frames each, routed and bridged, with random frames
  between): every decision, port and edit against the model, each flow in order, same-group
  drops, one flood copy per group; learning on a group (no move between members of one group,
  a move from a lone port onto a member, the learn counters and the MAC table against the
  model); member 1 of group 0 disabled by ``LAG_MEMBER_DISABLE`` under traffic (frames may take
  the old or the new member until the write has long reached the block; unknown destinations
  are dropped meanwhile, since the model has no alternative flood mask), then the flows again:
  figure ``lag_failover_surviving_flows_moved`` (flows that left on a port other than the
  disabled member's and then on another port; target 0); group 1 with every member disabled
  (``DROP_GROUP_EMPTY``, floods skip it).
* ``line_rate_lag`` (top level, Edge-switch, ``make perf``): 40,000 flows of 64-byte frames at
  line rate on all eight ports, routed to a next hop on a member port of an eight-port group:
  figure ``lag_share_max_error_pct`` (bytes sent per member port from the block's counters).

Seen failing first: ``ita_lag_select_tb`` on a copy of ``ita_lag_select`` whose flood mask
keeps the ingress group's chosen member (Lab-min and Edge-switch, seeds 1 and 2: 7,511 to 9,110
errors, the first a flood bit set for a member of the ingress port's group). ``lag`` (Lab-min,
seeds 1 and 2) on the first form of the design, whose ``LAG_MEMBER_DISABLE[k]`` decode took
address bits 4:2 as the group (group 0's register wrote group 4's bits, and read them back, so
``registers`` passed): floods during and after the failover left on the disabled member
(the decision's ``flood_ports`` against the model's: six mismatches in seed 1 before the run
was stopped, each with its flood copy on the disabled member's port); the decode is fixed in
the design.

Runs of this change (Lab-min): ``ita_lag_select_tb`` (both configurations, seeds 1 and 2),
``ita_lb_select_tb`` (behavioural and macro RAMs) and ``.lab``, ``ita_flow_hash_tb`` (both
variants), ``ita_ctrl_tb`` (both configurations), ``registers`` (seed 1), ``sw_driver``,
``ecmp`` and ``lag`` (seeds 1 and 2) passing on the last commit of the change (``ecmp`` now
writes its group tables through ``ita_ecmp_member_write`` and ``ita_ecmp_bucket_write``:
1,715 and 1,743 frames, 1,272 and 1,176 through members on all four ports); ``lag``
(seeds 1 and 2): 1,654 and 1,645 frames, the three member ports of the groups used, 196 and
146 same-group drops, 245 and 277 floods, 54 and 45 frames to the empty group,
``lag_failover_surviving_flows_moved`` 0 in both. Edge-switch: see the known issues for what
was not run.

Runs of the registered ECMP member choice (``dv/run_tests.sh``): ``ita_lb_select_tb``
(behavioural and macro RAMs) and ``.lab``, ``ita_lag_select_tb`` (both configurations),
``ita_flow_hash_tb`` (both variants), seeds 1 and 2, passing; Lab-min ``ecmp``, ``lag``,
``routing``, ``random_unicast`` (seeds 1 and 2) and ``acl`` (seed 1) passing, before and after
the route request's data-register change; Edge-switch ``ecmp`` and ``lag`` (seeds 1 and 2)
passing and ``idle_latency_routed`` its known fail at 72.8 cycles (72.1 before). No new test:
the change keeps every rule and adds a cycle, and ``ita_lb_select_tb`` does not check the
latency (known issues).

Packet trace of load balancing
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Written from :doc:`units/load_balancing`, "Trace", and :doc:`units/observability`, "Packet
tracer" (record words 0 and 5). The model records its own choices as it decides each frame
(``ita_expect``: the flow hash of every frame from ``ita_hash_model``, the ECMP group of rule
5e2 and its chosen member from ``ita_l3_model::ecmp_member_of``, the LAG group the deciding
rule's destination port names and its chosen member from ``ita_lag_model::choose_member``,
each -1 when none); ``ita_obs_trace_model::lb_fields`` turns them into the record's fields.

* ``obs_trace`` and ``trace_under_load``: every record's ``flow_hash``, ``lb_seen``, ECMP and
  LAG fields are compared with the rest of the record (63 records of every decision kind in
  ``obs_trace``: hash and ``lb_seen`` set, no group; the capture-trigger records all zero).
* ``ecmp``: after phase 1 and with members 0 and ``members / 2`` enabled (failover), traced
  injections of routed frames (as frames of random MAC ports) to the full group and to the
  group of two (three each) and to the group without an enabled member; each kind is drawn
  again, up to sixteen times, until the model's choice is of the kind named (a random frame may
  meet an earlier rule), every record checked: word 0 bits 127:77 and word 5 bits 127:120
  against the model; figure ``trace_lb_mismatches`` (target 0, and at least 14 records).
* ``lag``: after phase 1, after the failover of phase 3 and in phase 4, traced injections
  bridged and routed (IPv4) to group 0 from the lone port, routed to the lone port, bridged
  from port 0 into its own group (``DROP_SAME_PORT``: no LAG fields), bridged to group 1 (in
  phase 4 without an enabled member: ``lag_chosen`` clear); the same checks and figure (at
  least 11 records).
* ``ita_lag_select_tb``: every MAC port's trace-map entry of every frame (group named, group,
  chosen member's index) against ``ita_lag_model``.

Seen failing first, on a copy of the tree with three planted faults (never committed; the
form of the tap before its stage-1 select was moved to stage F's valid register): the
trace map's member taken from the next group's choice (``ita_lag_select``), the ECMP
``ecmp_chosen`` bit set for a group without an enabled member, and the early exit's hash
taken from stage F's register (both ``ita_res_route``). Lab-min, seed 1: ``ita_lag_select_tb``
82,810 errors (Edge-switch sizes) and 28,620 (Lab-min sizes), the first a member index of 0
where the model's group chose member 6; ``lag`` 10 errors, the first at "bridged to group 0"
(word 5 bits 127:120 0x23, member 1, model 0x63, member 3; word 0's hash differs too);
``ecmp`` 3 errors, the first at the group without a member (word 0 bit 111 set, model clear);
``obs_trace`` 42 errors, every record of a frame that exits at the bridged merge (word 0's
``flow_hash``). An earlier form of the ``ecmp`` and ``lag`` checks, which took a single frame
per kind, failed on the unchanged design for want of a frame of the kind (a routed IPv6 frame
past the parse depth; an IPv6 frame to an IPv4-only route), hence the redraw.

Runs (``make test``, seed 1, both configurations, on the last RTL of the change):
``obs_trace`` and ``trace_under_load`` passing (``trace_record_mismatches`` 0); ``ecmp``
passing, 15 records checked in Edge-switch and 17 in Lab-min, ``trace_lb_mismatches`` 0;
``lag`` passing, 11 records in each, ``trace_lb_mismatches`` 0; ``ita_lag_select_tb`` (both
sizes, seeds 1 and 2) passing; ``make lint-top`` clean. Seed 2 of ``ecmp`` and ``lag``, both
configurations: passing, 14 records each in ``ecmp`` and 11 in ``lag``, no kind drawn again.
Not run with the change: the other top-level tests, ``make coverage`` and ``make mutants``.

DSCP rewrite (packet editor rule 7): ``acl`` sets four profiles with the DSCP rewrite (profile 8
a permit with a random queue, 9 to 11 random kinds) and writes rules 0 and 1 to rewrite every
IPv4 frame of port 1 and every IPv6 frame of port 2 (ingress port and one key flag), and every
third derived rule takes one of those profiles; the scoreboard compares every delivered frame
and copy with the model's edited frame (``ita_edit_model``, itself checked against scapy's
frames by ``ita_edit_model_tb``), and each key mode fails unless the model expected a DSCP
rewrite. Run (``dv/run_tests.sh '^acl$'``, Lab-min, seed 1): passing, 93 DSCP-rewritten frames
in the IPv4 key mode and 77 in the IPv6 key mode, ``acl_rule_mismatches`` 0; Edge-switch,
seed 1: passing, 60 and 58 rewritten frames, ``acl_rule_mismatches`` 0 (with ``edit`` passing
and ``idle_latency`` at 45.6 cycles, unchanged, from the same build). Before the two
fixed rules the same test had no rewrite in either mode (the check "no DSCP rewrite" failed:
the random rules' DSCP profiles matched no forwarded IP frame). Seen failing first: with the
editor's rewrite switched off in a copy of the tree (``ita_edit_rec``'s ``dscp_edit`` tied to
0, never committed), ``acl`` fails in Lab-min, seed 1, with 294 errors, each a frame whose
rewritten DSCP the switch did not send (the scoreboard's "unexpected frame").

Checksum sum of the differences (packet editor, stage E1): the editor's ``cksum_term`` and
``cksum_update`` were compared with rule 7's formula (the TTL term, then the DSCP term, added one
by one) in a Verilator simulation outside the suite over every ``HC``, received TOS, new DSCP
and the two term flags (2^32 cases): no mismatch; with a planted fault in a copy of the package
(``{00000000, d' - d, 01}`` for ``{..., 00}``) the same comparison reports 129,024 mismatches in
its first 16 ``HC`` values.

Not covered at the top level
----------------------------

Unit testbenches (``dv/ingress``, ``dv/parser``, ``dv/lookup``, ``dv/buffer``, ``dv/control``,
``dv/observe``) and the common-cell testbenches are listed in ``dv/tests.list`` and described with their units. The
control unit's testbench (``ita_ctrl_tb``) covers what the top-level AXI4-Lite agent does not:
a write and a read in flight at once in every issue order, response back-pressure, a stopped
core clock, a core reset during an access, the fast path, the snapshot window, accesses posted
back to back with owners answering late and out of order, and control resets in the middle of
them ("Control unit testbench: fast path, snapshot window, accesses in flight"), and
``FREEZE.frozen`` (phase ``counter freeze``:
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

Measurements of the previous release
------------------------------------

The detailed record that the known-issues list of the previous release held (its measurements,
timing figures, CI-time attempts and reasoning), kept here as that release's history; the
figures are those of that release's RTL and runs, and the known-issues list
(:doc:`known_issues`) now holds one line and a reason per item.

Missed targets and failing tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
* Gate level (``make gate``, integration chapter, "Sign-off: gate level"; this release's
  final runs are under "Sign-off runs: synthesis and gate level" above): the reset check
  passed on an earlier Lab-min netlist, not run on this release's (every control output known
  for 400 core cycles after a four-control-cycle reset from X), after ``tlast`` was made low while the egress FIFO offers no entry; before
  that change ``o_tx_tlast`` and ``o_cpu_tx_tlast`` stayed X out of reset. The change was
  checked by ``random_unicast`` (seeds 1 and 2, both configurations), ``line_rate``
  (Edge-switch), ``sim_scenario``, ``multicast``, ``sched_top``, ``edit``, ``obs_trace``,
  ``rx_error``, ``exhaustion`` and ``sw_driver`` (Lab-min), seed 1 unless named, not by the
  whole suite. The check holds the inputs idle: no frame and no register access runs at gate
  level there. The top-level test of the netlist (``make gate GATE_TESTS=top``,
  ``dv/gate/ita_gate_top_tb.sv``, cases ``dv/tests/cases/gate_top_lab.hex`` from
  ``dv/corpus/gen_gate_cases.py``) drives the block through its ports alone, without the
  top-level testbench's probes and binds (which the netlist renames): AXI4-Lite set-up, 18
  scapy frames on every MAC port and the CPU port, every egress frame against scapy's, the
  port and drop-reason counters against the generator's counts, every control output known
  from the reset release on. Run: on the RTL (``GATE_TESTS=rtl``, Lab-min, seed 1) PASS, 18 of
  18 expected frames, 6,079 core cycles; seen failing on the RTL with a fault planted in a copy
  of the tree (``ita_edit_inplace`` sends the received hop limit): FAIL, the routed IPv6 frame
  on port 2 matches no expected frame (byte 21 0x40, 0x3f expected) and is missing. On the
  netlist of ``make synth CONFIG=lab_min`` (837,173 cells) the run and the run of a copy of
  the netlist with the same fault planted (``ttl_edit`` of both ``ita_edit_inplace`` modules
  tied to 0) fail unfinished: past the set-up's first poll at core cycle 2,079, as on the
  RTL, ``o_axil_bvalid`` and ``o_axil_bresp[1]`` turn unknown at core cycle 2,540 and the bench
  waits on that write's response (stopped). Source (a VCD of that netlist's run from core cycle
  2,085 against the RTL run's FST): the IPv6 route insert's walk level in the prefix-match
  update sequencer had no reset, and the netlist's decode of the next level (a constant)
  selects on that register's own bits, so the first access's operation level, the level
  grants, the sequencer and table-engine states and then BVALID went unknown; the level is now
  reset to the root (prefix-match chapter, "Update sequencer"). Checked after that change by
  ``ita_lpm_tb`` (behavioural and macro builds, Lab-min, seeds 1 to 3), ``ita_lpm_tb.edge``
  (seed 2), ``ita_lpm_tb.init`` (seed 1) and ``ita_lpm_tb.rand_init`` (32 seeds, both
  configurations, the macro build at Lab-min): 104 passed; ``routing`` (Lab-min, seeds 1 and
  2): PASS; ``make gate GATE_TESTS=rtl`` (Lab-min, seed 1, the changed bench): PASS, 136
  records, 18 of 18 expected frames, 6,079 core cycles. The bench ends at once on an
  unknown BVALID or RVALID while it waits for a response (seen failing against a stand-in
  top level in Icarus whose BVALID, or RVALID, is X from its third, or fifth, access: FAIL with
  "write 0814 00102000: BVALID unknown" at core cycle 35, and "read 0830: RVALID unknown").
  The bench was first built
  against a placeholder top level in Icarus, where its unknown-output check fired on every
  cycle: Icarus 13's ``$isunknown`` of a concatenation of variables is 1 with every bit known,
  so the outputs are gathered in one vector first. ``gate_corpus_check`` (``make test``):
  PASS on the committed cases; FAIL ("differs from the generator's output") on a copy of the
  tree whose cases file had one byte of the routed frame's destination MAC changed.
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
  clone on the machine unless ``CCACHE_DIR`` names another (six common-cell builds: 31 s of CPU, 3 s
  the second time; a clean clone gains only on a machine that has built the same testbenches
  before; ``.ci/run`` gives it an empty directory of its own, integration chapter, "Continuous
  integration", so that its figure is that of a cold cache); one top-level build at a time
  (memory), started before any run. ``-O2`` for the top-level C++ of the coverage build: the
  integration chapter, "Continuous integration", has its compile and runs. Measured and not
  taken: ``-O0`` for a unit testbench (``ita_exact_match_tb``: 41 s of compiler CPU against 83 s,
  each run 17 s against 2 s). Not tried: ``--threads`` (the stage is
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
~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 30 one-line faults of ``dv/mutants/mutants.tsv``, drawn again in this release, and their
results are in the test plan (Mutants). 28 were killed (``m15``, ``m14`` and ``m25`` by
checks added for them, each run alone), one is waived (``m03``) and one had no result
(``m28``) in the last whole run.

Weaknesses found with the previous table's faults, which the new draw no longer holds (kept
here because the design and the tests are unchanged there):

* ``ita_parse_issue`` (a new packet's tag taken from the packet before): in Lab-min the line's
  value reaches a parse result only for a packet whose parse bytes end in the word it starts
  in, and a 16-byte word never holds a frame of ``FRAME_MIN_BYTES`` (60); only
  ``ita_parser_tb.edge`` catches it. Reasoning; no eqy or mcy proof of the Lab-min case.
* ``ita_buffer_walker`` (its busy flag without the drop queue): exhaustion of a later cell
  declared in the one or two cycles in which a drop-queue job waits for an idle walker (an
  avoidable abort, which the buffer manager chapter forbids) survives ``ita_bufq_chain_tb``:
  no test aims at that window.
* ``ita_parse_stage`` (the link_b packet's input fields): harmless by reasoning (the value
  reaches only decoder fields the stage drops); an eqy proof of one stage did not finish its
  partitioning in 20 minutes.

Features not built yet
~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~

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
* Extra read-port slots: a frame takes the end step only when it grows into one more word
  (packet editor chapter, "Slots"); a frame that shrinks and keeps a word count of two or more
  writes its last word as a tail entry in the cycle after its last slot, a one-word frame that
  shrinks is folded. ``vlan_bridging``, ``line_rate_vlan_untag``, ``line_rate_vlan_tag_sweep``
  and ``line_rate_vlan_untag_sweep`` count them against the reference model's rule
  (``ita_edit_model::extra_slots``). Lab-min takes one more extra slot for every frame (the
  look-ahead flush; no throughput target there).
* The egress scheduler charges DWRR deficits and shaper tokens with the stored length, not the
  edited one (the edit is not known at the dequeue).
* A next-hop table write waits for a cycle in which neither copy is read (routed read or the
  editor's read at every dequeue); under a read in every cycle it can end with the control
  unit's timeout (SLVERR). Line rate leaves free cycles; not measured.
* Latency: the editor adds three cycles between the cell-read response and the egress FIFO
  write (stages E0, E1, E2); a frame that grows past a word writes its last word from an extra
  slot, a frame with a tail entry one cycle after its last slot's entry.
  ``make elab`` was not run on the design with the editor; lint (Verilator ``-Wall``, slang) of
  the top level in both configurations was.
* Timing: the editor's modules, the egress reader, the next-hop table and the editor's control
  registers were timed alone and meet 625 MHz before placement (figures in the packet editor
  chapter, "Timing"); the whole egress dispatcher, timed alone, meets it too (625 MHz item
  above); both configurations as a whole, editor included, meet 625 MHz before placement
  (integration chapter, "Sign-off: synthesis"); nothing was placed.

Routing (prefix-match engine, next-hop table, routed forwarding)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~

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
  ``rx_error`` at Edge-switch) allow none. Each admission outcome itself (kept or refused) is
  judged against the admission chapter's rule at the queue manager (``ita_adm_check``,
  "Admission outcomes"), within the chapter's slack (a late discharge, a late ``F``); which
  frame a refusal hits is not predicted.
* ``mac_fill`` measures the fill figure in Lab-min only; in Edge-switch the whole fill (16,416
  places through AXI4-Lite) does not fit a test's time at Edge-switch simulation speed, and
  the figure is the unit testbench's (``ita_em_fill_tb``). There the test inserts 1,024 random
  keys and fills one pair of buckets that none of them selects, and the CAM, to
  ``TBL_ERR_FULL`` (keys from the chapter's hash functions): the full table's answer is
  checked on two buckets, not on the whole table.
* ``burst_accept`` still builds its backlog by stopping the core clock, so its figures can be
  measured with frames of one cell only (a longer frame's egress port starves in the middle of
  the frame). A hold of the aggregator-to-parser handshake by forcing the two nets was tried
  and tripped the parser input buffer's ready check (the forced ready is seen inside the
  parser too); a hold inside the aggregator's RTL for the test is not wanted in the product.
* The same-type header collision under egress back-pressure is a directed case of the parser
  unit testbench (``ita_parser_tb``, 60-byte frames in the last lane under pass-through and
  result back-pressure) and of ``collision_bp`` at the top level (Edge-switch: the first and
  second MPLS stages, the IP and the TCP/UDP stage, each with and without a paused egress
  port). The extension-header stages (6 and 7) are reached by neither.
* The top-level AXI4-Lite agent runs one access at a time; a write and a read in flight
  together, a stopped core clock and a core reset during an access are tested in
  ``ita_ctrl_tb`` only.
* The buffer tables are tested by ``buffer_tables``; cell and link writes there go to free
  cells only. ``buffer_tables`` now expects ``TBL_ERR_OP`` for a read of ``NUM_CELLS + 3`` (the
  free list's return word) and ``TBL_ERR_RANGE`` past it: passing (seed 1, Lab-min and
  Edge-switch) on this design. The free-list return is tested by ``ita_bufq_tb`` and
  ``table_repair``; no test returns a cell at the exact cycle the allocator pops it or the
  walker pushes it (the compare that refuses it then is not exercised by a planted race);
  ``tbl_write_all`` writes every writable table and reads it back, with no traffic
  ("Verification closure: checks that can fail"). The queue tables are tested by
  ``queue_tables`` (queue, pointer view and descriptor reads against the model, a pointer and
  a link write that swap two queued packets, flushes); copy descriptors (``TBL_DESC`` index
  ``0x10000 + k``) are written and read back by ``tbl_write_all`` only, with no copy queued.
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
* ``sw_driver`` (top level): insert indices are checked for range, uniqueness and consistency
  only (the model does not predict the hash placement). In Edge-switch its insert-failure
  step fills one pair of empty buckets and the free CAM entries (read by index first), not
  the whole table.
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
* ``ita_ctrl_tb``: the phases of the first line drive ``TBL_MAC``, ``TBL_COUNTER`` and one
  silent table; those of ``ita_ctrl_tb.inflight`` read every table code through the fast path
  and the window, with the owners' stand-ins ("Control unit testbench: fast path, snapshot
  window, accesses in flight"). Values the register reference leaves open (``TBL_STATUS`` while
  busy, read data after an error) are not checked. The latency bound of a row read is the
  chapter's "about" figures with a margin (16 control cycles for a register access, 19 core
  cycles for a row read besides the owner's latency), not a requirement's figure.
  The capture trigger's freeze input is driven only in the ``counter freeze`` phase (one to
  three core cycles at a time, or held across a whole ``FREEZE`` release write), never during a
  table access, a stopped core clock or a core reset. The learn and age status inputs keep the
  random values set at the start of a run.
* ``ita_ram_1r1w`` with ``WR_PIPE``: a read of a row at the edge where a masked write to
  another entry of that row lands is assumed to return the old row (from the macro simulation
  model; the same assumption holds without ``WR_PIPE``).

Multicast, flooding and mirroring: verification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~

* The register reference (``doc/register_map.inc``, ``doc/register_enums.inc``) and the
  register test's table (``dv/tests/cases/ita_reg_table.svh``) are written by
  ``sw/ita_reg_gen.py`` through the systemrdl-compiler API, because PeakRDL has no
  reStructuredText or SystemVerilog-table exporter on PyPI; the C header comes from the
  PeakRDL-cheader exporter, with the enumeration macros added by ``sw/ita_reg_gen.py``
  (PeakRDL-cheader exports no enums).

Observability unit
~~~~~~~~~~~~~~~~~~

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
~~~~~~~~~~~~~~~~~~~~~~~~~~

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

Timing-path changes: parser checks, idle-port credit, bucket pin registers, round-robin pick
--------------------------------------------------------------------------------------------

* Header parser, fixed-part checks on the stage's constant sizes and the decoders' named header
  fields (no new test; the result rules are unchanged): ``ita_parser_tb.edge`` and ``.lab``
  (seeds 1 and 2) and the six register-mask variants pass (seed 1); at the top level
  ``parse_depth``, ``random_unicast`` (seeds 1 and 2) and ``cpu_write_race`` pass in Lab-min.
* Exact match, RAM pin registers: the new assertion ``a_pins_registered`` (each pin register
  equals the stage-1 select of its cycle) was seen failing first on a planted fault in a copy
  (the drain address taken from the pending register without this cycle's deposit): all six
  ``ita_exact_match_tb`` runs (three configurations, seeds 1 and 2) stopped at 575 ns with
  that assertion. On this design all six pass, and ``cpu_write_race`` passes in Lab-min.
* Egress dispatcher, registered credit of an idle port: the new assertion ``a_eligible_credit``
  (an eligible port has the credit of its own cycle) was seen failing first on a planted fault
  in a copy (the credit register always set): ``multicast`` in Lab-min, seeds 1, 2 and 3, each
  stopped by that assertion (a paused port's full FIFO).
* Round-robin pick and one-hot index cells (``ita_rr_pick``, ``ita_onehot_to_idx``) in the
  arbiter, the DWRR pick, the scheduler's grant index and the replicator's slot pick (no new
  test; the same logic in one place): ``ita_rr_arbiter_tb`` and its three variants, the
  ``ita_sched_tb`` runs and the three ``ita_rr_arbiter`` proofs of ``make formal`` pass.
* Run on the whole of these changes, Lab-min top level: ``multicast`` (seeds 1, 2, 3),
  ``random_unicast`` (seeds 1, 2), ``cpu_write_race`` and ``parse_depth`` (seed 1) pass;
  ``ita_parser_tb.perf`` passes (1.000 words per cycle on shared words, no hold); ``make elab``
  passes in both configurations. Not run on them: the Edge-switch top level (``line_rate``,
  ``random_unicast``, ``idle_latency``, ``multicast``), for want of a turn at the machine's
  Edge-switch build.

Integration of the parallel changes
-----------------------------------

The changes of this release were built apart and merged into one tree; ``.ci/run`` on a clean
clone of the merged tree (its coverage build of the whole suite) then failed in these runs,
each fixed or listed before the next run:

* ``ita_stats_tb``, ``ita_stats_tb.carry``, ``ita_obs_age_tb`` and ``ita_edit_model_tb`` did
  not build (the trace record's ACL fields and the flow hash's package missing from their file
  lists); with the lists completed all of them pass.
* ``table_access_live`` (both configurations): table codes 23 and 24 answered ``TBL_OK``, since
  the ECMP tables have an owner; the test now counts them as owned (passes in Edge-switch).
* ``multicast``, ``mcast_full_group``, ``mcast_full_groups``, ``mcast_rate``,
  ``mcast_paused_port``, ``mcast_exhaustion`` and ``vlan_bridging`` in Edge-switch:
  "MCAST_STATUS.ready never set after reset": the set-up read the status 200 times, fewer core
  cycles than the list sweep of 9,216 nodes once register reads became faster; it now reads up
  to 2,000 times (``multicast`` and ``vlan_bridging`` seeds 1 and 2 pass in Edge-switch).
* ``idle_latency_routed``: 69.7 cycles against its known-fail bound of 69.3 (a bound estimated
  from the two branches); the bound is the measured figure.
* ``mcast_full_group`` (Lab-min): 5 copies of a full-group frame not delivered within the
  drain window; ``dwrr_sporadic`` (Lab-min): the sporadic queue's deficit -1466 after a burst
  against 0; ``scenario_routing`` (Lab-min): one ingress overflow drop the model does not
  predict. ``mcast_full_group`` failed already on the first commit of the idle-latency work,
  the dual-clock FIFO's fetch on the synchronized Gray pointer (bisected on that branch's
  commits); with that fetch taken out of the merged tree the three pass (``mcast_full_group``
  also in Edge-switch, ``multicast`` in Edge-switch), and ``idle_latency`` measures 41.7 cycles
  (known fail), ``idle_latency_routed`` 72.1. The fault in that fetch was not found.
* ``sched_corner`` (Lab-min): "corner case reached 0 times" on the merged tree, with and
  without the dispatcher's idle-port credit register and the FIFO fetch; each branch alone
  reaches it; cause not found (known fail in Lab-min; Edge-switch reaches it).
* Cover points: two excluded bins are now hit (``TRAP_ACL`` and a collision cross); their
  exclusions are removed.
* A mutant of the ACL update sequencer (``m28``) kept its ``acl`` run going for over 25 minutes
  without a verdict; every top-level run now stops at 100 errors with its FAIL line, and the
  ``acl`` test's cycle watchdog is 800,000 core cycles in Lab-min (its run takes about
  220,000).

Dual-clock FIFO fetch
---------------------

The stream-mode fetch on the synchronized Gray pointer (common cells chapter) is back; with it
three Lab-min tests had failed. Each was traced on waveforms of that design (seed 1):

* ``mcast_full_group``: "5 copies not delivered" was reported about 200 core cycles after the
  frame's last ingress beat, before any copy could leave (the copies left 30 to 190 cycles
  later; the run's 184 copies were all delivered and every counter matched). The environment's
  drain ended at once: a frame leaves its driver's count at its last beat but becomes an
  expected frame only at the next service of the monitors (every eight core cycles), and the
  drain's check, every 100 cycles, fell between the two. The drain now also waits for frames
  held in the ingress monitors (``monitors_pending``). Seen failing first: ``mcast_full_group``
  (Lab-min, seed 1) on the design with the fetch and the old environment; passing with the
  fixed environment on the same design.
* ``dwrr_sporadic``: in burst 1 the sporadic queue emptied between its second and third frame
  (port 0 served each frame as it arrived) with a deficit of +6562, which the egress scheduler
  chapter's empty-queue rule clears; the third frame was sent from 0 and left the queue at
  -1466, the figure the test reads as a reset before the charge. The design follows the
  chapter; the test's premise that a burst waits in its queue whole did not hold. Listed as a
  known fail in Lab-min (known issues); a test that pauses port 0 until the burst is queued was
  tried and left out (no progress after burst 0).
* ``scenario_routing``: frame 235 (port 3, 1,380 bytes) was dropped by an ingress overflow the
  model does not predict. All four ingress data FIFOs filled together from about core cycle
  17,500 while the bus took a word nearly every cycle: the scenario sends 60 frames per port
  back to back on four 25 Gb/s ports, more than Lab-min's 128-bit core bus carries (80 Gb/s
  less the aligned starts), so whether the last frames fit is timing-dependent. The data FIFOs
  run in packet mode, which the fetch does not change. Listed as a known fail (known issues).

Run on this state (seed 1 unless named): ``idle_latency`` passes in Edge-switch with 39.3
cycles at the worst port phase (37.6 to 39.3 for the 60-byte frames) and
``idle_latency_routed`` measures 69.7 (known fail); in Lab-min ``mcast_full_group``,
``mcast_full_groups``, ``multicast`` (seeds 1, 2, 3) and ``random_unicast`` (seeds 1, 2) pass,
``sched_corner`` stays a known fail, and ``dwrr_sporadic`` and ``scenario_routing`` fail as
listed; every ``ita_async_fifo_tb`` variant passes (its idle-latency check is again at most four
read-clock edges, three with ``OUT_REG = 0``). Not run on this state: the Edge-switch runs of
``dwrr_sporadic``, ``scenario_routing``, ``mcast_full_group`` and ``multicast``.

Paced routing scenario and a queued DWRR burst
----------------------------------------------

* ``scenario_routing`` (Lab-min) offers what the configuration carries: the scenario's
  ``ingress_load`` (integration chapter, "Simulation runs") spaces each port's frames so that
  four ports sending their longest frames offer at most 75 % of the core bus (1,003 byte-times
  after every frame in Lab-min, none in Edge-switch, where eight 25G ports stay within 75 % of
  the 512-bit bus). Seen failing first: Lab-min, seed 1, without the pacing, "counter 0x018 :
  block 59, model 60 (12 errors)" (one ingress overflow drop). Passes with it in Lab-min and
  Edge-switch (seed 1); ``scenario_check`` passes (the regenerated command file).
* ``dwrr_sporadic``: port 0 is paused and the backlog ports are held while each burst is
  queued (planted fault and result in the scheduler section above). Seen failing first:
  Lab-min, seed 1, the unpaused test, "burst 1: sporadic queue 2 deficit -1466 (rc 0), DRR
  definition 0" (the queue emptied inside the burst, as the egress scheduler chapter's
  empty-queue rule allows); with the reset on empty taken out of a copy of the design, the
  paused test fails with 8 errors. Passes in Lab-min and Edge-switch (seed 1).
* The earlier attempt that paused port 0 alone (the backlog ports kept sending) was repeated
  on a copy of the test with a 20,000-cycle wait per burst: port 0 resumed after every pause
  (the frames of every later burst left it), but 3 of the 24 sporadic frames (bursts 1, 5
  and 6) never left the block: while port 0 was paused the backlog ports' frames for it
  filled Lab-min's 256-cell buffer, and those frames were dropped as timing-dependent drops
  (the counters matched the model in the accounted check, and the buffer was back to 256 free
  cells at the end). The test then waited for frames that had been dropped, up to 400,000
  cycles per burst, which was the lack of progress; a test-side mistake, not a hang. The drop
  reason of each of the three frames was not read out.
* Queue manager with the admission's count selects made for both of the join's candidates
  (queue manager chapter): ``ita_bufq_tb`` (all three variants, seeds 1 and 2),
  ``ita_bufq_chain_tb.copies_lab``, ``ita_bufq_chain_tb.copy_adm_lab`` (seeds 1 and 2),
  ``multicast`` (Lab-min, seeds 1, 2, 3), ``random_unicast`` (Lab-min and Edge-switch, seeds 1
  and 2) and ``mcast_full_group`` (Edge-switch, seed 1) pass; the other Edge-switch variants of
  ``ita_bufq_chain_tb`` were not run.

Oversize drop bytes and injections past the CPU port
----------------------------------------------------

* Drop bytes of an oversize frame (ingress aggregator chapter, "Checks and drop rules": frame
  bytes in the drop record saturate at 2047). ``ita_ingress_tb`` (phase "oversize bytes": 31
  frames one at a time on MAC port 0 at 25G wire timing, 1,523, 1,600, 2,000, 2,532, 3,000,
  4,000, every length from 2,040 to 2,056 and eight random lengths up to 4,000 bytes; each
  drop's bytes against ``min(L, 2047)``) and the top-level ``oversize_drop_bytes`` (27 such
  frames on port 0; port 0's dropped bytes and ``DROP_OVERSIZE``'s bytes read after every
  frame against ``min(L, 2047)``, then every counter against the model, strict). Seen failing
  first on the design before the saturation flag (a copy of the tree with its RTL):
  ``ita_ingress_tb`` failed in both configurations and on both seeds (Edge-switch 10 and 12
  errors, Lab-min 12 and 13), every error a frame of more than 2,048 bytes counted as
  ``2040 + k`` (``frame of 2532 bytes counted 2044 bytes, expected 2047``; 2,049 to 2,054
  bytes counted 2,041 to 2,046); the frames of 2,040 to 2,048 bytes and those whose last beat
  carries 7 or 8 bytes came out right. ``oversize_drop_bytes`` (Lab-min, seed 1) failed with
  ``frame of 2532 bytes: port 0 drop bytes +2044, expected +2047 (24 errors)``: 11 of the 27
  frames wrong on both counters, and the strict check's two byte counters; in Edge-switch
  (seed 1) with the same first error (22 errors: 10 frames wrong).
* Pipeline injections naming a ``src_port`` past the CPU port (ingress aggregator chapter,
  "CPU inject port"; action resolver chapter, rule 2). ``inject_bad_src_port`` (top): one
  injection at a time (``bypass = 0``, ``trace = 0``, 60 to 200 bytes, to a known station)
  for each ``src_port`` from ``NP + 1`` to 15 (7 frames in Edge-switch, 11 in Lab-min); after
  each, the CPU port's drop frames and ``DROP_PORT_DISABLED``'s frames read from the block;
  at the end every counter against the model (strict), the sums of the reason counters
  against the sums of the port drop counters (frames and bytes), the CPU port's drop bytes,
  and no frame on any egress port. Seen failing first on the design before the change (a copy
  of the tree with its RTL, the new ``src_port_invalid`` field of the inject metadata driven
  0): Lab-min and Edge-switch, seed 1, each stopped at the first injection by ``a_bus_port``
  of ``ita_buffer_realign`` ("packet start with a port beyond the CPU port or a zero length").
* With both changes (``make test``): ``ita_ingress_tb`` passes in both configurations on seeds
  1 and 2 (every oversize frame counted ``min(L, 2047)``); ``oversize_drop_bytes`` and
  ``inject_bad_src_port`` pass in Edge-switch and Lab-min (seed 1; 35.7 and 13.2 CPU seconds
  in Edge-switch, 9.6 and 4.3 in Lab-min); ``random_unicast`` (seeds 1, 2), ``rx_error`` and
  ``obs_counters`` (seeds 1, 2) pass in Lab-min, and so does ``counters`` (seed 1: a disabled
  port and pipeline injections). The action resolver has no unit bench; its rule 2 is checked
  by these top-level tests.

Core reset under egress traffic
-------------------------------

The egress dispatcher chapter's "Core reset under traffic" and the integration chapter's
"Clocks and resets" at the block's ports; commands ``make test TESTS='^<name>$'
CONFIG=<edge_switch|lab_min> JOBS=2``, seed 1 unless named.

* ``core_reset_egress`` (top, both configurations): one station per MAC port and one on the
  CPU port; port 0 sends a 1,500-byte IPv4/UDP frame to the CPU station and one to port 1, and
  once the first has arrived every other port ``p`` sends one to port ``p + 1``, so that a
  frame is open on every MAC egress stream and on the trap stream (sinks taking 25 % and 20 %
  of the cycles). 40 port cycles after the last stream's first beat, ``i_core_rst_n`` is low
  for 8 control cycles, while the sinks of the even ports and of the trap stream hold
  ``tready`` low (a beat on offer across the reset) and the odd ones take every beat (a frame
  open with no beat on offer). After the clear sweeps the stations are installed again and
  every port sends a 300-byte frame to the next one, port 0 one more to the CPU station.
  Checks: the stream interfaces' rules across the reset (``tvalid`` withdrawn before
  ``tready``, beat changed while stalled); every stream has a frame open at the reset; on each,
  the next frame to end is the frame open at the reset, either whole or its whole beats
  before the cut (a prefix of the model's expected frame, in 8-byte beats) followed by the
  closing beat of eight zero bytes; after it each stream carries exactly one frame, equal to
  the model's (scoreboard), and all of them match.
* Seen failing first, on the design before the change (the transmitter reset by the FIFO's
  read-side reset): Edge-switch fails with ``egress 0: tvalid withdrawn before tready (43
  errors)``: the five streams with a beat on offer (ports 0, 2, 4, 6 and the trap stream)
  withdraw ``tvalid``, no stream ends its open frame within 2,000 core cycles, and each
  stream then sends the head of its cut frame merged with the next frame as one frame (port
  1: 652 bytes, the 1,500-byte frame's first 352 bytes and the whole 300-byte frame), which the
  scoreboard finds unexpected, while the 300-byte frames are missing. Lab-min fails the same
  way with 25 errors (port 1: 668 bytes; the trap stream: ``CPU trap header frame_len 1500,
  964 bytes followed``).
* With the transmitter's change (reset by the port reset only, the FIFO's read-side reset
  as a flush, the held beat and the closing beat): ``core_reset_egress`` passes in
  Edge-switch (the nine streams cut after 48 to 504 bytes, port 1 after 352, nine frames after
  the reset equal to the model's) and in Lab-min (five streams, five frames). Also pass, seed 1
  unless named: ``random_unicast`` (Edge-switch and Lab-min, seeds 1 and 2),
  ``port_reset_midframe`` and ``ctrl_reset_midaccess`` (both configurations) and
  ``idle_latency`` (Edge-switch, ``idle_latency_cycles`` 39.3 against 40, unchanged). The
  Lab-min runs other than ``core_reset_egress`` were made with ``dv/top/ita_top_run.sh`` on the
  testbench that ``make test`` had built. The common cells are unchanged, so the
  ``ita_async_fifo_tb`` variants and ``make formal`` were not rerun; the suite has no unit
  testbench of the egress dispatcher or its transmitter.
* ``make lint-top`` passes (Verilator ``-Wall`` and slang, both configurations, behavioural
  and macro models); ``make elab-top`` passes (Yosys: no latch, loop, undriven or multiply
  driven net). The mutant row ``m21`` (the transmitter's frame-state line) applies to the new
  line and is killed by ``random_unicast`` in Lab-min (``MUTANTS='^m21$'`` with the script of
  ``make mutants``: ``counter 0x002 tx frames: block 73, model 72``).
* Timing of the unit alone (egress dispatcher chapter, "Timing"): ``make synth
  UNIT=ita_egress_dispatcher`` gives +114.2 ps at the core clock and +570.6 ps in the port
  clocks in Edge-switch (248,167 cells), and -114.1 ps (49 failing endpoints, all in the packet
  editor's in-place stage) and +616.3 ps in Lab-min (87,331 cells); the tree before the change
  gives -71.4 ps (53 failing endpoints in the same stage) and +697.4 ps in Lab-min.

Verification closure: checks that can fail
------------------------------------------

Faults planted in a copy of the tree (never committed; each switched on by a plusarg in that
copy, with the RTL assertion that watches the faulty line switched off with it, so that the
verdict is the testbench's), Lab-min, seed 1; every run through ``dv/top/ita_top_run.sh`` on
the copy's testbench (``dv/top/ita_top_build.sh lab``). "Fails" quotes the verdict.

``cpu_write_race``
~~~~~~~~~~~~~~~~~~

The test makes the requirements' corner case (a learn or CPU write to the entry being looked
up in the same cycle) by construction. The ports other than the target's two send frames of
60 to 124 bytes to the target; for each race the testbench stops the core clock for 200 port
cycles, so the ingress FIFOs fill with about 20 frames a port, and runs it again: the backlog
reaches the exact-match engine at the bus rate, every lookup of the target key. A CPU race
issues ``TBL_CMD`` (INSERT, update in place to the other port; index and data written before)
as the core restarts; a learn race sends one frame with the target as its source from the
other port during the stop (a station move, the entry made dynamic first, learning on for the
target's two ports only). From the probes (``ita_em_probe``: request cycles and responses;
``ita_em_write_probe``: deposit cycles) the test counts, per deposit in cycle ``d``, the
lookups of the target read in ``d`` (request in ``d - 1``: same-cycle) and those read from the
pending register (request from ``d`` until the first cycle without a request, so read before
the first idle slot, which the drain needs). Races of each kind repeat until three same-cycle
reads are counted (at least 4, at most 40 races); fewer fails the test. Every lookup of the key
is judged by the read-after-write rule, as before.

* Seen failing first, on the design: with ``TBL_CMD`` issued into the stopped core, no race
  of 40 of either kind had a same-cycle or pending read: the deposit came in every race one
  cycle before the backlog's first lookup (Lab-min: 15 and 16 core cycles after the restart),
  so the count check failed (``CPU writes: 0 same-cycle reads in 40 races, the check needs 3
  (2 errors)``). With ``TBL_CMD`` issued at the restart, the crossing puts the deposit inside
  the backlog.
* Passing on the design, seed 1, on the tree merged with the exact-match engine's registered
  learn input (one cycle more on the learn path). Lab-min: 12 CPU races (3 same-cycle and 2
  pending reads) and 16 learn races (3 same-cycle, 3 pending), 1,120 lookups of the target, 30
  deposits, none against the rule. Edge-switch: 12 CPU races (3 same-cycle, 8 pending) and 4
  learn races (3 same-cycle, 4 pending), 1,920 lookups, 18 deposits, none against the rule.
  (Before that merge: Lab-min 14 learn races, 1,040 lookups; Edge-switch 5 learn races, 2,040
  lookups.)
* Planted, on the merged tree: no read-after-write forwarding in ``ita_em_buckets``
  (``fwd_r`` 0): fails, ``lookup of the target presented in cycle 7500: hit 1 port 3, the rule
  says port 2 (10 errors)``, 11 lookups against the rule (every same-cycle and pending read).
  No forwarding of a same-cycle deposit (``fwd_r <= fwd_pend``): fails the same way (6 errors),
  6 lookups against the rule (the six same-cycle reads). The earlier test passed with the
  first fault (above). The test cannot pass with either fault: it passes only with at least
  three same-cycle reads of each kind, and each of them reads the RAM before the deposit
  drains, so without the forwarding it returns the old port. Not planted in Edge-switch.

``tbl_owner_stall`` in Lab-min
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the branch that made each owner silent in turn the Lab-min run failed (the buffer filled
during the buffer manager's silent phase); the tree before this change passed. Both were
run again with ``+stall_only=4`` (the buffer manager's phase alone) on copies with a
diagnostic probe (not committed) that printed, every 256 core cycles, the buffer manager's
``o_free_cells`` and the statistics events (frames on the bus, drops by reason, frames sent
per egress port):

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Measured
     - Branch tip (the failing tree)
     - Tree before this change
   * - Verdict
     - fails: ``55 frames were not delivered (strict run) (7 errors)``, 84 ``DROP_BUFFER_FULL``
     - passes
   * - Frames offered per egress port (60 bytes, 70 % of line rate to known stations)
     - 42.5 per 1,024 core cycles
     - 42.5 per 1,024 core cycles
   * - Frames sent per egress port once every port is backlogged
     - 39.4 per 1,024 (one per 26.0 cycles), all four ports alike, from cycle 18,400
     - 41.7 per 1,024 (one per 24.6 cycles), from cycle 27,600
   * - Free cells
     - 240 at cycle 16,384, 163 when the silent READ starts (24,399), 0 at 37,900
     - 182 at the fewest (end of the phase); in the whole run (every owner), 89 at the fewest
       (cycle 84,700) before the traffic ends

Finding: the buffer filled with no part played by the silent owner. The test's Lab-min load
(line-rate 60-byte frames, 70 % to known stations, port ``p`` to the stations of port
``p + 1``) offers each egress port more than it sends with every port backlogged, on both
trees, so free cells fall from the first backlog on, before the buffer manager is made silent.
The tree before this change sends about 6 % more per port, and its table accesses are shorter
(``TBL_RESULT_INDEX`` and the data words read back to back), so its run ends with cells left:
its pass was a margin of time, not a fix; a longer run fills its buffer the same way. The test
kept its teeth for the silent owner itself (every silent READ, abort and answer is checked);
what it lacked was a load the configuration carries. Lab-min now sends half the frames to
known stations (``known_pct`` 50), about 73 % of the rate measured above, so that a run of any
length keeps cells free unless an owner's silence stalls the data path; a stall of the frees
for the 4,096-cycle timeout would still fill the 256 cells (about 2,100 cycles at that load).
No fault was planted for it. On the tree merged with main's exact-match, prefix-match and
packet-editor changes it passes in both configurations (seed 1).

``tbl_write_all``
~~~~~~~~~~~~~~~~~

Written from the register reference ("Table data layouts", the generated layouts of the
SystemRDL description and "Indirect table access"), the control unit chapter ("Indirect table
access") and each owner's chapter, not from the RTL; both configurations, no traffic. Every
table that the register description lists as writable is written through ``TBL_INDEX``,
``TBL_WDATA0..3`` and ``TBL_CMD`` and read back through ``TBL_RDATA0..3``, all 128 bits
compared: the first and the last index of each index range and three random ones, the first
with every field at its largest legal value, the others with random legal values (reserved
bits zero); all entries of a table are written before the first is read back, so a write that
lands on another entry, or a read of another entry, is seen. ``TBL_RESULT_INDEX`` is checked
after every access by the environment (the request's index after a ``READ`` or ``WRITE``
answered ``TBL_OK``). Tables and the owner chapter's rule where it differs from "reads what
was written":

* ``TBL_PORT_CFG``; ``TBL_MAC`` (raw entries by index, a valid entry with a port past the CPU
  port refused with ``TBL_ERR_RANGE`` and nothing written) and ``TBL_MAC_HIT`` (a ``WRITE`` of
  a valid entry sets the hit bit; a hit ``READ`` answers it and clears it; a hit ``WRITE`` of 1
  and of 0; a place without a valid entry reads 0);
* ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``; ``TBL_FREE_LIST`` read only (``WRITE`` of an entry
  and of a status word, ``READ`` of the return word ``TBL_ERR_OP``, the return of a free cell
  ``TBL_ERR_FULL``, ``FREE_CELLS`` unchanged);
* ``TBL_QUEUE`` on stopped queues (a running queue's write ``TBL_ERR_BUSY``): the pointer view
  written, read and put back, the counts written and read, ``ADM_USED_CELLS`` equal to the
  written cell count, then zero; ``TBL_DESC`` packet entries and copy descriptors (the copy
  descriptor's ``timestamp``, bits 36:13, as the queue manager chapter gives it);
* ``TBL_COUNTER`` rows (the write's answer the written value; a byte-counter write at the odd
  index keeps the frame counter), put back to zero; ``TBL_SNAPSHOT`` ``WRITE`` ``TBL_ERR_OP``;
* ``TBL_ROUTE_V4`` and ``TBL_ROUTE_V6``: five routes each (next hops 0, the last and random)
  by ``INSERT``, read back by ``SEARCH``, removed by ``DELETE`` (then ``TBL_ERR_MISS``),
  ``TBL_RESULT_INDEX`` the family's prefix count after each; a length past the family's and a
  next hop past the table (Lab-min) ``TBL_ERR_RANGE``, ``WRITE`` ``TBL_ERR_OP``;
* ``TBL_NEXTHOP``, ``TBL_MCAST`` and ``TBL_MCAST_LIST`` (list nodes and nodes per group from
  ``MCAST_INFO``; a group with ``count`` past ``NA`` or past the last node, a node with a port
  past the CPU port or, in Lab-min, a queue past the port's, refused and nothing written);
* ``TBL_SCHED`` queue, port and group entries: a field of another entry kind reads 0, the
  deficit 0, the token count 0 with the shaper off and within 0 to ``burst + rate / 2^13 + 1``
  bytes with it on; ``TBL_WATERMARK`` (the answer and the read the written value, the next
  read 0: a read restarts it from the occupancy); ``TBL_HIST`` live bins (answer and read the
  written value; the snapshot bin's ``WRITE`` ``TBL_ERR_OP``);
* ``TBL_VLAN`` (port bits past the CPU port read 0); ``TBL_ACL_RULE`` through the ACL set-up
  class, every word read back against the ACL model's rule (IPv4 key); ``TBL_ACL_COUNTER``
  ``WRITE`` ``TBL_ERR_OP``; ``TBL_ECMP_GROUP`` (member 1 written after member 0 of its group,
  which keeps its entry: the member write rewrites the group's row), ``TBL_ECMP_BUCKET``,
  ``TBL_LAG_GROUP``, ``TBL_LAG_BUCKET``; ``TBL_CAPTURE`` and ``TBL_TRACE`` ``WRITE``
  ``TBL_ERR_OP``.

An index at the size of each range answers ``TBL_ERR_RANGE`` for ``READ`` and ``WRITE``, and
an operation the table does not serve (``INSERT`` of a table by index) ``TBL_ERR_OP``. A check
that did not run fails the test (every one of the 22 tables written). The unchanged
``TBL_INDEX`` and ``TBL_WDATA`` words are not written again (they keep their values between
accesses, register reference).

* Seen failing first, on the design: in both configurations every ``TBL_SCHED`` ``READ`` and
  ``WRITE`` left ``TBL_RESULT_INDEX`` at zero (the scheduler's response carried index 0): fails,
  Lab-min ``table 16 op 1 index 0x000013 status 0: TBL_RESULT_INDEX 0x000000, expected 0x000013 (28
  errors)``, Edge-switch ``table 16 op 1 index 0x000047 ... (28 errors)`` (seed 1, the first version
  of the test: each entry read right after its write); the 28 accesses are those of the scheduler
  entries at non-zero indices, and every other table passed. No test had checked
  ``TBL_RESULT_INDEX`` after a ``TBL_SCHED`` access at a non-zero index (``table_access_live`` reads
  entry 0; the scheduler tests go through the driver, which returns the index without a check).
  Fixed in ``ita_sched_tbl`` (one line: the response's index from the registered entry kind and low
  index bits, which are the request's index whenever it is in range; the egress scheduler chapter,
  "TBL_SCHED", says so); ``ita_sched_tb`` (its four runs in the suite), ``sched_top``,
  ``sched_corner``, ``scenario_sched`` and ``table_access_live`` pass after it (seed 1; Lab-min
  through ``make test``, Edge-switch: ``ita_sched_tb`` through ``make test``, the top-level tests
  through ``dv/top/ita_top_run.sh`` on a testbench built by ``dv/top/ita_top_build.sh edge``).
* Planted on copies of the tree (never committed), Lab-min, seed 1, the final test:

  - (A) ``ita_res_table2`` (the next-hop and VLAN tables) writes nothing for the last index
    (``mem_we_r`` also requires ``req_r.index != ENTRIES - 1``): fails, ``TBL_NEXTHOP index
    0x00000f reads 00000000000000000000000000000000, expected
    45edde3db856cc9f89f44e818fc69a27 (2 errors)``, the second ``TBL_VLAN index 0x00000f reads
    00000000000000000000000000000000, expected 00000000000000000000000000040c12``;
  - (B) ``ita_rep_tables`` answers a ``TBL_MCAST_LIST`` read with node bits 17:0
    (``o_node_rdata[REP_NODE_W-2:0]``: the top bit of ``edit_idx`` lost): fails,
    ``TBL_MCAST_LIST index 0x000000 reads 0000000000000000000000000003ffb4, expected
    0000000000000000000000000007ffb4 (4 errors)`` (the entry of largest values and three of
    the other four);
  - (C) mutant ``m08`` of the mutant table (``ita_rep_tables`` takes a list node's write data
    from ``wdata[REP_NODE_W:1]``; its test is ``multicast``): fails, ``TBL_MCAST_LIST
    TBL_OP_WRITE index 0x000000 data 0000000000000000000000000007ffb4: TBL_ERR_RANGE (12
    errors)`` (every node write refused or misplaced, the refused writes of a bad port and
    queue accepted, every node read back wrong).

  With random values alone (the test before the entry of largest values) (B) failed on one
  node of five (``... index 0x000000 reads ...28ba0, expected ...68ba0 (1 errors)``): a lost
  field bit was caught only when a random value set it; the first entry of every table now
  sets every field bit. The first version of the test (each entry read right after its write)
  also failed with both faults.
* Passing on the design with the fix: seeds 1 to 3 in both configurations
  (``dv/top/ita_top_run.sh`` on testbenches built by ``dv/top/ita_top_build.sh``);
  ``make test TESTS='^tbl_write_all$'``: 36.1 CPU seconds at Edge-switch and 20.4 at Lab-min
  (seed 1; 51.9 and 28.1 measured earlier under ``/usr/bin/time`` on the machine under a load of
  about 10); 166,980 core cycles at Edge-switch and 153,067 at Lab-min before the last group of
  tables (seed 1), no frame sent.

Not covered: tables written while traffic runs (``counter_write`` and the repair tests write
theirs under traffic, ``table_access_live`` reads every table under traffic); the queue view's
entry fields (they are the pointer view's) and a queue's counts with packets queued;
``TBL_ROUTE_*`` ``READ`` of raw trie entries; the ACL rules with the IPv6 key; ``TBL_MAC``
``INSERT``, ``DELETE`` and ``SEARCH`` (tested by ``sw_driver``, ``mac_fill`` and
``cpu_write_race``); an index decode that drops an address bit for writes and reads alike is
seen only where two of the picked indices differ in that bit alone (no walking-address pattern,
which would add an entry per index bit to every range). The ECMP bucket count per group (64 at
Edge-switch, 16 at Lab-min) is the load-balancing chapter's figure, typed in the test, as no
register gives it.

Found beside it, in the documents (not changed here): the SystemRDL description's ``TBL_DESC``
copy descriptor has no ``timestamp`` field, which the queue manager chapter gives (bits 36:13)
and the block stores and returns (the test writes and reads it); the control unit chapter,
"Indirect table access", still says that tables 23 to 26 have no owner in the design (every
access to them is served).

``collision_bp``
~~~~~~~~~~~~~~~~

The test makes the requirements' same-type header collision at the top level by
construction, Edge-switch, seed 1 (``make test TESTS='^collision_bp$'``). The backlog: a frame
of port 7 first (the round robin then serves ports 0, 1 and 2 in that order), the core clock
stopped for 600 port cycles while ports 0, 1 and 2 receive P, A and B, then run again. P must
span three words: the idle planner starts P in its grant cycle and the next candidate is
planned two cycles after its grant at the earliest, so a two-word P (tried first) ended with
no candidate and A and B started fresh at lane 0 (no collision: the test failed with "no
collision at stage 3 with back-pressure 0" for every case). With P of ``8 * (16 + lane) - 4``
bytes, A started at the planned lane (6, 5 and 2) of P's third word and B at the same lane of
the next word, in all six cases. The test passed on the tree (also seeds 2 and 3, through
``dv/top/ita_top_run.sh`` on the same testbench); in the coverage build
(``COV_TESTS='^collision_bp$' make coverage``, this test alone) it hit every ``cg_collision``
bin that is not excluded (``s[3]``, ``s[4]``, ``s[5]``, ``s[8]``, each with back-pressure 0
and 1) and ``cg_stack.x_l3_l4_size`` ``ipv4_x_none_x_max``; that run's overall verdict is a
fail, as a run of one test must be (line and branch coverage, other cover points). The whole
``make coverage`` (the suite) was not run with the test.

Faults planted in a copy of the tree (never committed), the same run:

* The parser's second-packet extractor takes the first packet's position in a word where the
  first packet has bytes of the stage's header (``ita_parse_stage``, two-extractor stages:
  B's lane, word index and header position replaced by A's when A's bytes are present): fails,
  "parse result of frame#9 port 2 len 60 err 0 [...] differs from the model: mpls[0] (model
  0x2784c340, block 0x6f85c340)" (17 errors: B's parse result in every case, its decision
  where the corrupted IPv4 header changed it, and the UDP case's collision check).
* The test's own collision check, with A placed one lane earlier (P one lane shorter):
  fails, "first MPLS label: no collision at stage 3 with back-pressure 0" (8 errors: every
  case's collision missing, with and without back-pressure; A and B started at lanes 5, 4 and
  1; the first case collided at the IP stage instead, which the test does not count for it).

The drain's end condition
~~~~~~~~~~~~~~~~~~~~~~~~~

``ita_env::drain`` stops waiting for the frames still expected once the block holds no frame
that can still leave it (``ita_env::holding``), from the statistics events (interfaces
chapter, "Statistics events", counted by ``ita_obs_evt_probe``), the buffer manager's
``o_free_cells`` (``ita_queue_probe``) and the testbench's monitors; each stage of a frame's
way is seen by one of these until the next sees it:

* before the core bus: frames the ingress monitors completed, less the frames the ingress
  aggregator put on the bus (``o_evt_rx``) or dropped before it (``o_evt_idrop``);
* on the bus until its decision: a packet the parser took (``ita_probe``'s bus packets); from
  its first word on it holds cells, unless the buffer refused it, and then it cannot leave;
* in the buffer: any cell held (``o_free_cells`` below every cell), any copy descriptor in use;
* after the dequeue: copies dequeued (``o_evt_deq``) less the frames the egress monitors
  completed (the editor and the egress ports drop nothing).

A count that does not balance (a reset of the core or of a port alone loses frames in flight)
counts as a frame held, and the drain then waits for its progress watchdog (``idle_limit``,
20,000 idle core cycles by default), which stays for a frame that is held and does not move.

``drain_held_frame`` (Edge-switch, Lab-min) checks it: one 60-byte frame to port 1 while port 1's
egress MAC holds ``tready`` low for 8,000 core cycles; the frame waits in the egress FIFO with
every cell free and no queue holding a cell (checked at 4,000 cycles into the hold and at its
end), and the drain must wait for it: delivered, every counter strict. Seen failing first with
the replaced condition (3,000 idle cycles without a cell held in a queue or a copy descriptor in
use), planted in the copy's environment: fails, ``check did not run: the frame was held past
the buffer at 0 of 2 points (16 errors)`` (the drain ended after 3,000 cycles, the frame was
counted missing, and the counters differ from the model's). Passes on the design (seed 1:
Lab-min 4.5 CPU seconds, Edge-switch 18.8; passing again on the merged tree in both).

Ingress overflow drops
~~~~~~~~~~~~~~~~~~~~~~

The accounted counter check takes ``DROP_INGRESS_OVERFLOW`` as a timing-dependent drop: it
requires per port the overflow drops to equal the frames the block did not take, but no rule
said when a port may drop a frame as an overflow, so a port that dropped frames with room in
its FIFOs passed every test. The checker bound into every ingress port
(``ita_ingress_words_check``, with the data FIFO writes above) now judges each frame that ends
with ``o_wr_drop`` and the reason ``DROP_INGRESS_OVERFLOW`` by the ingress aggregator chapter's
rule ("Checks and drop rules"): the frame must have met the data FIFO not ready at a beat that
ends one of its words (every ``BEATS``-th data beat and the last), a FIFO in reset in any cycle
from its first beat to its last, or the descriptor FIFO not ready at its last beat; an error at
the drop otherwise. It counts the drops it checked (``ita_probe::n_overflow_checked``, and
those that met a full data FIFO or a reset); every counter check requires the block's
``DROP_INGRESS_OVERFLOW`` count since its last reset to be at most the drops checked since the
simulation's start (the probe sees each drop before its count crosses into the core), so the
checker cannot be bypassed by a drop it does not see; every top-level run prints both counts.

``ingress_overflow`` (Edge-switch, Lab-min) makes the drops on purpose: every MAC port sends
frames at 25G wire timing to known stations of other ports while the core clock is stopped;
first 120 60-byte frames a port with the core stopped for 600 port cycles (the 32-entry
descriptor FIFO fills first), then 12 1518-byte frames with it stopped for 1,200 port cycles
(the data FIFO fills first). After each phase the counters are checked (accounted) and the
block's overflow count must equal the drops checked; the first phase must have drops that met
only a full descriptor FIFO, the second drops that met a full data FIFO.

* Planted (in the copy, on its testbench built before the count of drops that met a full data
  FIFO was added): a port drops every frame of a length of 13 modulo 32 bytes as an overflow,
  whatever room it has: ``random_unicast`` fails, ``...g_port[3].u_port.u_tb_words_check...: a
  frame of 34 beats dropped as an overflow with room in both FIFOs (6 errors)``, and ``sim``
  fails the same way (32 errors); in both runs no other check failed (the accounted counter
  check took the planted drops as overflows).
* Planted: a frame that meets a full FIFO dropped as ``DROP_RUNT`` instead: ``ingress_overflow``
  fails, ``counter 0x802 overflow frames = rx shortfall: block 0, model 105 (8 errors)``, and
  after each phase also by its own checks (``60-byte frames: 0 overflow drops, none with only
  the descriptor FIFO full``, ``1518-byte frames: 0 overflow drops, none with the data FIFO
  full``).
* On the design (merged tree, seed 1): ``ingress_overflow`` passes in both configurations.
  Lab-min: 105 overflow drops of 480 60-byte frames, none with a full data FIFO, and 25 of 48
  1518-byte frames, all with a full data FIFO; Edge-switch: 209 of 960 and 41 of 96, alike; the
  block's count equal to the drops checked after each phase. Of the other runs below, these
  have overflow drops, every one checked: Lab-min ``sim`` 37,
  ``buffer_tables`` 18, ``queue_tables`` 8, ``random_unicast`` 8 (seed 1) and 6 (seed 2),
  ``rx_error`` 2; the rest, and every Edge-switch run but ``ingress_overflow``, have none.

Admission outcomes
~~~~~~~~~~~~~~~~~~

The top-level model has no admission: the accounted counter check takes ``DROP_ADMISSION``,
``DROP_TRAP_OVERFLOW`` and ``DROP_COPY_ADMISSION`` as timing-dependent drops, so an admission
that refused too early or too late passed ``incast_7to1``. A checker bound into the queue
manager (``ita_adm_check``, written from the admission chapter's "Rule", "Copy descriptors" and
"Timing of the values used") now judges every outcome of the admission tap (``o_trace_adm``,
one per pair or copy to which admission applies): it keeps its own cell and descriptor counts
per queue, per port and in total from the kept outcomes (the cells of the head cell's stored
record) and the D1 discharges, takes ``F`` from the buffer manager's free-cell count, and for an
outcome of J at ``t`` loaded by A at ``a`` requires a refusal to be refused by the rule with
the charges before ``t``, the discharges before ``a`` and the smallest ``F`` of cycles ``a - 3``
to ``a - 1``, and a kept outcome to be admitted with the discharges up to ``t`` and the largest
of those ``F``; outcomes between the two pass and are counted as in the slack. It also checks
the reason (``DROP_TRAP_OVERFLOW`` for a CPU queue, ``DROP_ADMISSION`` otherwise, the descriptor
reasons only for a copy the cell rule admits), a ``DROP_BUFFER_FULL`` copy against the
descriptors in use (all but those released in the seven cycles before) and that no queue is
discharged below zero. Outcomes within eight cycles of an admission register change are
counted and not judged. It runs in every top-level test; ``incast_7to1`` requires judged
refusals of the cell rule, ``mcast_paused_port`` judged descriptor refusals, ``exhaustion`` and
``mcast_exhaustion`` judged outcomes (``ita_test_base::require_adm_checks``), and each prints
the counts (``ita_probe::n_adm_*``).

Faults planted in copies of the tree (``rtl/queue/ita_queue_admit.sv``, the threshold
``alpha * F`` of the A stage; ``make test`` in the copy, seed 1, on the checker before the
counter bound and the slack count of kept outcomes were added):

* alpha doubled (each shift one place further left: admissions past the threshold):
  ``incast_7to1`` (Edge-switch, alpha 1 on every queue index) fails, ``...u_tb_adm_check.judge:
  the cell rule forbids the packet of 24 cells to queue 0 (Q 8160..8160, P 8160..8160, G
  8160..8160, F 8154..8156)`` (157 errors, run again with ``+max_errors=1000000``); every other
  check and figure of the run passed (0 idle cycles with a backlog, 0 drops for other ports,
  146 of 700 incast frames refused against 260 on the design), so without the checker the
  fault passes. Lab-min ``sched_top`` (alpha 1 on every queue index) fails, ``the cell rule
  forbids the packet of 17 cells to queue 2 (Q 95..95, P 143..143, G 143..143, F 73..74) (100
  errors; stopped at the error limit)``; Lab-min ``exhaustion`` passes (alpha off at the reset
  values: the fault changes no outcome).
* alpha halved (each shift one place further right: refusals below the threshold): Lab-min
  ``sched_top`` fails, ``the cell rule admits the refused packet of 16 cells to queue 2 (Q
  83..83, P 83..83, G 83..83, F 137..138)`` (941 errors with ``+max_errors=1000000``, no error
  of another check: its DWRR and shaper figures passed); ``incast_7to1`` (Edge-switch) fails,
  ``the cell rule admits the refused packet of 24 cells to queue 0 (Q 5448..5448, P
  5448..5448, G 5448..5448, F 10866..10868) (100 errors; stopped at the error limit)``.

On the design (``make test``, seed 1 unless named), outcomes judged, refusals by the cell rule
and descriptor refusals; Lab-min on the checker with the reset guard and the counter bound
(before the slack count of kept outcomes): ``sched_top`` 2,100, 934, 0; ``sched_corner`` 3,000, 379, 0;
``dwrr_sporadic`` 168, 68, 0; ``scenario_sched`` 203, 21, 0; ``obs_trace`` 69, 5, 0;
``multicast`` seeds 1 and 2: 1,592, 2, 494 and 1,744, 7, 738; ``sim`` 1,319; ``random_unicast``
seeds 1 and 2: 426 and 494; ``queue_tables`` 425; ``exhaustion`` 188; ``mcast_full_group`` 184;
``mcast_exhaustion`` 99; ``core_reset_egress`` 10 (no refusals in these), all passing.
Lab-min ``multicast`` seed 3 failed on that testbench by the exhaustion drop check
(``DROP_ABORT_EXHAUSTED drop (port 1) in cycle 2``: an event of the random initial state before
the first reset, brought out by the random initial values that the added checker's
variables shift); that check now
ignores events before the first reset (not run again after that change).
Edge-switch, on the first form of the checker (before the reset guard, the counter bound and
the slack count of kept outcomes): ``incast_7to1`` 800 judged (540 kept, 260 refused, none in
the slack), ``mcast_paused_port`` 24,000 (21,300 kept, 2,700 descriptor refusals),
``exhaustion`` 2,151 and ``mcast_exhaustion`` 2,224 (all kept), all passing; the build on the
final checker was stopped by the machine's memory and not repeated.
These runs and the planted faults are of the tree before its merge with the queue manager's
change that forms both candidates' admission before the pick. On the merged tree with the
final checker (``make test CONFIG=lab_min``), all passing: Lab-min ``sched_top`` 2,100, 934, 0;
``multicast`` seeds 1, 2 and 3: 1,550, 6, 584; 1,676, 7, 573; 1,755, 8, 740;
``random_unicast`` seeds 1 and 2: 426 and 494; ``exhaustion`` 188; ``mcast_full_group`` 184;
``mcast_exhaustion`` 99 (none in the slack). Edge-switch on the merged tree with the final
checker (``make test CONFIG=edge_switch``, seed 1 unless named), all passing: ``incast_7to1``
800 judged, 260 refused, none in the slack; ``mcast_paused_port`` 24,000 judged, 2,700
refused for descriptors; ``exhaustion`` 2,151 and ``mcast_exhaustion`` 2,224 judged, none
refused; ``random_unicast`` seeds 1 and 2.


Audit of the top-level checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 16 30 30 24

   * - Test
     - Finding
     - Check now
     - Planted fault and result
   * - ``cpu_write_race``
     - every lookup was judged by the rule, but almost none fell between a deposit and its
       drain, so removing the forwarding changed no result
     - same-cycle and pending reads counted per deposit, at least three same-cycle reads for
       CPU writes and for learns (above)
     - no forwarding, no same-cycle forwarding: both fail (above)
   * - ``acl_counter_status``
     - its in-range READs read counters that no frame had hit: expected zero, so a READ of the
       wrong row, or of zeros, passed
     - a permit rule at each in-range index (0, 1, 8, 15 in Lab-min) on the ingress-port field
       of the key, ``k + 1`` frames from port ``k``: four different non-zero counts, read
       against the model; then every counter strict
     - the hit counters' READ returns row 0 whatever the index: fails, ``TBL_ACL_COUNTER
       TBL_OP_READ index 1: ... data ...0001, expected ...0002 (3 errors)`` (rows 1, 8 and 15).
       The earlier test read only zeros, which row 0 also held
   * - ``sim``, ``random_unicast`` and every test with the accounted counter check
     - the accounted check takes ``DROP_BUFFER_FULL`` and ``DROP_ABORT_EXHAUSTED`` as
       timing-dependent drops that the model cannot predict: a buffer that refuses frames
       with cells free passed
     - every such drop event is checked against the buffer manager chapter's rule (both free
       counts zero; for a copy, no copy descriptor left): some cycle within 512 core cycles
       before the event (the frame's remaining words and the pipeline to the join) had no free
       cell or no free copy descriptor (``ita_queue_probe``, ``ita_obs_evt_probe``); an error
       at the event otherwise. ``exhaustion`` requires every exhaustion drop to have been
       checked
     - the buffer refuses one frame in 16 at its head cell as if no cell were free:
       ``sim`` fails, ``DROP_BUFFER_FULL drop (port 1) in cycle 9666 with a free cell and a
       free copy descriptor in every cycle since 9154 (96 errors)``; ``random_unicast`` fails
       the same way (29 errors). In both runs no other check failed: the accounted counter check
       took the refusals as timing-dependent; ``random_unicast`` also passed a coarser rule
       tried first (some exhausted cycle since the last counter check), since its own buffer
       runs out at times.
       On the design ``exhaustion`` passes with all 37 ``DROP_BUFFER_FULL`` and 13
       ``DROP_ABORT_EXHAUSTED`` drops checked, and so do ``sim``, ``random_unicast`` and
       ``mcast_exhaustion``. From a random initial state the probe also checked the first two
       core edges, before the two-flop reset synchronizers had passed the asserted reset on:
       ``multicast`` seed 3 (Lab-min) failed with ``DROP_ABORT_EXHAUSTED drop (port 1) in cycle
       2 with a free cell and a free copy descriptor in every cycle since -510 (1 errors)``, a
       drop event of the random state. The probe now checks drops only once it has seen the
       reset asserted; then ``multicast`` seeds 1 to 3, ``exhaustion`` and ``mcast_exhaustion``
       pass in Lab-min (``make test TESTS=... CONFIG=lab_min``), ``exhaustion`` and
       ``mcast_exhaustion`` in Edge-switch
   * - ``tbl_owner_stall`` (Lab-min)
     - its pass rested on the run's length: the load exceeds the egress rate (above)
     - load within the egress rate (above)
     - none
   * - the drain (every test)
     - a frame held past the buffer for more than 3,000 idle cycles was counted missing
     - exact end condition (above), ``drain_held_frame``
     - the replaced condition: ``drain_held_frame`` fails (above)
   * - every test with the accounted counter check
     - ``DROP_INGRESS_OVERFLOW`` drops were accounted as timing-dependent and checked against
       no rule: a port that dropped frames with room passed
     - every overflow drop checked at its last beat against the FIFOs' readiness, the block's
       count at most the drops checked; ``ingress_overflow`` requires both kinds of full FIFO
       (above)
     - an overflow with room: ``random_unicast`` and ``sim`` fail (above)
   * - ``oversize_drop_bytes``, ``inject_bad_src_port``, ``mcast_rate``, ``line_rate``,
       ``counters``
     - examined, no weak check found: each compares every frame's drop bytes, the drop
       counters with the frames sent, the copies per packet with 8, the delivered packets
       with the packets sent, and every counter strictly with the model's
     - unchanged
     - none
   * - ``incast_7to1`` (Edge-switch only)
     - the figure follows the requirement's words (never idle while its queues hold data),
       from the backlog of the frames delivered to port 0; its 260 ``DROP_ADMISSION`` drops
       are accounted as timing-dependent and checked against no admission rule (the
       top-level model has no admission), so an admission that refuses too early, or nearly
       every frame for port 0, passes it (port 0 busy for 82,720 port cycles, 286 idle with
       ``tready`` high, none with a backlog, seed 1)
     - every admission outcome judged against the admission chapter's rule
       (``ita_adm_check``, "Admission outcomes" above); judged refusals required
     - alpha doubled and alpha halved: ``incast_7to1`` fails (above)

Runs of these changes before the merge with main's packet-editor tail entries, prefix-match
pointer-swap commit and exact-match timing (seed 1 unless named; ``dv/top/ita_top_run.sh`` on
testbenches built once per configuration by ``dv/top/ita_top_build.sh``, with each test's
plusargs from ``dv/tests.list``), all passing: Lab-min ``cpu_write_race``, ``acl_counter_status``,
``drain_held_frame``, ``tbl_owner_stall``, ``exhaustion``, ``sim``, ``random_unicast`` (seeds
1 and 2), ``mcast_exhaustion``, ``counters``, ``rx_error``, ``multicast``, ``mcast_full_group``,
``mcast_full_groups``, ``mcast_driver``, ``queue_tables``, ``buffer_tables``,
``port_reset_midframe``, ``core_reset_egress``, ``learning``, ``learn_rx_error``,
``trace_under_load``, ``obs_watermark``, ``sched_top``, ``ctrl_reset_midaccess``,
``table_access_live``, ``tbl_timeout``, ``sim_scenario`` and ``vlan_bridging``; Edge-switch
``cpu_write_race``, ``acl_counter_status``, ``drain_held_frame``, ``tbl_owner_stall``,
``exhaustion`` (132 buffer-full and 222 aborted drops, each checked at its event), ``sim``,
``random_unicast`` (seeds 1 and 2), ``mcast_exhaustion``, ``mcast_paused_port``,
``flush_deep_queue``, ``incast_7to1``, ``trace_under_load``, ``counters``, ``rx_error``,
``queue_tables``, ``buffer_tables``, ``port_reset_midframe`` and ``core_reset_egress``. In
these runs every drain that ended before all expected frames were seen ended by the exact
condition, except ``mcast_paused_port``'s first, which waits for its progress watchdog by design
(its paused port holds 300 copies).

Runs on the merged tree, in the same way, all passing (seed 1 unless named). On the final
testbench: Lab-min ``ingress_overflow``, ``cpu_write_race``, ``acl_counter_status``,
``drain_held_frame``, ``tbl_owner_stall``, ``exhaustion``, ``sim``, ``random_unicast`` (seeds 1
and 2), ``buffer_tables``, ``queue_tables``, ``rx_error``, ``scenario_routing``,
``port_reset_midframe``, ``core_reset_egress``, ``table_access_live``, ``tbl_timeout``,
``tbl_timeout_owner``, ``mcast_exhaustion``, ``counters``, ``learning``, ``learn_rx_error``,
``multicast``, ``mcast_full_group``, ``mcast_driver``, ``trace_under_load``, ``obs_watermark``,
``sched_top``, ``ctrl_reset_midaccess``, ``sim_scenario``, ``vlan_bridging``,
``fast_table_read`` and ``registers``; Edge-switch ``ingress_overflow``, ``cpu_write_race``,
``sim``, ``drain_held_frame``, ``acl_counter_status``, ``tbl_owner_stall``, ``exhaustion`` and
``random_unicast``. On the Edge-switch testbench built first (with the overflow check, without
the count of drops that met a full data FIFO and without ``ingress_overflow``): ``queue_tables``,
``buffer_tables``, ``random_unicast`` (seed 2), ``core_reset_egress``, ``port_reset_midframe``,
``tbl_timeout``, ``table_access_live``, ``incast_7to1``, ``mcast_exhaustion``, ``counters``,
``flush_deep_queue`` and ``mcast_paused_port``. Not run: the rest of the suite, ``make lint``
but its format check, and ``make coverage``.

Buffer manager: the free list's late pop
----------------------------------------

The free list takes the allocator's pop as the last select of every register it changes, and a
table return counts a pop of its row one cycle after it (buffer manager chapter, "Free lists",
"Returning a cell to its free list" and "Timing"). No check changed with it; one phase was added
to ``ita_bufq_tb`` (the row "Free-list return of a cell that the allocator pops while the return
runs" above).

* Timing (``make synth UNIT=ita_buffer_manager``, slow corner, before placement): Edge-switch
  +313.3 ps (was +152.1 ps, run again on the tree before the change), Lab-min +380.7 ps (was
  +246.5 ps); both above the design margin of 160 ps, no failing endpoint.
* Unit benches on the change (``make test``, seeds 1 and 2 as listed): ``ita_bufq_tb`` (three
  builds), ``ita_buffer_refcount_tb`` (three builds), ``ita_bufq_chain_tb`` (three builds) and
  its variants ``copies``, ``copies_lab``, ``releases``, ``copy_adm`` and ``copy_adm_lab``: all
  28 runs pass (the bench before the new phase); ``ita_bufq_tb`` with the new phase: all six
  runs pass, with the same counts as before the change in phase "free-list returns" (Edge-switch
  115 and 122 cells leaked, 116 and 127 returns accepted, 131 and 138 refused; Lab-min 60 to 62
  leaked, 62 to 65 accepted, 76 to 78 refused) and 8 returns refused in phase "return and pop".
* Top level (``make test``, the tests' plusargs of ``dv/tests.list``), all passing:
  Edge-switch ``flush_deep_queue`` (3 rounds, 2,010 frames of 1,500 bytes flushed),
  ``exhaustion``, ``mcast_exhaustion``, ``table_repair``, ``incast_7to1`` (0 idle cycles of the
  congested port while queued, 0 drops on the other ports) and ``random_unicast`` (seeds 1 and
  2), seed 1 unless named; Lab-min ``table_repair``, ``exhaustion``, ``mcast_exhaustion`` and
  ``random_unicast`` (seeds 1 and 2). Not run on the change: the rest of the suite, ``make
  coverage``, ``make mutants`` and the whole configurations' ``make synth``.

Egress reader: the arrival port from the grants
-----------------------------------------------

The egress dispatcher chapter's "Timing": the reader takes the port whose descriptor arrives
from a delay line of its dequeue grants (a descriptor comes exactly ``DEQ_LATENCY`` cycles
after its grant), not from the descriptor's queue, and forms each port's next state beside the
read arbitration. No new test: the requests, grants, slots and cycles are those of the design
before. Commands ``make test TESTS='^(<names>)$' CONFIG=<edge_switch|lab_min> JOBS=2``.

* The assertion ``a_deq_expected`` now checks that ``i_deq_valid`` comes exactly when the delay
  line expects a descriptor, for the expected port (before: only that the descriptor's port had
  a dequeue pending). Seen failing first on a fault planted in a copy of the tree (the reader
  instantiated with a delay line one stage longer than the queue manager's latency): Lab-min
  ``random_unicast`` seed 1 (``dv/top/ita_top_run.sh`` on the copy's testbench, built by
  ``dv/top/ita_top_build.sh lab``) stops at 15,210,400 ps, the first descriptor, with
  ``a_deq_expected: descriptor for port 0 not DEQ_LATENCY after its grant``.
* On the change, all passing (seed 1 unless named): Edge-switch ``line_rate``
  (``line_rate_64b_drops`` 0 of 20,000 60-byte frames; the list has no ``line_rate_64b``),
  ``multicast``, ``edit``, ``vlan_bridging`` (seeds 1 and 2), ``core_reset_egress``,
  ``ita_sched_tb``, ``ita_sched_tb.cover`` (both configurations), ``ita_sched_tb.edge1`` and
  ``ita_edit_model_tb``; ``idle_latency`` fails as its known-fail line names, every figure
  within its bound (60 and 64 bytes 39.2 cycles; 65 to 512 bytes 43.3 to 44.0; 640 bytes 44.9;
  1,024 bytes 51.3; 1,518 bytes 59.3), so no latency moved. Lab-min ``random_unicast`` (seeds
  1 and 2) and ``core_reset_egress``. Also passing, seed 1, through ``dv/top/ita_top_run.sh`` on
  the testbenches that these ``make test`` runs had built: Edge-switch ``line_rate_65b``
  (``line_rate_65b_drops`` 0, the largest read rate), ``line_rate_edited``
  (``line_rate_64b_edited_drops`` 0 of 20,000) and ``port_reset_midframe``; Lab-min ``edit``,
  ``multicast``, ``vlan_bridging``, ``port_reset_midframe`` and ``drain_held_frame``.
* ``make lint-top`` (Verilator ``-Wall`` and slang, both configurations, behavioural and macro
  models) and ``make lint-format`` pass. The mutant row ``m06`` (the reader's arrival cell count)
  follows its line to 168 and is still killed by ``random_unicast`` in Lab-min
  (``MUTANTS='^m06$'`` with the script of ``make mutants``: the buffer ownership checker's
  report at 15,388,000 ps). ``make elab-top`` passes in both configurations (Yosys: no latch,
  loop, undriven or multiply driven net; the first Lab-min run was killed for the machine's
  memory, the second passed). Not run on the change: ``make formal`` (the credit cell
  ``ita_egress_credit`` and its rules are unchanged), ``make coverage`` and the rest of the
  suite.
* Timing (egress dispatcher chapter, "Timing"): ``make synth UNIT=ita_egress_dispatcher``
  +244.4 ps at the core clock in Edge-switch (before +137.1 ps; the worst paths now in the
  egress scheduler) and +274.4 ps in Lab-min (before +223.9 ps); ``make synth
  UNIT=ita_egress_reader`` +313.3 ps in Edge-switch (before +137.9 ps) and +423.9 ps in Lab-min
  (before +280.4 ps).

RAM wrapper assertions in reset
-------------------------------

The assertions of ``ita_ram_1p`` and ``ita_ram_1r1w`` had no reset: a caller's enables and
addresses are random at the first clock edges, before the caller's own reset reaches its
registers, and the wrappers' address checks saw them. The wrappers now have reset inputs for
their assertions only (common cells chapter, "Cells": ``i_rst_n``, and ``i_rd_rst_n`` of the
read clock's domain), connected by every caller to its synchronized reset; every property is
``disable iff`` on its clock domain's reset. Contents and logic are unchanged (the inputs
reach no logic). The benches ``ita_ram_1p_tb`` and ``ita_ram_1r1w_tb`` now hold the reset low
for their first 16 cycles with random enables, write enables and addresses from time 0
(beyond ``DEPTH`` where it is not a power of two) and model nothing before the release; two
variants are new, ``ita_ram_1r1w_tb.depth300`` and ``ita_ram_1r1w_tb.wr_pipe_300_dual``.
Commands ``make test TESTS='<regex>' JOBS=2``.

* Seen failing first, on a copy of the tree with the ``disable iff`` taken out of both wrappers
  (the assertions as they were, with the new benches): all 12 runs of ``ita_ram_1p_tb.lat2``,
  ``.reqpipe``, ``.macro_300x64``, ``ita_ram_1r1w_tb.depth300``, ``.wr_pipe_300_dual`` and
  ``.force_9x128`` (seeds 1 and 2) fail in the reset cycles, for example ``a_addr_in_range:
  access at address 479 beyond DEPTH 300`` at 4,000 ps and ``a_rd_addr_in_range: read at
  address 499 beyond DEPTH 300``.
* The assertions still fire after the reset, on two planted faults in copies of the tree: the
  bypass compare of ``ita_ram_1r1w`` (``WR_PIPE``) limited to odd addresses
  (``byp_hit = wr_en_q && (wr_addr_q == i_rd_addr) && wr_addr_q[0]``): ``ita_ram_1r1w_tb.wr_pipe``
  fails in all three seeds with ``a_bypass_returns_pending: read of the pending write returned
  another word``; a caller that runs one word past the array (the 1p bench's upper-end
  addresses ``DEPTH - x`` for ``x`` from 0 to 7 instead of ``DEPTH - 1 - x``):
  ``ita_ram_1p_tb.lat2`` and ``.reqpipe`` fail in both seeds with ``a_addr_in_range: access at
  address 300 beyond DEPTH 300``. A read and a write of a one-port RAM in one cycle cannot be
  planted: the one-port interface has one enable and one write-enable bit.
* On the tree: every ``ita_ram_1p_tb.*`` and ``ita_ram_1r1w_tb.*`` line passes (48 runs);
  ``make lint-common``, ``make lint-top`` (both configurations, behavioural and macro models)
  and ``make formal`` (14 tasks, ``ita_fifo_sync`` and ``ita_buffer_rel_jobs`` read the
  wrapper) pass; ``make elab-top`` passes in both configurations; every line of
  ``ita_async_fifo_tb``, ``ita_fifo_sync_tb`` and ``ita_qm_tb`` and the Lab-min variants
  ``ita_bufq_chain_tb.copy_adm_lab`` and ``.copies_lab`` pass (53 runs). The other unit
  benches of units with RAMs were not run (the change reaches no logic); the top-level runs
  below were made with it.
* The mutant rows ``m01``, ``m10`` and ``m17`` moved with the reset connections (their lines
  updated in ``dv/mutants/mutants.tsv``); run alone with the script of ``make mutants``
  (``MUTANTS='^(m01|m10)$'``, ``MUTANTS='^m17$'``) all three are killed. ``MUTANTS_CHECK=1``
  finds four rows that no longer hold their old text, as on the tree before this change:
  ``m05``, ``m09``, ``m14`` and ``m23``.

Egress port reset with tail entries
-----------------------------------

The egress dispatcher chapter's reset of a port domain ("Function") and the packet editor
chapter's tail entry (stage T: a frame that shrinks and keeps a word count of two or more
writes its last word one cycle after its last slot; a frame whose entries are dropped drops its
tail entry too, and the tail entry ends the drop interval). Command ``make test
TESTS='^egress_port_reset_tail$' CONFIG=<edge_switch|lab_min> JOBS=2``, seed 1.

* ``egress_port_reset_tail`` (top, both configurations): 802.1Q on, VLAN 1 with every port a
  member
  and sent untagged by every port; the MAC ports but port 3 send VLAN 1 tagged IPv4/UDP frames
  (420 each) at 25G wire pacing to the station of the next port, so every copy loses its tag
  in the editor: 60 % of the lengths 69 to 192 bytes, 25 % 193 to 700, 7 % 1,000 to 1,518, the
  rest 60, 64, 65, 68, 129 or 132 (one word kept, folded, or a word earlier); by the chapter's
  rule (``L > 64`` and ``(L - 1) mod 64 >= 4``) most copies have a tail entry. Port 2 is the one
  source of port 3's frames (one queue). 16 rounds: port 3's sink holds ``tready`` low for 150
  to 450 core cycles (a backlog in its queue and FIFO), then port 3's reset input alone is low
  for 4 to 6 control cycles (the testbench's ``port_rst_one_n``, both edges 1,001 ps after a
  control-clock edge), then ``tready`` is high for 700 to 1,200 core cycles. Probes: the time
  of each descriptor for port 3 at the dispatcher (``ita_egress_deq_probe``) and of each edge
  of port 3's FIFO write-side reset as the editor sees it, and per port the tail entries
  written or dropped, with the FIFO in reset or after it (``ita_edit_tail_probe``, in
  ``ita_edit_out``).
* Checks: a frame of port 3 dequeued outside every reset's window (from the round's hold less
  500 core cycles, the time a frame needs to leave, to the end of the round's FIFO reset) must
  leave whole, equal to the model's (scoreboard); one dequeued in a window may be lost; every
  frame of port 3 has one descriptor, and all are in one queue; the other ports lose nothing
  and send only the model's frames; the drop as the dispatcher chapter gives it (the frame is
  still reported done and counted): port 3's transmitted frames and bytes equal the monitor's
  plus the lost frames' (their edited length), every other port's the monitor's, the dequeue
  count of port 3's queue every frame, and no drop counter of any port or reason moves; the
  leak check (cells, admission usage and copy descriptors back at reset) at the end. Required:
  at least half of port 3's frames outside the windows, a lost frame, a tail entry dropped
  with the FIFO in reset and one dropped after the reset (a drop interval ended by a tail
  entry), and no other port's tail entry dropped.
* Seen failing first, on a copy of the tree where the tail entry does not end the drop
  interval (``ita_edit_out``: ``disc_r[p] <= drop && !(out_here[p] && out_final_r &&
  !out_tail_r)``, so the drop runs on into the port's next frame until a frame without a tail
  ends): fails with ``port 3: 47 descriptors at the egress for 420 frames (7 errors)``: the
  drop interval that the tail entry of the first round should have ended stays open, and since
  the dispatcher gives no new frame to a port whose frame is being dropped, port 3 takes no
  frame after its 47th; 379 frames are not delivered outside the reset windows, port 3's
  transmitted frames (47, the monitor saw 41) and its queue's dequeue count (47 of 420) fail,
  a tail entry dropped with the FIFO in reset is not seen, and the leak check finds 1,673 cells
  held.
* A second planted fault, the tail entry written whatever the drop (``assign o_fifo_write[p] =
  ((out_here[p] && out_emit_r) && !drop) || tout_here[p];``): the scoreboard finds stray frames
  of 13 to 49 bytes on port 3 (``port 3: unexpected frame ... len 46``, four of them), then the
  editor's assertion ``a_write_room`` stops the run (``port 3 FIFO written while full``, a tail
  entry into the FIFO in reset).
* On the tree (Edge-switch, seed 1): passes; 420 frames to port 3, 270 of them outside the
  reset windows (all whole), 33 lost in the windows (30 of them with a tail entry), 1 to 4 per
  round; port 3's transmitted counters 387 frames by its monitor plus the 33 lost (13,449 bytes),
  no drop counted; port 3's tail entries 354 written and 13 dropped, 5 with the FIFO in reset and
  8 after it (each ending a drop interval); 2,907 of 2,940 frames delivered; the leak check
  passes (16,384 cells). Lab-min (seed 1, ``dv/top/ita_top_run.sh`` on a testbench built by
  ``dv/top/ita_top_build.sh lab``; its frames have four words or more, so the tail rule there
  is ``(L - 1) mod 16 >= 4``): passes; three sources, 420 frames to port 3, 237 outside the
  windows (all whole), 120 lost in them (3 to 13 per round), counted as sent (39,357 bytes), 13
  tail entries dropped (2 with the FIFO in reset, 11 after it), 1,140 of 1,260 frames
  delivered. The first planted fault fails in Lab-min too (``port 3: 34 descriptors at the
  egress for 420 frames (15 errors)``); the second was run in Edge-switch only.

Copy descriptor exhaustion under dequeue
----------------------------------------

``ita_bufq_chain_tb`` phase ``copy_admission`` predicts every copy's fate with the egress held,
where no descriptor comes back; the queue manager chapter's free list ("Copy descriptor free
list": a released descriptor is handed out from five cycles later, recycled through the ring
once the never-used ones are gone) and the admission chapter's ``DROP_BUFFER_FULL`` are here
exercised while the egress dequeues. Commands ``make test TESTS='^mcast_desc_exhaustion$'
CONFIG=<edge_switch|lab_min> JOBS=2``, seed 1.

* ``mcast_desc_exhaustion`` (top, both configurations): every admission register at its reset
  value (the descriptor rule refuses no copy while one is left, but in a discharge's cycle,
  below); port 0 sends 64-byte frames at
  25G wire pacing (4,000 in Edge-switch, 1,500 in Lab-min) to a group of one node on every MAC
  port (no pruning: 1-to-8, 1-to-4). While it sends, the egress sinks alternate between slow
  phases (``tready`` high in 5 % of the cycles; 5,000 to 10,000 core cycles in Edge-switch, 200
  to 400 in Lab-min), in which the copies queue faster than they leave and the pool (2,048 and
  32 descriptors) runs out, and fast phases (every beat taken; 1,500 to 3,000 and 150 to 300
  cycles), in which every port dequeues at its line rate and the descriptors come back in
  bursts while copies keep taking them; then the sinks take every beat and the queues drain.
* Checks: every copy kept leaves in order, byte for byte (scoreboard); every admission outcome
  is judged by ``ita_adm_check`` against the rule (a copy refused as ``DROP_BUFFER_FULL`` must
  find every descriptor in use but those released in the seven cycles before, a copy kept must
  find one), and descriptor refusals are required; on each port the copies kept right after a
  refused copy of that port are counted (the pool recovered under dequeue): 20 in all and one
  on every port required (a returned descriptor goes to the next copy the replicator offers,
  most often the one to the list's first port); the counters (``check_counters``, accounted)
  give every refused copy as ``DROP_BUFFER_FULL`` or ``DROP_COPY_ADMISSION`` (below),
  ``DROP_BUFFER_FULL`` required, and no other drop; after the drain every copy
  descriptor is free (``copy_descs_free`` of the queue manager's free list) and the leak check
  passes.
* The planted fault: a copy of the tree whose free list loses a released descriptor when its
  write and a fetch from the ring fall in one cycle (``ita_queue_desc_free``: ``end else if
  (ring_rd) begin`` for ``end else if (ring_rd && !wr_valid_r) begin`` in the ring count; with
  the egress held no descriptor is released, so ``copy_admission`` cannot reach it).
* The test's first form (256-byte frames, 700 and 400, the sinks at 20 % throughout, then the
  drain) did not see that fault: Lab-min, seed 1, it passed on the faulty copy with the same
  figures as on the tree (1,396 of 1,600 copies refused, 1,600 outcomes judged, 107
  recoveries): its releases came one at a time, never in the cycle of a fetch. On the tree it
  passed in Edge-switch (2,310 of 5,600 copies refused, 316 recoveries) and Lab-min (after its
  first run had asked for 10 recoveries on every port: ports 2 and 3 had 3 and 2). The fast
  phases were added for the fault.
* The second form's first run on the tree (Lab-min, seed 1) failed with ``DROP_BUFFER_FULL
  counts 2975, 2977 copies refused (2 errors)``: two refusals were ``DROP_COPY_ADMISSION``,
  both judged by ``ita_adm_check`` and put in its slack (6,000 outcomes, 2,977 refused for
  descriptors, 2 in the slack). At the reset values only the port limit (``DP[p] <
  DPORT_LIMIT[p] = NCD``) can refuse: a port held every descriptor while its discharge, seen
  one cycle late, had freed one (admission chapter, "Copy descriptors", now says so). The test
  now takes either reason, requires ``DROP_BUFFER_FULL``, and the two counters together must
  equal the refused copies.
* Seen failing first, on the faulty copy (Lab-min, seed 1): fails with ``copy of 1 cells to
  queue 15 (Q 4..4, P 4..4, G 18..18, F 248..248) refused as DROP_BUFFER_FULL with 18
  descriptors in use (100 errors; stopped at the error limit, leak check not run)``: the
  descriptors lost in the ring leave the pool empty while the checker counts 18, then 17, 16,
  ... of the 32 in use.
* On the tree (seed 1) it passes in both configurations. Edge-switch: 8 slow and fast phases,
  19,305 of 32,000 copies refused, all ``DROP_BUFFER_FULL``, every one of the 32,000 outcomes
  judged (none in the slack), 1,293 recoveries (port 0 521, ports 1 to 7 87 to 174); Lab-min: 50
  phases, 2,977 of 6,000 copies refused (2,975 ``DROP_BUFFER_FULL``, 2 ``DROP_COPY_ADMISSION``,
  in the checker's slack), 386 recoveries (ports 0 to 3: 117, 89, 94, 86); in both the kept
  copies are delivered in order, the counters account for every refusal, and every descriptor
  is free after the drain. The faulty copy was run in Lab-min only.

Runs with these three changes (``make test TESTS=... JOBS=2``, seed 1 unless named), all
passing: Edge-switch ``egress_port_reset_tail``, ``mcast_desc_exhaustion``, ``multicast``,
``edit``, ``mcast_rate``, ``mcast_paused_port`` (whose group set-up and traffic now come from
``ita_mcast_cfg``), ``core_reset_egress`` and ``port_reset_midframe``; Lab-min
``mcast_desc_exhaustion``, ``multicast`` (seeds 1, 2 and 3), ``core_reset_egress`` and
``port_reset_midframe``. Not run: the rest of the suite, ``make coverage`` and ``make mutants``.

Control unit testbench: fast path, snapshot window, accesses in flight
-----------------------------------------------------------------------

``ita_ctrl_tb.inflight`` (``dv/tests.list``, both configurations, seeds 1 and 2,
``+ctrl_phases=new``) and ``ita_ctrl_tb.fast_miss`` (both configurations, seed 1,
``+ctrl_phases=miss``), written from the control unit chapter ("AXI4-Lite slave", "Crossing
into the core clock", "Timeouts and resets", "Fast table reads and the snapshot window",
"Request tracking per owner", "Latency"), the register reference ("Table access, fast path",
"Snapshot window", "Table data layouts") and the statistics chapter ("Table reads"), not from
the RTL. The bench stands in for the owners: one stand-in per owner of the chapter's table (the
bench's own table), on its own response input, answering with data derived from the request
(table, index, tag, operation); the counter engine's stand-in follows ``o_snap_go`` and the
bench's ``i_snap_done`` (zero before the first snapshot since the core reset, ``TBL_ERR_BUSY``
during the copy, data of the row and the snapshot's number after it). The stand-ins fail on a
request pulse longer than a cycle, a request to an owner whose request or abort is unanswered,
a request while another access's request is younger than the table timeout, a tag that is not
one more than the last, a request for a table without an owner on the bus (the bench's
``TBL_OWNED`` leaves out ``TBL_TRACE`` and ``TBL_LAG_BUCKET``), and an abort of a table not in
the bench's ``TBL_ABORTABLE`` (``TBL_VLAN``, ``TBL_ROUTE_V4``, ``TBL_ROUTE_V6``) or one that does
not name the outstanding request. Each read is checked in order against the bench's model of
``FAST_CTRL``, ``FAST_INDEX``, ``FAST_STATUS`` and the row buffer, which takes each row read's
request from the stand-ins' log (table, ``READ``, index) and its answer.

* ``fast table reads``: the fast registers' reset values, fields and strobes, ignored writes,
  the holes of 0x1200 - 0x12FF; every table code 0 to 31 in a random order with a random step
  and last word: ``FAST_RDATA0`` on the bus or answered ``TBL_ERR_OP`` at once (``TBL_PORT_CFG``,
  27 to 31, the absent owners), ``FAST_RDATA1..3``, the index steps, ``TBL_ERR_RANGE`` answers
  (the stand-ins send data with them: words 0 to 3 must read zero), ``TBL_ERR_MISS`` and
  ``TBL_ERR_FULL`` (OKAY); each read's latency from the address handshake to ``RVALID`` at most
  16 control cycles without a row read and 16 control cycles plus the owner's latency plus 19
  core cycles with one (the chapter's "about 12 to 14" and "about 15 core cycles more", with a
  margin); a row read while a ``TBL_CMD`` access runs (sent after its answer; ``TBL_STATUS``,
  ``TBL_RDATA*`` and ``TBL_RESULT_INDEX`` those of the ``TBL_CMD`` access); a late owner
  (``TBL_NEXTHOP``): SLVERR, zero, ``FAST_STATUS`` 5, interrupt source 0, no abort, the next row
  read sent after the late answer with its own data; each abortable table held until its
  abort: one abort pulse with the request's table, index and tag, 4,094 to 4,098 core cycles
  after the request, answered once, and the next row read with its own data.
* ``snapshot window``: reads before the first snapshot (zero), of rows that are no counter
  (port past the last, ``k`` = 6: SLVERR, zero, ``TBL_ERR_RANGE``), reads during the copy (one
  row read each, SLVERR, ``TBL_ERR_BUSY``); after it the four words of a row from one row read,
  ``FAST_RDATA1..3`` the window's row, ``FAST_INDEX`` unchanged, a ``FAST_RDATA0`` row of
  ``TBL_SNAPSHOT`` serving the window, writes (SLVERR) and 0xE000 - 0xFFFF (SLVERR, no access);
  the atomicity rule: words 0 and 1 of a row read, a go, then words 2 and 3: from a new row read
  of the new snapshot (or ``TBL_ERR_BUSY`` during its copy), never from the row read before the
  go; and the go written in flight among 16 back-to-back reads of one row's words, the done held
  until they end: each read answers the old snapshot's word up to a point and SLVERR with zero
  after it, never the old snapshot again, one row read per refused read.
* ``accesses in flight``: the pipelined master (``ita_ctrl_axil_pipe``) posts 45 reads and 15
  writes a round, up to 12 a direction outstanding (the slave's readies limit them: at most 10
  accepted without a response, its 8 in flight and its address FIFO's 2, checked), random
  ``VALID``, ``BREADY`` and ``RREADY``; reads of fast registers, row words, window rows and
  plain registers, writes of ``SCRATCH``, read-only and unmapped addresses and two ``TBL_CMD``
  accesses (held write responses, writes behind them); decoy answers with each request (the
  access's tag on an idle owner's input, the previous tag on its own), which must be ignored.
  Rounds: a late owner's row read (answered 150 to 550 core cycles after the timeout; window
  reads behind it answered first, out of request order, and the next row read of that owner
  held for the late answer), an abortable owner's row read held until its abort, and the first
  ``TBL_CMD`` access timing out (SLVERR, ``TBL_ERR_TIMEOUT``), each twice. Then four control
  resets that cut back-to-back accesses while a ``TBL_CMD`` access or a row read is at its owner,
  each after a quiet control reset so that the cut accesses' tags are the ones the accesses
  after the cut take again: after it a row read first (it waits for the engine), a write to an
  unmapped address behind it (SLVERR, while the ``TBL_CMD`` access before the reset ends), reads
  and writes spread over the owners' late answers, each with its own data and response, nothing
  left over on B or R; and 24 control resets at the end of a row read, 0 to 11 core cycles
  before its owner's answer, each followed at once by reads of ``ID`` and ``VERSION`` with the
  cut read's tag.

Runs (``make test TESTS='^ita_ctrl_tb' JOBS=2``): ``ita_ctrl_tb`` and ``ita_ctrl_tb.inflight``
pass in both configurations on seeds 1 and 2; ``ita_ctrl_tb.fast_miss`` failed on the design
before its change (below) and passes after it. Seed 1, Edge-switch: 473 fast-path reads (103 row reads, 4 timed out, 3
aborts), 108 window reads (132 row reads, 7 snapshots), 342 reads and 130 writes in flight
(347 row reads, 18 answers out of request order, 308 decoy answers ignored), 45,345 control
cycles, 1.0 CPU seconds a run (``ita_ctrl_tb``, the first line: 1.8 to 2.3). The
slave accepted at most 10 reads and 10 writes without a response. ``ita_ctrl_tb.inflight``
also passed on seeds 3 to 40 and the first line on seeds 3 to 14, both configurations (the
simulation run directly, not in the list).

The real fault found, kept as ``ita_ctrl_tb.fast_miss``: the
stand-ins answer a row read ``TBL_ERR_MISS`` or ``TBL_ERR_FULL`` with data; ``FAST_RDATA0``
answers OKAY with word 0 zero in both configurations (``FAST_RDATA0 word 0 not the row's bits
31:0 in 4 of 4 MISS/FULL row reads``, ``TBL_VLAN`` and ``TBL_MCAST``), where the register
reference gives bits 31:0 of the row's data for those codes; ``ita_ctrl_fast_regs`` passes the
data for ``TBL_OK`` only. The response code, ``FAST_STATUS`` and the zero of
``FAST_RDATA1..3`` pass. The register reference stands: the word answered now takes the data
whenever the read answers OKAY (``ita_ctrl_fast_regs``; the row buffer, which words 1 to 3
read, keeps a ``TBL_OK`` row only). After that change every ``ita_ctrl_tb`` line passes
(``make test TESTS='^ita_ctrl_tb'``: ``ita_ctrl_tb`` seeds 1 and 2, ``.inflight`` seeds 1 and
2, ``.fast_miss`` seed 1, both configurations).

Each new check first seen failing on a fault planted in a copy of the tree (the committed tree
with one edit, Lab-min, ``+ctrl_phases=new`` seeds 1 and 2; the first line, seed 1, passed on
every one of them but c12 and c16; "assertion" names the unit's own assertion that stops the
run, and a second copy with that assertion taken out, or built with ``--no-assert``, shows the
bench's check):

=====  ===================================================  ===================================
Fault  Planted (module: change)                             First failing check (both seeds)
=====  ===================================================  ===================================
c1     engine: a response taken without its tag compare     a decoy taken: "table request
                                                            (table 1) while table 21's, 29
                                                            cycles old, waits"
c2     engine: a response with the tag taken from any       the same (a decoy on another
       owner's input                                        owner's input)
c3     fast regs: word 0 from the buffer before the row     fast read data ("table 21 word 0:
       read (the previous access's data)                    read 1210 = 7945a362, expected
                                                            25dcf85f")
c4     fast regs: a snapshot go keeps the row buffer        atomicity: "window atomicity new
                                                            snapshot: no table request for the
                                                            row read", old snapshot's word
c5     fast regs: a window read hits on any buffered        "window before a snapshot: no table
       snapshot row (two rows mixed)                        request for the row read"
c6     engine: no abort pulse                               "fast abort table 10: 0 abort
                                                            pulses, expected 1"
c7     engine: the abort pulse with the next tag            "abort (table 10 ...) for a request
                                                            it does not name"
c8     engine: the held ``TBL_CMD`` response not dropped    "control reset 0: write 0 after the
       in a control reset                                   reset response 0, expected 2"
c9     register file: its response register kept in a       assertion ``a_no_rsp_in_flush``;
       control reset                                        without it: "control reset at an
                                                            answer 1: ID, VERSION read
                                                            e07f558b" (the row read's word)
c10    register file: a row read started while the          assertion ``a_start_when_idle``;
       engine is busy                                       ``--no-assert``: "fast during
                                                            TBL_CMD: no table request for the
                                                            row read"
c11    fast regs: ``TBL_OWNED`` ignored                     "table request for table 15, which
                                                            has no owner on the bus"
c12    engine: no hold for a stale owner                    "after fast timeout: no table
                                                            request for the row read"
c13    fast regs: the row kept after an error               "row words: read 1214 = 2408b1f2,
                                                            expected 00000000 (status 1)"
c14    engine: the tag not advanced for fast reads          "table request tag 0 after 0"
c15    fast regs: a window read advances ``FAST_INDEX``     "FAST_INDEX after window row reads:
       (last word 0)                                        read 1204 = 00000018, expected
                                                            00000014"
c16    slave: a response taken without its tag compare      not seen by the new line (seeds 1
                                                            and 2 pass); the first line's
                                                            ``core clock stopped`` fails
c17    fast regs: the local ``TBL_ERR_OP`` decision         "table request for table 27, which
       dropped                                              has no owner on the bus"
c18    slave: the read address FIFO four deep               assertion ``a_owed_bound``;
                                                            ``--no-assert``: "12 reads / 10
                                                            writes accepted without a response"
=====  ===================================================  ===================================

Not covered: the latency bound is not shown failing on a planted delay; the response codes of
``FAST_RDATA0`` for a ``TBL_ERR_OP`` answer of an owner (only the local one is checked); a
snapshot go during a row read of the window (the register file serves one access at a time,
so the go waits) and a core reset in the new phases (the first line's ``core reset`` phase has
it); ``ita_ctrl_tb.fast_miss`` runs seed 1 only.
