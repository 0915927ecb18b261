Statistics counters
===================

The counter engine (``ita_stats_counters``, ``rtl/observe``) of the observability unit keeps
the 64-bit frame and byte counters per port, per queue and per drop reason. It takes one event
per cycle from each of six sources with no loss, answers table reads of the live counters
(``TBL_COUNTER``) and of the last snapshot (``TBL_SNAPSHOT``), and copies every counter into
the snapshot memory as of one cycle while counting goes on. Its interfaces are in
:doc:`../interfaces` (sections "Statistics events" and "Table access"), the counter index layout
in :doc:`../registers`, and the snapshot control in :doc:`control_unit`.

Files
-----

=========================  =================================================================
File                       Contents
=========================  =================================================================
``ita_stats_pkg.sv``       banks, counter row, index layout, pipeline records
``ita_stats_bank.sv``      one bank: live and snapshot RAMs, read-modify-write pipeline with
                           forwarding, snapshot copy on first update, background copier
``ita_stats_counters.sv``  event registers and mapping, nine banks, snapshot control, table
                           read sequence
=========================  =================================================================

Banks
-----

A counter pair (frames and bytes of one port, queue or reason and direction) is one 128-bit row
(``ita_stats_row_t``: bytes in 127:64, frames in 63:0), so one read-modify-write updates both.
The rows are split into banks so that no bank ever gets two updates in one cycle:

===================  =============  =====================  ==================  =============
Bank                 Rows           Updated by             Edge-switch         Lab-min
===================  =============  =====================  ==================  =============
``BANK_RX``          ``NA`` ports   ``i_evt_rx``           9 x 128             5 x 128
``BANK_TX``          ``NA`` ports   ``i_evt_tx``           9 x 128             5 x 128
``BANK_PORT_IDRP``   ``NA`` ports   ``i_evt_idrop``        9 x 128             5 x 128
``BANK_PORT_DROP``   ``NA`` ports   ``i_evt_drop``         9 x 128             5 x 128
``BANK_RSN_IDRP``    32 reasons     ``i_evt_idrop``        32 x 128            32 x 128
``BANK_RSN_DROP``    32 reasons     ``i_evt_drop``         32 x 128            32 x 128
``BANK_Q_ENQ``       ``NQ`` queues  ``i_evt_enq``          72 x 128            20 x 128
``BANK_Q_DEQ``       ``NQ`` queues  ``i_evt_deq``          72 x 128            20 x 128
``BANK_Q_DROP``      ``NQ`` queues  ``i_evt_drop``         72 x 128            20 x 128
===================  =============  =====================  ==================  =============

A port's dropped frames and bytes and a reason's counters have two sources (drops before the bus
and drops at the join), which may hit the same port or reason in the same cycle; they are kept
in two banks each and added when read. Every bank has a live RAM and a snapshot RAM of the same
shape (``ita_ram_1r1w``, one write and one read port). Every bank's RAMs map onto the platform's
register-file macros (the RAM wrapper's ``FORCE_MACROS``, since most banks are smaller than the
wrapper's flop limit of 4,096 bits), so every counter is in SRAM, none in flops.

Event rates and how they fit
----------------------------

The statistics-event interface gives each of the six sources at most one event per cycle, and
all six may fire in the same cycle; a drop event updates up to three counter rows and an
ingress drop two, so up to nine row updates arrive in one cycle. They fit without any
pre-accumulation because every row update of a cycle goes to a different bank, and every bank
accepts one update per cycle sustained, back-to-back updates of the same row included
(forwarding in the bank pipeline, below). At Edge-switch line rate with minimum-size frames
(eight 25 Gb/s ports, 84 bytes on the wire per 64-byte frame) the receive and transmit sources
carry about 0.48 events per 625 MHz cycle each; the queue sources carry one event per enqueued
or dequeued copy, which multicast raises towards, but not past, one per cycle. Every bank
therefore sees idle cycles, which the table reads and the snapshot copier use.

Event-to-counter map
--------------------

Events are registered at the input (valid bits reset, fields loaded with their valid) and reach
the banks one cycle later; all banks see an event in the same cycle. The core reset sets every
counter to zero; events presented while it is asserted are not counted.

================  ========================================================  ============
Event             Rows updated (frames + 1, bytes + ``bytes``)              Counters
================  ========================================================  ============
``i_evt_rx``      ``BANK_RX[port]``                                         port k 0, 1
``i_evt_tx``      ``BANK_TX[port]`` (egress port)                           port k 2, 3
``i_evt_idrop``   ``BANK_PORT_IDRP[port]``, ``BANK_RSN_IDRP[reason]``       port k 4, 5;
                                                                            reason
``i_evt_drop``    ``BANK_PORT_DROP[port]``, ``BANK_RSN_DROP[reason]``, and  port k 4, 5;
                  ``BANK_Q_DROP[qid]`` when ``has_qid``                     reason;
                                                                            queue k 4, 5
``i_evt_enq``     ``BANK_Q_ENQ[qid]``                                       queue k 0, 1
``i_evt_deq``     ``BANK_Q_DEQ[qid]``                                       queue k 2, 3
================  ========================================================  ============

An event naming a port at or past ``NA`` or a queue at or past ``NQ`` is not counted and fires
an assertion. ``has_qid`` is only read on drop events.

Read-modify-write pipeline
--------------------------

Each bank runs a six-stage pipeline that never stalls; one operation enters per cycle. An
operation is an event update (always taken when present), else a pending live table read, else a
background snapshot copy. Reads and copies are updates with a zero increment, so all three kinds
follow the same rules and write the row back.

======  ============================================================================
Stage   Work
======  ============================================================================
0       arbitrate; read the live RAM and the row's init and epoch bits; compare the
        row with the four operations ahead (stages 1 to 4)
1       RAM data; substitute the complete value of an operation three or four ahead
2       pick the low halves (one ahead: its low sums in stage 3; two ahead: stage 4);
        snapshot decision; two 32-bit adds (frames + increment, bytes + length)
3       pick the high halves (one ahead: its result in stage 4); two 32-bit adds of
        the carries
4       write the row, its init and epoch bits, and (first update since a snapshot
        point) the snapshot RAM; a table read's result leaves here
5       history of the last write (a read issued in the same cycle did not see it)
======  ============================================================================

Forwarding. The RAM read in stage 0 does not show the writes of the four operations ahead (stages
1 to 4; the RAM returns old data for a same-cycle write). Stage 0 finds the youngest of them on
the same row and records its distance ``FWD_1`` .. ``FWD_4`` (the compares use only registered
row indices). Each half of a row is taken from where that operation has it complete: at stage 1,
three ahead is in stage 4 and four ahead in stage 5 (whole rows, so they replace the RAM data);
at stage 2, two ahead is in stage 4 (whole row) and one ahead in stage 3 (low halves only); at
stage 3, one ahead is in stage 4 with its high halves. So updates of one row in consecutive
cycles are all counted, at one per cycle, including carries across the 32-bit split.

Timing. Every stage holds at most one 32-bit add (the 64-bit counters are added as two 32-bit
halves in stages 2 and 3) behind a three-way selection; the RAM output is registered in stage 1
before any arithmetic. Counters wrap modulo 2^64.

Measured alone (``make synth UNIT=ita_stats_counters CONFIG=<configuration>``, OpenROAD flow
synthesis for ASAP7, slow corner, before placement, 1,600 ps): no failing endpoint in either
configuration. Edge-switch: 53,352 cells, 13,530.0 um2 (36 ``fakeregfile_128x64`` and 108
``fakeregfile_32x46`` macros), worst slack +822.5 ps; Lab-min: 51,887 cells, 11,507.5 um2 (162
``fakeregfile_32x46``), worst slack +826.1 ps. Both worst paths start at a bank's stage-2
forwarding-distance register and end in stage 3 (the frame carry register at Edge-switch, the
low-half sum register at Lab-min), through the forwarding selection and the 32-bit add. With
the row reads (both counters of a row per table read, two 32-bit adds side by side): Lab-min
52,593 cells, 11,646.6 um2, worst slack +826.6 ps, the same kind of worst path (``make synth
UNIT=ita_stats_counters CONFIG=lab_min``; Edge-switch not timed again). With the table port's
abort of an access in flight (before the table writes): Edge-switch 54,814 cells, 13,781.1 um2,
worst slack +790.2 ps; Lab-min 52,594 cells, 11,638.7 um2, worst slack +751.4 ps; no failing
endpoint; both worst paths from the table-request input (480 ps input delay) into the table
port's state register ``ts_r`` (``make synth UNIT=ita_stats_counters CONFIG=edge_switch`` and
``CONFIG=lab_min``). With the table writes (``make synth UNIT=ita_stats_counters
CONFIG=edge_switch``, ``CONFIG=lab_min``): no failing endpoint; Edge-switch 55,624 cells, 13,963.3 um2, worst slack +276.5 ps; Lab-min 52,884 cells,
11,778.3 um2, worst slack +239.7 ps. Both worst paths are the write's cycle decision: from the
request's row register (fanout 37) through the compare with each bank's registered event row and
the AND over the counter's banks into a bank's stage-0 selection, and back to a register of the
engine (an unnamed flip-flop in the report). Above the design margin of 160 ps, but the unit's
margin is now this path; a decision registered one cycle ahead (the row compared with the
events at the engine's inputs) would take the compare off it, and is not built.

Snapshot algorithm
------------------

Every row has two state bits in flops, read and written with the RAM's timing and forwarded with
the row: ``init`` (reset 0: the row has not been written since reset and reads as zero, so the
RAMs need no clearing) and ``epoch`` (the snapshot epoch of its last write). An operation
carries the global epoch of the cycle in which it entered stage 0.

1. ``i_snap_go`` (ignored while a snapshot runs) toggles the global epoch, latches
   ``i_snap_clear`` and starts a copier in every bank. The snapshot point is that toggle: it
   holds exactly the events presented on the inputs before the cycle of ``i_snap_go``, in every
   bank alike, so for example the sum of the reason counters equals the sum of the port drop
   counters in every snapshot.
2. An operation whose source (row value after the operation ahead, or the RAM) has a different
   epoch, or is not initialised, is the first on that row since the snapshot point: in stage 4
   it also writes the source value, the row as of the snapshot point (zero if not initialised),
   into the snapshot RAM. With clear set it continues from zero instead of the source value, so
   the live counters restart at the snapshot point without a separate clearing pass.
3. The copier walks every row with copy operations in the bank's idle slots. A row already
   touched since the snapshot point needs no copy (same epoch); every other row is copied by its
   copy operation.
4. ``o_snap_done`` pulses one cycle after the last bank, the histogram bank included, has
   written its last copy. Every
   operation that had to copy a row entered its bank before the copy operation of that row, so
   the snapshot RAMs are complete at that point.

Table reads
-----------

Requests on the table-access bus for ``TBL_COUNTER`` and ``TBL_SNAPSHOT`` are taken (one at a
time, as the bus guarantees); the engine answers each exactly once, one cycle pulse, with
``index`` echoed and ``rdata[63:0]`` the counter; for a frame counter (even index)
``rdata[127:64]`` is the byte counter of the same row, read from the same bank rows in the same
cycle (so a row read costs one access: :doc:`control_unit`, "Fast table reads and the snapshot
window"), zero for a byte counter. The response record is zero outside the pulse. Sequence:
decode the index (``TBL_ERR_OP`` for any
operation but ``READ`` and, for ``TBL_COUNTER``, ``WRITE`` (section "Table writes"),
``TBL_ERR_RANGE`` for an index outside the layout, answered without data), then

* live: a read request to the one or two banks of the counter, held until each bank's stage 0
  takes it in an idle slot; the value is the row's after all operations ahead of it (forwarded),
  so both 64 bits are consistent. When a counter is the sum of two banks, each bank's part may be
  taken in a different cycle; both parts only grow, so the sum lies between the counter's value
  at the first and at the second read;
* snapshot: both snapshot RAMs are read through their own read ports at once; zero until the
  first snapshot since the core reset has completed (the reset does not clear the snapshot
  RAMs, so a snapshot taken before the reset is not visible after it); refused with
  ``TBL_ERR_BUSY`` while a snapshot is being copied (it would mix old and new rows);

then the two parts are added in two 32-bit stages, the row's two counters side by side (two
32-bit adds per stage, in parallel). Latency from the request pulse to the
response pulse, counted from the RTL stages: about 10 cycles for a live read when the bank has
an idle slot at once, about 6 for a snapshot read.

Table writes
------------

``TBL_COUNTER`` takes ``WRITE`` as well as ``READ`` (``TBL_SNAPSHOT`` stays ``READ`` only: a
``WRITE`` answers ``TBL_ERR_OP``), with the index layout of the reads:

* an even index (a frame counter) writes the row: the frame counter takes ``wdata[63:0]`` and
  the byte counter of the same row (the next index) ``wdata[127:64]``, in one operation, so
  one access clears or presets both;
* an odd index (a byte counter) writes that counter alone with ``wdata[63:0]``; the row's frame
  counter keeps counting undisturbed.

Rule in the cycle of the write. A write is an operation of the row's bank pipeline like an
update and is taken in one cycle ``c`` of the events: the events presented to the unit's
inputs before cycle ``c`` are overwritten, the written value replaces the counter, and the
increment of cycle ``c``'s event on that row is applied after it, then every later one. The
write wins and no event is lost after it: a counter written with ``w`` in cycle ``c`` holds
``w`` plus the increments of the events of cycles ``c`` and later. A cycle whose event
addresses another row of the bank cannot take the write (one operation per bank and cycle),
so the write takes the first cycle in which the bank has no event or an event on the written
row; like a live read it waits for such a cycle, and a source that addressed other rows in
every cycle would hold it off (the table-access timeout then ends it).

Counters summed from two banks (a port's and a reason's drop counters). Both banks take the
write in the same cycle ``c``, the first in which each of them has no event or an event on the
row: the bank of drops before the bus takes the written value, the bank of drops at the join
zero, so the sum is the written value plus the increments of cycle ``c`` from both sources and
of every later cycle, exactly, whatever lands in the two banks around it.

Answer: ``TBL_OK`` with the data that a read of the same index would return right after cycle
``c``: the written value plus the increment of cycle ``c`` (the row for an even index, the byte
counter and zero above it for an odd one), so ``rdata - wdata`` is the increment that the write
met in its own cycle. The answer leaves the engine nine cycles after cycle ``c`` (``c + 1`` the
bank takes the operation, ``c + 6`` the written row leaves its stage 4, then the two 32-bit
adds of the two banks' parts and the response register).

Snapshot. A write is the first operation on its row since the snapshot point or not, as any
operation: when it is, it copies the row as of the snapshot point into the snapshot memory
before replacing it, so a snapshot is never changed by a write, and a write during the copy
is taken like an update (the copier skips a row already copied). With ``SNAP_CTRL.clear`` the
live rows restart from zero at the snapshot point, and a write after it replaces that zero like
any other value.

Freeze. While the counters are frozen a write still replaces the counter (events are not
counted, so the written value stays until the release).

Abort (``TBL_OP_ABORT``): a write that waits for its cycle is withdrawn and nothing is written;
a write already taken by its banks completes (both banks of a two-bank counter take it in the
same cycle, so it is never half done) and its answer answers the abort.

Decode: an index outside the layout answers ``TBL_ERR_RANGE`` and another operation
``TBL_ERR_OP``, both without data and without an operation on the banks.

Idle slots. A live read and the copier wait for a cycle without an event for their bank. Every
source's sustained event rate is below one per cycle (at most one frame per core word and about
0.48 frames per cycle at Edge-switch line rate), so slots come within the length of an event
burst; a source that presented an event in every cycle would hold off live reads (and the end of
a snapshot) for as long as it did so. Snapshot reads never wait.

Parameters and checks
---------------------

``CFG`` sets ``NA`` (port rows) and ``NQ`` (queue rows). Elaboration checks: ports and queues fit
the 7-bit entity field of the index layout, bank rows between 2 and 1024 (the latency
histogram's bank, chapter :doc:`observability`, is an ``ita_stats_bank`` of eight rows per
queue). Assertions: event ports and queues in range, table requests only while idle, one-cycle responses, live rows returned
only for a read, read requests held until taken, a copy start only while no copy runs, and the
forwarding source holding the same row.

Verification status
-------------------

Lint: Verilator ``-Wall --lint-only`` and slang on the top level in both shipped
configurations, and Verible's format check on the unit's files.

Unit testbench ``ita_stats_tb`` (``dv/observe``): the engine with the latency histogram
(``ita_obs_hist``, whose bank is an ``ita_stats_bank`` and takes part in the snapshot),
connected as the observability unit connects them, against a model written from this chapter
(``ita_stats_ref``: a 64-bit frame and byte count per row and the snapshot copy). It drives all
six sources and the dequeue responses at up to one event per source per cycle: one row every
cycle, every 2nd, 3rd, 4th or 5th cycle or at random gaps, the cycles between idle or on other
rows (so every forwarding distance of the bank pipeline, from both sides of a snapshot point);
random traffic on a few hot rows at 20 to 95 % of the cycles; live and snapshot reads of every
counter and bin (and out-of-range indices, refused operations, other units' tables); snapshots
with and without clear, a go while busy, a go in the cycle of ``o_snap_done``; core resets
under traffic after a snapshot. Every response is checked: a live read must equal the row's
value in some cycle between its request and its response (the sum of one such value of each
bank for a two-bank counter), which is the exact value when the row saw no event meanwhile; a
snapshot read must equal the rows as of the accepted go, or zero before the first snapshot
since the reset; ``TBL_ERR_BUSY`` during the copy; ``o_snap_busy`` from the go to
``o_snap_done``; a live counter or bin ``WRITE`` (section "Table writes") must answer the
written value plus the increment of the events of the cycle nine cycles before the answer, and
the model goes on from there, so every later read of the row checks the write again; the run
fails unless writes met an event of their row in their own cycle, of a one-bank and of a
two-bank counter. ``ita_stats_tb.carry`` runs every source on one row with 2,047-byte events
until the byte counters pass 2^32. Configurations and results: ``dv/tests.list`` and the test
plan. The top-level test ``counters`` compares the counters read through the control unit
with the reference model's counts; ``counter_write`` writes counters, bins and watermarks
while two ports run at line rate and checks each answer and the final values against the
model's increments of one cycle of each write's access window.
Not covered by a test in the suite: a carry of a frame counter past 2^32 (four billion events
of one row), the live read or write of a source that presents an event in every cycle for
longer than the table-access timeout, and a write aborted by the control unit (the abort paths
of the write are not driven by ``ita_stats_tb``).
