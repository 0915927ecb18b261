Known issues
============

One list of the failing tests, missed targets, features not yet built and weaknesses found by
tests, probes or reasoning: a line and a reason each. A line of ``dv/tests.list`` marked
``known-fail`` names the one miss it tolerates (a figure, or the whole verdict); any other
failure of that test fails ``make test``, and so does its passing. Measurements and their
history are in the unit chapters and the test plan.

Missed targets and failing tests
--------------------------------

* ``idle_latency`` (Edge-switch, known fail ``idle_latency_<N>b_cycles`` from 65 bytes and
  ``idle_latency_cycles``): 39.2 core cycles at 60 and 64 bytes, 43.3 to 44.9 from 65 to 640
  bytes, 51.3 at 1024 and 59.3 at 1518 (limit 40): a frame of two or more core words has its
  parse result one cycle later and waits in the egress dispatcher for its second FIFO entry
  (``ita_egress_port_tx``'s start threshold of two words; ``ita_egress_reader`` reads the
  second cell 5 cycles after the first, its address coming with the first cell's read
  response); from 10 words the queue manager's join waits for the buffer manager's stored
  record, 4 cycles after the last core-bus word, which the ingress aggregator sends only after
  the frame's last beat: one cycle per 64 bytes.
* ``idle_latency_routed`` (Edge-switch, known fail at every size): 70.5 core cycles at 60 and
  64 bytes, 74.4 to 75.3 from 65 to 1518 bytes (limit 40): the routed decision leaves the
  action resolver's routed path ``LPM_LATENCY`` (31) cycles after the bridged exit (the
  prefix-match lookup), on top of the bridged two-word step; the early start from the parser
  is not built.
* ``burst_accept`` (Edge-switch, known fail): 0.968 packets per core cycle over the whole
  backlog (0.960 before the stream clocks kept their phases after a stop), target 1: the
  ingress aggregator offers no bus word in about 3 % of the cycles.
* The queue manager's ``o_refset`` (a unicast pair's reference set) leaves through J's
  admission rule at 930.2 ps in Edge-switch (869.6 ps in Lab-min, ``make synth
  UNIT=ita_queue_manager``); with the buffer manager's depth from ``i_refset`` the sum is
  1,223.0 ps in Lab-min; the Edge-switch depth is not measured, so that sum is not checked.
* Prefix match: an access that has read its target runs to its end after ``TBL_OP_ABORT``, and
  waits for a free level port if lookups take every cycle.
* Prefix match: 17.98 Mbit of node memory at Edge-switch for the worst-case bound with fixed
  ``2^s``-entry nodes (about twice the packet buffer); a compressed node format is not built.
* ``ita_lpm_tb.edge`` runs ``+short`` in ``make test`` (the full form exceeds 2,400 CPU
  seconds); the clustered sets at Edge-switch run in ``make perf``'s ``PERF`` build only.
* Timing alone at 625 MHz (``make synth UNIT=...``): no unit is below the design margin of
  160 ps before placement; the action resolver is +199.0 / +230.6 ps (Edge-switch / Lab-min,
  with the load-balancing trace tap; +195.9 / +212.7 ps on the tree before it), the counter
  engine's margin (+276.5 ps) is its table write's cycle decision. Timed after this release's changes (``make synth UNIT=<module>``,
  Edge-switch / Lab-min): ``ita_queue_manager`` with the admission's AND-OR pick and the count
  write +189.8 / +208.0 ps, after the reference-set offer stopped waiting for a copy's admission
  and the pair's trap became a third admission candidate (before them +122.3 / +165.6 ps, from
  the J registers to ``o_refset_valid``); its A-stage paths move by tens of picoseconds between
  netlists of one RTL (the synthesis chains nine to eleven buffers on the pair's queue index);
  ``ita_observe`` whole with the table writes +258.3 / +251.4 ps; the ingress aggregator +278.5
  / +338.0 ps (with the dual-clock FIFO's fetch). Placement took about 145 ps of exact match's slack in the
  previous release: the units under +160 ps are at risk after placement.
* ``make pnr``: of this release's units the multicast replicator, the control unit, the action
  resolver and the ternary ACL have a checked layout (integration chapter, "Sign-off: place and
  route"): the action resolver on its RTL before the load-balancing trace tap (the resolver's
  routed path and ``ita_lag_select`` changed since; not laid out again) with hold checked at its
  ports (WC +91.1 / +48.7 ps, BC +587.5 / +26.9 ps setup / hold, after a first attempt that
  stopped in global routing with congestion, ``GRT-0116``, from about 25,000 hold buffers that the
  SDC's interface delays against the ideal clock edge asked for), the ternary ACL and the control
  unit likewise, on their final RTL (WC +254.9 / +39.0 ps and +110.4 / +56.5 ps, BC +749.6 / +20.1
  ps and +634.6 / +24.9 ps). The modules that carry this release's repairs of the egress streams,
  the AXI4-Lite checks and the ingress drop bytes and inject port (``ita_egress_port_tx`` in both
  variants, ``ita_ingress_port`` in both, ``ita_ctrl_axil_slave``) pass alone on the final RTL
  with hold checked at their ports, timed at the core period, and so does the packet editor (WC
  +39.3 ps setup after routing, a thin margin). The ingress aggregator whole on the final RTL
  (59,203 cells, ``PNR_UTILIZATION=30``) routes with 0 DRC violations but fails: WC setup -130.4
  ps on input paths only (the streams' ``tkeep`` and one ``tvalid``, which the unit SDC times
  against the core clock, and the core reset input), BC hold -8.7 ps on one register-to-macro path
  (integration chapter, "Sign-off: place and route"). The egress dispatcher with the packet editor
  (90,340 cells in Lab-min) and exact match have no layout on the final RTL (not attempted: about
  60,000 cells take 18 to 24 GB, past what this machine holds beside the other work); the buffer
  manager's layout on this release's RTL stopped in detailed routing with 9,532 violations left
  (not finished); the buffer manager and exact match passed on the previous release's RTL; the
  other units have no layout.
* Lab-min size: the target of 300,000 cells after synthesis is not met
  (``make synth CONFIG=lab_min`` of the final tree: 808,601 cells; integration chapter, "Sign-off:
  synthesis"; 621,432 in the previous release; the ternary ACL, 94,561 cells with chunk
  memories, is 46,473 with the direct compare, ``make synth UNIT=ita_acl CONFIG=lab_min``, about
  12,300 of them the rule registers' write-enable selects: the design has no clock gate yet).
* Edge-switch timing margin: ``make synth CONFIG=edge_switch`` meets 625 MHz before placement
  with +143.5 ps, below the design margin of 160 ps (the parser: stage 6's slot register through
  stage 7 into stage 8); 1,882,996 cells (1,404,367 in the previous release); run on the tree of
  commit 9b75e46, before the dual-clock FIFO's send flag and this release's later timing changes.
* Not timed alone after their last change (``make synth UNIT=...`` not run): the scheduler
  table's response index (``ita_sched_tbl``), the dual-clock FIFO's send flag
  (``ita_async_fifo``) and the fast path's word 0 (``ita_ctrl_fast_regs``); they are covered
  only by the whole Lab-min synthesis of the final tree (no negative slack) and, for the last,
  the control unit's layout; the tracer was timed alone in Lab-min only.
* Sign-off runs and the final tree: ``make synth CONFIG=lab_min`` of the final tree (808,601
  cells, no negative slack; its worst core-clock path +151.6 ps inside the queue manager, below
  the design margin of 160 ps) and ``make gate`` on its netlist (the reset check and the
  top-level test: PASS) ran on the final tree; ``make synth CONFIG=edge_switch`` ran on the tree
  of commit 9b75e46 only, before this release's last changes.
* CI's CPU budget: ``.ci/run`` of the final tree took 11,471 CPU seconds on a quiet machine
  with eight cores (integration chapter, "Continuous integration"), 14.7 % above the aim of
  about 10,000; an earlier run of the same RTL and tests on this machine took 10,556, and 9,504
  on the machine of the previous measurement. No test was shortened to meet it. On a loaded
  machine the same work takes more CPU time (20,554 for an earlier tree of this release beside
  a layout); not measured on two cores.
* ``tbl_owner_stall`` (Lab-min) offers half of line rate to known stations: its former load
  exceeded what four backlogged egress ports send, so its pass rested on the run's length (test
  plan, "Verification closure"); no fault was planted for a stall of the frees during an
  owner's silence.
* Cover points: bins the suite does not reach are listed with their reason in
  ``dv/cov/cover_exclusions.txt``.
* The same-type header collision is made by construction at the top level by ``collision_bp``
  (Edge-switch): the first and second MPLS stages, the IP and the TCP/UDP stage, each with and
  without a paused egress port. The extension-header stages are reached by no test; the
  Ethernet and VLAN stages cannot collide (one offset in every packet), nor can any stage in
  Lab-min's 128-bit word.

Features not built yet
----------------------

* Link aggregation: one copy per group of a multicast list's copies (the replicator copies to
  every port its list names; software lists one member per group).
* Link aggregation: a station learned on a member port keeps that port in its MAC entry (it
  names the group); two first frames on two members may count a move (not tested).
* ECMP and link aggregation: no counter per group member beyond the port's; an ECMP member's egress port is
  written in its group entry beside its next hop, and software keeps the two equal.
* Packet trace of load balancing: a flood's one copy per LAG group is not recorded (the
  record's LAG fields describe a unicast destination only); the tracer was timed alone in
  Lab-min only.
* Table access: ``tbl_write_all`` writes every writable table through the control unit and
  reads it back with no traffic only (the first, last and three random indices of each range;
  an index decode that drops an address bit is seen only where two picked indices differ in
  that bit alone); the free-list return and a stopped queue's count write are tested by
  ``ita_bufq_tb`` and ``table_repair``, live counter rows, histogram bins and watermarks under
  traffic by ``counter_write``; a free-list return refuses only a cell that is free, so one
  that a stored packet owns is accepted (software returns only cells it knows are leaked); no
  test returns a cell in the cycle of the walker's push of it (a return racing the allocator's
  pop is tested: ``ita_bufq_tb``, phase "return and pop"), or writes a queue's counts with an
  enqueue to it in flight; the snapshot window covers the counter snapshot only.
* A core reset under traffic ends each frame in flight on an egress stream short (the whole
  beats sent, then eight zero bytes with ``tlast``): the MAC-client egress has no error bit, so
  the MAC sends it with a good FCS and the next hop receives a valid, truncated frame.
* CPU inject port after a reset released inside a frame: a cycle with ``tvalid`` low ends the
  discard of that frame's rest, as on the MAC ports; ``tvalid`` may be low inside an inject
  frame, so the beat after such a gap is taken for an inject header and the rest of the frame
  may be injected under it (ingress aggregator chapter, "Limits"; found by reading the RTL against
  the interfaces chapter, not tested).
* Router MACs are per port only; there is no per-VLAN router MAC (not specified).
* A next-hop entry has no mirror action (its 128 bits hold forwarding and editing fields).
* One mirror destination, ingress mirroring only; dropped or trapped frames are never mirrored.
* Next-hop entry 0 never edits (edit index 0 means "no edit"): software keeps it as a drop.
* DWRR deficits and shaper tokens are charged with the stored length, not the edited one.
* The editor drops nothing: a swapped label or an edited copy with TTL 0 or 1 leaves with TTL
  0, and under the uniform MPLS TTL model a popped label's TTL 0 or 1 gives TTL 0.
* Exact match: accesses, learns and age steps take idle lookup slots only (line rate leaves at
  least half of them); an insert whose search finds no path probes all 170 nodes (about 450
  cycles), and learns queued behind it may be lost (counted).
* Aging visits every index, one probe per entry (about 132,000 core cycles in Edge-switch).
* Exact match, Lab-min: fill at the first failed insert as low as 91.2 % over 40 seeds.
* Admission: at the reset values a copy can be refused with ``DROP_COPY_ADMISSION`` while a
  descriptor is left, when one port holds every descriptor and its discharge is seen one cycle
  late (twice in ``mcast_desc_exhaustion``, Lab-min, seed 1): the rule admits slightly less,
  never more.
* Admission's alpha and minimum are per queue index within a port (64 registers, 72 queues),
  and it sees a dequeue's discharge one cycle late (it admits slightly less, never more).
* Statistics: a frame that a port reset drops in the port's egress path is counted as
  transmitted (the TX event marks the end of its reads in the editor), not under a drop
  reason; ``egress_port_reset_tail`` checks that count.
* Statistics: a live counter summed from two banks may be read in different cycles; the
  snapshot is exact.
* Header parser: a word carrying the same header type for two packets is never held; every
  stage has an extractor per packet instead (header parser chapter, "Shared words"), a
  deliberate difference from the requirements for the integrator's decision.
* Header parser: ``payload_offset`` saturates at 255 (an IPv6 extension chain over about 180
  bytes); in Lab-min the 715-bit result record passes every stage register.
* ``ita_reset_sync``'s assertions assume no input pulse shorter than a clock period starts at an
  edge.
* Lab-min (computed, no target): four ports at 25G need more than one egress read-port slot
  per cycle at every length (1.136 at 64 bytes, 1.348 at 65: one extra slot per frame, the
  look-ahead flush); three need at most one except at 65 bytes (1.011); not measured.
* Edge-switch with the CPU trap stream saturated: a MAC port gets 0.111 reads per cycle against
  0.1124 for 65-byte frames (up to 1.2 % below line rate until the CPU backlog drains).
* Observability: of two copies to one port the tracer records the first to reach the editor; a
  trace of the capture-trigger frame records no lookup stage; a snapshot's histogram bins can be
  one dequeue short of its counters; the capture records the resolver's decision, not later
  drops; the histogram's age tracker assumes enqueue within 2^21 cycles (not asserted).
* 802.1Q: a priority-tagged frame (VID 0) is classified into VLAN 0, not the port's default.
* Ternary ACL: 16 action profiles for all rules; in Edge-switch a rule update takes lookup-free
  cycles only (768 per rule, ``TBL_ERR_BUSY`` meanwhile; Lab-min's direct compare updates in 2
  or 3 cycles); hit counters cannot be cleared; the range checkers have no driver call (plain register
  writes).
* The queue manager's info memory holds 71-bit entries (the DSCP rewrite): 144
  ``fakeregfile_128x64`` in Edge-switch instead of 128; its 128:1 read select is not registered.
* Which copies admission refuses is not predicted by the top-level model (accounted as
  timing-dependent); each refusal is judged against the rule (``ita_adm_check``), and
  ``mcast_paused_port`` predicts its copies exactly.
* The register reference and the register test's table are written by ``sw/ita_reg_gen.py``
  through the systemrdl-compiler API (PeakRDL has no reStructuredText or SystemVerilog-table
  exporter on PyPI); the snapshot window's base and size are written in ``sw/ita_driver.h``.
* ``ita_lpm_update`` has about 650 lines of logic (226 of them port connections), past the
  coding standard's 600; the next cut is the memory-operation next state.
* Repeats not folded: ``tbl_write_all``'s per-table write and check loops, the tracer's stage
  guards (``ita_obs_tracer``), the control bench's owner stand-in answers and its pipelined
  master's channels (``duplicates --change`` over the last changes: 59 pairs, 56 of them by
  shape alone), the case-file writer of ``gen_acl_cases.py`` beside ``gen_vlan_cases.py``,
  the table-request capture of ``ita_res_table2`` and ``ita_rep_tables``,
  the release job counter beside ``ita_credit_counter``, the descriptor and cell admission
  counters, the ACL's match and update key handling, two AXI4-Lite masters in dv/, the routed
  set-up of ``ita_test_edit`` and ``ita_test_routing``, and (``duplicates --change`` over this
  release) the unit benches' reset and clock preambles (``ita_lag_select_tb``,
  ``ita_flow_hash_tb``, ``ita_lb_select_tb``), the set-up of ``ita_test_lag`` beside
  ``ita_test_ecmp``, the table-request capture of ``ita_lag_select`` beside
  ``ita_res_table2``, the two batch loops of ``ita_test_edit``, and the known-stations traffic
  set-up of ``ita_test_ingress_overflow`` beside ``ita_test_burst_accept`` and
  ``ita_test_multicast``, ``ita_test_obs_trace``'s own ``station_on`` beside ``ita_env``'s;
  ``ita_env`` is 764 lines.

Verification gaps
-----------------

* Observability expectations: histogram bins come from the queue manager's dequeue timestamps,
  not the testbench's own event times; watermarks follow the queue manager's occupancy outputs
  except at ``obs_watermark``'s quiet point; a unicast enqueue timestamp is checked only to lie
  two or more cycles before its enqueue event.
* ``acl``'s expected frames come from the model; ``vlan_bridging``'s first phase (50 scapy
  cases) checks VLAN-table tagging through the switch against scapy, and the ``edit`` test's 34
  replay cases check VLAN-table tagging and DSCP rewrites; ``vlan_bridging``'s other phases
  expect the model's frames. The ACL and DSCP model and tests
  were written by the stage's designer.
* ``ita_ctrl_tb``'s latency bound for the fast path is the control unit chapter's "about"
  figures with a margin, not a requirement's figure, and its new phases have no core reset; ``acl_driver`` runs the driver's ACL calls in one seed, with no rule write under traffic and
  the range checkers at reset; ``ita_acl_tb`` drives the hit commits itself (the resolver's
  commit is checked at the top level); ``ita_lb_select_tb`` checks only
  the build with the member-disable multiplexer (ECMP's build without it runs in ``ecmp``);
  ``tbl_owner_stall`` does not silence the prefix-match engine (``ita_lpm_tb`` checks its
  abort) nor reach an exact-match insert aborted in its search; the ``decisions.jsonl``
  agreement check was not seen failing first.
* Egress port reset: ``egress_port_reset_tail`` (both configurations) resets port 3 alone 16
  times under VLAN-untag traffic with tail entries; which frames dequeued inside a reset's
  window are lost is not predicted (only those outside it must leave whole), and no test puts
  a growing frame's extra slot (the end step) under a port reset.
* Admission at the top level: the model does not predict which frames admission refuses
  (accounted as timing-dependent); ``ita_adm_check`` judges every outcome against the admission
  chapter's rule with its slack (discharges before A, ``F`` from the three cycles before A),
  judges none within eight cycles of a register change, and takes the discharges from the queue
  manager's D1 stage (a wrong discharge size is found only by the leak check); its planted-fault
  runs were made before the queue manager's two-candidate admission.
* ``lag``'s live failover: the model has no second flood mask for the window in which a member
  is disabled, so the test drops unknown destinations (miss policy) in that window.
* ``trace_under_load`` in Lab-min holds its traced frame while 4,400 frames to other ports
  pass (its 256 cells cannot queue 4,096 frames in one queue); in Edge-switch the traced frame
  is queued behind 4,300 frames in its own paused queue.
* ``counter_write`` cannot see a write that loses its own cycle's increment (the write's cycle
  is known only within its access window; ``ita_stats_tb`` catches it); no test aborts a
  counter or bin write; no bin write under traffic met a dequeue in its cycle at the top level.
* The module splits of ``ita_editor`` (``ita_edit_out``) and ``ita_lpm_update``
  (``ita_lpm_update_seq``) were proven equivalent by Yosys' ``equiv_induct`` for Lab-min (the
  editor) and Lab-min IPv4 and Edge-switch IPv6 (the sequencer) only; the Edge-switch editor's
  proof did not finish. ``make synth UNIT=ita_editor`` after the split: Lab-min +287.4 ps
  (+309.5 before, the worst path inside the unchanged ``ita_edit_inplace``), Edge-switch
  +180.8 ps.
* Copy descriptors: exhaustion with the egress running (``mcast_desc_exhaustion``, both
  configurations) is judged outcome by outcome by ``ita_adm_check`` with its release slack, not
  predicted; ``ita_bufq_chain_tb`` predicts exhaustion only with the egress held.
* ``flush_deep_queue`` flushes three rounds of 670 frames of 1,500 bytes: the 1 MiB buffer
  holds at most 682, so 2,000 in one queue cannot be.
* ``make perf`` was not run as a whole in this release (its full sweeps and 20,000-packet
  forms; of them the full forms of the two VLAN figures were run: 0 drops of 20,000 and 0 over
  282,000); ``mac_fill`` and ``sw_driver`` fill one bucket pair and the CAM in Edge-switch (the
  fill figure comes from ``ita_em_fill_tb``).
* Mutants: 29 of 30 killed in the last ``.ci/run`` (``m14`` and ``m25`` by checks added for
  them), one waived (``m03``, test plan); no eqy or mcy proof of the waived row.
