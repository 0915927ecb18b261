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
the PeakRDL packages named in ``sw/Makefile`` into ``.venv``. ``make synth`` also needs the
OpenROAD flow with its ASAP7 platform (``FLOW_HOME``, default ``/opt/orfs/flow``).
