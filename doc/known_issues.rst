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

* ``idle_latency_routed`` (Edge-switch, known fail ``idle_latency_routed_cycles``): 72.8 core
  cycles for a routed, edited frame, limit 40 (72.1 before the ECMP member choice was
  registered): the route lookup (``LPM_LATENCY`` 31 with the worst-case level plans), the
  next-hop read and the registered ECMP member choice stand in front of the decision and start
  only at the parse result.
* ``idle_latency`` (Edge-switch) meets its limit with 39.3 core cycles at the worst port phase
  (seed 1; 41.7 without the dual-clock FIFOs' fetch on the synchronized Gray pointer, 45.6 in
  the previous release), a margin of 0.7 cycles. Levers not built: the exact-match key from the
  VLAN stage, a decision meeting an empty queue without the enqueue, the cell read overlapped
  with the scheduler's decision, the egress FIFO's RAM word offered at once.
* ``burst_accept`` (Edge-switch, known fail): 0.969 packets accepted per core cycle over the
  whole backlog, target 1: the ingress aggregator offers no bus word in about 4 % of the
  cycles; the parser never stalls.
* ``tbl_owner_stall`` (Lab-min) passes on the merged tree (seed 1), but failed on the branch
  that made every owner silent in turn: while the buffer manager was the silent owner,
  Lab-min's 256-cell buffer filled and frames were refused as buffer-full that the model
  forwards (515 frames undelivered); the merged tree also carries the environment's drain fix
  (frames still in the ingress monitors), which may explain it. Cause not confirmed.
* ``ita_lpm_tb`` (all lines, known fail ``lpm_updates_seen_mixed``): an internal prefix's
  insert, delete or next-hop change rewrites its expanded entries in place, one write each (at
  most 8 below the short table at Edge-switch, 128 in the short table and at Lab-min's stride-8
  levels), so lookups of one update see a mix of the sets before and after it (the
  testbench's check of the prefix-match chapter's "Update rule" counts 18 to 23 such updates
  in a Lab-min run, 4 in the Edge-switch run). The rule's node copy into a spare node per level, the two banks of the root
  and the short table and their commit by one pointer write are specified, not built; their
  budget exceeds the 1,024-cycle update target at Edge-switch's short-table /1 (1,338 cycles)
  and at Lab-min's stride-8 levels (about 2,040).
* Prefix match, abort: an access that has read its target entry or slot runs to its end
  after a ``TBL_OP_ABORT``; if lookups then hold a level's port in every cycle its remaining
  accesses wait and the abort is not answered until they get a slot.
* Prefix match, memory: the worst-case bound with fixed ``2^s``-entry nodes takes 17.98 Mbit at
  Edge-switch (4.74 Mbit for the previous plans sized from a uniform model), about twice the
  packet buffer; a compressed node format with a bounded allocator is not built.
* Prefix match, timing: Lab-min not synthesized with the worst-case plans (``make synth
  UNIT=ita_lpm CONFIG=lab_min``); Edge-switch alone +273.9 ps.
* ``ita_lpm_tb.edge`` runs with ``+short`` in ``make test`` (the realistic mix at the configured
  count in both families and the worst internal-prefix ranges): the full run did not end within
  2,400 CPU seconds, so at Edge-switch the clustered sets are checked by the ``PERF`` build of
  ``make perf`` only (seeds 1 to 4 passed); the full form runs in Lab-min.
* ``mac_fill`` and ``sw_driver`` in Edge-switch fill one pair of buckets and the CAM to
  ``TBL_ERR_FULL``, not the whole table of 16,416 places (too slow through AXI4-Lite at the
  Edge-switch simulation speed); the Edge-switch fill figure comes from ``ita_em_fill_tb``.
* Control unit: with the deliberate test bug ``m28`` (the ACL's rule-update sequencer never
  ends) the Lab-min ``acl`` run gave no verdict for over 25 minutes. Reading the RTL since: the
  bug keeps the ACL's clear sweep from ending, and the ACL's rule port answers every access at
  once with ``TBL_ERR_BUSY`` (SLVERR) meanwhile, so the wait was not on the table bus (the ACL
  now also aborts a timed-out access, like every owner but the prefix-match engine); the run
  was not repeated and where it waited is not known.
* ``cpu_write_race``: with the exact-match engine's read-after-write forwarding removed the
  top-level test still passes (almost no lookup falls between a write and the memory update);
  the exact-match unit bench checks the rule for the cycle of each deposit and catches it.
* ``ita_editor`` alone (``make synth UNIT=ita_editor``) with the MPLS TTL models: +12.3 ps at
  Edge-switch (+264.7 ps before this round's changes) and +23.6 ps at Lab-min (+395.7 ps with
  the E0 selects alone, -60.5 ps before them), both below the design margin of 160 ps: the E1
  slot's ``first`` bit through the step index, the word-index compares that place the label and
  IP TTL bytes and the uniform model's checksum sum (packet editor chapter, "Timing"); the step
  index is not yet formed at E0. ``ita_edit_rec`` was not timed after that change.
* MPLS TTL models: ``edit`` with the uniform-model corpus cases and the random model setting
  ran in Lab-min only; Edge-switch ``edit``, ``line_rate_edited`` and ``idle_latency_routed``
  were not run on this change. No driver call sets ``EDIT_CTRL`` (the register header has it).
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
* Not timed after this release's changes: ``ita_flow_hash`` with the resolver's ``LATENCY`` 2,
  the parser with its result queue falling through into the resolver's first cycle (each unit
  is timed alone with 30 % of the period as port delay; the path through both is not timed as
  one before placement), ``ita_ctrl`` in Edge-switch (Lab-min +201.4 ps).
  Not timed either: ``ita_async_fifo`` with the fetch on the synchronized Gray pointer and the
  units that instantiate it (ingress aggregator, egress dispatcher, control unit).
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
* Mutants: ``m14`` and ``m25`` are killed by checks added for them, each run alone; the whole
  ``make mutants`` was not run again with them (``m28`` had no result in the last whole run).
  One row is waived (``m03``).
* CI's CPU budget: the last CI run of the main branch on the check machine took 14,166 CPU
  seconds in its test stage alone (builds 1,108, runs 13,059), over the aim of about 10,000
  for the whole run. The later cuts (test plan, "CI CPU budget": the Edge-switch fills of
  ``mac_fill`` and ``sw_driver``, 900 CPU seconds of limits down to 268 measured,
  and the drain's shorter idle wait) were measured test by test; the whole ``.ci/run`` was not
  run with them, and no per-test record of the check machine's run was at hand to find the
  other large runs.
* The latency histogram's expectations (``obs_hist`` and the environment's histogram check)
  still come from the queue manager's dequeue responses (their enqueue timestamps and cycles),
  not from the testbench's own enqueue and dequeue event times: not changed in this release.
* ``ita_env::drain`` ends its wait 3,000 idle core cycles after the queues last held a cell
  (the queue manager's cell counts): a block that kept a frame outside the queues for longer
  (in the ingress FIFOs, the parser or the egress FIFOs) would have it counted as missing
  there, and the counter check would then fail the run, not the drain.
* Cover points (``make coverage``): the bins that the suite does not reach are listed with
  their reason in ``dv/cov/cover_exclusions.txt`` beside the crosses that cannot occur.

Features not built yet
----------------------

* ECMP and link aggregation (load-balancing chapter): the flow hash, its registers, the ECMP
  groups (tables, member choice with failover, rule 5e2), the link-aggregation groups
  (``TBL_LAG_GROUP``, ``TBL_LAG_BUCKET``, ``LAG_MEMBER_DISABLE``, destination ports of MAC
  entries, next hops and ECMP members that name a group, one copy per group of a flood without
  a group, station moves by group) and the top-level tests ``ecmp``, ``lag`` and
  ``line_rate_lag`` are built; not built yet:

  - one copy per LAG group of a multicast group's copies (``mcast = 1``: a group entry, an
    ``NH_GROUP`` next hop, a flood group of ``FLOOD_PORT`` mode): the replicator copies to every
    port its list names, so a list that names several member ports of one group sends a copy to
    each, and a list that names the ingress group's member ports copies back to it (prune
    removes the ingress port only); software lists one member per group;
  - a group learned on a member port keeps that member port in the MAC entry (it names the
    group); two frames of a new station that arrive on two members of its group within the
    learn latency both miss and both ask to learn, so the entry may end on either member and
    the learn counters may count a move (forwarding is the same; not tested);
  - the hash, the group and the chosen member in the trace record, and the hash in the
    decision record (it is carried in the resolver's routed path only); a LAG member has no
    counter of its own beyond its port's;
  - an ECMP member's egress port is written in its group entry beside its next hop (the next hop
    is not read a second time): software keeps the two equal;
  - ``ita_lb_select_tb`` pops each result on ``o_valid`` and does not check the four-cycle
    read latency, and it runs ``ita_lb_select`` with ``MEMBER_DISABLE`` set only: the
    resolver's build without the disable multiplexer is run by the top-level ``ecmp`` tests
    alone;
  - not run in Edge-switch: ``line_rate_lag`` (the ``make perf`` figure
    ``lag_share_max_error_pct`` has no Edge-switch value yet) and ``line_rate_ecmp`` after the
    ECMP member choice was registered; ``lag`` and ``ecmp`` ran there (seeds 1 and 2).
* Table access: every owner aborts a timed-out access (the prefix-match engine's limit is
  above). ``tbl_owner_stall`` makes an owner of each
  kind silent but not the prefix-match engine (its abort is checked by ``ita_lpm_tb`` only),
  the scheduler and the ACL rule port, which have no wait to hold (the
  scheduler answers in two cycles, an ACL rule access in at most six), nor an exact-match
  insert in its breadth-first search, whose abort (the entry not written after the search)
  no test reaches. Live counter and histogram rows cannot be written or cleared by index, the
  free list cannot be repaired and a stopped queue's counts are not writable
  (``tbl_write_all`` not written); the snapshot window covers the counter snapshot only
  (histogram rows through ``FAST_RDATA``).
* Timing of the abort: the table ports changed for it (``ita_em_ctrl``, ``ita_em_op_in``,
  ``ita_queue_tbl``, ``ita_stats_counters``, ``ita_obs_tbl_port``, ``ita_res_table2``,
  ``ita_lb_select``, ``ita_rep_tables``, ``ita_sched_tbl``, ``ita_acl``, ``ita_acl_update``)
  were not timed alone at 625 MHz; each adds a decode of the bus request (table and op) and,
  where a slot is granted, the grant (from the port's forwarding-read valid) into the enable
  of its request register, and the exact-match engine a two-input response multiplexer after
  registers.
* ``decisions.jsonl`` of ``make sim``: ``"model_agrees"`` of a frame the block did not decide on
  is ``true`` only where the model drops it at ingress too; a frame the block lost to an
  ingress overflow that the model forwards reads ``false`` (the run fails on it as well). The
  new read-back check of the field was not seen failing first (no run of the writer without
  it).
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
  with TTL 0 (routed frames with TTL 0 or 1 are trapped by the resolver); under the uniform
  MPLS TTL model (``EDIT_CTRL``) a popped label with TTL 0 or 1 gives the IP header or the next
  label TTL 0 (the resolver checks the IP TTL, not the label's).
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
* A frame cut by a port reset while the ingress aggregator reads it (ingress aggregator
  chapter, "Reset"): its learn is held and dropped, and the buffer manager aborts it, but its
  lookup still sets the source entry's hit bit, its ACL rule hit is counted, and a capture or a
  trace may record it (action resolver chapter, "Learning"); no test checks these.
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

* ``vlan_bridging``'s and ``acl``'s expected frames come from the SystemVerilog model; the
  ``edit`` test replays 34 corpus cases of the VLAN table's tagging (rule 2b) and the DSCP
  rewrite (rule 7) through the switch against scapy's frames (one ACL rule per ingress port,
  VIDs 2 to 15 so that Lab-min's table holds them), but the corpus's other 56 VLAN-table and
  135 DSCP cases (VIDs up to 4,094, TTL 0 and 1, the checksum corners) are checked against
  the model only. The VLAN table has no retag (a VID translation is not one of its rules). The
  ACL model and tests were written by the ACL stage's designer, the DSCP rewrite's too.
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
* Not run in Edge-switch after this change (the shared machine's Edge-switch build queue did
  not reach it): ``port_reset_midframe`` (added to Edge-switch; passes in Lab-min),
  ``sched_corner`` with the refill period of 9 (passed in Edge-switch with 8) and ``edit``
  with the VLAN-table and DSCP replay cases (Lab-min seeds 1 and 2 pass). The learn hold
  (``ita_res_learn_hold``) was not timed: ``make synth UNIT=ita_action_resolver`` was not run
  after it (the synthesis queue of the shared machine did not reach it); its new logic is a
  32-entry FIFO of 13-bit flops and a hold register, and the learn output register's input
  is now a 2:1 select gated by the FIFO head's cut bit, a register.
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
