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

* ``idle_latency`` (Edge-switch, known fail ``idle_latency_cycles``): 45.6 core cycles from the
  last ingress word to the first egress word on an idle switch, limit 40: the packet editor's
  three stages, the resolver's decision register, the queue manager's three-cycle join and
  dequeue and the buffer's three-cycle cell read are each in the path; the latency levers of
  the architecture chapter are not built.
* ``idle_latency_routed`` (Edge-switch, known fail ``idle_latency_routed_cycles``): 76.0 core
  cycles for a routed, edited frame, limit 40 (66.4 with the 9-level IPv6 trie of the previous
  level plans): the route lookup (``LPM_LATENCY`` 31) is in front
  of the decision and does not start before the parse result.
* ``burst_accept`` (Edge-switch, known fail): 0.961 packets accepted per core cycle over the
  whole backlog, target 1: the ingress aggregator offers no bus word in about 4 % of the
  cycles; the parser never stalls.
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
* ``ita_lpm_tb.edge`` (Edge-switch unit run): not seen to its verdict with the worst-case level
  plans. With the IPv4 refill and 2,048 pair chains it was stopped by its 2,400 CPU-second
  limit; the shortened run (those two for IPv6 only) was not finished. The Edge-switch ``PERF``
  runs of the same testbench (seeds 1 to 4) passed, with every lookup, timeout and free-node
  check.
* Prefix-match timing (``make synth UNIT=ita_lpm``): with the worst-case level plans +130.1 ps
  alone at Edge-switch, below the design margin of 160 ps (the request's family bit through the
  level-0 grant into the IPv6 sequencer's memory-operation register), 985,652 um2 with 2,299
  macros; Lab-min not synthesized with the new plans.
* Prefix-match latency: ``LPM_LATENCY`` is 31 core cycles at Edge-switch (14 IPv6 levels of
  stride 4; 21 with the previous plan's 9 levels), which lengthens the routed idle latency
  (``idle_latency_routed``) from 66.4 to 76.0 cycles.
* ``mcast_full_groups`` (Edge-switch, in ``make perf`` only, figure
  ``mcast_full_groups_short_packets``): 9 of 1,024 packets, one to each group at full
  membership, made fewer than nine copies (seed 1), with the counters equal to the model's;
  cause not found. Not in ``make test``: its one run took 4,319 s on the loaded machine.
* ``aging`` (Edge-switch, known fail by verdict): a station that keeps sending, in a bucket pair
  that spills into the CAM, is aged (``AGE_DELETED`` 22 for 21 silent stations); cause not
  found. Passes in Lab-min.
* ``mcast_exhaustion`` (both configurations, known fail by verdict): no frame hits buffer
  exhaustion in its middle, so the test's corners are not reached: in Edge-switch admission
  refuses copies before the buffer runs out (the test has no Edge-switch set-up); in Lab-min it
  passed on the units' branches and fails since their merge (cause not found).
* ``mac_fill`` (Edge-switch, known fail by verdict): filling 16,416 places through AXI4-Lite
  does not end within the test's limit of 600 CPU seconds; the Edge-switch fill figure comes
  from ``ita_em_fill_tb``. Passes in Lab-min.
* ``sw_driver`` (Edge-switch, known fail by verdict): no verdict after 1,302 CPU seconds; it
  runs with a limit of 300 s. Passes in Lab-min.
* ``cpu_write_race``: with the read-after-write forwarding of the exact-match engine removed
  (and its assertions) the test still passes, because almost no lookup falls between a write
  and the memory update after it; the exact-match unit bench accepts the old or the new entry
  until the response.
* Queue manager alone at 625 MHz (``make synth UNIT=ita_queue_manager CONFIG=edge_switch``):
  -29.2 ps, from the join's pick into the admission's 72:1 count selects (two attempts: -83.6
  and -29.2 ps); registering the pick costs a cycle per frame, not done.
* Units alone below the design margin of 160 ps (``make synth UNIT=...``, Edge-switch): parser
  +73.4 ps (MPLS label decodes share a cycle), ``ita_edit_rec`` +134.1 ps (VLAN entry into the
  extra-slot flag), egress dispatcher +75.4 ps (the FIFO pointers into the port round robin;
  Lab-min +158.4 ps), exact match +80.9 ps (its bucket macros' pins come through a
  multiplexer, not registers); placement took about 145 ps of exact match's slack in Lab-min.
* ``make pnr``: no unit of this release's RTL has a checked layout. The replicator with the
  project's power grid routed to 0 DRC with -6.0 ps hold at BC (first attempt, hold margin 0);
  its second attempt, with a 25 ps hold margin, was stopped by the out-of-memory killer on the
  shared machine during detailed routing. The action resolver, buffer manager and exact-match
  engine passed on the previous release's RTL (integration chapter).
* Lab-min size: the target of 300,000 cells after synthesis is not met (621,432 on the previous
  release's RTL, ``make synth CONFIG=lab_min``; the ternary ACL adds 95,562 cells of flop
  memories in Lab-min, the parser lost about 19,500); not synthesized as a whole in this release.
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
* CI's CPU budget: the suite alone took 11,517 CPU seconds in the coverage build (builds 1,619,
  runs 9,897), over the aim of about 10,000 for the whole run; the Edge-switch observability
  tests are the longest runs (``obs_hist`` 838 s).

Features not built yet
----------------------

* ECMP and link-aggregation hashing (next release): not started.
* A port reset in the middle of a frame still marks the frame errored only at its end, so the
  resolver looks it up and learns from it (``port_reset_midframe`` not written): the fix needs a
  reset handshake in the asynchronous FIFO or learning held until the stored packet's verdict.
* MPLS: a swap edits the label's TTL only (fixed), but the pipe and uniform models of RFC 3443
  by a register (``EDIT_CTRL``, 0x0A40) are not built: a pop does not copy the label TTL into
  the IP header.
* DWRR: the sporadic high-weight queue is checked against the DRR definition in
  ``ita_sched_tb`` only; the top-level ``dwrr_sporadic`` is not written.
* 802.1Q bridging: the scapy corpus has no VLAN-table tagging cases.
* Ternary ACL: the DSCP rewrite (the profile stores it, the editor has no DSCP edit) and the
  ACL result in the trace record.
* Table access: accesses to different owners are not independent, a timed-out access is not
  aborted in its owner (``tbl_owner_stall`` not written); live counter and histogram rows cannot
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

* ``vlan_bridging``'s expected frames come from the SystemVerilog model, not from scapy; the ACL
  model and tests were written by the ACL stage's designer.
* ``ita_ctrl_tb`` does not cover the fast table path, the snapshot window or accesses in
  flight (the top-level tests do); fast-path reads of tables other than the counters and the
  ACL driver calls are run by no test; ``PARSE_CTRL`` has no driver call.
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
