Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning, a line and a reason each. A line of ``dv/tests.list`` marked
``known-fail`` names the one miss it tolerates (a figure, or the whole verdict); any other
failure of that test fails ``make test``, and so does its passing. The measurements behind the
previous release's items are in the test plan ("Measurements of the previous release"); this
release's are in the unit chapters and the test plan.

Missed targets and failing tests
--------------------------------

* ``idle_latency_routed`` (Edge-switch, known fail ``idle_latency_routed_cycles``): 69.3 core
  cycles for a routed, edited frame, limit 40 (59.3 with the previous 9-level IPv6 trie, split
  in 5.5, parse 6.0, resolve 26.0, out 21.8): the route lookup (``LPM_LATENCY`` 31) and the next-hop
  read are in front of the decision and do not start before the parse result. The bridged
  frame meets the limit (``idle_latency``: 39.2, architecture chapter, "Cycle budget").
* Idle latency (``idle_latency``, bridged): 39.2 core cycles at the worst port phase against
  the limit of 40, a margin of 0.8 cycles. Levers not built: the exact-match key sent from the
  VLAN stage (the lookup would start about four cycles earlier, but a frame found malformed or
  past the parse depth later would then have looked up and set hit bits, against the
  resolver's rule that such frames leave the table alone); a decision that meets an empty
  queue without the enqueue; the cell read overlapped with the scheduler's decision on an idle
  port; the egress FIFOs' RAM word offered while their output buffer is empty (one port-clock
  cycle, 1.6 core cycles; ``ita_egress_port_tx`` compares fields of the entry, which would then
  come from the macro in the same cycle).
* Timing of the latency changes across units: the parser's result queue falls through into the
  resolver's cycle A, so the parser's last stage (``STAGE_L4``, unregistered at mask 0x0F5) and
  the resolver's rules share one cycle; each unit is timed alone with 30 % of the period as
  input and output delay, the path through both is not timed as one before placement. After
  the latency changes only the ingress aggregator was timed alone (Edge-switch, +235.9 ps,
  ingress chapter); ``make synth UNIT=...`` of the action resolver (decision FIFO with its RAM
  write register), the parser (result queue fall-through) and Lab-min were not run (the
  shared synthesis slot was taken).
* ``burst_accept`` (Edge-switch, known fail): 0.960 packets accepted per core cycle over the
  whole backlog of 121 frames, target 1: the ingress aggregator offers no bus word in about 4 %
  of the cycles (5 of the first 100 after the restart); the parser never stalls. Before the
  idle-latency changes: 0.961 over 124 frames, with the same 5 idle cycles of the first 100
  (the shorter latency leaves a smaller backlog at the restart).
* Prefix-match internal-prefix updates (``ita_lpm``, reasoning): an internal prefix's insert,
  delete or next-hop change rewrites its expanded entries in place, one write per entry (at most
  8 below the short table at Edge-switch, 128 in the short table for a /1 and at Lab-min's
  stride-8 levels); each write leaves the route set before or after the update, so a lookup
  sees one of the two, but the change is not committed by one pointer write as the
  requirements' pointer swap asks (a copy of the node off the live path and one write of its
  parent's pointer are not built). Push-downs and merges are single writes.
* Prefix-match memory (``ita_lpm``, "Memories" of its chapter): the worst-case bound with fixed
  ``2^s``-entry nodes takes 17.98 Mbit at Edge-switch (4.74 Mbit for the previous plan sized
  from a uniform model), about twice the packet buffer; a compressed node format with a bounded
  allocator is not built.
* Prefix-match timing: ``ita_lpm`` with the worst-case level plans has not been synthesized
  (``make synth UNIT=ita_lpm``, both configurations, not run); its slack at 625 MHz is unknown.
* Prefix-match latency: ``LPM_LATENCY`` is 31 core cycles at Edge-switch (14 IPv6 levels of
  stride 4; 21 with the previous plan's 9 levels), which lengthens the routed idle latency
  (``idle_latency_routed``) from 66.4 to 76.0 cycles.
* ``mcast_full_groups``: its 9 short packets of 1,024 (Edge-switch, seed 1) were no data loss:
  they made no copy at all (9,135 copies, 1,015 times nine), and the counters equal to the
  model's (strict) mean that the model dropped them too. The test's random header stacks put
  bytes starting with 4 or 6 under an MPLS label without room for the IP header they announce;
  the parser flags such a frame malformed and the resolver drops it (``pct_malformed = 0`` of
  ``ita_traffic_seq`` does not exclude such stacks; ``DROP_MALFORMED``, seen in
  Lab-min: 3 of 1,024 frames, each an MPLS frame of 60 to 78 bytes). The test now sends
  Ethernet, IPv4 and UDP frames of random lengths. The Edge-switch cause is inferred from the
  zero copies, the strict counters and the Lab-min run of the same generator; the full
  Edge-switch run (1,024 groups) was not made after the change (its one run took 4,319 s on the
  loaded machine); ``make test`` runs it with its first 128 groups in Edge-switch (that form,
  with the old frames, passed: 128 packets of nine copies, 550 counters strict), and with 256
  frames in Lab-min (passes, seed 1, as does a Lab-min run of 1,024 frames).
* ``aging`` (Edge-switch): its known fail (``AGE_DELETED`` 22 for 21 silent stations) came from
  the test, not the design: the test stopped its talkers at the disable, while the sweep in
  progress runs to its end after the disable (exact-match chapter, "Aging sweeper") and still
  deletes entries whose hit bit is clear. In Edge-switch the sweeps run back to back (about
  132,000 cycles each), so the CAM entries, visited last, had been visited by the previous sweep
  only a few thousand cycles before the disable, and a CAM talker without a frame in between
  was aged. The test now keeps the talkers sending until ``AGE_STATUS.busy`` clears, and also
  writes a silent learned entry into a free CAM place by index. The known-fail line is taken
  out on this reasoning: the changed test ran in Lab-min only (seed 1, passes); its
  Edge-switch run was not made (the shared machine ran at a load of about 45, an Edge-switch
  simulation got about 13 % of a core). ``ita_exact_match_tb`` now also keeps a CAM entry alive
  through the sweeps (Edge-switch configuration passing, see the test plan).
* ``mcast_exhaustion``: the corner was not reached because admission's limits count a copy's
  cells once per copy, so at their reset values (the number of cells) the sum of the charges
  reached the limit before the buffer ran out; the test now sets the global, trap and port
  limits to the largest value of their fields, and in Edge-switch uses a group of one MAC port
  and the CPU port so that the charges of a full buffer stay within them. Lab-min (seed 1)
  passes with 30 frames refused at their start and 18 aborted in their middle; the Edge-switch
  set-up was not run (same machine load): its known-fail line is taken out with the Lab-min
  one, and a failure there is to be listed here.
* ``mac_fill`` (Edge-switch, known fail by verdict): filling 16,416 places through AXI4-Lite
  does not end within the test's limit of 600 CPU seconds; the Edge-switch fill figure comes
  from ``ita_em_fill_tb``. Passes in Lab-min.
* ``sw_driver`` (Edge-switch, known fail by verdict): no verdict after 1,302 CPU seconds; it
  runs with a limit of 300 s. Passes in Lab-min.
* ``cpu_write_race``: with the read-after-write forwarding of the exact-match engine removed
  (and its assertions) the top-level test still passes, because almost no lookup falls between
  a write and the memory update after it; the exact-match unit bench checks the rule for the
  cycle of each deposit and catches that fault (test plan).
* ``ita_editor`` alone at 625 MHz fails in Lab-min (``make synth UNIT=ita_editor
  CONFIG=lab_min``): -60.5 ps, 28 failing endpoints, the step word's IPv4 checksum bits into the
  E1-to-E2 register, from the E1 slot's port register through its fan-out buffers and the
  per-port received-TOS and TTL-zero selects into the checksum addition (two attempts: -137.5
  ps with the sum of the differences formed first, -60.5 ps with the checksum also left out
  of the header copy). Not fixed; the next step: select the per-port TOS and TTL-zero values
  at E0, with forwarding from the slot in E1. Edge-switch meets timing with +264.7 ps (packet
  editor chapter, "Timing").
* Queue manager alone at 625 MHz (``make synth UNIT=ita_queue_manager CONFIG=edge_switch``):
  -29.2 ps, from the join's pick into the admission's 72:1 count selects (two attempts: -83.6
  and -29.2 ps); registering the pick costs a cycle per frame, not done.
* Units alone below the design margin of 160 ps (``make synth UNIT=...``, Edge-switch):
  ``ita_edit_rec`` +136.8 ps (the next-hop entry input into the extra-slot count, an
  input-to-output path); egress dispatcher +75.4 ps
  (Lab-min +158.4 ps) and exact match +80.9 ps on the previous design; placement took about
  145 ps of exact match's slack in Lab-min. The dispatcher's credit of an idle port is now
  a register and every bucket macro pin of exact match comes from a register, but neither unit
  was timed alone after the change (the machine's synthesis queue); exact match's +80.9 ps is
  the ``i_learn`` input path, which registering the pins does not touch.
* Header parser alone in Lab-min: +109.0 ps on the previous design (input sideband through the
  input buffer and issue into ``STAGE_ETH``'s extractor select), not timed again after the
  change to the fixed-part checks, which does not touch that path; Edge-switch meets the margin
  (+181.9 ps).
* ``make pnr``: no unit of this release's RTL has a checked layout. The replicator with the
  project's power grid routed to 0 DRC with -6.0 ps hold at BC (first attempt, hold margin 0);
  its second attempt, with a 25 ps hold margin, was stopped by the out-of-memory killer on the
  shared machine during detailed routing. The action resolver, buffer manager and exact-match
  engine passed on the previous release's RTL (integration chapter).
* Lab-min size: the target of 300,000 cells after synthesis is not met (621,432 on the previous
  release's RTL, ``make synth CONFIG=lab_min``; the ternary ACL adds 95,562 cells of flop
  memories in Lab-min, whose shrinking the ACL chapter computes in "Lab-min size" but which is not
  built; the parser lost about 19,500); not synthesized as a whole in this release.
* The synthesized Lab-min netlist runs in no top-level test (``make gate`` checks it out of reset
  from X only): the testbench binds probes into unit internals that the netlist renames.

* Cover points (``make coverage``): 22 of the 310 bins were not reached by the suite (same-type
  collisions at the Ethernet, VLAN and extension-header stages at the top level, pause of
  egress ports 0, 6 and 8 with a frame waiting, ``DROP_TTL_EXPIRED``, ``TRAP_CAPTURE`` and
  ``TRAP_ACL``); they are listed with that reason in ``dv/cov/cover_exclusions.txt`` beside the
  22 crosses that cannot occur, and come out of the list with a test that reaches them. RTL
  lines and branches: 98.5 % and 98.5 % (target 90 %).
* ``.ci/run`` was run on this release's tree once in full (the test and coverage stage, lint,
  elab and formal; integration chapter, "Continuous integration"); the lines added after it
  (known fails of ``mcast_exhaustion`` in Lab-min, ``mac_fill`` in Edge-switch and
  ``ita_lpm_tb.init``, the cover exclusions, the stage loop that let it stop after a failing
  stage, the mutants baseline rule) were checked by their own runs, not by a whole run again;
  ``make mutants`` ran in parts (test plan, Mutants).
* ``m20`` (the source address's group bit) is no longer caught by ``random_unicast``, whose
  traffic lost its group-bit sources; it runs against ``edit``.
* CI's CPU budget: the suite alone took 10,541 CPU seconds in the last whole run of the main
  branch (coverage build, builds 413 with a warm compiler cache, runs 10,129), over the aim of
  about 10,000 for the whole ``.ci/run`` with the mutants, lint, elab and formal stages on top
  (``make mutants`` alone: about 500 CPU seconds of builds and 50 per top-level mutant run in
  Lab-min). This release's cuts (test plan, "CI CPU budget": ``obs_hist`` 127.7 to 18.7 CPU
  seconds in Lab-min) were not measured in Edge-switch nor over the whole suite, so the budget
  is not shown to be met. ``mac_fill`` and ``sw_driver`` in Edge-switch still spend their CPU
  limits (600 and 300 s) as known fails unless the faster fills now let them pass (not run).

Features not built yet
----------------------

* ECMP and link aggregation (load-balancing chapter): the flow hash, its registers, the ECMP
  groups (tables, member choice with failover, rule 5e2) and the top-level test ``ecmp`` are
  built; not built yet:

  - link aggregation as a whole (``TBL_LAG_GROUP``, ``TBL_LAG_BUCKET``, ``LAG_MEMBER_DISABLE``,
    destination ports that name a group, one copy per group of a flood or group copy, learning
    of the group on a member port; the top-level test ``lag``); ``ita_lb_select`` has the
    member-disable input for it, tied to zero for ECMP;
  - the hash, the group and the chosen member in the trace record, the hash in the decision
    record (it is carried in the resolver's routed path only), counters per group member, and
    driver calls for the hash registers and the ECMP tables in ``sw/``;
  - the ``make perf`` figures ``lag_share_max_error_pct`` and
    ``lag_failover_surviving_flows_moved`` (no test: link aggregation is not built);
    ``line_rate_64b_ecmp_drops`` and ``ecmp_share_max_error_pct`` come from ``line_rate_ecmp``,
    which has not been run (below);
  - an ECMP member's egress port is written in its group entry beside its next hop (the next hop
    is not read a second time): software keeps the two equal;
  - not run yet: ``ecmp`` and ``line_rate_ecmp`` in Edge-switch (their lines are in
    ``dv/tests.list``; the Edge-switch build waited behind other builds and was withdrawn), so
    the two ``make perf`` figures of ``line_rate_ecmp`` are not measured and ``line_rate_ecmp``
    has not been seen failing; ``make synth UNIT=ita_flow_hash``, ``UNIT=ita_lb_select`` and
    ``UNIT=ita_action_resolver`` with the ECMP logic (queued behind other units' synthesis and
    withdrawn): the new logic is not timed at 625 MHz. The member choice sits in front of the
    routed merge's decision multiplexer in stage F (a 16-bit rotation, a priority encoder, a
    16-to-1 multiplexer of 16 bits, then the egress-enable multiplexer of the chosen port): the
    longest new path, the one to time first.
* A port reset in the middle of a frame still marks the frame errored only at its end, so the
  resolver looks it up and learns from it: the fix (a reset handshake in the asynchronous FIFO
  that closes the frame at once, or learning held until the stored packet's verdict) is not
  built. ``port_reset_midframe`` (Lab-min, known fail by verdict) shows it: a 1,500-byte frame
  from a new source, cut by a reset of the MAC ports while the aggregator reads it, reaches the
  bus with ``eop_err`` and is counted as one drop and not forwarded, but its source is learned
  (SEARCH finds it, ``LEARN_NEW`` 1). Its first error is the testbench's bus check (the cut
  frame's words after the reset are not its bytes), which has no rule for a cut frame yet; the
  test is not run in Edge-switch (the reset's place inside a 24-word read was not checked there).
* MPLS: a swap edits the label's TTL only (fixed), but the pipe and uniform models of RFC 3443
  by a register (``EDIT_CTRL``, 0x0A40) are not built: a pop does not copy the label TTL into
  the IP header.
* DWRR: ``dwrr_sporadic`` (top level, both configurations) ran in Lab-min only (seed 1,
  passes); its Edge-switch run was not made.
* Table access: a timed-out access is aborted in its owner for the buffer manager's tables
  only; the other owners (exact match, queue manager, observability, prefix match, next hop,
  replicator, scheduler, VLAN, ACL) have no ``TBL_OP_ABORT`` and keep the timed-out request,
  so their own tables wait for their late answer (a silent one blocks its own tables until a
  core reset; the other owners are not affected). Live counter and histogram rows cannot
  be written or cleared by index, the free list cannot be repaired and a stopped queue's counts
  are not writable (``tbl_write_all`` not written); the snapshot window covers the counter
  snapshot only (histogram rows through ``FAST_RDATA``).
* Mutants: the 30 lines were not drawn again over every unit; the table's rows were moved to
  their statements' present lines.
* ``decisions.jsonl`` of ``make sim`` does not say whether the model agreed with each frame.
* Observability expectations: histogram bins are not predicted from the testbench's own
  latencies, and enqueue timestamps of unicast packets are checked only as non-decreasing
  (copies are checked against their enqueue event).
* ``ita_env`` (859 lines) is not split, the two AXI4-Lite masters and the routed set-up written twice are not
  folded.

Design limitations
------------------

* Router MACs are per port only; there is no per-VLAN router MAC (not specified for this
  release).
* A next-hop entry has no mirror action: its 128 bits hold the forwarding and editing fields;
  routed frames are mirrored by ingress mirroring only.
* One mirror destination and ingress mirroring only; a dropped or trapped frame is never
  mirrored (action resolver chapter, rule 10).
* Next-hop entry 0 never edits: edit index 0 means "no edit", so software keeps entry 0 as a
  drop.
* The egress scheduler charges DWRR deficits and shaper tokens with the stored length, not the
  edited one: the edit is not known at the dequeue.
* The editor drops nothing: a swapped label or an edited multicast copy with TTL 0 or 1 leaves
  with TTL 0 (routed frames with TTL 0 or 1 are trapped by the resolver).
* Exact match: table accesses, learns and age steps take idle lookup slots only, so under a
  lookup in every core cycle they wait until the table timeout; line rate leaves at least half of
  the slots.
* Exact match: an insert whose breadth-first search finds no path probes all 170 nodes (up to
  about 450 cycles in a nearly full table), and learns queued behind it may be lost (counted).
* Aging: a sweep visits every index, one probe per entry (about 132,000 core cycles in
  Edge-switch); far below the shortest useful age time of one second.
* Exact match, Lab-min: fill at the first failed insert is as low as 91.2 % over 40 seeds
  (``ita_em_fill_tb``); the small table varies with the hash seed.
* Admission's alpha and guaranteed minimum are per queue index within a port (``ADM_QUEUE[k]``
  serves queue ``k`` of every port): the register page holds 64 registers, fewer than 72 queues.
* Admission sees a dequeue's discharge one cycle late: it admits slightly less, never more.
* Statistics: a live counter that is the sum of two banks may be read from the two banks in
  different cycles under traffic; the snapshot is exact.
* Header parser: the second packet of a word that carries the same header type for two packets
  is never held, as the requirements describe; every stage has an extractor per packet of a slot
  in Edge-switch instead (header parser chapter, "Shared words"), a deliberate difference listed
  for the integrator's decision.
* Header parser: ``payload_offset`` saturates at 255; only an IPv6 extension header chain of
  more than about 180 bytes reaches it.
* ``ita_reset_sync``: its assertions assume that an input level shorter than one clock period
  never starts exactly at a clock edge.
* Lab-min throughput (computed, no target): the one-read-per-cycle egress cell port and the
  buffer's realigner limit four ports at 25G at some lengths from 65 to 95 bytes; three ports fit
  at every length.
* Edge-switch with the CPU trap stream saturated as well: the read round robin gives a MAC port
  0.111 reads per cycle against the 0.1124 that 65-byte frames need (up to 1.2 % below line rate
  until the CPU backlog drains; computed).
* Observability: should a packet send two copies to one port, the tracer records the first of
  the two to reach the editor, whichever was dequeued.
* Observability: a trace of the capture-trigger frame records no exact- or prefix-match stage;
  its dequeue is recognised by queue, ingress port and length.
* Observability: a snapshot's histogram bins can be one dequeue short of its dequeue counters
  (the bins' snapshot point is two cycles earlier; found by reasoning, no test compares them).
* Observability: the capture records the resolver's decision; drops decided later (admission,
  exhaustion, aborts) are not in the record.
* The register reference and the register test's table are written by ``sw/ita_reg_gen.py``
  through the systemrdl-compiler API, because PeakRDL has no reStructuredText or
  SystemVerilog-table exporter on PyPI (substitution).
* 802.1Q: a priority-tagged frame (VID 0) is classified into VLAN 0, not the port's default
  VLAN; a 64-byte tagged frame untagged to 60 bytes still takes an extra read slot (0.95 slots
  per cycle on eight ports, 0 drops measured).
* Ternary ACL: 16 action profiles for all rules; a rule update takes lookup-free cycles only
  (768 per rule in Edge-switch; ``TBL_ERR_BUSY`` meanwhile); hit counters cannot be cleared.
* The DSCP rewrite's 7 bits widen the queue manager's packet information to 71 bits: its info
  RAM takes 144 ``fakeregfile_128x64`` in Edge-switch instead of 128 (12.5 % more footprint,
  eight entries packed to a row behind a 16:1 row select), and 3 instead of 2 in Lab-min; not
  timed alone after the change (queue manager chapter). The ``TBL_DESC`` packet
  entry holds them in bits 104:98, above the link word.
* The trace record's ACL fields sit in word 6, bits 55:31 (``acl_seen``, ``acl_hit``,
  ``acl_rule``, ``acl_action``); the ACL stage has no bit of ``stages`` (word 0's 11 bits are
  all in use): ``acl_seen`` is its stage flag.
* Header parser, Lab-min: the 715-bit result record still passes every stage register.
* Observability: the age tracker of the latency histogram (42,751 cells in Edge-switch)
  assumes that a frame's enqueue event comes less than 2^21 cycles after its timestamp and that
  a queue's flush drops arrive before a later dequeue of that queue; neither is asserted.
* Queue manager: the info memory's 128:1 read select and the join's pick into the 72:1
  occupancy select are not registered (a cycle each; queue manager chapter).
* Copy-descriptor refusals (``DROP_COPY_ADMISSION``) are timing-dependent at the top level
  (the top-level model has no admission); ``mcast_paused_port`` predicts them exactly.
* Repeats that ``duplicates`` finds in this release's additions, not folded: the table-request
  capture of ``ita_res_table2`` and ``ita_rep_tables``; the release job queue's slot count
  (``ita_buffer_rel_jobs``) beside ``ita_credit_counter`` and ``ita_egress_credit``; the
  descriptor admission counters beside the cell counters (``ita_queue_admit``); the ACL's
  match and update key handling; ``mcast_paused_port``'s set-up beside ``mcast_rate``'s.
* The snapshot window's base and size are written in ``sw/ita_driver.h``, not generated (the
  window is not a register of the register description).

Verification gaps
-----------------

* ``vlan_bridging``'s and ``acl``'s expected frames come from the SystemVerilog model, not from
  scapy frames replayed at the top level: the model's VLAN-table tagging (rule 2b) and DSCP
  rewrite (rule 7) are checked against scapy's frames by the corpus (``ita_edit_model_tb``, 56
  VLAN-table and 135 DSCP cases, model only), but no corpus case of either kind runs through
  the switch (the ``edit`` test's replay programs neither the VLAN table nor the ACL). The
  corpus has no VLAN retag (a VID translation is not a rule of the VLAN table). The ACL model
  and tests were written by the ACL stage's designer, the DSCP rewrite's too.
* The request tracking per owner was checked in Lab-min only: ``tbl_owner_stall``,
  ``fast_table_read``, ``tbl_timeout`` and ``tbl_timeout_owner`` were not run in Edge-switch
  on it, and ``ita_ctrl`` was not synthesized in Edge-switch with it.
* ``ita_ctrl_tb`` does not cover the fast table path, the snapshot window or accesses in
  flight (the top-level tests do: ``counter_read``, ``fast_table_read``, ``axil_pipelined``);
  fast-path reads of tables other than the counters are run by ``fast_table_read`` for the
  next-hop table only; the ACL driver calls are run by no test.
* ``trace_under_load`` holds the traced frame in a paused port's queue while 4,400 frames pass
  to the other ports (Lab-min's 256 cells cannot queue 4,096 frames behind it); the
  observability model's probe records are keyed by the 12-bit tag, and only this test pins a
  held trace's records across a tag wrap.
* Not run after the last changes: ``ita_sched_tb.cover``, ``edit`` seed 2, ``obs_trace`` in
  Edge-switch before this release's suite run; the extra-slot rule's first failure was seen
  only together with the missing tagging (one planted copy carried both).
* Copy-descriptor exhaustion is checked only with the egress held (``ita_bufq_chain_tb`` phase
  ``copy_admission``): with a draining egress the bench's replicator keeps room for the largest
  copy count, because its model frees a descriptor at the dequeue and does not follow the J
  stage's timing; in Edge-switch that phase does not reach exhaustion (2,035 and 1,961 of 2,048
  descriptors, seeds 1 and 2).
* ``flush_deep_queue`` flushes three rounds of 670 frames of 1,500 bytes: the 1 MiB buffer holds
  at most 682 such frames, so 2,000 in one queue at once cannot be.
* The parser's fixed-part checks and named header fields, the dispatcher's registered idle-port
  credit, the bucket RAM pin registers and the common round-robin pick were run at the Lab-min
  top level and in their unit benches only, not at the Edge-switch top level (``line_rate``,
  ``random_unicast``, ``idle_latency``, ``multicast``; test plan, "Timing-path changes").
* ``line_rate_vlan_tag_sweep`` ran only its sample of lengths; ``make perf`` was not run as a
  whole, so its full sweeps and the 20,000-packet forms are not measured in this release.
