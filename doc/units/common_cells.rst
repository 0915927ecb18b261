Common cells
============

The common cells (``rtl/common``, file list ``rtl/common.f``) are the only place where the
design touches technology or crosses a clock or reset domain: every RAM is an ``ita_ram_1p`` or
``ita_ram_1r1w``, every clock gate an ``ita_clock_gate``, every crossing an ``ita_sync_2ff``,
``ita_reset_sync`` or ``ita_async_fifo``. The rest are small flow-control blocks shared by the
units. Every cell resets synchronously (active low ``i_rst_n``) where it has control state,
checks its parameters at elaboration and carries its concurrent assertions at the end of the
module. Handshake names follow :doc:`../interfaces` (section "Handshake conventions").

Cells
-----

``ita_sync_2ff`` (two-flop synchronizer)
  Level signals into the ``i_clk`` domain through two flops with fixed names, ``sync_meta_r``
  and ``sync_out_r``, so that timing constraints find every crossing by name. ``WIDTH > 1``
  only for Gray-coded buses or unrelated flags. Latency: the output follows two to three
  ``i_clk`` edges after the input settles. Reset loads ``RESET_VALUE`` into both stages.

``ita_reset_sync`` (reset synchronizer)
  An ``ita_sync_2ff`` with no reset of its own: the active-low reset input may assert and
  deassert at any time; ``o_rst_n`` asserts and deasserts only at ``i_clk`` edges, two edges
  after the input change (three when the change falls in the instant of an edge, where the
  capture edge is undetermined). Assertion is synchronized too, since every register of the
  design resets synchronously; the input must stay low for at least two clock cycles. The
  assertions allow either capture edge: a change of ``o_rst_n`` follows an input level sampled
  one or two edges earlier, and an input level sampled at three edges in a row is on the
  output two edges after the first.

``ita_cdc_bus`` (held-bus crossing)
  A ``WIDTH``-bit value into another clock domain as a held bus with a request/acknowledge
  toggle pair, for values that may change by more than one step between transfers (a
  committed FIFO pointer, a set of running counts). Source side: when the last transfer has
  been captured (``o_src_idle``) and ``i_src_send`` is high, ``i_src_data`` is loaded into
  the hold register (``o_src_hold``) and the request toggle flips; the hold register does
  not change again until the capture. Destination side: the request toggle crosses through
  ``ita_sync_2ff``; in the cycle it differs from the acknowledge toggle the hold register
  has been stable for at least two destination edges, ``o_dst_capture`` is high with the
  value on ``o_dst_held`` (usable in that cycle), ``o_dst_data`` takes it at the edge (reset
  0) and the acknowledge toggle flips and crosses back through ``ita_sync_2ff``. A round
  trip takes about three cycles of each clock. Each side has its own reset input, which the
  user combines so that either side's reset resets both; the hold register has no reset (a
  transfer in flight at a source reset is captured with the value it started with; after
  reset the toggles agree). The hold register into the destination is a max-delay path of
  one destination period. Assertions: the hold register is stable between loads, a load only
  when idle, one capture per transfer, the captured value is the hold register's. Users:
  ``ita_async_fifo`` (packet mode: the committed write pointer) and
  ``ita_ingress_drop_count`` (the drop counts of an ingress port). Unit bench
  ``ita_cdc_bus_tb`` (``make test``).

``ita_pipe_reg`` (pipeline register)
  One valid/ready stage with registered ``o_valid`` and ``o_data``; ``o_ready = !o_valid ||
  i_ready`` is combinational through the stage. Latency one cycle, one transfer per cycle.

``ita_skid_buffer`` (skid buffer)
  Two entries, registered ``o_ready``, ``o_valid`` and ``o_data``: no combinational path from
  ``i_ready`` to ``o_ready``. Latency one cycle, one transfer per cycle. Occupancy for callers
  that reserve space: none when ``!o_valid``, one when ``o_valid && o_ready``, two when
  ``!o_ready``; a word offered while at most one is held is always taken.

``ita_fifo_sync`` (single-clock FIFO)
  First-word-fall-through, ``DEPTH`` entries (any value from 2), one push and one pop per
  cycle. ``o_count``, ``o_empty``, ``o_full`` and ``o_almost_full`` (``o_count >=
  ALMOST_FULL``) are registered. Push while full and pop without ``o_valid`` are illegal
  (assertions). An array that ``ita_ram_1r1w`` keeps in flops (see the mapping rule below) is a
  flop array read through a multiplexer: ``o_valid`` rises the cycle after the first push. An
  array it maps to macros is an ``ita_ram_1r1w`` feeding a skid buffer, with a bypass for a
  push into an empty FIFO, so ``o_valid`` and ``o_data`` are registers; ``o_valid`` may then
  lag ``o_empty`` by up to three cycles after a push, and one pop per cycle is sustained.
  ``WR_REG = 1`` registers the RAM's write request in the wrapper (``WR_PIPE``, no read
  bypass): the entry reaches the array one cycle after its push and is fetched from the cycle
  after that (``o_valid`` lags by up to four cycles), so ``i_data`` may come from logic
  while every macro pin comes from a register; the bypass of a push into an empty FIFO (no
  entry in the RAM, its write register or in flight) still shows the word the next cycle.
  Every storage style shows a push into an empty FIFO on ``o_valid`` one cycle later.

``ita_async_fifo`` (dual-clock FIFO)
  ``DEPTH`` a power of two, at least 4; write side ``i_wr_valid``/``o_wr_ready``, read side
  ``o_rd_valid``/``i_rd_ready``; one entry per read clock sustained. ``OUT_REG = 1``: the
  word read from the RAM passes a two-entry output buffer (skid buffer), so ``o_rd_valid``
  and ``o_rd_data`` are registers. ``OUT_REG = 0``: while the output buffer is empty the word
  is offered in the cycle it arrives from the RAM (its read data through a 2:1 select, one
  read cycle less), and enters the buffer unchanged if it is not taken then; the reader treats
  ``o_rd_data`` as a RAM output (selects only before its next register). ``o_wr_free`` and
  ``o_rd_count`` are conservative. ``PACKET_MODE = 0``: the write pointer crosses in Gray
  code; the fetch logic compares the synchronizer's output with the Gray code of its fetch
  pointer (equal codes mean equal pointers), so the RAM read starts in the cycle after the
  second synchronizer edge; ``o_rd_count`` comes from the binary pointer register one cycle
  later. A word written at a write-clock edge is on ``o_rd_valid`` after three to four
  read-clock edges (``OUT_REG = 1``). The compare needs no Gray-to-binary conversion in front
  of the RAM's read enable. The earlier fetch moves
  every stream-mode crossing by one read cycle; the three Lab-min tests that failed with it
  were checks that depended on that timing (test plan, "Dual-clock FIFO fetch").
  ``PACKET_MODE = 1``: entries become readable only after ``i_wr_commit`` (a write in the same
  cycle is included); ``i_wr_drop`` rewinds the write pointer to the last commit (a write in
  the same cycle is discarded); commit and drop never come in the same cycle (assertion). The
  committed pointer crosses through ``ita_cdc_bus``: the hold register is loaded in the
  commit cycle itself (later only for commits that came during a transfer, marked by a reset
  flag: the send rule never compares the hold register, which has no reset, so the read side
  is known out of reset at gate level; ``gate_xreset_fifo`` of ``make test``), and the read side
  uses the held bus in the cycle the synchronized toggle arrives (the bus has been stable for
  two read-clock edges then), before its capture register; the synchronizer keeps its two
  flops. Either reset
  input resets both sides (each crosses to the other side through ``ita_sync_2ff``); while in
  reset the write side refuses writes and the read side offers nothing. Storage is an
  ``ita_ram_1r1w`` with separate clocks. Timed alone with the ingress aggregator's parameters
  (packet mode, ``OUT_REG = 0``): ``make synth UNIT=ita_async_fifo CONFIG=edge_switch
  ITA_UNIT_PARAMS="WIDTH 512 DEPTH 64 PACKET_MODE 1 OUT_REG 0"`` 6,086 cells, 2,684.4 um2, and
  ``CONFIG=lab_min ITA_UNIT_PARAMS="WIDTH 128 DEPTH 256 PACKET_MODE 1 OUT_REG 0"`` 2,128 cells,
  1,397.4 um2 (the RAM on macros), no failing endpoint. The unit's SDC gives both clock ports
  the port period (2,560 ps, by their names): read clock worst slack +1,715.4 ps (Edge-switch)
  and +1,656.6 ps (Lab-min), write clock +1,853.9 ps and +1,952.4 ps, the crossings' max-delay
  bounds +1,589.4 ps and +1,631.3 ps (583 and 334 paths), the worst from the write pointer
  into ``o_wr_free``. The read side was not timed at the core period, at which the aggregator
  runs it.

``ita_rr_arbiter`` (round-robin arbiter)
  ``N`` requesters, one-hot ``o_grant`` combinational from ``i_req`` and the state; the user
  reports the granted beat with ``i_accept`` (and ``i_last``). A grant offered and not
  accepted stays on its requester while it requests. With ``HOLD_FOR_PACKET`` the grant is
  locked on a requester from its first accepted beat to the accepted beat with ``i_last``.
  Priority rotates after each accepted grant (packet), so a requester that keeps requesting
  waits for at most ``N - 1`` grants (packets) to others. ``o_grant_idx`` and ``o_locked``
  expose the state for hierarchical schedulers. Latency none. Its pick is ``ita_rr_pick`` and
  its index ``ita_onehot_to_idx``; the SymbiYosys proof (``dv/formal/ita_rr_arbiter.sby``)
  reads all three files.

``ita_rr_pick`` (round-robin pick)
  Combinational pick of one of ``N`` requesters from a one-hot pointer to the one served last
  (held by the user): the lowest request above the pointer, else the lowest request; with a
  zero pointer the lowest request (a fixed-priority pick). Gives the pick one-hot and its
  index. Used by ``ita_rr_arbiter``, the DWRR pick of ``ita_sched_port`` and the lowest-slot
  pick of the replicator's ``ita_rep_emit``.

``ita_onehot_to_idx`` (one-hot to index)
  The index of the set bit of a one-hot or zero vector (zero for none), as an OR of the set
  bits' indices, one OR level per index bit. Used by ``ita_rr_pick``, ``ita_rr_arbiter`` and
  the egress scheduler's grant index.

``ita_credit_counter`` (credit counter)
  ``MAX`` credits after reset; ``i_take`` (only while ``o_available``) uses one, ``i_return``
  (only below ``MAX``) gives one back, both in one cycle leave the count unchanged.
  ``o_credits`` and ``o_available`` are registered, one cycle after the take or return.

``ita_clock_gate`` (clock gate)
  ``o_clk`` pulses in the cycles whose starting edge saw ``i_en`` or ``i_test_en`` high; the
  enable is latched while the clock is low. With ``ITA_USE_ASAP7_MACROS`` it is the ASAP7
  cell ``ICGx1_ASAP7_75t_R``, otherwise a behavioural latch-and-AND model.

``ita_ram_1p`` and ``ita_ram_1r1w`` (RAM wrappers), ``ita_ram_pkg``
  ``ita_ram_1p``: one access per cycle (``i_en``, ``i_we``), read data ``LATENCY`` (1 or 2)
  cycles after the read; with ``LATENCY = 2`` an output register also cuts the macro-row
  multiplexer from the next stage; with ``REQ_PIPE = 1`` the request (enable, write enable,
  address, data) is registered, one copy per macro row loaded only by accesses to that row, so
  every macro pin comes from a register, and the access and its read data come one cycle
  later. ``ita_ram_1r1w``: one write and one read per cycle, read
  data one read-clock cycle later; with ``DUAL_CLOCK = 0`` a read of the address written in
  the same cycle returns the old word. Output data is undefined after a cycle without a read
  (the macro models scramble it). No reset of the contents. See the next section for the
  storage.

  Reset inputs for the assertions only: ``ita_ram_1p`` has ``i_rst_n`` and ``ita_ram_1r1w``
  has ``i_rst_n`` (its ``i_clk`` domain) and ``i_rd_rst_n`` (the read clock's domain, used
  only with ``DUAL_CLOCK = 1``; a single-clock caller connects its own reset to both). Each
  caller connects its synchronized reset of that domain (``ita_async_fifo`` its internal
  write-side and read-side resets). They reset no state and reach no logic: every
  concurrent assertion of the wrappers is ``disable iff`` on the reset of its clock's
  domain, because a caller's enables and addresses may be random at the first clock edges,
  before its own reset has reached its registers. Synthesis leaves the inputs unconnected
  (the assertions are outside ``SYNTHESIS``).

Registered write stage of ``ita_ram_1r1w`` (``WR_PIPE``)
  With ``WR_PIPE = 0`` (default) the write request goes from the ports straight to the array.
  In macro mode one address or enable bit then drives a pin of every macro (284 macros for a
  16384 x 142 array), and the entry-select mask one pin per bit of every packed position.
  With ``WR_PIPE = 1`` the write request is registered and reaches the array one write-clock
  cycle later:

  * Macro mode: one register copy of the request per macro row (enable, macro address, the
    ``WIDTH`` data bits and the one-hot entry select of the packed row), loaded only by writes
    to that row. Each copy drives ``cols`` macros with its enable and address bits, ``2**k``
    data pins per data bit and ``WIDTH`` mask pins per entry-select bit; for 16384 x 142
    (4 rows of 71 macros, 32 entries per row) that is 71, 32 and 142 pins. The copies differ
    in their load enable (the row decode), so Yosys ``opt_merge`` cannot merge them; after
    ``techmap`` and ``dfflegalize`` to enable-less flops each copy's hold multiplexer feeds back
    its own output, which keeps them apart too. Checked with Yosys 0.69 on 16384 x 142 (``proc;
    flatten; opt -full; opt_merge -share_all``, then ``techmap; dfflegalize``): 1,035 flop bits
    remain, the sum of the four row copies (728), the bypass copy (157), the bypass register
    (143) and the read selects (7). This is a manual run, not a make target. A second copy of
    the request (full address and data) drives only the bypass compare, or the flop array when
    the wrapper keeps the array in flops.
  * Read semantics at the ports are those of ``WR_PIPE = 0``, same read latency. With
    ``DUAL_CLOCK = 0`` a read of the address written in the same cycle returns the old word (the
    array has not been written yet); a read in the next cycle, when the pending write lands at
    the same edge as the array read, takes the pending word from a bypass register (compare on
    the full address, so a pending write to another entry of the same packed row, masked off in
    the macros, does not change the word read); from two cycles on the array holds the word.
    The bypass adds one 2:1 multiplexer after the read-side entry multiplexer.
  * ``DUAL_CLOCK = 1``: no bypass across clocks; the caller's window without reads of a word
    being written grows by one write-clock cycle.
  * The write-stage enables are not reset (the wrapper's reset inputs only gate its
    assertions): before the first clock edge a pending write may store an undefined word at an
    undefined address. Every word is
    undefined until written and every write of the caller lands at a later edge, so this is
    not visible at the ports.
  * Cost: ``rows * (1 + macro address bits + WIDTH + 2**k)`` flops for the row copies plus
    ``2 * WIDTH + ADDR_W + 2`` for the bypass. Assertions check that a read of the pending
    word returns it and that every port write reaches the write stage.
  * Tests: ``ita_ram_1r1w_tb.wr_pipe*`` (behavioural, flops in macro mode, 1024 x 20,
    16384 x 14, 16384 x 142 and 256 x 72 in both clock modes), with reads 0, 1 and 2 cycles
    after a write of the same address checked against the testbench's model.

RAM macro mapping
-----------------

Flops or macros (``ita_sram_1p_use_macros``, ``ita_regfile_use_macros`` of ``ita_ram_pkg``):
an array of at most ``FLOP_MIN_MACRO_BITS`` = 1,024 bits is always flops; an array over
``FLOP_MAX_BITS`` = 4,096 bits always maps to macros (the flow refuses larger flop arrays); in
between, the array maps to macros where its best tiling has a smaller footprint than the flops
would, at ``FLOP_BIT_FOOTPRINT`` = 0.763 um2 per bit (Lab-min synthesis gives about 3,125 um2
for a 64 x 64 flop array, against 275 um2, 465 um2 with halo, for one ``fakeregfile_128x64``).
Shallow, wide arrays (4 x 512, for example) thus stay in flops, where a dozen macros would take
more room. The choice does not depend on ``ITA_USE_ASAP7_MACROS``: ``ita_fifo_sync`` takes its
RAM path exactly where the wrapper maps to macros, so simulation and synthesis have the same
cycle timing. Without ``ITA_USE_ASAP7_MACROS`` the wrappers model every array behaviourally
(synthesis stops with an error on an array over 4,096 bits there). With it:

* ``ita_ram_1p`` uses the one-port SRAMs ``fakeram7_*`` and ``fakeram_*`` (one read or one
  write per cycle, no write mask). The array is split into ``rows`` macro rows (high address
  bits) of ``cols`` macros side by side; all macros of a row see the same address.
* ``ita_ram_1r1w`` uses the 1R1W register files ``fakeregfile_*`` (per-bit write mask). A
  narrow entry may be packed ``2**k`` (up to 32) per row of side-by-side macros: the entry is
  replicated at every packed position and the mask writes only the addressed one; the read
  selects the entry after the macro output.

The constant functions ``ita_sram_1p_tiling`` and ``ita_regfile_tiling`` of ``ita_ram_pkg``
choose the macro type and packing with the least total placement footprint (``rows * cols``
times the macro's outline plus the flow's 2 um halo on each side, in ``ita_ram_pkg``); ties go
to fewer macros, then to the smaller packing, then to the lower table index. The footprint,
not the cell area, is the cost, so many small macros lose against fewer large ones.

Tilings checked by the unit testbenches (``make test``, tests ``ita_ram_1p_tb.*`` and
``ita_ram_1r1w_tb.*``; the expected values are worked out by hand from the footprints and
compared with the wrapper's choice, and every build also checks the data path through the
macro models):

====================  ========  =======================  =====  ====  ================
Array (depth x bits)  Wrapper   Macro                    Rows   Cols  Entries per row
====================  ========  =======================  =====  ====  ================
32 x 32               both      flops (1,024 bits)       --     --    --
4 x 512               both      flops (cheaper)          --     --    --
64 x 32               1p        ``fakeram_64x20``        1      2     1
64 x 64               1p        ``fakeram_64x22``        1      3     1
64 x 64               1r1w      ``fakeregfile_64x64``    1      1     1
1024 x 40             1p        ``fakeram_512x8``        2      5     1
300 x 64              1p        ``fakeram7_128x64``      3      1     1
8192 x 512            1p        ``fakeram7_256x256``     32     2     1
1024 x 20             1r1w      ``fakeregfile_128x64``   1      3     8
256 x 72              1r1w      ``fakeregfile_128x64``   1      3     2
16384 x 14            1r1w      ``fakeregfile_128x64``   4      7     32
====================  ========  =======================  =====  ====  ================

Arrays of the design mapped to macros, as Yosys elaborates the top level with
``ITA_USE_ASAP7_MACROS`` (``read_slang ... -G CONFIG=...; select -list t:fakeram*
t:fakeregfile*``, the front end of ``make elab``; grid is rows x columns of the RAM instance):

===============================================================  ======================  ===========
Instance (under ``ita_switch_top``), Lab-min                     Macro                   Grid
===============================================================  ======================  ===========
``u_buffer_manager.g_bank[0..1]``                                ``fakeram7_128x64``     1 x 8
``u_buffer_manager.u_link_a``                                    ``fakeregfile_64x64``   1 x 1
``u_buffer_manager.u_link_b``                                    ``fakeregfile_64x64``   1 x 1
``u_buffer_manager.u_refcount.u_counts``                         ``fakeregfile_32x46``   1 x 1
``u_buffer_manager.u_walker.u_done_queue``                       ``fakeregfile_128x64``  1 x 1
``u_egress_dispatcher.g_port[0..3].u_fifo``                      ``fakeregfile_128x64``  1 x 3
``u_egress_dispatcher.g_port[4].u_fifo``                         ``fakeregfile_128x64``  1 x 4
``u_exact_match.u_buckets.g_copy[0..1].g_sub[0..1]``             ``fakeram_32x46``       1 x 6
``u_ingress_aggregator.g_port[0..4].u_data_fifo``                ``fakeregfile_128x64``  2 x 2
``u_ingress_aggregator.g_port[4].g_cpu_desc.u_desc_fifo``        ``fakeregfile_32x46``   1 x 1
``u_observe.u_cap_match.u_parse_fifo.g_ram.u_ram``               ``fakeregfile_64x64``   1 x 1
``u_observe.u_cap_stage.g_col[0..15].u_ram``                     ``fakeregfile_64x64``   1 x 1
``u_observe.u_capture.u_mem``                                    ``fakeram_32x46``       1 x 26
``u_observe.u_hist.u_bank.u_live_ram``                           ``fakeregfile_128x64``  2 x 2
``u_observe.u_hist.u_bank.u_snap_ram``                           ``fakeregfile_128x64``  2 x 2
``u_observe.u_stats_counters.g_bank[0..8].u_bank.u_live_ram``    ``fakeregfile_32x46``   1 x 3
``u_observe.u_stats_counters.g_bank[0..8].u_bank.u_snap_ram``    ``fakeregfile_32x46``   1 x 3
``u_observe.u_tracer.u_mem``                                     ``fakeram_32x46``       1 x 3
``u_queue_manager.u_desc_free.u_ring``                           ``fakeregfile_64x64``   1 x 1
``u_queue_manager.u_lists.u_desc_ram``                           ``fakeregfile_128x64``  1 x 5
``u_queue_manager.u_lists.u_link_ram``                           ``fakeregfile_64x64``   1 x 1
===============================================================  ======================  ===========

===============================================================  ======================  ===========
Instance (under ``ita_switch_top``), Edge-switch                 Macro                   Grid
===============================================================  ======================  ===========
``u_buffer_manager.g_bank[0..1]``                                ``fakeram7_256x256``    32 x 2
``u_buffer_manager.g_free_list[0..1].u_free_list.u_fifo``        ``fakeregfile_128x64``  2 x 7
``u_buffer_manager.u_head_port``                                 ``fakeregfile_128x64``  8 x 1
``u_buffer_manager.u_link_a``                                    ``fakeregfile_128x64``  4 x 7
``u_buffer_manager.u_link_b``                                    ``fakeregfile_128x64``  4 x 7
``u_buffer_manager.u_refcount.u_counts``                         ``fakeregfile_128x64``  4 x 3
``u_buffer_manager.u_walker.u_done_queue``                       ``fakeregfile_128x64``  1 x 1
``u_egress_dispatcher.g_port[0..7].u_fifo``                      ``fakeregfile_32x46``   1 x 12
``u_egress_dispatcher.g_port[8].u_fifo``                         ``fakeregfile_32x46``   1 x 13
``u_exact_match.u_buckets.g_copy[0..1].g_sub[0..1]``             ``fakeram7_2048x39``    1 x 7
``u_exact_match.u_hitbits``                                      ``fakeregfile_128x64``  4 x 1
``u_ingress_aggregator.g_port[0..8].u_data_fifo``                ``fakeregfile_64x64``   1 x 8
``u_ingress_aggregator.g_port[8].g_cpu_desc.u_desc_fifo``        ``fakeregfile_32x46``   1 x 1
``u_observe.u_cap_match.u_parse_fifo.g_ram.u_ram``               ``fakeregfile_64x64``   1 x 1
``u_observe.u_cap_stage.g_col[0..15].u_ram``                     ``fakeregfile_128x64``  1 x 1
``u_observe.u_cap_stage.u_tag_ram``                              ``fakeregfile_64x64``   1 x 1
``u_observe.u_capture.u_mem``                                    ``fakeram7_256x256``    1 x 5
``u_observe.u_hist.u_bank.u_live_ram``                           ``fakeregfile_128x64``  5 x 2
``u_observe.u_hist.u_bank.u_snap_ram``                           ``fakeregfile_128x64``  5 x 2
``u_observe.u_stats_counters.g_bank[0..5].u_bank.u_live_ram``    ``fakeregfile_32x46``   1 x 3
``u_observe.u_stats_counters.g_bank[0..5].u_bank.u_snap_ram``    ``fakeregfile_32x46``   1 x 3
``u_observe.u_stats_counters.g_bank[6..8].u_bank.u_live_ram``    ``fakeregfile_128x64``  1 x 2
``u_observe.u_stats_counters.g_bank[6..8].u_bank.u_snap_ram``    ``fakeregfile_128x64``  1 x 2
``u_observe.u_tracer.u_mem``                                     ``fakeram_32x46``       1 x 3
``u_queue_manager.u_desc_free.u_ring``                           ``fakeregfile_128x64``  4 x 7
``u_queue_manager.u_lists.u_desc_ram``                           ``fakeregfile_128x64``  4 x 71
``u_queue_manager.u_lists.u_link_ram``                           ``fakeregfile_128x64``  4 x 7
===============================================================  ======================  ===========

The ``u_observe`` rows come from the netlists of ``make synth UNIT=ita_observe`` in both
configurations. This listing was taken once from the tree as it stood; the units' arrays change with their
RTL, so it is a snapshot, not a check. ``syn/macros.mk`` lists every macro type the wrappers
may instantiate for the flow (LEF and Liberty files).

Simulation models of the macros
-------------------------------

``dv/common_cells/macro_models`` holds one model per macro type with the platform's module and
pin names (written for this project from the pin lists; the platform's files are not copied),
built on ``ita_sram_1p_model`` and ``ita_regfile_model``, and a model of
``ICGx1_ASAP7_75t_R``. After a cycle without a read (and, for the one-port SRAMs, after a
write) the read data output takes a random value, so a caller that relies on a held or
write-through output fails its test. ``dv/common_cells/macro_models.f`` lists them; the
``macro`` configurations of ``make test`` and the macro mode of ``make lint`` use it.

Verification
------------

Unit testbenches (``dv/common_cells/<cell>_tb.sv``, file lists ``<cell>_tb.f``, registered in
``dv/tests.list``): each is self-checking against a model written in the testbench (queues,
counters, an associative-array memory, a sequential-search arbiter), runs random traffic from
fixed seeds with ``+verilator+rand+reset+2`` and ``--assert``, with stalls on both sides and a
reset under traffic where the cell has state, and ends with one ``PASS``/``FAIL`` line. The
async FIFO runs at the port and core clock periods in both directions and from the control to
the core clock, in stream and packet mode, behavioural and with macros; the reset synchronizer test places about one
input change in eight exactly on a clock edge. The RAM wrappers' benches hold the wrapper's
reset inputs low for their first 16 cycles (each port's clock) with random enables, write
enables and addresses from time 0, beyond ``DEPTH`` where it is not a power of two
(``ita_ram_1p_tb.lat2``, ``.reqpipe``, ``.macro_300x64``, ``ita_ram_1r1w_tb.depth300``,
``.wr_pipe_300_dual``, ``.force_9x128``): the assertions must stay quiet in reset and still
fire after it (test plan, "RAM wrapper assertions in reset").

Formal proofs (``make formal``, ``dv/formal/*.sby``, SymbiYosys with k-induction, every task
must end in PASS): ``ita_rr_arbiter`` (one-hot grant, grant only to requesters, held offers,
packet hold, fairness bound of ``N - 1``; N = 4 with and without packet hold, N = 3 with it),
``ita_fifo_sync`` with flop storage (no overflow or underflow as input rules; count, flags and
the order of entries, proved with the writer writing its push count; DEPTH 4, 5 and 8, almost-full at 6 of 8) and
``ita_credit_counter`` (count within 0..MAX, flag, count equal to MAX minus the credits held;
MAX 1, 5 and 7). The properties are immediate assertions in the ``FORMAL`` section of each
cell, with helper registers for history, and each is also a concurrent assertion of the cell
that the unit testbenches run in Verilator. A few more immediate assertions of the ``FORMAL``
sections only relate internal state (pointer distance and wait count of the arbiter, storage
contents and pointers of the FIFO) so that k-induction closes; they have no concurrent form. The RAM-backed storage of ``ita_fifo_sync`` and
the async FIFO are checked by simulation only.
