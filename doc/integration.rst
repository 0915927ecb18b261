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

Four kinds of clock: the core clock (625 MHz), one clock per MAC port (390.625 MHz, one per
port; the ports need not be related), the CPU stream clock (390.625 MHz in the testbench; any
frequency up to the core clock works) and the control clock (200 MHz). Each reset input is
active low, may assert asynchronously, and is synchronized inside the block in its own domain.
Hold every reset for at least four cycles of its slowest clock after that clock runs. Any reset
order works; while the core is in reset, register accesses answer SLVERR after the control
unit's timeout.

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
path between two clocks to the smaller of their periods and does not check hold between them.

Bring-up
--------

After reset every port is enabled with default VLAN 1, learning off, and the destination-miss
policy is trap to the CPU. Install forwarding entries with the indirect table access
(``TBL_MAC``, ``INSERT``), then send traffic. Counters are read through ``TBL_COUNTER`` or, for
a consistent set, after ``SNAP_CTRL.go`` through ``TBL_SNAPSHOT``.

Tools
-----

The make targets call the standard tools, found on ``PATH`` (``.ci/run`` checks them first):
Verilator 5 (``/usr/local/bin/verilator``, ``--binary --timing --assert``), slang, Yosys with
the ``read_slang`` front end, SymbiYosys with Yices, Verible (``verible-verilog-format``),
GCC for the software check, and Python 3 with ``venv``; ``.ci/run`` installs scapy 2.8.0 and
the PeakRDL packages named in ``sw/Makefile`` into ``.venv``. ``make synth`` and ``make pnr``
also need the OpenROAD flow with its ASAP7 platform (``FLOW_HOME``, default ``/opt/orfs/flow``).

Sign-off: place and route
-------------------------

``make pnr`` (``syn/run_pnr.sh``, ``syn/pnr_check.tcl``) runs the stock OpenROAD flow for ASAP7
(``FLOW_HOME``) on Lab-min, the smallest configuration (``CONFIG=`` selects another):
synthesis, floorplan, placement, clock tree, global and detailed routing and parasitic
extraction, with the settings of ``syn/config.mk`` (slow corner ``WC`` for optimization,
``CORNERS = WC BC``) and the SDC of ``syn/``. ``UNIT=<module>`` places one unit alone with
``syn/ita_unit.sdc`` (its clocks at the stated frequencies, 30 % of the core period as input and
output delay on every port, the reset ports included after placement); without it the whole
``ita_switch_top`` with ``syn/ita_switch_top.sdc``. The script writes the flow's
``config.mk`` into ``build/pnr/<config>[_<unit>]``, runs the flow there, and checks: the router's
DRC count (its metrics) is zero, every signal net with two or more pins has a wire, and the
worst setup and hold slack at ``WC`` and at ``BC`` (the final database with its extracted
parasitics, propagated clocks) is not negative. A missing report fails the run.

Lab-min is past 40,000 cells (the units timed alone below add up to well over that), so it is
placed unit by unit, smallest first, one layout at a time (``NUM_CORES=2``). Results of
``make pnr UNIT=<unit>`` (Lab-min; cells after placement, without fill and tap cells; run time
of the whole flow on the shared, loaded machine):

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
   * - ``ita_replicator``
     - 7,061 (after clock-tree synthesis)
     - not finished
     - not finished
     - +709.1 / +3.9 ps worst of both corners after global routing (flow metrics)
     - see WC
     - over two hours, detailed routing not finished (264 violations at half of its first pass)
   * - ``ita_rr_arbiter`` (common cell, ``ITA_UNIT_PARAMS="N 4"``: a check of the flow and the
       script end to end, not a unit of the top level)
     - 88
     - all nets / 0
     - PASS
     - +325.0 / +134.0 ps
     - +498.9 / +64.7 ps
     - 49 min

Order of the remaining units by their synthesized cell count in Lab-min (unit chapters,
``make synth UNIT=<module> CONFIG=lab_min``): ``ita_action_resolver`` 19,490,
``ita_buffer_manager`` 42,179, ``ita_queue_manager`` 45,412, ``ita_lpm`` 79,028,
``ita_parser`` 99,786; not synthesized alone in Lab-min: ``ita_ingress_aggregator``,
``ita_exact_match``, ``ita_egress_dispatcher`` (its scheduler alone 32,185), ``ita_ctrl`` and
``ita_observe``. The run times were taken on a shared machine with a load average of about 40
on 8 cores; most of the arbiter's 49 minutes went to reading the Liberty files (12 to 20 s
each, both corners, at every step of the flow).

Units not placed in this release are listed in :doc:`known_issues`.

Simulation runs
---------------

``make sim`` runs the top-level test ``sim`` of Edge-switch (``CONFIG`` of ``dv/sim/run_sim.sh``
is its third argument, ``edge`` or ``lab``) in one of three modes, and prints the frames in
and out per port, the drops by reason from the block's counters, latency and throughput, and
the functional coverage of the run; a line ``progress: ...`` appears every five seconds of
wall time on a long run.

* Without options: mixed random traffic on every port and the CPU port.
* ``PCAP=<file> [PORT=<n>] [OUT=<dir>]``: the frames of an Ethernet pcap (link type 1; any other
  link type, or a file that cannot be read, ends the run with a message and a non-zero exit)
  go into port ``n``, or are spread over the ports; a forwarding entry is installed for every
  destination.
* ``SCENARIO=<file.json> [OUT=<dir>]``: a scenario sets the run up through the software driver
  in ``sw/`` over DPI-C, as an integrator's software would, and gives the traffic. Its keys,
  each optional (any other key is an error, so that a scenario never names a setting the
  block does not have):

  ==================  =======================================================================
  Key                 Value
  ==================  =======================================================================
  ``description``     text, ignored
  ``miss_policy``     ``"trap"``, ``"drop"`` or ``"flood"``
  ``ports``           list of ``{"port", "enable", "learn", "default_vid"}``
  ``mac_entries``     list of ``{"vid", "mac": "aa:bb:cc:dd:ee:ff", "port", "static"}``
  ``egress``          list of ``{"port", "ready_pct": 1..100, "pause"}``: sink back-pressure
                      and pause of a port
  ``traffic``         list of ``{"port", "pcap": <file, relative to the scenario>}`` or
                      ``{"port", "random": <frames>}`` (``"port": -1`` spreads a pcap)
  ==================  =======================================================================

  ``dv/sim/ita_scenario.py`` turns the JSON file into the command file the test reads; the
  scenarios of the test suite are in ``dv/tests/cases/`` (``scenario_*.json`` with their
  generated ``.cmd``). Routes, next hops, multicast groups, scheduler and admission settings
  are not scenario keys yet.

With ``PCAP`` or ``SCENARIO``, ``OUT`` (default ``build/sim/out``) receives
``egress_port<n>.pcap`` per egress port (the CPU port last), ``decisions.jsonl`` and, for a
scenario, ``counters.json``. ``decisions.jsonl`` has one record per input frame of the pcap
files, in their order (``"frame"`` is the index): the parse fields and the decision as the
block produced them (observed at its parser and resolver interfaces and bound to the frame by
its ingress port and bytes), the copy's egress port and latency in core cycles, what became of
it, and ``"model_mismatch"``, the fields in which the reference model's view differs (empty
when they agree; a difference also fails the run). A frame the block took no decision on
carries ``"parsed": false`` and its reason. ``counters.json`` lists every counter (index as in
the register reference) read through the driver from a snapshot after the run, beside the
model's count.

Waveforms: ``make sim WAVES=1 [WAVE_FROM=<core cycle>] [WAVE_CYCLES=<n>]`` builds the testbench
with Verilator's FST tracing (in its own build directory) and writes ``build/sim/waves.fst`` for
the core cycles ``WAVE_FROM`` (default 0) to ``WAVE_FROM + WAVE_CYCLES`` (default 20,000). One
test of the suite alone with waves: ``make test TESTS=<name> WAVES=1`` (top-level tests; each
run writes ``build/tests/runs/<n>.fst``). Open the file in a waveform viewer such as GTKWave
(``gtkwave build/sim/waves.fst``).
