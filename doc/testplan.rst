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
  25G wire timing (stream bytes plus 24 bytes of preamble, FCS and gap per frame), with random
  idle cycles between and inside frames, ``tuser`` on the last beat (an errored frame) or on an
  earlier beat (which the block must ignore); the ingress monitor hands every transferred frame
  to the model; the egress sink drives random ``tready`` and pause intervals; the egress
  monitor checks AXI4-Stream rules (valid held, beat stable while stalled, ``tkeep`` rules)
  and that no frame's first beat is newly offered once pause has been high for more than the
  one cycle the port's input register takes to see it, and hands frames to the scoreboard.
* CPU-port agent (``ita_cpu_agent``): injects frames behind an ``ita_inject_hdr_t`` beat; the
  trap monitor checks the ``ita_trap_hdr_t`` beat (length, reserved bits) and the scoreboard
  checks its source port, trap reason, mirror and trace bits and the timestamp steps.
* AXI4-Lite agent (``ita_axil_master``, ``ita_regs``): independent random delays on AW and W,
  random ``bready``/``rready``; checks the slave's side of the protocol. A valid is never
  withdrawn before its ready; an access not answered in time is an error while the handshake
  stays legal.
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
     - passing (seed 1: 20,000 packets in 44,400 core cycles, strict counters)
   * - Parser and lookups accept one packet per core cycle (bound probes)
     - ``burst_accept`` (Edge-switch)
     - ``parser_accept_per_cycle``, ``parser_cycles_per_packet``, ``lookup_accept_per_cycle``
     - passing (seed 1: 1.000 packets per cycle at the parser and at the exact-match engine)
   * - Full-stack parse latency at most 10 core cycles
     - ``idle_latency`` (Edge-switch)
     - ``parse_latency_full_stack_cycles``
     - figure passes: 9 cycles, the same for every stack
   * - Idle switch: at most 40 core cycles from the last ingress word to the first egress word
     - ``idle_latency`` (Edge-switch)
     - ``idle_latency_cycles``
     - failing: 42.4 cycles (known issue)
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
     - passing (100 % at seeds 1 and 2); Edge-switch not run at the top level (known issue)
   * - Mixed random traffic summary (``make sim``)
     - ``sim`` (Edge-switch, Lab-min)
     - frames per port, drops by reason, throughput, latency, coverage printed
     - passing (both configurations, seed 1)
   * - 7-to-1 incast, 1-to-8 multicast at line rate
     - not yet written (multicast replicator not built)
     - --
     - not yet written
   * - Egress scheduler (unit): strict priority, DWRR group at its level, queue, group and port
       shapers, holds and the dequeue gap; random weights, groups, levels, rates, bursts,
       overheads, quantum shift and time base; queues that empty and refill, pause intervals,
       back-pressure dips, dequeue latency 1 to 6; every decision against the eligible set of
       ``ita_sched_model``, work conservation, the tick period, ``TBL_SCHED`` read-back of
       deficits and token counts, the DWRR fairness bound of the chapter
     - ``ita_sched_tb`` (unit, ``dv/egress``; Edge-switch and Lab-min)
     - every grant checked; the corner case counted (below)
     - passing on a copy of the scheduler branch (Lab-min seeds 1 and 2); Edge-switch not run; does not build on this branch without the scheduler RTL (known issue)
   * - DWRR shares within 2 % of the weights over 20,000 mixed-size packets; shaper rates
     - ``ita_sched_tb`` with ``PERF=1`` (Edge-switch, ``make perf``)
     - ``dwrr_share_max_error_pct`` (target 2), ``shaper_rate_max_error_pct`` (target 1)
     - on the scheduler branch copy, Edge-switch seed 1: ``dwrr_share_max_error_pct`` 0.555 (PASS), ``shaper_rate_max_error_pct`` 0.112 (PASS); not measurable on this branch (the testbench needs the scheduler RTL); also on that copy the Lab-min functional runs (seeds 1 and 2) kept the DWRR shares within the fairness bound and the shaper rates within 0.3 % (not the Edge-switch figures)
   * - Mixed-size traffic into one port's queues with mixed groups and weights (top level)
     - not yet written
     - --
     - not yet written (scheduler RTL not on this branch when the tests were written)
   * - Prefix match (unit): route sets of every length mix (realistic, nested, /0 with host
       lengths, every length) at random sizes up to the configured count, the realistic mix at
       the full count; random and targeted lookups at one per cycle and during inserts and
       deletes, each equal to the plain longest-prefix model for the set before or after the
       update in progress; table-access statuses and result counts; deletes of every route
       (reclamation) and refill; reset under lookups
     - ``ita_lpm_tb`` (unit, ``dv/lookup``; Lab-min behavioural and macro, Edge-switch)
     - lookups checked, hits, lookups in an update's window whose two sets differ (printed)
     - passing: Lab-min behavioural seeds 2 and 3 (single runs); seed 1 from random initial state stops at an RTL assertion during the clear sweep (``ita_lpm_tb.init``, known-fail); ``make test TESTS=^ita_lpm_tb``: Lab-min behavioural and macro seeds 2 and 3 pass; Edge-switch seed 2 fails (IPv6 capacity, lookup hits after a reset; ``ita_lpm_tb.edge``, known-fail)
   * - Prefix-match figures: one lookup per cycle, capacity with the realistic mix
     - ``ita_lpm_tb`` with ``PERF=1`` (Edge-switch, ``make perf``)
     - ``lpm_lookup_accept_per_cycle`` (target 1.0),
       ``lpm_v4_prefixes_at_first_insert_failure`` (target 4096),
       ``lpm_v6_prefixes_at_first_insert_failure`` (target 1024)
     - ``lpm_lookup_accept_per_cycle`` 1.000 (PASS), IPv4 4,821 to 4,906 (PASS), IPv6 873 to 914 (FAIL, known issue); seeds 1 to 4, single runs of the PERF build
   * - Routed IPv4 and IPv6 traffic on all ports mixed with bridged traffic; TTL 0 and 1
       traps, router-address and IPv4-options traps, route miss (drop, then trap), default
       routes, next hops of every action; route updates under traffic
     - ``routing`` (top level, Lab-min and Edge-switch)
     - every frame and counter against the model (``ita_l3_model``)
     - passing (Lab-min seeds 1 and 2: 720 frames each, about 450 routed and 260 forwarded by a route, 214 counters equal to the model's); Edge-switch not run
   * - Routes through the C driver over DPI-C
     - not yet written (``sw_driver`` exercises the MAC table only)
     - --
     - not yet written
   * - Learning and aging, trace records, capture buffer, interrupts, editing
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
     - ``cpu_write_race`` (Edge-switch, Lab-min): a CPU write only; learning is not enabled
     - race windows printed (frames that may take either port); per ingress port the switch
       from the old to the new port happens once
     - passing (Edge-switch and Lab-min, seed 1; Edge-switch: 507 frames in the race windows,
       273 to the old port, 234 to the new)
   * - A tuser error on the last beat after cells were allocated
     - ``rx_error`` (Edge-switch, Lab-min): 129..1522-byte frames, a third errored
     - ``cg_fate`` bin ``DROP_RX_ERROR``; buffer capacity while paused before and after
       (Lab-min); multicast references not exercised (no multicast)
     - passing (both configurations, seed 1)
   * - Enqueue and dequeue on a single-cell queue in one cycle while its shaper runs out of
       tokens
     - ``ita_sched_tb`` (unit): the highest SP queue of a port holds one packet, is refilled in
       the cycle of its dequeue request, and its shaper goes negative with the frame; lower
       queues stay backlogged, so an early grant would be seen. The queue manager's side of
       the same cycle is in ``ita_qm_tb``; no top-level test
     - occurrences counted (at least 5 required)
     - passing on the scheduler branch copy (Lab-min: reached 11 times at seed 1, 28 at seed 2)
   * - Buffer exhaustion in the middle of a packet
     - ``exhaustion`` (Lab-min)
     - ``DROP_ABORT_EXHAUSTED`` and ``DROP_BUFFER_FULL`` counted
     - passing (Lab-min seed 1: over two floods 49 ``DROP_BUFFER_FULL``, 4
       ``DROP_ABORT_EXHAUSTED``; nothing leaked, unpaused traffic afterwards without drop)

Make targets
------------

* ``make perf`` (``dv/perf/run_perf.sh``): builds Edge-switch, runs ``line_rate``,
  ``burst_accept`` and ``idle_latency`` and prints every figure against its target; fails if
  a run fails or a target is missed.
* ``make sim`` (``dv/sim/run_sim.sh``): builds Edge-switch and runs ``sim``: frames in and out
  per port, drops by reason, throughput, latency minimum, mean and maximum.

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
error, 445 malformed, 152 same port; latency 41.1 / 172.1 / 2198.5 core cycles (min, mean,
max) under random egress back-pressure.

Not covered at the top level
----------------------------

Unit testbenches (``dv/parser``, ``dv/lookup``, ``dv/buffer``, ``dv/control``) and the
common-cell testbenches are listed in ``dv/tests.list`` and described with their units. The
control unit's testbench (``ita_ctrl_tb``) covers what the top-level AXI4-Lite agent does not:
a write and a read in flight at once in every issue order, response back-pressure, a stopped
core clock and a core reset during an access. The top-level test ``sw_driver`` (Lab-min) runs
the C driver of ``sw/`` unchanged through DPI-C (``dv/top/ita_sw_dpi.c``: each driver call on a
worker thread whose register accesses are handed one at a time to the AXI4-Lite master): MAC
inserts, reads by index and by key, deletes, a counter snapshot against the model's and the
egress monitors' counts, and interrupt service of a table timeout, a snapshot and an insert
failure. The scapy corpus
(directed full, IPv4-only and simple-L2 stacks with their dissections) is used by the parser's
unit testbench; the top-level ``sim`` test can replay it (``+PCAP=``) but no test in
``dv/tests.list`` does so yet.
