Integration
===========

Deliverables
------------

* ``rtl/ita.f``: the file list of the whole block, paths relative to the repository root
  (``verilator -f rtl/ita.f`` from the root). Each unit folder has its own ``.f`` list.
* Top module ``ita_switch_top`` with parameter ``CONFIG``: ``ita_pkg::ITA_CONFIG_EDGE_SWITCH``
  (default) or ``ita_pkg::ITA_CONFIG_LAB_MIN``. Port list: :doc:`interfaces`, "Top level".
* ``syn/ita_switch_top.sdc``: clocks, interface delays and the clock-crossing exceptions, each
  with its reason.
* ``sw/``: the register header generated from the SystemRDL description and a small C driver.

Clocks and resets
-----------------

Four kinds of clock: the core clock (625 MHz), one clock per MAC port (390.625 MHz, one per port;
the ports need not be related), the CPU stream clock (at most 390.625 MHz, the frequency the SDC
times it at: the trap stream's two-word start needs at least 12.8 core cycles to send a word,
:doc:`units/egress_dispatcher`, "FIFO sizing and the start threshold") and the control clock (200
MHz). Each reset input is active low, may assert asynchronously, and is synchronized inside the
block in its own domain. Hold every reset for at least four cycles of its slowest clock after that
clock runs. Any reset order works; while the core is in reset, register accesses answer SLVERR at
once, read data zero. A core reset loses the frames stored in the block, and cuts each frame in
flight on an egress stream (every MAC port and the CPU trap stream): a beat on offer stays until it
is taken, then the frame ends at once with one closing beat of eight zero bytes with ``tlast`` (the
cut frame is the beats sent before the reset and those eight bytes; a trap header still gives the
whole frame's ``frame_len``). The MAC-client egress has no error bit, so the MAC sends a cut frame
with a good FCS; every frame after the reset leaves whole (:doc:`units/egress_dispatcher`, "Core
reset under traffic"). A port reset restarts the port's streams.

Memories
--------

All memories are behind ``ita_ram_1p`` and ``ita_ram_1r1w``. Simulation uses behavioural
models. With the define ``ITA_USE_ASAP7_MACROS`` (set by the synthesis flow) every array over
4,096 bits is built from the ASAP7 platform's ``fakeram7_*``/``fakeram_*`` (one-port) and
``fakeregfile_*`` (1R1W) macros; ``syn/macros.mk`` lists their LEF and Liberty files for
``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``.

Clock-domain crossings
----------------------

Every crossing is inside ``ita_async_fifo`` (Gray-coded pointers) or ``ita_sync_2ff``; the
synchronizer registers are named ``sync_meta_r`` and ``sync_out_r``. The SDC constrains every
path between two clocks to the smaller of their periods, on the data path alone (clock latency
ignored), and does not check hold between them.

Bring-up
--------

After reset every port is enabled with default VLAN 1, learning off, and the destination-miss
policy is trap to the CPU. The tables clear themselves after reset: wait for ``L3_STATUS``
(route and next-hop tables, all three bits), ``MCAST_STATUS.ready`` (group and list tables) and
``ACL_STATUS.ready`` (ACL rules) before the first access to those tables. Install forwarding
entries with the indirect table access (``TBL_MAC``, ``INSERT``), then send traffic. Counters
are read through ``TBL_COUNTER`` or, for a consistent set, after ``SNAP_CTRL.go`` through
``TBL_SNAPSHOT``.

Tools
-----

The make targets call the standard tools, found on ``PATH`` (``.ci/run`` checks them first):
Verilator 5 (``/usr/local/bin/verilator``, ``--binary --timing --assert``), slang, Yosys with
the ``read_slang`` front end, SymbiYosys with Yices, Verible (``verible-verilog-format``),
GCC for the software check, and Python 3 with ``venv``; ``.ci/run`` installs scapy 2.8.0,
the PeakRDL packages named in ``sw/Makefile`` and Sphinx (``SPHINX_PKGS`` of the Makefile,
for ``make doc``, which ``make lint`` runs) into ``.venv``. ``make synth`` and ``make pnr``
also need the OpenROAD flow with its ASAP7 platform (``FLOW_HOME``, default ``/opt/orfs/flow``).
GTKWave (``gtkwave``, ``fst2vcd``) reads the waveforms of ``WAVES=1`` (Simulation runs).

Continuous integration
----------------------

``.ci/run`` runs on a clean clone with an empty ``HOME`` and no standard input: it checks the
tools, installs ``python3-venv`` and ``ccache`` from Debian when missing (``apt-get update``
first), makes ``.venv`` with scapy, the PeakRDL packages and Sphinx, and runs six stages. The suite
runs once, built with line and branch coverage (``make coverage``, which runs every line of
``dv/tests.list`` with the verdicts of ``make test`` and then checks the coverage): it is the
test stage and the coverage stage. ``make mutants`` follows it on every core; ``make lint``,
``make elab`` and ``make formal`` run one after another beside them. It prints each stage's
wall-clock time and CPU seconds (the stage's make and every process it waited for) and their
sum; the aim is half an hour on eight cores and about 10,000 CPU seconds in all, so that a
two-core machine stays within the 120-minute limit. ``CI_MAKE_TARGETS`` selects other stages
(``test`` runs the suite without coverage). A ``known-fail`` line of ``dv/tests.list``
tolerates only the miss it names (a figure and its value or bound, or the whole verdict);
any other failure of that test, and its passing, fail the suite (the comment at the top of
``dv/tests.list``).

Measured on this release's final tree (``.ci/run`` on a clean clone of commit 412f403, an empty
``HOME``, no standard input, ``JOBS=8``, the compiler cache cold, on a machine with no other test
run or layout): exit 0 in 1,771 s; the suite in the coverage build, 519 runs of 118 builds, 516
passing and 3 listed known fails (``burst_accept``, ``idle_latency``, ``idle_latency_routed``);
RTL coverage 98.7 % of lines and 98.6 % of branches; 42 of 310 cover bins not hit, all excluded
with a reason; mutants 29 of 30 killed and one waived (254 s); lint (with ``make doc``), elab
and formal (14 proofs) passing beside them; CPU seconds 17 set-up, 10,024 suite (builds 3,573,
runs 6,399), 1,079 mutants, 162 lint, 181 elab, 8 formal: 11,471 in all, 14.7 % above the aim of
about 10,000 (on two cores about 96 minutes at these rates). An earlier run on the same machine,
of commit d9614c6 (the same RTL, tests and scripts; documents changed since), took 1,606 s and
10,556 CPU seconds (suite 9,257: builds 3,213, runs 5,997; mutants 963), and the same RTL and
tests took 9,504 on the machine of the previous measurement (commit 4ca35c8: suite 8,356,
builds 2,898, runs 5,418; mutants 850): the work is the same, and its CPU time varies by 20 %
between these runs; ``make doc`` adds about 10 s to lint and the Sphinx install a few seconds to
the set-up. Runs on a loaded machine take more CPU time for the same work: an earlier tree of
this release took 20,554 CPU seconds with ``JOBS=6`` beside a layout and other runs (load
about 12).

Where that CPU goes, measured in a work tree of this release on the shared machine (load 22 to 27 on
eight cores; CPU seconds, user and system, from ``<build>/tests/times.txt`` of ``make coverage
JOBS=3`` and ``JOBS=2``, the compiler cache empty for each build): the Edge-switch testbench of the
coverage build 788 s of CPU in three C++ groups and 728 s in two, the Lab-min one 505 s in two;
``ita_lpm_tb`` (Lab-min, macro models; Verilator with the runner's unit flags, then its ``make -j1``
without the cache) 294 s, of which Verilator 9 s and the C++ compiler the rest (the fast-path file
about half of the make's wall-clock time, the cold code about a third, its two precompiled headers
about a twentieth; all at ``-O2`` then, the file list's ``-CFLAGS -O2`` coming after make's own
options: below). The runs: ``line_rate_mixed`` (Edge-switch) 125 s of CPU for
104,630 core cycles, 78,025 of them its 20,000 frames, about 19,300 the reset and the station set-up
through AXI4-Lite, 6,600 the strict counter check; ``flush_deep_queue`` (Edge-switch) 182 s for
172,593 core cycles. A profile of an Edge-switch run of that build (``acl``, ``perf record`` of 60
s, CPU-clock samples): the design's clocked logic 74 % (Verilator's active and NBA regions, with the
coverage counters), trigger evaluation 9 %, the concurrent assertions' sampled values 7 %, assertion
control 3 %, the testbench's classes 4 %. So the runs' CPU is the design's clocked logic, cycle by
cycle, mostly under the traffic that the checks need.

``make mutants``: a top-level mutant run ends at its first error (``+max_errors=1``; a line with a
known-fail mark runs to its end), which is already its kill. Measured on three mutants
(``MUTANTS='^(m09|m12|m17)$' JOBS=1 bash dv/mutants/run_mutants.sh build/exp/mut1``, against the
same three runs of that copy's testbench without ``+max_errors=1`` through
``dv/top/ita_top_run.sh``; Lab-min, seed 1), CPU seconds with the first-error stop and without it:
``m09`` (``buffer_tables``) 7.6 and 8.7, ``m12`` (``multicast``) 11.9 and 24.4, ``m17`` (``acl``)
13.6 and 19.2; 33.1 and 52.3 for the three, each killed by the same first error (without the stop
each run ended at the limit of 100 errors). The other twelve top-level mutants were not run with it.

The coverage build's top-level testbenches compile their fast-path C++ with ``-O2`` (``-O1``
elsewhere). Measured (``ITA_COVERAGE=1 ITA_TOP_OPT=-O2 ITA_CCACHE=0 bash dv/top/ita_top_build.sh
<lab|edge> <dir> 2`` against the ``-O1`` testbenches of the ``make coverage JOBS=2`` above, two
groups each; runs through ``dv/top/ita_top_run.sh``, seed 1, CPU seconds, the machine's load 9 to
15): the compile 811 s against 505 s (Lab-min) and 918 s against 728 s (Edge-switch), the ``-O1``
figures taken under a load of about 25. Lab-min runs, ``-O2`` then ``-O1``: ``random_unicast`` 9.7
and 11.4 against 16.0, 15.1 and 13.5; ``acl`` 40.5 and 49.5 against 64.8, 69.8 and 53.4;
``multicast`` 26.6 and 25.1 against 42.1, 40.8 and 32.1 (the pair made side by side: 76.7 against
99.1, 23 % less). Edge-switch: ``random_unicast`` 40.4 against 43.3 and 44.8, ``rx_error`` 14.0
against 13.3 and 15.0 (the pair side by side: 54.4 against 59.7, 9 % less). No other test was run on
these builds, and no whole suite.

This release's cuts to the CPU budget, with no test, seed, configuration or check dropped (the
changed tests in the test plan, "CI CPU budget"):

* The top-level testbenches' C++ in two groups whatever the job count (``dv/top/ita_top_build.sh``;
  it took as many groups as jobs, six in the run above): every further group compiles the model's
  headers again, about 60 s of CPU per group for the Edge-switch coverage testbench (788 s in three
  against 728 s in two, above). On a two-core machine (``JOBS=2``) nothing changes.
* A unit file list's ``-CFLAGS -O2`` (``ita_lpm_tb``, ``ita_sched_tb``, ``ita_obs_age_tb``) sets
  the fast-path code's optimization only (``dv/run_tests.sh`` hands it to make as ``OPT_FAST``):
  it came after make's own options, so the cold code (constructors, settle, coverage set-up)
  compiled at ``-O2`` as well; it now stays at ``-O0`` as in every other build.
* A stopped MAC or CPU stream clock takes no time step (``ita_tb_top``): it waits for
  ``ctl.port_run`` and starts again at its next own edge time (which moved its rising edges after
  an odd number of skipped edges: below); before, it woke every half period (nine clocks of
  unrelated phases) and only skipped its toggle. The register-only set-up of ``acl``,
  ``acl_line_rate``, ``edit``, ``multicast``, ``mcast_full_groups`` and ``aging``, and
  ``obs_freeze``'s live counter reads, run with the port clocks stopped.
* ``make mutants``: the unit benches of the common bench package (``dv/common/ita_ub_pkg.sv``) end
  a mutant run at its first error too (``+max_errors=1``); other benches run to their end.
* ``.ci/run`` gives the compiler cache an empty directory of the clone (``build/ci/ccache``), so
  that its figure is a cold cache's on any machine; within the run, files that several builds
  share with the same options (Verilator's run-time library, the software driver) compile once.

Measured in a work tree of this release (``make coverage``'s runner, ``ITA_COVERAGE=1
dv/run_tests.sh`` with ``JOBS=2`` and a name filter, one configuration each; no compiler cache;
CPU seconds, user and system; the shared machine at a load of 27 to 39 on eight cores, which
inflates CPU time against the run above, taken at about 12):

* Builds: the Edge-switch coverage testbench 775 s (1,490 s of wall time) and the Lab-min one 535 s
  (1,013 s), two groups each; ``ita_sched_tb`` (Lab-min; Verilator with the runner's unit flags
  and ``--coverage-line``, then its ``make -j1``, the same generated C++ for both) 377 s with the
  cold code at ``-O2`` as before and 342 s at ``-O0``, 35 s less (9 %); ``ita_lpm_tb`` (Lab-min,
  the same way) 231 s and 160 s, 71 s less (31 %). ``ita_obs_age_tb`` was not measured.
* Lab-min runs, all passing: ``edit`` 148.7 and 148.6 (seeds 1 and 2), ``obs_freeze`` 85.6,
  ``obs_counters`` 66.0 and 65.4, ``acl`` 41.8, ``multicast`` 29.0, 26.6 and 25.3 (seeds 1 to 3),
  ``obs_hist`` 17.3 and 20.9, ``mcast_full_groups`` 18.4, ``aging`` 14.0, ``random_unicast`` 10.6
  and 9.8: 728 s for the 15 runs. On the tree before the stopped clocks (its parent commit, built
  and run later at a load of about 38): ``acl`` 52.0, ``multicast`` 32.4, 33.0 and 31.1, its
  testbench 635 s for the same compile as the 535 s above: no saving above the load's noise.
* Edge-switch runs (``dv/top/ita_top_run.sh`` on that build, two at a time, the limits and
  plusargs of ``dv/tests.list``): ``obs_freeze`` 419 s, ``aging`` 285 s and ``acl`` 254 s, all
  passing (``obs_freeze`` took 649 s in an earlier release, test plan, "Missed targets and failing
  tests", on an older tree and before the counter reads' fast path: not a measure of this change).
  No Edge-switch run was made on the tree before the change, so its saving there is not measured.

Estimate of ``.ci/run`` on this tree, per stage (CPU seconds; the last measured run above less the
cuts, each estimated from the figures named; not run). The lines added to ``dv/tests.list`` since
that run (``drain_held_frame`` and ``ingress_overflow`` in both configurations,
``ita_lpm_tb.rand_init``) and the drain's new end rule are not counted in it:

.. list-table::
   :header-rows: 1
   :widths: 14 14 14 58

   * - Stage
     - Last run (measured)
     - This tree (estimated)
     - Basis
   * - Set-up
     - 16
     - 16
     - unchanged
   * - Suite: builds
     - 5,985
     - about 5,300
     - less about 400 for the two top-level testbenches in two groups instead of six (Edge-switch
       four groups of 60 s, measured above; Lab-min four of about 40 s, scaled by its compile time,
       not measured), 70 for the two ``ita_sched_tb`` builds and 210 for the three ``ita_lpm_tb``
       builds (35 s and 71 s each, measured on one); ``ita_obs_age_tb`` (two builds) not counted
   * - Suite: runs
     - 12,000
     - about 12,000
     - no saving counted: the stopped clocks' saving is not above the load's noise in Lab-min and
       was not measured in Edge-switch
   * - Mutants
     - 1,827
     - about 1,560
     - less about 160 for the copy's Lab-min testbench in two groups, 35 for its ``ita_sched_tb``
       and 71 for its ``ita_lpm_tb``; the unit benches' first-error stop not measured
   * - Lint
     - 261
     - 261
     - unchanged
   * - Elab
     - 388
     - 388
     - unchanged
   * - Formal
     - 16
     - 16
     - unchanged
   * - All
     - 20,554
     - about 19,550
     - over the aim of about 10,000; the runs are three fifths of it

What is left is the runs, most of them Edge-switch (about 7,400 s of the 9,494 s of runs in the
estimate of the previous release, a split that was not measured), and the unit testbenches'
builds (the 30 of an earlier release took 2,510 s in its clean-clone run, test plan, "Missed
targets and failing tests"): the design's clocked logic, cycle by cycle, under the traffic that
the checks need, and the C++ of each testbench's parameter set. At these rates a two-core machine
would need about 9,800 s (163 minutes), over the 120-minute limit; the profile and the cuts below
came after this estimate.

Where an Edge-switch run's CPU goes, profiled (measured): ``perf record -F 499 -e cpu-clock`` of
the Edge-switch coverage testbench (``ITA_COVERAGE=1 bash dv/top/ita_top_build.sh edge <dir> 2``,
the tree before the cuts below) running ``line_rate`` (69,000 core cycles, 38 s of CPU),
``aging`` (589,000 core cycles, 238 s) and ``obs_freeze`` (``+obs_per_port=8``, 928,000 core
cycles, 319 s), seed 1, the plusargs of ``dv/tests.list``. Share of the samples, the generated
C++ functions grouped by what they do, the design's functions by the unit whose variables they
use most:

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Part
     - ``line_rate``
     - ``aging``
     - ``obs_freeze``
   * - The design's logic, with its line and branch counters (the prefix-match engine 13 to 18,
       the parser 12 to 16, the egress dispatcher about 10, the queue manager 6 to 8, the
       observability unit 6 to 7, the ingress aggregator about 4, every other unit 3 or less)
     - 63.9
     - 75.0
     - 79.0
   * - Sampled values of the concurrent assertions (every signal that an assertion reads, copied
       in every time step)
     - 8.7
     - 6.6
     - 3.9
   * - Trigger evaluation of the scheduler (the active and the input regions)
     - 8.1
     - 6.0
     - 3.9
   * - The scheduler's region bodies (which trigger runs which function)
     - 3.8
     - 4.0
     - 3.9
   * - Assertion control (a library call for every assertion evaluation)
     - 2.2
     - 3.2
     - 3.0
   * - Verilator's run-time library (timing coroutines, queues), the C++ library, ``malloc``
       and the kernel
     - 8.6
     - 3.4
     - 3.4
   * - The testbench's classes (model, scoreboard, probe records, covergroups) and the stream
       interfaces' processes
     - 5.1
     - 1.0
     - 2.4

``aging`` and ``obs_freeze`` spend most of their cycles with no frame in the block (age sweeps,
register reads), where the design's logic still runs in full every core cycle: the runs' CPU is
the design's logic first, which the testbench cannot make cheaper without running fewer cycles.
The parts around it were larger than they need be:

* Trigger evaluation: of the active region's triggers (eight 64-bit words), 288 compared the 16
  settings of each of the 18 stream links (``ita_axis_if``: role, pacing, ``tready`` and pause
  generation, monitor options) with their previous values, in every evaluation of the active
  and the input regions: Verilator keeps a change trigger for every variable that a class writes
  through a virtual interface, whether or not a process waits on it. One more trigger
  compared the packet editor's 2,560-bit rotator stage vector (``ita_edit_shift``), which
  Verilator reported as circular logic (``UNOPTFLAT``) and evaluated again until it settled, as
  it did ``ita_edit_rec``'s edit record.
* Time steps: about 13.9 per core cycle, 11.25 of them the edges of the nine stream clocks (eight
  MAC ports and the CPU stream, 390.625 MHz, unrelated phases), half of those falling edges that
  nothing uses; every time step copies the assertions' sampled values and evaluates the triggers.

Cuts of this round, none of which changes a check, a frame or a set-up value; every rising clock
edge is where the testbench top sets it (the third cut keeps the stream clocks' rising edges
there after a stop too, which the previous generator did not; test plan, "CI CPU budget"):

* The stream links' settings are in a class object (``ita_axis_knobs_pkg``) that the interface
  holds, which no trigger watches (the interface's processes read it at every clock edge, as
  before): the active region's trigger vector went from eight 64-bit words to four and its
  trigger function from 2,792 to 428 lines of C++, the input region's from 2,394 to 238.
* ``dv/top/ita_top_sched.vlt`` (read by ``dv/top/ita_top_build.sh``) splits the rotator's stage
  vector and the edit record into one variable per part (``split_var``, a simulation hint that
  lint and synthesis do not read): both ``UNOPTFLAT`` warnings are gone. Four remain: the
  parser's ``in_valid``, exact match's ``commit_ready`` and the buffer manager's
  ``walk_tbl_grant`` (one-bit loops through module ports), and the resolver's ``route_a`` (the
  context ``ctx_a`` that holds it cannot be split: a dynamic bit range).
* The stream clocks come from one process (``ita_tb_top``): each rises at its own times as
  before and all of them fall together once per period, half-way between the period's last rise
  and the next period's first, one time step per period where there were nine (about 8.9 time
  steps per core cycle in Edge-switch instead of 13.9, computed). Before and after are the same
  rising edges, checked for all nine clocks (and the five of Lab-min) over 391 periods by a
  scratch bench that ran both generators side by side (not committed). A stop
  (``ctl.port_run`` low) still holds every level and takes no time step, and the clocks go on
  at the next of their edge times; the previous generator toggled a restarted clock at its next
  edge time, so after an odd number of skipped edges its rising edges fell on its falling-edge
  times (18,601 of about 40,800 rises in the same bench after 200 random stops), which the
  previous round's item above said it did not. With rising edges that no longer move at a stop,
  a run's later cycle numbers can differ by a few cycles from before (``line_rate`` ends 3 core
  cycles later, ``flush_deep_queue`` 284 earlier, each with the same frames, checks and
  verdict), and figures that sample the stream clocks' phase against the core clock move:
  ``idle_latency`` and ``idle_latency_routed`` by up to 0.8 core cycles a frame size, up or
  down, ``burst_accept`` from 0.960 to 0.968 packets per cycle (test plan, "CI CPU budget").

Measured (CPU seconds, user and system, of ``dv/top/ita_top_run.sh``'s command line with the
plusargs of ``dv/tests.list``, seed 1, each pair run side by side on the shared machine at a load
of 14 to 32 on eight cores; coverage testbenches, Edge-switch, on the tree of the previous round,
before the packet editor's and the prefix-match sequencer's splits; *before* is that tree,
*knobs and split* the first two cuts on it, *all* the three). With the first two
cuts the logs of the three runs made with them were the same as before, line for line, and so was
every coverage point's hit or miss (11,148 points; only the execution counts of the editor's
split logic changed):

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Run
     - Before, knobs and split
     - Before, all
     - Saving with all
   * - ``line_rate``
     - 39.9, 35.1 (12 %)
     - 35.1, 27.9
     - 21 %
   * - ``flush_deep_queue``
     - 92.3, 80.0 (13 %)
     - 89.6, 74.6
     - 17 %
   * - ``aging``
     - 273.2, 250.7 (user 237.4, 220.3: 7 %; system time from a memory shortage of the machine)
     - 215.7, 181.6
     - 16 %
   * - ``obs_freeze``
     - not run
     - 313.4, 296.5
     - 5 %

Lab-min (``ITA_COVERAGE=1 bash dv/top/ita_top_build.sh lab <dir> 2`` of the main branch with the
packet editor's and the sequencer's splits, *before*, and of this branch merged with it,
*after*; each pair side by side as above): ``random_unicast`` 8.2 and 6.5 (20 %),
``multicast`` 22.9 and 19.3 (16 %), ``acl`` 34.6 and 35.7 (3 % more: noise), ``obs_freeze`` 83.4
and 76.8 (8 %), ``edit`` 132.5 and 121.9 (8 %): 281.7 and 260.2 in all, 8 % less. Lab-min has
five stream clocks and ten stream links, so the stream clocks' time steps and the links'
triggers were a smaller part there. Its builds took 514 s and 479 s of CPU.

``obs_freeze`` spends most of its cycles in bulk register reads with the stream clocks stopped,
where neither the stream clocks' time steps nor the triggers' share was large; with all three
cuts its drain between two phases ended with one frame still expected, which before it did not
(after a stop the stream clocks keep their own phases now, which the previous generator moved),
and the test passes with every check.
The same profile of ``line_rate`` with the three cuts (26.1 s of CPU under the profiler, 38.4 s
before): trigger evaluation 1.4 % (8.1), sampled values 6.9 % (8.7), assertion control 3.0, the
region bodies 3.1, the design's logic 73.4 %.
The builds: the Edge-switch coverage testbench took 722 s of CPU before the cuts and 711 s with
the first two (``ITA_COVERAGE=1 bash dv/top/ita_top_build.sh edge <dir> 2``, no compiler cache,
the same machine 30 minutes apart): no change above the noise.

Estimate after this round (not run): the four Edge-switch runs above took 653.8 CPU seconds
before and 580.6 with the cuts, 11 % less in all (5 to 21 % a run, the runs with traffic gaining
most). Applied to the Edge-switch runs' share of the suite (about 7,400 s of the 12,000 s of runs,
the unmeasured split above) and the Lab-min runs' 8 % to the rest (about 4,600 s), the runs come
to about 10,800 s (about 830 and 370 s less) and ``.ci/run`` to about 18,350 CPU seconds
(builds about 5,300, mutants about 1,560, neither measured again; the mutants' Lab-min runs
would gain too, not counted). The measured run of the final tree above (11,471 CPU seconds on a quiet machine) replaces
these estimates, which were made on a loaded one.

Timing between units
--------------------

A unit timed alone (``make synth UNIT=<module>``, ``syn/ita_unit.sdc``) has 30 % of the core
period, 480 ps, as input and output delay on every data port: it may spend up to 1,120 ps from a
register to an output, and its receiver up to 1,120 ps from that input to a register. A path
through two units can so need 2,240 ps, and no unit run sees it; only the whole top
(``make synth CONFIG=<cfg>``, "Sign-off: synthesis") times it. Rule for every interface between
units in the core clock:

* A unit output comes from a register, directly or through a small multiplexer (a 2:1 or 4:1
  select, a valid qualifier): about 300 ps after the clock edge at most at the slow corner,
  which leaves the receiver about 1,100 ps to its first register.
* An output with more logic than that after its last register is named in the producing unit's
  chapter and in the table below, with its arrival in the producer's synthesis (``make synth
  UNIT=<module>``: the output delay of 1,120 ps less the slack of its worst field). Every
  receiver's chapter states the depth of its own logic from that input to its first register
  (its synthesis: 1,120 ps less the slack of the worst path from that input), and the sum of
  the two stays within the period less the design margin of 160 ps (1,440 ps; setup time
  included). A change on either side is timed against the other's figure.

Named outputs (the figures of the chapters named; Lab-min and Edge-switch):

.. list-table::
   :header-rows: 1
   :widths: 18 30 16 36

   * - Output
     - Logic after the last register
     - Arrival (producer)
     - Receivers: logic to their first register, depth
   * - ``ita_parser`` ``o_result``: the fields ``STAGE_L4`` writes (``presence`` bits TCP and
       UDP, their ``hdr_offset`` entries, ``payload_offset``, ``l4_src_port``,
       ``l4_dst_port``, ``tcp_flags``, ``malformed``, ``malformed_cause``,
       ``depth_exceeded``)
     - ``STAGE_L4``'s decoders (header checks against the registered link checks, field
       selects) and the result queue's 2:1 fall-through select (:doc:`units/header_parser`,
       "Timing")
     - Lab-min 717.7 ps, Edge-switch 736.8 ps (``make synth UNIT=ita_parser``, read from its
       netlists with OpenROAD's timer; Lab-min 721.1 ps before the late-position word compare
       of the header parser chapter, "Timing"; 870 to 920 ps in the design before that)
     - the action resolver's cycle A (rule chain, IPv4 options check into the route context
       and the route request's valid; :doc:`units/action_resolver`, "Pipeline"): 563.3 ps at most
       (Edge-switch), 1,300 ps in all;
       the ACL's cycle A (key, L4 port range checkers, chunk addresses or the key register;
       :doc:`units/acl`, "Timing"): 592.9 ps (Lab-min) and 578.5 ps (Edge-switch), 1,311 and
       1,315 ps in all; the observability unit registers the result
       first (capture match, tracer)
   * - ``ita_queue_manager`` ``o_refset``: ``copies`` of a unicast pair's reference set (1 if
       admitted, else 0); ``o_refset_valid`` no longer (it waited for the admission decision
       of a copy before this release's last queue manager change: 997.7 ps in Edge-switch)
     - J's admission rule (the signs of the three-operand sums of the J registers) and the
       keep decision, then the reference-set FIFO's direct-offer select
       (:doc:`units/queue_manager`, "Timing")
     - Lab-min 869.6 ps, Edge-switch 930.2 ps (``make synth UNIT=ita_queue_manager``)
     - the buffer manager's reference counts (:doc:`units/buffer_manager`): from ``i_refset``
       and ``i_refset_valid`` into the zero buffer's flops, 353.4 ps at most in Lab-min
       (``make synth UNIT=ita_buffer_manager CONFIG=lab_min``: 56,804 cells, the worst path
       from those inputs +766.6 ps), 1,223.0 ps in all; Edge-switch's depth not measured, so
       that sum is not checked

Every other field of ``o_result`` leaves ``STAGE_L4``'s register through the queue's 2:1
select alone (at most 340.2 ps in Lab-min, 405.4 ps in Edge-switch), and the resolver's deepest logic from
them, the routing checks from ``src_port`` into the route request's valid (879.0 ps in
Edge-switch), makes at most 1,284 ps. Before that rule the whole record passed ``STAGE_L4``'s decode
select (about 800 ps in both configurations), and the resolver's routing checks from
``src_port`` (the router-MAC select and compare into the route request's valid, about 870 ps
in ``make synth UNIT=ita_action_resolver CONFIG=edge_switch``) made a path of about 1,670 ps
through the two units.

In the whole top (``make synth CONFIG=lab_min``, the tree of commit 9b75e46, "Sign-off:
synthesis") the worst core-clock path of all has +168.5 ps, inside the egress dispatcher, so
every path through two units arrives with its setup time within 1,432 ps, inside the budget of
1,440 ps. The worst path from each unit's registers and macros into each other unit's (a query
by hand in OpenROAD's timer on that netlist with ``syn/sta_synth.tcl``'s set-up, not a make
target; each pair's worst path, with the last arrival inside the producing unit): parser to
action resolver +322.6 ps (from ``STAGE_L4``'s slot register through the parser's result
queue, out at 711.0 ps, into the resolver's ``ctx_r[24]``), parser to ACL +308.0 ps (out at
703.5 ps, into ``u_acl/u_match/p1_key_r[165]``), queue manager to buffer manager +303.1 ps
(``o_refset_valid``, out at 1,022.1 ps on that tree, before the queue manager's reference-set
offer stopped waiting for a copy's admission: the table above), ACL to control unit +265.8 ps (a table
response, out at 470.6 ps), and every other pair from the parser, action resolver, ACL, exact
match, prefix match, buffer manager and queue manager (to the action resolver) +486 ps or more.
The query was stopped by the machine's out-of-memory killer before the pairs from the queue
manager to the other units and from the egress dispatcher, multicast replicator,
observability unit, control unit and ingress aggregator; the bound above covers them.
In Edge-switch (``make synth CONFIG=edge_switch``, commit 9b75e46) the worst core-clock path
has +143.5 ps, inside the parser; a query by hand on that netlist (the same set-up) found 640
core-clock paths with less than 160 ps of slack (up to ten per endpoint), all of them
starting and ending in one unit: no path through two units exceeds the budget.

Sign-off: synthesis
-------------------

``make synth CONFIG=<edge_switch|lab_min>`` (``syn/run_synth.sh``, ``syn/sta_synth.tcl``) runs
the OpenROAD flow's synthesis for ASAP7 on the whole ``ita_switch_top`` (hierarchical, with the
settings of ``syn/config.mk``) and times its netlist with OpenROAD's timer at the slow corner
(``WC``) against ``syn/ita_switch_top.sdc``, before placement: ideal clocks, no wire
parasitics, high-fanout nets buffered first, paths from the reset synchronizers not timed.
It prints the worst and total negative slack of every clock, the cells and area in total and
per unit, and the failing endpoints per unit; ``timing.rpt`` in its build directory holds the
worst paths: the 20 worst of every clock and of the crossings. The printed worst slack of a
clock is 0.0 when no path fails; the positive worst slacks below are the first paths of
``timing.rpt``. ``UNIT=<module>`` times one unit alone (figures in the unit chapters). Results
of the whole block on this release's tree (run time on the shared, loaded machine,
``NUM_CORES=2``):

.. list-table::
   :header-rows: 1
   :widths: 14 12 12 14 10 26 12

   * - ``make synth``
     - Cells
     - Area
     - Worst slack
     - Failing endpoints
     - Worst path
     - Run time
   * - ``CONFIG=lab_min``, the final tree (commit 00c0dc7: every change of this release)
     - 808,601
     - 224,827.4 µm²
     - core clock +151.6 ps (a query by hand of the netlist with ``syn/sta_synth.tcl``'s set-up,
       not a make target: the three worst core-clock paths); no negative slack in any clock
       (the make target's worst negative slack 0.0 in the core, port, CPU and control clocks
       and the crossings), crossings +789.8 ps (1,815 paths)
     - 0 in every clock
     - inside the queue manager: the admission's ``u_admit/j_dq_fwd_r[1]`` into the flush
       unit's ``u_flush/pkts_r[6]`` (+151.6 ps, below the design margin of 160 ps; the next two
       into ``pkts_r[1]`` and ``pkts_r[5]``, +157.0 and +157.8 ps), none between two units
     - 16 min (synthesis 14, timing 2; ``NUM_CORES=4``, the machine quiet but for a layout)
   * - ``CONFIG=lab_min``, the tree of commit 000b3e5 (the queue manager's reset counters
       packed, queue manager chapter, "Memories"; the dual-clock FIFO's send flag, common
       cells chapter)
     - 804,541
     - 224,019.5 µm²
     - core clock +168.5 ps; port clocks +1,032.1 ps (port 2) to +1,106.8 ps (port 1), CPU
       clock +1,137.2 ps, control clock +3,096.8 ps, crossings +789.8 ps (1,815 paths)
     - 0 in every clock
     - the same path as in the row below (+168.5 ps; the 20 worst core-clock paths the same,
       to +183.7 ps), none between two units
     - 18 min (synthesis 14, timing 3; the machine quieter than for the other rows)
   * - ``CONFIG=lab_min``, the tree of commit 9b75e46 (the counters packed, before the FIFO's
       change)
     - 804,730
     - 224,046.5 µm²
     - core clock +168.5 ps; port clocks +1,026.9 ps (port 3) to +1,107.6 ps (port 1), CPU
       clock +1,137.2 ps, control clock +3,096.8 ps, crossings +789.8 ps (1,815 paths)
     - 0 in every clock
     - inside the egress dispatcher: port 2's FIFO write pointer
       (``u_egress_dispatcher/g_port[2].u_fifo.wr_ptr_r[0]``) through the FIFO's credit
       (553.6 ps at the reader's input) into the reader's ``u_reader/wait_r[3]`` at 1,413.1
       ps; the 20 worst core-clock paths are all from the port FIFOs' write pointers into the
       reader (to +183.7 ps), none between two units
     - synthesis 42 min; timing 3 min (the flow's timing step was stopped by the machine's
       out-of-memory killer beside a layout of 17.5 GB; ``syn/sta_synth.tcl`` was then run by
       hand on the same netlist with the same inputs)
   * - ``CONFIG=lab_min``, the tree of commit 497e9d0 (before that change; its netlist fails
       the gate-level reset check, "Sign-off: gate level")
     - 803,546
     - 223,940.1 µm²
     - core clock +195.8 ps; the other clocks as above
     - 0 in every clock
     - the same path from port 0's FIFO into ``u_reader/word_r[4]`` (1,396.7 ps)
     - 34 min (synthesis 28, timing 5)
   * - ``CONFIG=edge_switch``, the tree of commit 9b75e46
     - 1,882,996
     - 2,075,756.4 µm²
     - core clock +143.5 ps; port clocks +1,077.3 ps (ports 1 to 7) and +1,104.1 ps (port 0),
       CPU clock +1,080.8 ps, control clock +3,096.8 ps, crossings +789.8 ps (3,096 paths)
     - 0 in every clock
     - inside the parser: stage 6's slot register
       (``u_parser.g_stage[6].u_stage/g_reg.u_slot_reg/o_slot[821]``) through stage 7's
       extractor (a stage without register) into ``STAGE_L4``'s ``capture_r[30]`` at 1,437.1
       ps, below the design margin of 160 ps; the 20 worst core-clock paths all start at that
       register and end in stage 8 (to +146.2 ps)
     - 79 min (synthesis 70, peak 4.1 GB; timing 8)

Units of Lab-min by cells (commit 000b3e5): observability unit 134,087, prefix-match engine
132,087 (the largest area, 97,785.7 µm²), egress dispatcher 90,785, parser 76,707, ingress
aggregator 63,037, exact-match engine 57,071, buffer manager 56,927, queue manager 55,812,
action resolver 50,377, ternary ACL 46,773, control unit 32,884, multicast replicator 7,279,
the top level's own cells 701. Units of Edge-switch by cells (commit 9b75e46): prefix-match
engine 261,275 (the largest area, 1,025,848.4 µm²), egress dispatcher 258,393, buffer manager
254,841 (421,692.6 µm²), observability unit 242,870, queue manager 187,038, ingress aggregator
184,643, parser 160,768, ternary ACL 108,668, exact-match engine 98,455, action resolver
80,029, control unit 36,137, multicast replicator 9,161, the top level's own cells 696.

Sign-off: place and route
-------------------------

``make pnr`` (``syn/run_pnr.sh``, ``syn/pnr_check.tcl``) runs the stock OpenROAD flow for ASAP7
(``FLOW_HOME``) on Lab-min, the smallest configuration (``CONFIG=`` selects another):
synthesis, floorplan, placement, clock tree, global and detailed routing and parasitic
extraction, with the settings of ``syn/config.mk`` (slow corner ``WC`` for optimization,
``CORNERS = WC BC``) and the SDC of ``syn/``. ``UNIT=<module>`` places one unit alone with
``syn/ita_unit.sdc`` (its clocks at the stated frequencies, 30 % of the core period as maximum
and 0 as minimum input and output delay on every port, the reset ports included after
placement, every interface delay taken from the clock's arrival at one register of the unit,
its reference pin: a unit's ports meet registers of other units on the same clock tree at the
top level, and against the ideal clock edge a minimum input delay of 0 makes hold repair put
the unit's whole clock insertion delay in delay buffers on every input, which congested global
routing of ``ita_action_resolver`` (below); the skew between units is the top level's); without it the whole
``ita_switch_top`` with ``syn/ita_switch_top.sdc``. The script writes the flow's
``config.mk`` into ``build/pnr/<config>[_<unit>]``, runs the flow there, and checks: the router's
DRC count (its metrics) is zero, every signal net with two or more pins has a wire, and the
worst setup and hold slack at ``WC`` and at ``BC`` (the final database with its extracted
parasitics, propagated clocks) is not negative. A missing report fails the run.

The power grid is the project's (``syn/pdn.tcl``): the platform's M1-M2-M5-M6 grid with a macro
grid that carries its own M5 stripes at a 1.08 um pitch over every memory macro, connected to
the macro's M4 rails and to the core's M6 stripes. With the platform's grid, whose macro grid only
connects M4 to the core's M5 stripes at a 5.4 um pitch, a macro narrower than that pitch
(``fakeram_64x20``, 5.32 um) could sit between two stripes and stop the final report with
``PSM-0069`` (seen on ``ita_replicator``). Hold repair at the clock tree and after global
routing works to a margin of 25 ps (``HOLD_SLACK_MARGIN``), because the parasitics extracted after
detailed routing took the replicator's fast-corner hold slack from positive to -6.0 ps with a
margin of 0 (its first attempt in the table below).

Lab-min is past 40,000 cells (808,601 after synthesis of the final tree, "Sign-off: synthesis"
above), so it is placed unit by unit, smallest first, one layout at a time. Results of
``make pnr UNIT=<unit>`` (Lab-min; cells after placement, without fill and tap cells; run time
of the whole flow). The first three rows were run on a clone of the previous release's RTL with
the platform's power grid; a unit whose RTL has changed since is placed again before a release.

.. list-table::
   :header-rows: 1
   :widths: 22 10 12 8 16 16 16

   * - Unit (``make pnr UNIT=...``)
     - Cells
     - Routed / DRC
     - Result
     - WC setup / hold slack
     - BC setup / hold slack
     - Run time
   * - ``ita_action_resolver``
     - 17,344 (10 macros)
     - all nets / 0
     - PASS
     - +329.0 / +63.6 ps
     - +740.6 / +0.4 ps (thin hold margin at the fast corner)
     - 1,460 s (4 cores, quiet machine)
   * - ``ita_buffer_manager``
     - 41,955 (20 macros)
     - all nets / 0
     - PASS
     - +232.5 / +88.5 ps
     - +641.3 / +10.0 ps
     - 3,094 s (6 cores, quiet machine)
   * - ``ita_exact_match``
     - 48,849 (28 macros)
     - all nets / 0
     - PASS
     - +70.1 / +84.0 ps (+215.1 ps alone before placement: placement and routing took about
       145 ps)
     - +373.6 / +14.9 ps
     - 3,746 s (7 cores)
   * - ``ita_replicator`` (first attempt, project power grid, hold margin 0)
     - 6,409 (1 macro)
     - all nets / 0
     - FAIL (hold at BC)
     - +742.8 / +42.8 ps
     - +936.3 / -6.0 ps (TNS -109.4 ps)
     - 1,648 s (3 cores, machine load about 30)
   * - ``ita_replicator`` (second attempt, hold margin 25 ps)
     - --
     - not finished
     - stopped
     - --
     - --
     - the out-of-memory killer stopped detailed routing after 2,544 s (3 cores, machine load
       about 55, eight other jobs)
   * - ``ita_replicator`` (third attempt, hold margin 25 ps, on the tree of commit f9a0d8a: its
       round-robin pick was since moved into the common cell ``ita_rr_pick``, the same logic)
     - 6,746 (1 macro)
     - all nets / 0
     - PASS
     - +696.2 / +89.6 ps
     - +939.2 / +20.9 ps
     - 12,061 s (3 cores, machine load 10 to 45, eight other jobs)
   * - ``ita_buffer_manager`` (this release's RTL, with the table-access abort, project power
       grid, hold margin 25 ps)
     - 46,378 (global placement)
     - not finished
     - stopped
     - clock tree and global routing without negative slack at WC
     - --
     - stopped in detailed routing after 9,200 s (3 cores, machine load 5 to 30, seven other
       jobs): 12,748 violations after the first pass, 9,532 at 40 % of the second, at 17 GB;
       stopped to free the memory for a ``.ci/run``
   * - ``ita_ctrl`` (this release's RTL but for the assertion-only AXI4-Lite reset input, which
       drives no logic; the SDC with minimum interface delays of 0 and the crossings' bounds
       on the data path alone; ``PNR_UTILIZATION=30``: its 4,749 ports do not fit the die's
       edge at 40 %)
     - 39,472 (no macro; hold buffers on the inputs included)
     - all nets / 0
     - PASS
     - +67.2 / +75.0 ps
     - +631.3 / +37.8 ps
     - 12,874 s (4 cores, machine load about 10 to 25, eight other jobs)
   * - ``ita_action_resolver`` (this release's RTL, the SDC with minimum interface delays of 0
       against the ideal clock edge, 40 % utilization)
     - about 25,000 hold buffers on the inputs after the clock tree
     - not finished
     - FAIL (global routing)
     - --
     - --
     - global routing stopped with congestion (``GRT-0116``, total overflow 21,831) after
       8,616 s (4 cores, machine load about 16); the interface delays have since been taken from
       a register's clock arrival (above)
   * - ``ita_action_resolver`` (this release's RTL, the SDC with the interface delays taken from
       a register's clock arrival, ``PNR_UTILIZATION=35``)
     - 40,989 (9 macros; 1,822 hold buffers after the clock tree)
     - all nets / 0
     - PASS
     - +91.1 / +48.7 ps
     - +587.5 / +26.9 ps
     - 16,086 s (4 cores, machine load 10 to 40, seven other jobs and a ``.ci/run``): the first
       detailed routing was stopped by the out-of-memory killer after 5,617 s of flow, and the
       flow went on from its global-routing result (10,469 s more; detailed routing 10,281 s,
       peak about 11.5 GB)
   * - ``ita_acl`` (this release's final RTL: the direct compare in Lab-min, the counters'
       WRITE answered ``TBL_ERR_OP``; the SDC with the interface delays from a register's clock
       arrival, ``PNR_UTILIZATION=35``)
     - 48,361 (12 macros)
     - all nets / 0
     - PASS
     - +254.9 / +39.0 ps
     - +749.6 / +20.1 ps
     - 10,718 s (5 cores, machine load 7 to 27, seven other jobs): detailed routing from 16,553
       violations after its first pass to 0, at about 17 GB
   * - ``ita_egress_reader``, the egress dispatcher's cell reader (its arrival port from a delay
       line of its grants, on the final RTL; Lab-min's instance: ``ITA_UNIT_PARAMS="CFG
       ita_pkg::ITA_CFG_LAB_MIN FIFO_DEPTH 128"``)
     - 6,761
     - all nets / 0
     - PASS
     - +167.5 / +60.8 ps
     - +502.5 / +27.3 ps
     - 1,080 s (3 cores, load about 15)
   * - ``ita_buffer_free_list``, a bank's free list of the buffer manager (the late pop, on the
       final RTL; Lab-min's instance: ``ITA_UNIT_PARAMS="ROWS 128"``)
     - 10,934
     - all nets / 0
     - PASS
     - +456.9 / +60.2 ps
     - +557.2 / +26.4 ps
     - 1,744 s (3 cores, load about 15)
   * - ``ita_ctrl`` (this release's final RTL: the fast path's word 0, the queue stop words
       packed; the SDC with the interface delays from a register's clock arrival,
       ``PNR_UTILIZATION=30``)
     - 34,570 (no macro)
     - all nets / 0
     - PASS
     - +110.4 / +56.5 ps
     - +634.6 / +24.9 ps
     - 1,744 s (8 cores, quiet machine, one other job)
   * - ``ita_editor``, the egress dispatcher's packet editor (final RTL; Lab-min's instance:
       ``ITA_UNIT_PARAMS="CFG ita_pkg::ITA_CFG_LAB_MIN START_ENTRIES 96"``)
     - 32,904
     - all nets / 0
     - PASS
     - +39.3 / +61.2 ps (thin setup margin after routing; +287.4 ps alone before placement)
     - +568.8 / +25.4 ps
     - 1,647 s (6 cores, one synthesis beside it)
   * - ``ita_rr_arbiter`` (common cell, ``ITA_UNIT_PARAMS="N 4"``: a check of the flow and the
       script end to end, not a unit of the top level)
     - 88
     - all nets / 0
     - PASS
     - +325.0 / +134.0 ps
     - +498.9 / +64.7 ps
     - 49 min
   * - ``ita_egress_port_tx``, the MAC ports' stream transmitter of the egress dispatcher (a
       repeated unit, once; Lab-min's instance: ``ITA_UNIT_PARAMS="CFG
       ita_pkg::ITA_CFG_LAB_MIN HAS_HDR 0 FIFO_DEPTH 128 START_ENTRIES 96"``)
     - 744
     - all nets / 0
     - PASS
     - +339.9 / +50.8 ps
     - +500.7 / +23.7 ps
     - 351 s (2 cores, machine load about 25)
   * - ``ita_egress_port_tx``, the CPU trap stream's transmitter (``HAS_HDR 1``, the same
       depth and threshold)
     - 1,008
     - all nets / 0
     - PASS
     - +239.5 / +51.1 ps
     - +461.5 / +23.9 ps
     - 739 s (2 cores, load about 25)
   * - ``ita_ingress_port``, a MAC port's receiver of the ingress aggregator (a repeated unit,
       once; ``CFG ita_pkg::ITA_CFG_LAB_MIN``, the default parameters otherwise)
     - 878
     - all nets / 0
     - PASS
     - +79.9 / +56.5 ps
     - +387.1 / +26.7 ps
     - 367 s (2 cores, load about 25)
   * - ``ita_ingress_port``, the CPU inject port's receiver (``IS_CPU 1``)
     - 971
     - all nets / 0
     - PASS
     - +150.8 / +55.2 ps
     - +414.4 / +25.9 ps
     - 414 s (2 cores, load about 25)
   * - ``ita_ctrl_axil_slave``, the control unit's AXI4-Lite slave (its default parameters)
     - 3,126
     - all nets / 0
     - PASS
     - +450.7 / +49.8 ps
     - +824.1 / +23.1 ps
     - 1,080 s (2 cores, load about 25)
   * - ``ita_ingress_aggregator`` whole (final RTL; the SDC with the interface delays from a
       register's clock arrival; ``PNR_UTILIZATION=30``: at 40 % detailed placement failed,
       ``DPL-0036``, 15 flops of port 3's receiver not placed)
     - 59,203 (21 macros)
     - all nets / 0
     - FAIL (setup at WC, hold at BC)
     - -130.4 ps (TNS -254,849 ps, 3,295 endpoints) / +28.2 ps
     - +473.3 / -8.7 ps (one endpoint: port 3's data FIFO write pointer to its RAM macro's
       write enable)
     - 5,620 s of flow (global routing and earlier on 8 cores, quiet machine; detailed routing
       3,601 s on 4 cores at a peak of 24.3 GB, with 16 GB of swap added; on 8 cores the
       out-of-memory killer had stopped it in its first pass)

The failing setup paths of the whole ingress aggregator are all input paths: 2,934 endpoints
in the ingress streams' clock domains start at stream inputs (``i_rx_tkeep`` through the byte
count into the descriptor FIFOs, worst -130.4 ps; 25 from the CPU port's ``i_rx_tvalid``),
which ``syn/ita_unit.sdc`` times against the unit's first core clock, launched 480 ps after a
core register's clock arrival and bounded by the crossings' 1,600 ps (the SDC's rule for a
unit's other domains, stricter than the port clock's 2,560 ps; the receivers alone, timed at
the core period against their own clock, pass in the rows above); the other 361 endpoints are
core-clock registers reached from ``i_core_rst_n``, which the layout times as a data input
(480 ps input delay, worst -81.6 ps through the reset's fan-out). No path between two
registers fails setup. The hold miss of -8.7 ps is a register-to-macro path inside one port's
domain: hold repair left it at its 25 ps margin after global routing, and the extracted
parasitics of detailed routing took the rest (as on ``ita_replicator``'s first attempt). Not
attempted again: a layout with each MAC-side input timed against its own port clock needs a
unit-specific SDC; the reset input's paths were not analysed further.

The five rows after the arbiter are the modules that carry this release's repairs of the
egress streams at a core reset, the AXI4-Lite channel checks and the ingress drop bytes and
inject source port, each laid out alone on this release's final RTL with the SDC of this
chapter (interface delays from a register's clock arrival, minimum delays of 0, the crossings'
bounds without clock latency), so that hold at their ports is checked: their units
(``ita_egress_dispatcher`` 90,340 cells in Lab-min, ``ita_ingress_aggregator`` 63,115 after
synthesis) are past what one layout of this machine's memory holds beside the other work (about
60,000 cells take 18 to 24 GB); the aggregator was since laid out whole with the machine
otherwise idle (its row, failing) and ``ita_ctrl`` on the final RTL as well (its row above). Each was run by ``syn/run_pnr.sh lab_min <build dir>
<module>`` (the script that ``make pnr UNIT=<module>`` calls) with ``ITA_UNIT_PARAMS`` for the
parameters of the instance. Their clock port is named ``i_clk``, so ``syn/ita_unit.sdc`` times
them at the core period (1,600 ps), stricter than the port clock (2,560 ps) of the transmitters
and receivers and the control clock (5,000 ps) of the slave. The units' own logic around them
(the dispatcher's scheduler, the aggregator's scheduler and packer) has no layout on this
RTL. The egress reader, the buffer
manager's free list (both changed for timing in this release) and the packet editor were laid
out alone the same way (rows before the arbiter); their units have no layout on this RTL.

Order of the remaining units by their synthesized cell count in Lab-min (unit chapters,
``make synth UNIT=<module> CONFIG=lab_min``): ``ita_action_resolver`` 19,490,
``ita_buffer_manager`` 42,179, ``ita_queue_manager`` 45,412, ``ita_lpm`` 79,028,
``ita_parser`` 99,786; not synthesized alone in Lab-min: ``ita_ingress_aggregator``,
``ita_exact_match``, ``ita_egress_dispatcher`` (its scheduler alone 32,185), ``ita_ctrl`` and
``ita_observe``. The run times were taken on a shared machine with a load average of about 40
on 8 cores; most of the arbiter's 49 minutes went to reading the Liberty files (12 to 20 s
each, both corners, at every step of the flow).

Units not placed in this release are listed in :doc:`known_issues`.

Sign-off: gate level
--------------------

``make gate`` (``dv/gate/run_gate.sh``, ``dv/gate/ita_gate_reset_tb.sv`` and
``dv/gate/ita_gate_top_tb.sv``; Lab-min unless ``CONFIG=`` is given) takes the netlist that
``make synth`` left in its build directory (the flow's ``1_2_yosys.v``; run ``make synth
CONFIG=lab_min`` first, a missing netlist fails) and compiles it in Icarus with the ASAP7
platform's standard-cell Verilog models (the ``*RVT*.v`` files and ``empty.v`` of
``$FLOW_HOME/platforms/asap7/verilog/stdcell``, read in place; their clock-gate model replaces
the project's) and the project's macro models
(``dv/common_cells/macro_models.f``). A cell without a model stops the compilation and fails
the check. Every register and memory starts at X, as Icarus starts them; a macro read with an
unknown enable gives unknown data. The reset check (``GATE_TESTS=reset``) runs every clock at
its stated frequency,
holds every reset input low for four control-clock cycles (the reset length of "Clocks and
resets"), releases them together and runs 400 core cycles with every input idle (no frame, no
register access, every sink ready, no pause). From the release on, every control output must
be 0 or 1 at every core-clock fall: ``o_rx_tready``, ``o_tx_tvalid``, ``o_tx_tlast``, the CPU
streams' ``tready``, ``tvalid`` and ``tlast``, the AXI4-Lite ``awready``, ``wready``,
``bvalid``, ``bresp``, ``arready``, ``rvalid``, ``rresp``, and ``o_irq`` (the block has no
pause output; ``i_tx_pause`` is an input). The data outputs (``tdata``, ``tkeep``, ``rdata``)
are not checked; their unknown bits at the end are printed.

Results (Lab-min; ``make gate GATE_TESTS=reset`` on the netlists of "Sign-off: synthesis"):

* The tree of commit 497e9d0 (803,546 cells): FAIL, 1,133 unknown control-output samples in
  400 core cycles: ``o_tx_tvalid`` and ``o_tx_tlast`` of port 0 unknown from core cycle 23
  after the release and of every MAC port from cycle 24, the CPU trap stream's ``tvalid`` and
  ``tlast`` from cycle 24, all to the end; every other control output known.
* Source, by the method of the top-level test below (a unit's module and its submodules taken
  from the netlist, in Icarus with the same cell and macro models, under a small bench, not
  committed, that resets it from X with every input idle): the egress dispatcher alone kept
  every ``tvalid`` and ``tlast`` at 0; the queue manager alone had ``o_q_nonempty`` bits 6, 8,
  9, 12, 17 and 19 unknown from the second core cycle after the release (and 5 bits of
  ``o_q_pkts``, 11 of ``o_adm_cpu_used``). Traced back in that bench's VCD, the non-empty flag
  of queue 6 took an unknown value from the queue's packet count, which was unknown through
  the reset. The packet counts (``cnt_r`` of ``ita_queue_lists``) are reset in the RTL, but as an
  unpacked array Yosys built them as a memory whose reset is a set of write ports; of their 180
  flops 171 were mapped as enable flops with the reset inside their data logic, as a term and
  its complement of the flop's own output (0 for either value of the flop, unknown from X). The
  same held for the byte counts, the admission's cell and copy-descriptor counts and one word
  of the control unit's queue-stop registers (the fourth, past the three in use). With
  ``o_q_nonempty`` unknown, the egress scheduler's grants and the port FIFOs' writes went
  unknown, and with them every port's ``tvalid`` and ``tlast``. Change: those arrays are packed
  (queue manager chapter, "Memories"), and ``make elab`` fails on an array reset through memory
  write ports. The queue manager after the change (``make synth UNIT=ita_queue_manager
  CONFIG=lab_min``, 55,885 cells) under the same small bench: ``o_q_nonempty`` 0 and
  ``o_q_pkts``, ``o_q_bytes``, ``o_q_cells``, ``o_adm_used`` and ``o_adm_cpu_used`` known.
* The trees of commits 9b75e46 (804,730 cells, the change above) and 000b3e5 (804,541 cells,
  with the dual-clock FIFO's change of the top-level test below): PASS, every control output
  known in all 400 core cycles; at the end ``o_rx_tready`` all ones, every ``tvalid`` and
  ``tlast`` 0, ``o_cpu_rx_tready`` 1, ``o_irq`` 0. Unknown at the end (not checked): every bit
  of ``o_tx_tdata`` and ``o_cpu_tx_tdata``, 28 of the 32 ``o_tx_tkeep`` bits, 7 of the 8
  ``o_cpu_tx_tkeep`` bits and the 32 bits of ``o_axil_rdata`` (both netlists). Compilation
  198 s and 189 s, 8.2 GB of memory; simulation 115 s and 121 s, 2.9 GB.
* Every cell of the netlists has a model: 73 standard-cell types (the only register type is
  ``DFFHQx4``, 130,984 of them in the netlist of commit 9b75e46 and 130,989 in that of
  commit 000b3e5; no clock gate) and 10 macro types. Icarus prints three
  "sorry: ifnone with an edge-sensitive path" lines for the timing paths of a set-reset
  register model the netlist does not use (timing is not simulated).

The top-level test of the netlist (``GATE_TESTS=top``, ``dv/gate/ita_gate_top_tb.sv``) drives
the block through its ports alone: no probe, bind or hierarchical reference, so that the same
bench runs on the netlist and on the RTL. Its cases, ``dv/tests/cases/gate_top_lab.hex``, are
written by ``dv/corpus/gen_gate_cases.py`` (generated, committed with its generator;
``gate_corpus_check`` of ``make test`` regenerates them and fails when the file differs):
register addresses and fields from the register description elaborated with the Lab-min
parameters, table and operation codes from the driver's header, every frame sent and every
frame expected built by scapy from the action resolver chapter's priority rules and the packet
editor chapter's edit rules, and the expected counts summed by the generator over the frames it
builds. Nothing expected comes from the design or the reference model. After the reset of the
check above (every reset low for four control-clock cycles, from X):

* AXI4-Lite set-up, one access at a time: the identification register read; a static MAC entry
  (VLAN 1) for a station on each MAC port and on the CPU port (``TBL_INDEX``, ``TBL_WDATA``,
  ``TBL_CMD``, then ``TBL_STATUS`` read back done and OK); port 3 sending VLAN 1 untagged;
  broadcast flooding; router MACs of ports 0 and 2; after the IPv6 route and next-hop tables'
  clear sweeps (``L3_STATUS`` polled), next hop 1 (port 2, new destination MAC), the route
  2001:db8:2::/48 to it and IPv6 routing on; the multicast and ACL tables polled ready.
* 18 frames (60 to 1,518 bytes) on every MAC port and the CPU inject port at once: bridged,
  tagged and untagged; one routed IPv6 frame (MAC rewrite, hop limit - 1); a broadcast flooded
  to the three other MAC ports; a tagged frame to the untagging port; traps on a destination
  miss, a destination on the CPU port and hop limit 1 (on the CPU trap stream after the trap
  header, whose timestamp bytes are not compared); drops on the same port and on a route miss;
  a CPU injection bypassing the pipeline and one through it. Every egress frame must equal one
  expected frame of its port byte for byte, with a valid ``tkeep``, within its group's order
  and 6,000 core cycles; a frame not expected, or an expected frame not seen, is an error.
* Counters read back through the fast read path (the low 32 bits): received, transmitted and
  dropped frames and bytes of every MAC port and the CPU port, frames and bytes of the two drop
  reasons used; then every cell free, no admission usage, no overflow, exhaustion, timeout or
  insert-failure interrupt bit.
* Every control output (the list above) 0 or 1 at every core-clock fall from the reset release
  to the end; every AXI4-Lite response OKAY.

``GATE_TESTS=rtl`` runs the same bench and cases on the RTL in Verilator (Lab-min, behavioural
memories, random initial state, seed 1, the RTL's assertions on): the reference run of the
bench.

Results of the top-level test (Lab-min):

* RTL (``GATE_TESTS=rtl``, seed 1, the tree of commit 497e9d0): PASS, 136 records (51 writes,
  48 reads and polls checked), 18 frames in and 18 expected frames out matched, in 6,079 core
  cycles (polls done at core cycles 2,079, 2,663 and 2,700, every expected frame seen by
  3,681); compilation 157 s, run 1.5 s.
* Netlist of commit 497e9d0 (803,546 cells, "Sign-off: synthesis"): FAIL. The control
  outputs were unknown from core cycle 22 (the reset check's unknown ``tvalid`` and ``tlast``,
  above); the set-up passed the first poll at core cycle 2,079, and the next-hop table write
  (``TBL_CMD`` 0x8000010c) ended the run at core cycle 2,310 with "write 0800 8000010c:
  BVALID unknown" (the next-hop table grants a table access only in a cycle without a read
  of either copy, and the packet editor's read valid comes from the egress side, unknown
  here; inferred, not traced). Compilation 426 s and 8.2 GB, run 1,817 s and 2.9 GB.
* Netlist of commit 9b75e46 (804,730 cells, the queue manager's counters packed): FAIL, 3
  errors. The whole AXI4-Lite set-up passed, with its polls done at core cycles 2,079, 2,663
  and 2,700 as on the RTL, and every control output was known up to core cycle 2,732; from
  2,733 ``o_cpu_rx_tready`` was unknown, no frame left any port ("18 of 18 expected frames
  not seen in 6000 core cycles"), and among the counter reads the statistics counters' live
  RAMs were read and written at unknown addresses and "read 1210: RVALID unknown" ended the
  run at core cycle 9,316. Compilation 211 s and 8.2 GB, run 2,656 s and 2.9 GB.
* Source, on that netlist: a run of it under a copy of the bench (not committed) that dumps
  the top level and the first level of the control unit, action resolver, egress dispatcher,
  queue manager, buffer manager, ingress aggregator and parser from core cycle 2,690 to
  2,760 (``$dumpvars``). Every ingress data FIFO's read valid (``data_valid``) was already
  unknown at the dump's start, while the descriptor FIFOs' valids were known; with the first
  descriptors (core cycle 2,717) the ingress scheduler's pops, selects and slot went unknown,
  then the parser's stage slots, and through the CPU port's FIFO pointers its ``tready``.
  The data FIFO (``ita_async_fifo``, packet mode) alone from the netlist, under a small bench
  with no write: read valid and count unknown from the eighth read cycle after the reset
  release. Its send rule started a transfer of the commit pointer when the held bus's source
  register differed from the commit pointer; that register (``ita_cdc_bus``'s hold) has no
  reset, so the rule, the request toggle, the capture and the read side's pointer were all
  unknown out of reset (in the RTL with random initial state a transfer of the reset value
  followed, with no visible effect). Change: a reset flag marks a commit that came during a
  transfer (common cells chapter, ``ita_async_fifo``), and ``gate_xreset_fifo`` of ``make
  test`` runs the FIFO synthesized onto the ASAP7 cells in Icarus from X (test plan).
* The change at gate level, by hand (not a make target): the netlist of commit 9b75e46 with
  its five ingress data FIFO modules (``ita_async_fifo`` of ``g_port[0]`` to ``g_port[4]``,
  ``WIDTH`` 128, ``DEPTH`` 256, packet mode, ``OUT_REG = 0``) replaced by the FIFO of the
  change synthesized by Yosys onto the same ASAP7 cells and macros (the mapping of
  ``gate_xreset_fifo``), run by ``dv/gate/run_gate.sh`` with that netlist: reset check PASS
  (the same figures as above), top-level test PASS: 136 records, 18 frames in and 18 expected
  frames out matched, 51 writes and 48 reads checked, 6,079 core cycles, every expected frame
  seen by core cycle 3,681, as on the RTL; compilation 206 s and 8.2 GB, run 1,432 s and 2.9
  GB.
* Netlist of the final tree (commit 00c0dc7, 808,601 cells, "Sign-off: synthesis"; ``make
  gate``, both checks): reset check PASS, every control output known in the 400 core cycles;
  top-level test PASS, 136 records, 18 frames in and 18 expected frames out matched, 51 writes
  and 48 reads checked, 6,079 core cycles, every expected frame seen by core cycle 3,681, as on
  the RTL. Compilation 189 s and 196 s, 8.2 GB; runs 122 s and 1,247 s, 2.9 GB.
* Netlist of commit 000b3e5 (804,541 cells, ``make synth CONFIG=lab_min`` after the FIFO's
  change; ``make gate GATE_TESTS=top``): PASS, 136 records, 18 frames in and 18 expected
  frames out matched, 51 writes and 48 reads checked, 6,079 core cycles; the polls done at
  core cycles 2,079, 2,663 and 2,700 and every expected frame seen by 3,681, as on the RTL;
  every control output known from the reset release to the end. Compilation 192 s and 8.2
  GB, run 1,226 s and 2.9 GB. The run of a copy of the netlist with the hop-limit fault
  planted was not repeated on this netlist (its failure is recorded on the RTL, above).
* Seen failing on the RTL, with a fault planted in a copy of the tree (the packet editor's
  in-place edit sends the received hop limit, ``ita_edit_inplace``: ``ttl_new`` without
  ``ttl_dec``): FAIL, 2 errors: port 2 sent a frame of 100 bytes that matches no expected frame
  (nearest ``p0_routed_to_p2``: byte 21, the hop limit, 0x40 where 0x3f is expected), and
  ``p0_routed_to_p2`` was not seen.
* Two changes for known control outputs from X were made from the RTL, before this netlist,
  and were not seen failing at gate level: the AXI4-Lite response code is OKAY while no
  response is on offer (control unit chapter, "AXI4-Lite slave (control clock)"; the response
  queue's entries have no reset), and the exact-match source copies read the probe key's rows
  in a probe's slot (exact-match chapter, "Pipeline"; no macro read at an address hashed from
  an unloaded request register).
* An earlier netlist of this release, before the ACL's direct compare and the parser's last
  timing change (``make synth CONFIG=lab_min``, 837,173 cells; worst core-clock
  slack at the slow corner before placement -156.9 ps, ``u_acl`` and ``u_action_resolver``;
  4,298 s of synthesis and timing on a machine with a load of about 35). Compilation of the
  netlist under the bench: about 9.5 minutes and 6 GB. The run on the netlist and the run on a
  copy of the netlist with the same fault planted (the edit record's ``ttl_edit`` input of both
  ``ita_edit_inplace`` modules tied to 0, ``+max_errors=1``): FAIL, not finished. Both passed
  the set-up's first poll (the IPv6 route and next-hop clear sweeps, 17 reads) at core cycle
  2,079, as on the RTL; from core cycle 2,540 (later set-up writes, before the multicast
  poll, which the RTL ends at 2,663) ``o_axil_bvalid`` and ``o_axil_bresp[1]`` were unknown,
  and the bench waited on that write's response (its time-out is 20,000 control cycles); both
  runs were stopped after about 37 minutes at core cycle 4,000 or more.
* Source of that unknown, on the same netlist: a run of it again under the same bench, with a
  VCD of the whole of ``u_dut`` from core cycle 2,085 (vvp's interactive stop after the first
  poll, ``$dumpvars``; not committed), against an FST of the RTL run (``GATE_TESTS=rtl``'s
  bench and seed). The write is the IPv6 route insert's ``TBL_CMD`` (0x8000020b, from core
  cycle 2,497; the RTL answers it at 2,528). The prefix-match update sequencer takes it at
  2,516 with every request field known (length 48, next hop 1). Its walk level register
  (``lvl_r`` of ``ita_lpm_update``) had no reset and was still unknown from reset: in the
  decode state the next level is a constant (the root, for a length over the short table's),
  but the netlist builds its two low bits from terms of ``lvl_r``'s own bits that cancel only
  logically (bit 0 is ``(!lvl_r[0] | a) & (lvl_r[0] | b)`` with ``a`` and ``b`` both 0: a
  multiplexer with the register's own bit as select and equal data inputs), which gate-level
  simulation does not resolve. So the level stayed unknown into the
  walk's first step (2,518): the operation's level field, and with it the sequencer valid,
  grant and follow of the root and levels 1 to 3 (2,519), the sequencer's state (2,521), the
  control unit's table-engine state (2,524) and then BVALID and BRESP[1] (2,540) went
  unknown. Every register and input on the path was known on the RTL run. Change: the walk
  level is control state and is reset to the root (prefix-match chapter, "Update
  sequencer"); the walk's node, address and word registers stay datapath registers without
  reset. The same change goes to both families' sequencers.
* The change at gate level on the IPv6 trie alone (a run by hand, not a make target: the
  netlist's ``u_lpm.u_v6`` module and its submodules taken from each netlist, in Icarus with
  the same cell and macro models, a small bench, not committed, that resets it from X, waits
  for ``o_ready`` and sends the set-up's route insert, the request word of the VCD above): on
  the netlist before the change the response valid is unknown 7 cycles after the request
  (FAIL); on the netlist after it (a ``make synth CONFIG=lab_min`` of the tree with that change,
  786,881 cells) the response comes 12 cycles after the request with every
  field known, the request's tag, ``TBL_OK`` and result index 1 (PASS; ``o_ready`` after 2,057
  cycles in both).
* The bench now ends at once when BVALID or RVALID is unknown while it waits for a response
  (an error naming the access; the records stop), instead of waiting for the 20,000-cycle
  time-out. Seen failing in Icarus against a stand-in for ``ita_switch_top`` (not committed)
  whose BVALID is X from its third write: FAIL at core cycle 35, "write 0814 00102000: BVALID
  unknown", the run ended there; and with RVALID X from its fifth write: FAIL, "read 0830:
  RVALID unknown".

Simulation runs
---------------

``make sim`` runs the top-level test ``sim`` of Edge-switch (of Lab-min with
``CONFIG=lab_min``; the configuration is the third argument of ``dv/sim/run_sim.sh``, ``edge``
or ``lab``) in one of three modes, and prints the frames in
and out per port, the drops by reason from the block's counters, latency and throughput, and
the functional coverage of the run; a line ``progress: ...`` appears every five seconds of
wall time on a long run.

* Without options: mixed random traffic on every port and the CPU port.
* ``PCAP=<file> [PORT=<n>] [OUT=<dir>]``: the frames of an Ethernet pcap (link type 1; any other
  link type, or a file that cannot be read, ends the run with a message and a non-zero exit)
  go into port ``n``, or are spread over the ports; a forwarding entry is installed for every
  destination.
* ``SCENARIO=<file.json> [OUT=<dir>]``: a scenario sets the run up through the software driver
  in ``sw/`` over DPI-C, as an integrator's software would, and gives the traffic. The test
  applies the keys in the order of the table below, each through the driver function named
  (a refused call fails the run and names the scenario line), and keeps the reference model in
  step with every call that succeeded; then the traffic of every port starts together. Each
  key is optional; any other key, or a value of the wrong kind or out of its range, is an
  error, so that a scenario never names a setting the block does not have. Ports are numbered
  from 0, the CPU port is the number of MAC ports (4 in Lab-min, 8 in Edge-switch); queues
  from 0 within a port. A field given a default below may be left out.

  ==================  =======================================================================
  Key                 Value (driver function)
  ==================  =======================================================================
  ``description``     text, ignored
  ``check``           ``"exact"``: every counter must equal the model's (no timing-dependent
                      drop expected); ``"accounted"`` (default): timing-dependent drops
                      (ingress overflow, buffer full, admission, trap overflow) are accounted
                      as in the test suite's non-strict check
  ``miss_policy``     ``"trap"``, ``"drop"`` or ``"flood"`` (``ita_reg_write`` of
                      ``MISS_POLICY``)
  ``ports``           list of ``{"port", "enable", "learn", "default_vid", "untag_default"}``
                      (``ita_port_config``; ``untag_default``, optional, sends the default VLAN
                      untagged: ``ita_edit_port_set``)
  ``learning``        list of ``{"port", "learn", "move_trap", "limit"}`` (``ita_port_learning``;
                      ``move_trap`` default false, ``limit`` in learned entries, default
                      65,535: no limit)
  ``aging``           ``{"enable", "seconds"}`` (``ita_aging_config``; 0 to 7,036 s). A
                      simulated run lasts far less than a second, so no entry ages in one
  ``mac_entries``     list of ``{"vid", "mac": "aa:bb:cc:dd:ee:ff", "port", "static"}``
                      (``ita_mac_insert``; ``static`` default true); with ``"group": g`` the
                      entry forwards to multicast group ``g`` instead of a port, with
                      ``"mirror": true`` it mirrors what it forwards
                      (``ita_mac_insert_action``)
  ``l3``              ``{"ipv4", "ipv6", "trap_ipv4_options", "trap_router_ipv4",
                      "trap_router_ipv6", "miss_trap"}``: the ``L3_CTRL`` bits, each default
                      false; ``"router_ipv4"``, ``"router_ipv6"``: the router addresses;
                      ``"router_macs"``: list of ``{"port", "mac"}`` (``ita_l3_wait_ready``,
                      ``ita_router_mac_set``, ``ita_l3_config``)
  ``next_hops``       list of ``{"index", "action": "forward" | "drop" | "trap" | "group",
                      "port", "dmac", "group", "vlan", "mpls"}`` (``ita_nexthop_write``):
                      ``port`` and ``dmac`` of a forward, ``group`` of a group entry;
                      ``"vlan": {"op": "push" | "pop" | "rewrite", "vid", "pcp", "dei",
                      "qinq"}`` and ``"mpls": {"op": "push" | "pop" | "swap", "labels": [one
                      or two], "tc", "ttl"}`` are the edits of the packet editor chapter (a
                      ``ttl`` sets the pushed labels' TTL, else they copy the IP TTL)
  ``routes``          list of ``{"prefix": "10.1.0.0/16" | "2001:db8::/48", "next_hop"}``
                      (``ita_route_add``; IPv6 prefixes up to /64; ``/0`` is the default
                      route of the family)
  ``mcast_groups``    list of ``{"group", "prune", "members": [{"port", "queue", "edit"}]}``
                      (``ita_mcast_init`` once, ``ita_mcast_group_create``,
                      ``ita_mcast_member_add`` per member; ``prune`` default true, ``edit``
                      the member's edit index, default 0: no edit). The group the driver
                      built is read back through the table access and checked against the
                      members in order before the model takes it
  ``flooding``        ``{"mode": "all" | "port" | "vlan", "broadcast", "ports": [{"port",
                      "enable", "group"}]}`` (``ita_flood_config``, ``ita_flood_group_set``;
                      ``mode`` default ``"all"``, ``broadcast`` default true)
  ``mirror``          ``{"enable", "port", "queue", "ingress_ports": [ports]}``
                      (``ita_mirror_config``; ``enable`` default true, ``queue`` default 0)
  ``scheduler``       ``{"period", "shaper_overhead", "dwrr_overhead", "quantum_shift",
                      "queues", "ports", "groups"}``, defaults the registers' reset values
                      (``ita_sched_config``); ``queues``: list of ``{"port", "queue",
                      "dwrr", "weight", "shaper"}`` (``ita_sched_queue``), ``ports``: list of
                      ``{"port", "shaper"}`` (``ita_sched_port``), ``groups``: list of
                      ``{"port", "level", "shaper"}``, the DWRR group's place among the strict
                      priorities (``ita_sched_group``); a ``shaper`` is ``{"rate_bps",
                      "burst"}`` (rate field by ``ita_sched_rate`` at 625 MHz)
  ``admission``       ``{"global_cells", "trap_cells", "ports": [{"port", "cells"}],
                      "queues": [{"queue", "alpha", "min_cells"}]}`` (``ita_adm_limits``,
                      ``ita_adm_port_limit``, ``ita_adm_queue``; ``alpha`` the code 0 to 9,
                      10 to 15 no dynamic threshold; a limit left out keeps its value)
  ``egress``          list of ``{"port", "ready_pct": 1..100, "pause"}``: sink back-pressure
                      and pause of a port (the testbench's MAC models)
  ``ingress_load``    percent of the core bus, 1..100: each port's frames are spaced on the
                      wire (a fixed gap after every frame, from the configuration's port count
                      and core bus width) so that all MAC ports sending their longest frames
                      together offer at most that share of the core bus's bytes; none (default)
                      sends at the 25G line rate. An ``"exact"`` scenario run in a
                      configuration whose ports carry more than its core bus (Lab-min: four
                      25G ports, 80 Gb/s of 128-bit bus at 625 MHz) needs it: an ingress
                      overflow drop is timing-dependent
  ``traffic``         list of ``{"port", "pcap": <file, relative to the scenario>}``,
                      ``{"port", "random": <frames>}`` or ``{"port", "routed": <frames>}``
                      (``"port": -1`` spreads a pcap); ``random`` draws the test's mixes (every
                      header stack, the scenario's stations and groups as destinations),
                      ``routed`` IP frames of the mix sent to the port's router MAC with a
                      destination inside one of the scenario's routes of the frame's family
  ==================  =======================================================================

  The model follows the set-up of every key. The scheduler and admission settings change
  timing and admission drops, which it does not predict frame by frame: such runs are
  checked as ``"accounted"``, and the scheduler's grant order is not checked by a scenario
  (``sched_top`` does that). ``dv/sim/ita_scenario.py`` turns the JSON file into the command
  file the test reads (its lines are listed in ``dv/top/ita_scenario_cfg.sv``). The scenarios
  of the test suite are in ``dv/tests/cases/`` (``scenario_*.json`` with their generated
  ``.cmd``; ``scenario_check`` regenerates them), one per feature area, each run in Lab-min by
  the test of its name: ``scenario_routing`` (router MACs, IPv4 and IPv6 routes, next hops
  with VLAN and MPLS edits), ``scenario_mcast`` (groups, flooding, mirroring),
  ``scenario_sched`` (scheduler and admission), ``scenario_learn`` (learning and aging) and
  ``scenario_lab`` (ports, stations, back-pressure and pause; test ``sim_scenario``).

With ``PCAP`` or ``SCENARIO``, ``OUT`` (default ``build/sim/out``) receives
``egress_port<n>.pcap`` per egress port (the CPU port last), ``decisions.jsonl`` and, for a
scenario, ``counters.json``. ``decisions.jsonl`` has one record per input frame of the pcap
files, in their order (``"frame"`` is the index): the parse fields and the decision as the
block produced them (observed at its parser and resolver interfaces and bound to the frame by
its ingress port, bytes and packet tag), with the group, flood and mirror fields and, for a
routed frame, the next hop and its edit instructions; ``"copies"``, one entry per copy (one
for a unicast decision, the replicator's copies of a group, flood or mirror decision) with its
port, queue and edit index, and the egress port and latency in core cycles where it was
delivered (else why not); what became of the frame; ``"model_agrees"``, whether the reference
model agreed with what the block did to the frame (``true`` when no field differs and no copy
that the model delivers was lost); and ``"model_mismatch"``, the fields in which the model's
view differs (empty when they agree; a difference also fails the run). A frame the block took
no decision on carries ``"parsed": false``, its reason and ``"model_agrees"`` (``true`` when
the model drops it at ingress too, ``false`` when the block did not take it or took it
unobserved, ``null`` for a frame of the file that was not sent). With a
scenario, the random and routed frames have records too (after the pcap frames, in the order
they were drawn). ``counters.json`` lists every counter (index as in the register reference)
read through the driver from a snapshot after the run, beside the model's count. A scenario run
reads both files back and fails unless there is one record per input frame, in order, none
with a model mismatch, and (``"check": "exact"``) every counter equal to the model's.

Waveforms: ``make sim WAVES=1 [WAVE_FROM=<core cycle>] [WAVE_CYCLES=<n>]`` builds the testbench
with Verilator's FST tracing (in its own build directory, ``build/dv_top_<edge|lab>_waves``,
kept between runs) and writes ``build/sim/waves.fst`` of the core cycles ``WAVE_FROM``
(default 0) to ``WAVE_FROM + WAVE_CYCLES`` (default 20,000), so that a long run stays small:
the file's first time stamp is the core-clock edge that starts cycle ``WAVE_FROM``, its last
the edge that starts cycle ``WAVE_FROM + WAVE_CYCLES`` (or the end of the run, if sooner). Time
is in picoseconds (a core cycle is 1,600 ps); the hierarchy starts at ``ita_tb_top``, the
block is its instance ``dut``.

One test alone with waves: ``make test TESTS='^<name>$' WAVES=1 CONFIG=<edge_switch|lab_min>
[WAVE_FROM=<n>] [WAVE_CYCLES=<n>]`` (top-level tests; ``CONFIG`` on the command line runs the
top-level tests in that configuration only, so that only one testbench is built with
tracing). Every run of the test (one per seed of its line in ``dv/tests.list``) writes
``build/tests/runs/<n>.fst``, named at the end of its result line, for example
``make test TESTS='^random_unicast$' WAVES=1 CONFIG=lab_min``. The suite's build directory is
made anew by every ``make test``, so each such call builds the tracing testbench again.

Open the file in a waveform viewer such as GTKWave: ``gtkwave build/sim/waves.fst`` (or the
path of the result line); ``fst2vcd`` from the same package converts it to VCD for other tools.

Verilator ignores ``$dumpoff`` and ``$dumpon`` (its manual, "Input Languages", "Language
Keyword Limitations"), so the window is kept by the trace object itself: the build with
tracing runs the testbench's own simulation loop (``dv/top/ita_tb_main.cpp``) instead of
Verilator's ``--main``; ``ita_tb_top`` calls it through DPI-C at the window's edges to open the
FST file and to close it, and the loop writes every time step in between. The file is also
closed when the run ends before the window does: at ``$finish``, at a failing test's exit and
at the run's CPU-time or wall-clock limit (the verdict stays that of the limit). The build
without tracing keeps Verilator's ``--main`` and has no trace code.

Run here: ``make sim WAVES=1 CONFIG=lab_min WAVE_FROM=20000 WAVE_CYCLES=2000`` (Lab-min, test
``sim``, about 115,000 core cycles) wrote 5.6 MB, time stamps 31,999,200 ps to 35,199,200 ps
(the edges that start cycles 20,000 and 22,000; 17,761 time steps, read back with ``fst2vcd``);
``make test TESTS='^random_unicast$' WAVES=1 CONFIG=lab_min WAVE_FROM=10000 WAVE_CYCLES=3000``
passed both seeds and wrote two files of 0.67 and 0.68 MB, 15,999,200 ps to 20,799,200 ps. In
Edge-switch the testbench with tracing built in 7.6 minutes on a loaded machine (480 s of CPU;
``ITA_WAVES=1 dv/top/ita_top_build.sh edge`` with two jobs, the build of ``make sim WAVES=1``,
which gives it four) and its test ``sim`` (run by ``dv/top/ita_top_run.sh`` with the plusargs of
``make sim WAVES=1``) passed with windows of 2,000 cycles from cycle 20,000 (0.76 MB, before the
traffic starts) and from cycle 30,000 (8.6 MB, time stamps 47,999,200 ps to 51,199,200 ps). A
run ended by a failing test, by its CPU-time limit and by its wall-clock limit each left a file
that ``fst2vcd`` reads (Lab-min).
