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

* ``idle_latency_routed`` (Edge-switch, known fail ``idle_latency_routed_cycles``): 69.7 core
  cycles for a routed, edited frame, limit 40: the route lookup (``LPM_LATENCY`` 31 with the
  worst-case level plans) and the next-hop read stand in front of the decision and start only
  at the parse result.
* ``idle_latency`` (Edge-switch) meets its limit with 39.3 core cycles at the worst port phase
  (seed 1; 41.7 without the dual-clock FIFOs' fetch on the synchronized Gray pointer, 45.6 in
  the previous release), a margin of 0.7 cycles. Levers not built: the exact-match key from the
  VLAN stage, a decision meeting an empty queue without the enqueue, the cell read overlapped
  with the scheduler's decision, the egress FIFO's RAM word offered at once.
* ``sched_corner`` (Lab-min, known fail by verdict): the merged tree no longer reaches the
  requirements' corner (enqueue and dequeue on a single-cell queue in one cycle while its
  shaper runs out) in Lab-min, though each branch alone did and Edge-switch does; cause not
  found.
* ``burst_accept`` (Edge-switch, known fail): 0.969 packets accepted per core cycle over the
  whole backlog, target 1: the ingress aggregator offers no bus word in about 4 % of the
  cycles; the parser never stalls.
* ``port_reset_midframe`` (Lab-min, known fail by verdict): a port reset in the middle of a
  frame marks it errored only at its end, so the resolver looks it up and learns its source
  before the buffer aborts it (the frame is counted as one drop and not forwarded); the fix (a
  reset handshake in the asynchronous FIFO, or learning held until the packet's verdict) is not
  built, and the testbench's bus check has no rule for a cut frame; not run in Edge-switch.
* ``tbl_owner_stall`` (Lab-min, known fail by verdict): while the test holds the buffer
  manager's link-read grants low to make that owner silent, Lab-min's 256-cell buffer fills and
  104 frames are refused (``DROP_BUFFER_FULL``) that the model forwards; the test passed on its
  own branch and passes in Edge-switch; whether the held grants also stall the egress cell
  path on the merged tree was not examined.
* Prefix match, internal-prefix updates: an internal prefix's insert, delete or next-hop change
  rewrites its expanded entries in place, one write each (at most 8 below the short table at
  Edge-switch, 128 in the short table and at Lab-min's stride-8 levels): every lookup sees the
  route set before or after, but the change is not built off the live path and committed by one
  pointer write as the requirements ask; push-downs and merges are single writes.
* Prefix match, memory: the worst-case bound with fixed ``2^s``-entry nodes takes 17.98 Mbit at
  Edge-switch (4.74 Mbit for the previous plans sized from a uniform model), about twice the
  packet buffer; a compressed node format with a bounded allocator is not built.
* Prefix match, timing: +130.1 ps alone at Edge-switch (``make synth UNIT=ita_lpm``), below the
  design margin of 160 ps (the request's family bit into the IPv6 sequencer's memory-operation
  register); Lab-min not synthesized with the new plans.
* ``ita_lpm_tb.edge`` runs with ``+short`` in ``make test`` (the realistic mix at the configured
  count in both families and the worst internal-prefix ranges): the full run did not end within
  2,400 CPU seconds, so at Edge-switch the clustered sets are checked by the ``PERF`` build of
  ``make perf`` only (seeds 1 to 4 passed); the full form runs in Lab-min.
* ``mac_fill`` (Edge-switch, known fail by verdict): filling 16,416 places through AXI4-Lite
  does not end within the test's limit of 600 CPU seconds; the Edge-switch fill figure comes
  from ``ita_em_fill_tb``. Passes in Lab-min.
* ``sw_driver`` (Edge-switch, known fail by verdict): no verdict within its limit of 300 CPU
  seconds. Passes in Lab-min.
* Control unit: with the deliberate test bug ``m28`` (the ACL's rule-update sequencer never
  ends) the Lab-min ``acl`` run gave no verdict for over 25 minutes: the owner tracking holds
  further accesses to a silent owner that has no abort, so the test's accesses went unanswered
  until its cycle watchdog (now 800,000 core cycles in Lab-min); not examined further. A bus
  access should end with SLVERR, not wait.
* ``cpu_write_race``: with the exact-match engine's read-after-write forwarding removed the
  top-level test still passes (almost no lookup falls between a write and the memory update);
  the exact-match unit bench checks the rule for the cycle of each deposit and catches it.
* ``ita_editor`` alone at 625 MHz fails in Lab-min (``make synth UNIT=ita_editor
  CONFIG=lab_min``): -60.5 ps, from the E1 slot's port register through its fan-out and the
  per-port received-TOS and TTL-zero selects into the step word's checksum addition (two
  attempts: -137.5 and -60.5 ps); the next step, selecting those values at E0, is not built.
  Edge-switch meets timing with +264.7 ps (packet editor chapter, "Timing").
* Queue manager alone at 625 MHz (``make synth UNIT=ita_queue_manager CONFIG=edge_switch``):
  +29.9 ps, below the design margin of 160 ps, from the dequeue's info read-address register
  (fanout 145) back into itself; the admission path (decision input into ``j_dq_occ_r``, with
  the 72:1 count selects made for both of the join's candidates beside its pick) has +81.5 ps
  (-29.2 ps before). Lab-min not timed with this change.
* Units below the design margin of 160 ps alone (``make synth UNIT=...``, Edge-switch):
  ``ita_edit_rec`` +136.8 ps (the next-hop entry input into the extra-slot count); the egress
  dispatcher (+75.4 ps) and exact match (+80.9 ps, its ``i_learn`` input path) were not timed
  again after their idle-port credit register and bucket pin registers; the parser in Lab-min
  +109.0 ps (input sideband into ``STAGE_ETH``'s extractor select; Edge-switch +181.9 ps).
* Not timed after this release's changes: the action resolver (decision FIFO with its RAM
  write register, the flow hash and the ECMP member choice in stage F), ``ita_flow_hash``,
  ``ita_lb_select``, the parser with its result queue falling through into the resolver's first
  cycle (each unit is timed alone with 30 % of the period as port delay; the path through both
  is not timed as one before placement), ``ita_ctrl`` in Edge-switch (Lab-min +201.4 ps).
  Not timed either: ``ita_async_fifo`` with the fetch on the synchronized Gray pointer (the
  compare of the synchronizer's output with the fetch pointer's Gray code drives the RAM's read
  enable) and the units that instantiate it (ingress aggregator, egress dispatcher, control
  unit).
* ``make pnr``: of this release's units only the multicast replicator has a checked layout
  (PASS at both corners, integration chapter, "Sign-off: place and route"), on the tree before
  its round-robin pick moved into a common cell; the action resolver, buffer manager and
  exact-match engine passed on the previous release's RTL; the other units have no layout.
* Lab-min size: the target of 300,000 cells after synthesis is not met (621,432 on the previous
  release's RTL, ``make synth CONFIG=lab_min``; the ternary ACL adds 95,562 cells of flop
  memories, whose shrinking the ACL chapter computes but which is not built); Lab-min was not
  synthesized as a whole in this release.
* The synthesized Lab-min netlist runs in no top-level test (``make gate`` checks it out of reset
  from X only): the testbench binds probes into unit internals that the netlist renames.
* Mutants: after the new draw over every unit, ``m14`` (no test reads ``TBL_RESULT_INDEX`` after
  a queue-table access) and ``m25`` (the CPU port's header beat taken as data too; not caught by
  ``random_unicast``, cause not analysed) survive with no new test; one row is waived
  (``m03``).
* CI's CPU budget: the coverage build of the suite took 17,190 CPU seconds in the first
  ``.ci/run`` of the merged tree (builds 4,742 with a cold compiler cache, runs 12,448), over the
  aim of about 10,000 for the whole run; this release added tests in both configurations and its
  cuts (test plan, "CI CPU budget") were measured in Lab-min only.
* Cover points (``make coverage``): the bins that the suite does not reach are listed with
  their reason in ``dv/cov/cover_exclusions.txt`` beside the crosses that cannot occur.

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
  - an ECMP member's egress port is written in its group entry beside its next hop (the next hop
    is not read a second time): software keeps the two equal;
  - not timed at 625 MHz: ``make synth UNIT=ita_flow_hash``, ``UNIT=ita_lb_select`` and the
    action resolver with the ECMP logic were not run; the member choice in front of the routed
    merge's decision multiplexer in stage F is the longest new path. ``ecmp`` and
    ``line_rate_ecmp`` pass in Edge-switch (``line_rate_64b_ecmp_drops`` 0,
    ``ecmp_share_max_error_pct`` 2.34, target 5; the ``.ci/run`` of the merged tree).
* MPLS: a swap edits the label's TTL only (fixed), but the pipe and uniform models of RFC 3443
  by a register (``EDIT_CTRL``, 0x0A40) are not built: a pop does not copy the label TTL into
  the IP header.
* Table access: a timed-out access is aborted in its owner for the buffer manager's tables
  only; the other owners (exact match, queue manager, observability, prefix match, next hop,
  replicator, scheduler, VLAN, ACL) have no ``TBL_OP_ABORT`` and keep the timed-out request,
  so their own tables wait for their late answer (a silent one blocks its own tables until a
  core reset; the other owners are not affected). Live counter and histogram rows cannot
  be written or cleared by index, the free list cannot be repaired and a stopped queue's counts
  are not writable (``tbl_write_all`` not written); the snapshot window covers the counter
  snapshot only (histogram rows through ``FAST_RDATA``).
* ``decisions.jsonl`` of ``make sim`` does not say whether the model agreed with each frame.
* Observability expectations: histogram bins are still predicted from the queue manager's
  dequeue timestamps, not from the testbench's own ingress and egress event times; watermarks
  follow the queue manager's occupancy outputs except at the held quiet point of
  ``obs_watermark`` (predicted from the scoreboard's frames there); an enqueue timestamp of a
  unicast packet is checked only to lie two or more cycles before its enqueue event
  (``ita_copy_ts_check``; exact for copies), not exactly, since the reference set may wait in
  the reference-set FIFO.
* The two AXI4-Lite masters (the environment's and the control unit bench's) and the routed set-up
  written twice (``ita_test_edit``, ``ita_test_routing``) are not folded; ``ita_env`` is split
  in two files (its counter check in ``ita_env_counters.sv``), still 685 lines.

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
* ``ita_ctrl`` was not synthesized in Edge-switch with the request tracking per owner (its
  tests pass in both configurations).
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
* ``line_rate_vlan_tag_sweep`` ran only its sample of lengths; ``make perf`` was not run as a
  whole, so its full sweeps and the 20,000-packet forms are not measured in this release.
