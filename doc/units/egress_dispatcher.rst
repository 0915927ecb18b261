Egress dispatcher
=================

The egress dispatcher (``rtl/egress``, top module ``ita_egress_dispatcher``) chooses which
queue to dequeue next, reads each dequeued frame's cells from the buffer manager, converts the
core words to 64-bit beats, carries them into each port's clock through an asynchronous FIFO
and sends them on the port's AXI4-Stream (``tkeep``, ``tlast``). The CPU port (index
``NA - 1 = NP``) is one more egress port whose frames carry the trap header. For every frame
read it reports the copy done to the buffer manager and counts it.

Function
--------

* Port selection (``ita_egress_scheduler``, :doc:`egress_scheduler`): a port is *eligible*
  (``i_port_eligible`` of the scheduler) when it has no frame in progress or pending, its
  egress FIFO has a credit (a free entry beyond the reads in flight), its synchronized pause is
  low, its ``ita_port_cfg_t.enable`` is set and its FIFO is not held in reset; eligibility is
  only ever tested for a new frame, so a frame is never cut. The credit that enters
  eligibility is a register (see "Egress FIFO credit", "Registered credit of an idle port"),
  so a port that has just become idle is eligible one cycle later. The scheduler adds its own levels:
  per port a strict-priority group and a DWRR group of queues with token-bucket shapers on
  queues, groups and ports, then round robin over the ports. One grant per cycle, registered:
  it is the dequeue request to the queue manager. The dequeue response (queue and
  ``frame_len``) goes to the scheduler as well, which charges deficits and tokens with it, and
  to the reader. The scheduler answers table accesses to ``TBL_SCHED``; its three registers
  arrive from the control unit as ``i_sched_cfg``.
* Cell reads (``ita_egress_reader``): each port holds at most one frame. Its descriptor
  loads the port's state (and may issue the frame's first read in its arrival cycle): current cell, word within the cell, bytes
  left. The reader does not decode the arriving descriptor's port: a descriptor comes exactly
  ``DEQ_LATENCY`` (3) cycles after its grant (:doc:`queue_manager`, "Function"), so a delay
  line of the grants (``DEQ_LATENCY`` registers of ``NA`` bits) names the port whose
  descriptor arrives, and the assertion ``a_deq_expected`` checks ``i_deq_valid`` and the
  descriptor's port against it in every simulation ("Timing"). A port with a word to read and
  a credit requests a read; one read per cycle is issued, round robin over the requesting
  ports, through a registered request (``o_rd_valid`` held until ``i_rd_ready``). The next
  cell of the chain arrives with a cell's last word, so a port waits for that response before
  it reads the next cell. A port does not pick its frame's first read
  while the read request register holds a slot of the same port (the last slot of its previous
  frame, until ``i_rd_ready`` takes it), so that two frames of one port are at least one cycle
  apart in the response stream: the editor writes a shrinking frame's last entry in that cycle
  (:doc:`packet_editor`, "Slots"). An eight-entry context FIFO pairs responses (in request
  order) with their port and word.
* Packet editor (``ita_editor``, :doc:`packet_editor`): every read response, and every extra
  slot with no buffer read behind it, passes through the editor, which rewrites the headers,
  realigns the words through its multi-stage shifter with a carry register per port, and writes
  the edited words into the port's FIFO three cycles after the response (a tail entry four),
  each FIFO's write data
  from the editor's output register of that port (one register per port). The reader adds the
  frame's extra slots (from the edit record: in Edge-switch 1 for a frame that grows into one
  more word, else 0; in Lab-min one more than that) after its last read; each slot takes one
  FIFO credit and ends with at most one entry (a frame that shrinks and keeps its word count
  writes its last entry in the cycle after its last slot, and its first slot's credit is
  returned with it). The start threshold, the trap header's
  ``frame_len`` and ``o_evt_tx.bytes`` use the edited length.
* Width conversion and crossing: every edited word is written as one entry into the port's
  ``ita_async_fifo`` (core clock to port clock): ``{trap-header valid, trap header}`` (CPU port
  only), start threshold, frame-last flag, byte count minus one, the core word.
  ``ita_egress_port_tx`` sends an entry as ``CW / 64`` beats from byte 0 up: all eight bytes on
  every beat but the entry's last, ``tkeep`` contiguous from byte 0 on the last, ``tlast`` on
  the frame's last beat. ``tvalid`` stays high with its beat until ``tready``. ``tlast`` is
  low while the FIFO offers no entry, so that it is known out of reset (the FIFO's read data is
  not reset; the gate-level check of the integration chapter, "Sign-off: gate level", found it
  unknown).
* CPU trap stream: before each frame, one beat with the ``ita_trap_hdr_t`` of
  :doc:`../architecture` ("Drop and trap reasons, CPU metadata"): enqueue ``timestamp``,
  ``frame_len`` (bytes after the header), ``trace``, ``mirror``, ``trap_reason``, ``src_port``;
  reserved bits zero; ``tkeep = 8'hFF``.
* Pause: ``i_tx_pause[p]`` is a level in port ``p``'s clock. It crosses into the core clock
  through ``ita_sync_2ff`` and stops new grants for the port; in the port clock it is registered
  once and stops a new frame from being offered. A frame whose first beat has been offered runs
  to its end. The CPU stream has no pause (the top level ties it low).
* Completion: when a frame's last slot (its last read, or its last extra slot) leaves the
  editor's stage E1, ``o_done_valid``/``o_done`` (head cell, cell count) and ``o_evt_tx``
  (egress port, edited frame bytes), registered. The event marks the end of the frame's reads, not of its last beat on the stream.
* Reset of a port domain: the port's FIFO then drops what is written into it; the reader
  drops the rest of the frame that met the reset (so no frame is sent without its head), the
  frame is still reported done, and the port takes no new frame while its FIFO is in reset.
  The port reset also restarts the port's stream (``ita_egress_port_tx``).
* Core reset: every egress FIFO is flushed, and a frame open on a stream is ended short by
  one closing beat; the beat on offer stays until taken (see "Core reset under traffic").

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG``; localparams ``NA``, ``NQ``, ``CW``.

====================  =====  ===========================  ======================================
Port                  Dir    Type / width                 Meaning
====================  =====  ===========================  ======================================
``i_core_clk``        in     1                            core clock
``i_core_rst_n``      in     1                            synchronized core reset
``i_port_clk``        in     ``[NA-1:0]``                 port clocks (CPU clock at ``NA-1``)
``i_port_rst_n``      in     ``[NA-1:0]``                 synchronized per port domain
``i_q_nonempty``      in     ``[NQ-1:0]``                 from the queue manager
``o_deq_valid``       out    1                            dequeue request (pulse, registered)
``o_deq_qid``         out    ``ita_qid_t``                encoded from registers
``i_deq_valid``       in     1                            descriptor, ``DEQ_LATENCY`` later
                                                          (checked against the grants)
``i_deq``             in     ``ita_deq_desc_t``           used in its arrival cycle
``o_rd_valid``        out    1                            cell read request, registered
``i_rd_ready``        in     1
``o_rd_req``          out    ``ita_cell_rd_req_t``        tag = egress port
``i_rd_rsp_valid``    in     1                            ``RD_LATENCY`` after the request
``i_rd_rsp_data``     in     ``[CW-1:0]``
``i_rd_rsp``          in     ``ita_cell_rd_rsp_t``        next cell on a cell's last word
``o_done_valid``      out    1                            one copy read (pulse, registered)
``o_done``            out    ``ita_tx_done_t``
``o_tx_tdata``        out    ``[NA-1:0][63:0]``           port clock each
``o_tx_tkeep``        out    ``[NA-1:0][7:0]``
``o_tx_tlast``        out    ``[NA-1:0]``
``o_tx_tvalid``       out    ``[NA-1:0]``
``i_tx_tready``       in     ``[NA-1:0]``
``i_tx_pause``        in     ``[NA-1:0]``                 port clock level
``i_port_cfg``        in     ``ita_port_cfg_t [NA-1:0]``  ``enable``, ``default_vid`` used
``i_sched_cfg``       in     ``ita_sched_cfg_t``          scheduler registers (0x0600-0x06FF)
``i_tbl_req``         in     ``ita_tbl_req_t``            table access (pulse)
``o_tbl_rsp``         out    ``ita_tbl_rsp_t``            ``TBL_SCHED`` answer (pulse)
``o_evt_tx``          out    ``ita_stat_evt_t``           registered
``o_ed_rd_valid``     out    1                            next-hop read for the editor
``o_ed_rd_index``     out    ``[NEXTHOP_W-1:0]``          the descriptor's ``edit_idx``
``i_ed_entry``        in     ``ita_nexthop_t``            three cycles later
``i_router_mac``      in     ``ita_mac_t [NA-1:0]``       source MAC of routed copies
``i_edit_cfg``        in     ``ita_edit_cfg_t``           ``EDIT_PORT`` registers
====================  =====  ===========================  ======================================

Block diagram
-------------

::

                      core clock                                   |  port clock p
   i_q_nonempty --> ita_egress_scheduler --o_deq_*--> queue manager |
   pause (2FF) ---> (eligible ports, SP/DWRR,         |            |
   credits, idle -> shapers, port RR) <-charge--------+ i_deq      |
                                     ita_egress_reader              |
                   descriptor reg -> per-port frame state           |
                                     read RR --o_rd_*--> buffer mgr |
                                     context FIFO <--responses--+   |
                                           | + extra slots          |
                                     ita_editor (record from the    |
                                     next hop, E1 in-place edits,   |
                                     E2 rotate, carry, overlay)     |
                                           | entry                  |
                                           v                        |
                                     ita_async_fifo (per port) =====|==> ita_egress_port_tx
                                     o_done, o_evt_tx               |    (start threshold,
                                                                    |     pause, beats)
                                                                    |     --> o_tx_* stream

Files: ``ita_egress_dispatcher.sv`` (eligibility, pause crossing, FIFOs, port instances),
``ita_egress_scheduler.sv`` and its ``ita_sched_*.sv`` parts, ``ita_egress_reader.sv`` with
its per-port credit ``ita_egress_credit.sv``, the editor's ``ita_edit*.sv`` and ``ita_editor.sv`` (:doc:`packet_editor`),
``ita_egress_port_tx.sv``.

FIFO sizing and the start threshold
-----------------------------------

A frame that has started on a MAC stream must not run dry: the port side offers a frame only
once its FIFO holds the frame's first ``START_ENTRIES`` words (all of it when shorter), a
number the reader writes into the frame's first entry; ``o_rd_count`` of the FIFO is
conservative, so the condition is never met early. The assertion ``a_no_underrun`` of
``ita_egress_port_tx`` checks that the FIFO is never empty inside a frame.

Edge-switch (64-byte words, one word per cell), ``START_ENTRIES = 2``, ``FIFO_DEPTH = 8``:

* A port with credit is read at least once every 13 core cycles: after each read it waits for
  the next cell (request register, ``RD_LATENCY = 3``, the response releases the wait: the
  next request 5 cycles after the last read), then the read round robin serves at most
  ``NA - 1 = 8`` other ports first. ``o_rd_ready`` is high out of reset and the context FIFO
  never fills (at most four reads in flight), so no other cause delays a read.
* A full word takes 8 port-clock cycles to send, 12.8 core cycles at 390.625 MHz, just below
  the 13-cycle read gap. The crossing delay of an entry varies by about one port-clock cycle
  (1.6 core cycles) between entries; with two words held before the start, entry ``k`` is
  written at most ``13 (k - 1)`` core cycles after entry 1 and needed ``12.8 k`` core cycles
  after the start, a margin of ``13 - 0.2 k`` cycles: 8.2 cycles for the longest frame (24
  words), so it is always there. An elaboration check keeps the margin of the longest frame
  above the jitter.
* The CPU trap stream has the same start rule: the bound holds for a CPU stream clock of at
  most 390.625 MHz, the frequency the SDC times it at (integration chapter, "Clocks and
  resets").
* Eight entries (512 bytes) cover the credit loop: the free count seen by the core side lags
  the port side's reads by the pointer synchronization (a few core cycles, less than one
  entry's sending time), and one read is in flight per port.

Narrower cores (Lab-min, 16-byte words, four per cell): a port sending at 25 Gb/s needs a word
every 3.2 core cycles (0.3125 reads per cycle), more than its round-robin share when four or
five ports read at once, so no fixed threshold short of the whole frame is safe. The FIFO holds
the longest frame (``FIFO_DEPTH = 128`` words of 16 bytes for 96 words of 1522 bytes) and a
frame starts when all of its words are in it (store and forward, ``START_ENTRIES = 96``).

Core reset under traffic
------------------------

A core reset clears the core side (scheduler, reader, editor, and with them the buffer and the
queues: the frames stored or being read are lost). It reaches each port through its egress
FIFO: the FIFO's read side is in reset while either side's reset is low (``o_rd_in_reset``),
which flushes its entries. ``ita_egress_port_tx`` is reset by its port's reset only and sees
the FIFO's read-side reset as ``i_flush``; the flush clears the position within the entry,
not the stream's frame state. What a stream does at a core reset:

* A beat on offer (``tvalid`` high, ``tready`` low) stays on offer, unchanged, until it is
  taken. The FIFO's ``o_rd_valid`` falls in the first port cycle of its read-side reset, in
  which its output register still holds the word on offer (that register reloads only when
  its word is popped or when it is empty; its valid clears at the next edge and nothing is
  fetched in reset). In that cycle the transmitter still sends the beat from the entry, and at
  the cycle's end, if the beat was not taken, copies it (data, ``tkeep``, ``tlast``) into its
  held register, which drives the stream from then on through a 2:1 select in front of the
  stream outputs. The normal path gains no register stage and no cycle of latency. The
  assertion ``a_flush_entry_stable`` checks that the entry is unchanged in that cycle.
* A frame open on the stream (its first beat taken, or on offer) is ended short: after the
  held beat, if that beat did not carry ``tlast``, or at once if no beat was on offer, the
  stream sends one closing beat of eight zero bytes with ``tkeep = 8'hFF`` and ``tlast``. The
  cut frame is the whole beats sent before the reset (a multiple of eight bytes) followed by
  eight zero bytes; on the trap stream its trap header still gives the ``frame_len`` of the
  whole frame, more than the bytes that follow it. The MAC-client egress has no error bit, so
  the MAC sends the cut frame with a good FCS: the next hop receives a valid frame, shorter
  than the original (padded to the minimum if shorter than 60 bytes).
* A frame whose last beat was on offer at the reset ends whole; a stream with no frame open
  sends nothing for the reset.
* Nothing else is sent on the stream until the cut frame's last beat has been taken. The
  frames sent after the reset start under the usual rules (pause, start threshold) and leave
  whole.

The port reset clears the held register with the rest of the stream. The assertions
``a_cut_no_new_frame`` (no beat of a FIFO entry while a frame cut by the flush is open) and
``a_cut_offered`` (the held beat is on offer until the cut frame ends), with
``a_stream_held`` (disabled by the port reset only), check the rules in every simulation;
the top-level test ``core_reset_egress`` checks them at the ports (:doc:`../testplan`).

Throughput
----------

The dispatcher issues at most one cell read (one core word) per cycle, shared by all ports.
On the wire a frame of ``L`` stream bytes takes ``L + 24`` bytes (FCS 4, preamble 8, gap 12),
so a 25G port carries ``25e9 / 8 / (L + 24)`` frames per second. A frame needs
``ceil(L / CB)`` reads: it starts at byte 0 of its head cell, so words are not shared between
frames as they are on the ingress bus.

Edge-switch, all eight MAC ports at 25G line rate, reads per core cycle
``= 8 * 3.125e9 / (L + 24) * ceil(L / 64) / 625e6 = 40 * ceil(L / 64) / (L + 24)``:

==========  ==========  ===============  =============  =============================
Stream L    Wire bytes  Mpps (8 ports)   Reads / frame  Reads / core cycle
==========  ==========  ===============  =============  =============================
60          84          297.6            1              0.476
64          88          284.1            1              0.455
65          89          280.9            2              **0.899** (largest)
128         152         164.5            2              0.526
129         153         163.4            3              0.784
256         280         89.3             4              0.571
1024        1048        23.9             16             0.611
1522        1546        16.2             24             0.621
==========  ==========  ===============  =============  =============================

For ``L = 64k + 1`` the ratio is ``40 (k + 1) / (64 k + 25)``, largest at ``k = 1``: the
worst case is 65 bytes, 0.899 reads per cycle, within the one read per cycle. Per port, a
frame of ``w`` words occupies the port for ``4 w`` core cycles from grant to grant when it is
not held up by other ports (dequeue, one read every 4 cycles, idle again), 8 cycles at 65
bytes against the 17.8 cycles between frames at line rate and 96 cycles at 1522 bytes against
309: a single port keeps up for every size.

The case noted earlier, 65-byte frames with the CPU trap stream saturated as well: the CPU
stream has no preamble or gap, so it can take a 65-byte frame every 10 beats (header and nine
data beats) at 390.625 MHz, 0.125 reads per cycle; with the eight MAC ports that is 1.024 reads
per cycle, 2.4 % above the read port. The same load is above the buffer manager's write rate
(one cell per cycle: 0.899 + 0.125 cells), so it cannot be sustained into the buffer either:
with unicast, every cell written is read once, and over any long interval reads equal writes,
at most one per cycle. What remains is a transient backlog: the read round robin then gives
each of the nine ports at least one read in nine cycles (0.111 per cycle), slightly below a
MAC port's 0.1124 at 65 bytes, so while every port, the CPU port included, is backlogged at
once, a MAC port can lose up to 1.2 % of its line rate until the CPU port's backlog is gone.
This is the shortfall; it does not occur with the CPU port idle or with CPU traffic below the
0.101 reads per cycle the MAC ports leave.

Sinks that take a beat every cycle (``tready`` always high, as in the top-level tests) drain
a 65-byte frame in nine beats, faster than the wire: eight such ports would want 1.11 reads
per cycle when their queues are backlogged, and get one per cycle. That is still faster than
line rate (0.899), so the line-rate target is met.

Lab-min (16-byte words, four MAC ports, ``20 * ceil(L / 16) / (L + 24)`` reads per cycle):
the read port carries 80 Gb/s and, without shared words, all four ports at 25G need at most
one read per cycle only at 60 to 64, 76 to 80 and 96 bytes; at 65 to 75 and 81 to 95 bytes they
need more (1.124 at 65). That is below the architecture's four-port guarantee up to 96 bytes,
which counts the core bus with shared words; the read port, not only the bus, limits Lab-min.
From 97 bytes up four ports exceed the core in any case. The read port's slots also carry the
editor's extra slots, one per frame in Lab-min (two for a frame that grows into one more word;
:doc:`packet_editor`, "Slots"): ``20 * (ceil(L / 16) + 1) / (L + 24)`` slots per cycle for four
ports, above one at every length (1.136 at 64 bytes, 1.348 at 65), and
``15 * (ceil(L / 16) + 1) / (L + 24)`` for three, at most one except at 65 bytes (1.011; 1.0 at
66 and 81). Computed, not measured; Lab-min carries no performance target.

Latency
-------

On an idle switch, from a queue turning non-empty (visible on ``i_q_nonempty`` at cycle
``t``) to the frame's first word in its FIFO: grant register ``t + 1`` (dequeue request),
descriptor and first read picked ``t + 3``, read request ``t + 4``, response ``t + 6``, FIFO
write ``t + 9`` (the editor's three stages). Then the crossing (write pointer register, two port-clock
synchronizer stages, the FIFO's output register) and the beat multiplexer; a frame of two or
more words waits for its second word (four core cycles later in Edge-switch). The queue manager
adds 2 cycles from its join to ``i_q_nonempty``. The architecture's cycle budget gives this
chain 3 + 2 cycles up to the FIFO write; it takes 6 (the registered read request is the extra
stage). The end-to-end figure is measured by the
``idle_latency`` test of ``make test``.

Timing
------

Registered at the unit's outputs: the grant (its queue index encoded from the scheduler's
one-hot grant and choice registers, a few gates), the read request, the FIFO write data (a RAM
input), the done and event outputs; stream outputs are a beat multiplexer on the FIFO's output
register. The descriptor input (the queue manager's output register ``o_deq``,
:doc:`../interfaces`) is used in its arrival cycle, but no decision of the reader waits for it:
the port whose descriptor arrives is a register (the reader's delay line of the grants,
"Function"), so the read requests and the read arbitration are formed from registers and the
credits, and the descriptor's fields enter 2:1 selects only, its length's compare with one word
and its bytes-left subtract beside the arbitration into the port registers, its head cell, cell
count and trap header through the granted port's select into the read request register and the
context FIFO. Each port's next state (frame-last and cell-last compares, bytes-left subtract,
word step) is formed from the port's own state beside the arbitration; the read grant only
enables one port's update and selects the request's and the context's fields. The longest
core-clock paths are then the scheduler's strict-priority select and port round robin into its
grant registers (the unit's worst in Edge-switch, table below) and, in the reader, a FIFO's free
count (a subtract of its pointers) or its reset through the port's credit compare, the read
round robin and the granted port's select into the context FIFO (the unit's worst in Lab-min,
and the reader's when timed alone, "Verification status"). Before this structure the arriving
port was decoded from the descriptor's queue in front of the read requests, and the path from
the descriptor through the read arbitration, the 9-to-1 select of the granted port's state and
its compare and subtract was the unit's longest. The unit as a whole was timed
alone (OpenROAD flow synthesis for ASAP7, slow corner, before placement, 625 MHz core
and 390.625 MHz port clocks, 30 % of the core period as input and output delay):

.. list-table::
   :header-rows: 1
   :widths: 30 10 10 12 38

   * - Make target
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``
     - 78,589
     - 14,885
     - +196.2 ps (core), +709.3 ps (port clocks)
     - a port FIFO's write pointer through its credit logic, the reader's port state into
       ``i_port_eligible``, the scheduler's port request and 5-port round robin into its
       held-grant register
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=edge_switch``
     - 221,008
     - 38,463
     - +63.9 ps (core), +614.2 ps (port clocks)
     - the same path, with the 9-port round robin
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``, with the credit cell
       ``ita_egress_credit``, the swap's TTL rule and the scheduler's charge-in-flight
       registers
     - 78,285
     - 14,875
     - +158.4 ps (core), +693.3 ps (port clocks)
     - the same path as above (port 2's FIFO write pointer into the scheduler's held-grant
       register)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=edge_switch``, the same changes
     - 221,792
     - 38,577
     - +75.4 ps (core), +702.9 ps (port clocks)
     - the same path (port 3's FIFO write pointer, the 9-port round robin, the held-grant
       register)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``, with the transmitter's held
       beat (core reset under traffic) and the registered credit of an idle port
     - 87,331
     - 16,232
     - **-114.1 ps** (core; 49 failing endpoints, all in ``u_editor``), +616.3 ps (port
       clocks)
     - core: the editor's in-place stage, ``e1_slot_r`` through ``u_inplace_cur`` into
       ``e2_r``; port clocks: ``i_tx_tready`` through the transmitter's pop into the FIFO's
       output buffer (port 3)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=edge_switch``, the same
     - 248,167
     - 42,652
     - +114.2 ps (core), +570.6 ps (port clocks)
     - core: the same editor stage; port clocks: ``i_tx_tready`` into the FIFO's output
       buffer (port 1)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``, with the editor's step
       index and extra-slot zeroing formed at E0 (:doc:`packet_editor`, "Timing")
     - 87,661
     - 16,260
     - +224.2 ps (core), no failing endpoint in any clock
     - core: port 3's FIFO write pointer into the reader's ``rem_r`` (none of the report's
       20 worst core-clock paths is in ``u_editor``)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=edge_switch``, with the editor's tail
       entry, the end step for growth only and the reader's first-slot rule
       (:doc:`packet_editor`, "Slots")
     - 258,794
     - 43,555
     - +137.1 ps (core), +570.6 ps (port clocks)
     - core: the descriptor input (``i_deq``) through the reader's arrival select and read
       arbitration into its port state (``act_r``, ``first_r``, ``word_r``) and read context
       FIFO, all of the 20 worst core-clock paths (none in ``u_editor``, 91,439 cells); port
       clocks: ``i_tx_tready`` into the FIFO's output buffer (port 1)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``, the same
     - 89,577
     - 16,429
     - +223.9 ps (core), +452.1 ps (port clocks)
     - core: a port FIFO's write pointer through its credit into the reader's port state
       (``act_r``, ``rem_r``, ``wait_r``, ``word_r``), all of the 20 worst core-clock paths
       (none in ``u_editor``, 34,548 cells); port clocks: port 4's FIFO write-side reset
       synchronizer to ``o_tx_tvalid``
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=edge_switch``, with the reader's
       arrival port from its delay line of the grants and each port's next state formed
       beside the read arbitration ("Timing" above)
     - 260,241
     - 43,860
     - +244.4 ps (core), +570.6 ps (port clocks)
     - core: a queue's ``i_q_nonempty`` through the scheduler's port requests and 9-port
       round robin into its held-grant, last-served and gap registers (``u_port_arb``,
       ``gap_r``), all of the 20 worst core-clock paths (none in ``u_reader``, 8,207 cells,
       or ``u_editor``, 91,334 cells); port clocks: ``i_tx_tready`` into the FIFO's output
       buffer (port 1)
   * - ``make synth UNIT=ita_egress_dispatcher CONFIG=lab_min``, the same
     - 90,915
     - 16,586
     - +274.4 ps (core), +438.9 ps (port clocks)
     - core: port 2's FIFO write pointer through its free count and credit, the 5-port read
       round robin and the granted port's select into the reader's context FIFO, all of the
       20 worst core-clock paths; port clocks: port 4's FIFO write-side reset synchronizer to
       ``o_tx_tvalid``

In the first rows of the table the descriptor path, then estimated as the longest, is not the
worst one. In the design of the
table the Edge-switch margin was small before placement: the port FIFO's credit was formed from
its pointers in the cycle in which it entered ``i_port_eligible``, in front of the scheduler's
whole decision. Eligibility now takes the registered credit of an idle port ("Egress FIFO
credit"), which ends that path at a register: with it, the worst core-clock paths of the unit
are in the packet editor (fifth and sixth rows; in Lab-min every failing endpoint is there). The
transmitter's held beat adds a 2:1 select in front of the stream outputs and a 73-bit register
per port in the port clock, whose worst path (from ``i_tx_tready``) keeps more than 570 ps. The
same Lab-min target on the tree without the held beat (the transmitter reset by the FIFO's
read-side reset) gave 85,635 cells, -71.4 ps at the core clock with 53 failing endpoints, all in
``u_editor`` (the same in-place stage), and +697.4 ps in the port clocks: the editor's RTL is
the same in both runs, its netlist is not (32,540 and 32,699 cells), and it misses 625 MHz
inside the unit in both, although the packet editor chapter gives it as met alone
(:doc:`packet_editor`). With the editor's slot and step index and the extra slot's zeroing of
the word formed at its stage E0 (seventh row), the Lab-min unit meets 625 MHz with +224.2 ps at the
core clock; Edge-switch was not timed on that tree. With the editor's tail entry and the
reader's first-slot rule (eighth and ninth rows) both configurations meet 625 MHz with no failing
endpoint: Edge-switch +137.1 ps at the core clock, below the design margin of 160 ps, on the
descriptor's arrival path that this section names as the longest (a descriptor register would
end it at one cycle of latency; not built), Lab-min +223.9 ps. With the reader's arrival port
from its delay line of the grants and each port's next state formed beside the read
arbitration (last two rows; no cycle added, the same requests, grants and state) the
descriptor no longer reaches the read arbitration: the Edge-switch unit keeps +244.4 ps at the
core clock, above the design margin, its worst paths in the egress scheduler
(:doc:`egress_scheduler`), and Lab-min +274.4 ps, its worst paths the FIFO credit into the
read arbitration. The port-clock figures are the worst of the report's crossings group; the
transmitters and FIFOs did not change. ``make pnr`` of the unit is not in this text. Of its
parts,
``ita_egress_scheduler`` timed alone meets 625 MHz in Edge-switch with +283.0 ps since its
second attempt (:doc:`egress_scheduler`, "Synthesis"; its queue index is encoded after its grant
register, so ``o_deq_qid`` is a few gates after a register), and ``ita_egress_reader`` and the
editor's modules meet it alone (below and :doc:`packet_editor`).

Memories
--------

=====================  =========================  ===================  =======================
Memory                 Edge-switch                Accesses per cycle   Lab-min
=====================  =========================  ===================  =======================
Egress FIFO, MAC (x8)  8 x 521: 12 x regfile      1 W core, 1 R port   128 x 140: 3 x regfile
                       32x46 each                                      128x64 each (x4)
Egress FIFO, CPU       8 x 586: 13 x regfile      1 W core, 1 R port   128 x 205: 4 x regfile
                       32x46                                           128x64
Read context FIFO      8 x 107, flops             1 push, 1 pop        8 x 104, flops
Port state             9 x 66 + 64 (trap                               5 x 66 + 64, flops
                       header), flops
Grant delay line       3 x 9, flops               1 shift              3 x 5, flops
=====================  =========================  ===================  =======================

The FIFOs use ``ita_async_fifo`` storage (``ita_ram_1r1w`` with separate read and write
clocks); tilings from ``ita_ram_pkg::ita_regfile_tiling``.

Egress FIFO credit
------------------

Each port's credit is the cell ``ita_egress_credit`` inside the reader: it counts the slots
issued to the editor for the port and not yet ended (``i_slot_done``), and grants a credit
while the port's egress FIFO has more free entries than slots in flight, or while the port's
entries are dropped (FIFO in reset, or the editor discarding the frame). The editor ends each
slot with at most one FIFO entry, written no earlier than the slot's end (the first slot of a
frame with a tail entry ends with that entry, after the frame's last slot), and the FIFO's free
count is registered, so it drops by at most the slots ended the cycle before; with that rule
the slots in flight never exceed the free entries outside a drop interval (from a cycle with
the drop condition until no slot of that time is in flight), and never exceed the reader's
eight contexts. The properties are proved by SymbiYosys (``dv/formal/ita_egress_credit.sby``,
``make formal``: tasks ``d8``, the shipped FIFO of 8 entries with 8 contexts, and ``d4``, 4
entries with 6 contexts; k-induction, both pass) with the reader's and the FIFO's rules as
assumptions, and the same properties are concurrent assertions (``a_pick_credit``,
``a_done_inflight``, ``a_inflight_bound``) in every simulation. A planted fault in a copy (the
credit granted while the free count equals the slots in flight) fails the proof
(``f_credit_bound``, base case and induction).

Registered credit of an idle port
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Eligibility does not use the credit of its own cycle, which is formed from a FIFO's pointers
(the free count, a subtract) and the compare with the slots in flight: it uses a register of
the port's credit of the cycle before, set only when the port was idle then, not discarding a
frame and its FIFO not in reset. The register is exact enough because an idle port's credit
can only grow: an idle port issues no slot (a slot needs a frame in progress or an extra slot
still to issue, which make the port busy), so its slots in flight can only fall, and outside a
drop interval its free count falls by at most the slots ended the cycle before. So, with
``f`` the free count and ``i`` the slots in flight, a port idle in cycle ``t - 1`` and ``t``
has ``f(t) - i(t) >= f(t - 1) - i(t - 1)``: a credit in ``t - 1`` is a credit in ``t``. A port
that became idle in ``t`` (busy in ``t - 1``) waits one cycle for its register; an idle port's
first frame waits for nothing. The concurrent assertion ``a_eligible_credit`` checks in every
simulation that an eligible port has the credit of its own cycle. The reader's read picks keep
the credit of their own cycle.

Assertions
----------

Read request held until ready; every response has its context (tag = port); the read pick is
one-hot and requested; a descriptor arrives exactly ``DEQ_LATENCY`` cycles after its grant, for
the granted port, which has a dequeue pending and no frame (``a_deq_expected``);
a grant is one-hot and goes to an idle, eligible port; no two grants in a row to one port; a
dequeue names a non-empty queue (the scheduler's own assertions are in its chapter); credits: reads in flight never exceed the FIFO's free
entries, which never exceed its depth; no FIFO write while full; a next-cell response only
while the port waits for it; in each port: stream beat held until ``tready``, ``tkeep``
contiguous and full before ``tlast``, no frame started while paused, entries well formed, the
start threshold within range, and no empty FIFO inside a frame; across a core reset (the
FIFO's flush): the stream beat held (``a_stream_held``, disabled by the port reset only), the
FIFO's entry unchanged under the beat on offer in the flush's first cycle, no beat of a new
frame while a frame cut by the flush is open, and a beat on offer until the cut frame ends.

Verification status
-------------------

Lint (Verilator ``-Wall``, slang) and elaboration of the top level in both configurations;
Verible format. There is no unit testbench of the dispatcher in the suite. It runs in every
top-level test (``make test``: delivery order and content by the scoreboard, ``tkeep``/``tlast``
by the port monitors, pause and back-pressure by the sinks, and the assertions above). Run at
seed 1 with the packet editor in the path: ``line_rate`` (Edge-switch, 20,000 60-byte frames,
no drop), ``random_unicast`` (both configurations, seeds 1 and 2 in Lab-min), ``registers``,
``counters``, ``rx_error`` and ``cpu_write_race`` (both configurations) pass. With the
transmitter's core-reset rule (held beat, closing beat): ``core_reset_egress``,
``port_reset_midframe`` and ``ctrl_reset_midaccess`` (both configurations, seed 1),
``random_unicast`` (both configurations, seeds 1 and 2) and ``idle_latency`` (Edge-switch,
39.3 cycles against 40) pass. The editor's own tests are listed in
:doc:`packet_editor`. The throughput figures of this chapter are computed from the design, not
measured, except the 60-byte line rate that ``line_rate`` measures. ``ita_egress_reader`` was
timed alone (``make synth UNIT=ita_egress_reader``), with its first-slot rule: +137.9 ps
(Edge-switch), +280.4 ps (Lab-min). With the arrival port from its delay line of the grants
and each port's next state formed beside the read arbitration ("Timing"): +313.3 ps
(Edge-switch, 8,446 cells; worst path a port's ``i_fifo_in_reset``, an input with the unit's
480 ps input delay, through its credit, the 9-port read round robin and the granted port's
select into the context FIFO), +423.9 ps (Lab-min, 6,177 cells; ``i_fifo_in_reset`` through the
credit to ``o_port_credit``). Run on that change (``make test``, seed 1 unless named), all
passing: Edge-switch ``line_rate`` (``line_rate_64b_drops`` 0 of 20,000), ``multicast``,
``edit``, ``vlan_bridging`` (seeds 1 and 2), ``core_reset_egress``, ``ita_sched_tb`` and its
variants, ``ita_edit_model_tb``, and ``idle_latency`` as its known fail with every figure
within its bound (39.2 cycles at 60 and 64 bytes, 59.3 the largest); Lab-min ``random_unicast``
(seeds 1 and 2) and ``core_reset_egress`` (:doc:`../testplan`, "Egress reader: the arrival
port from the grants").

The reset of one port domain under traffic ("Function", reset of a port domain) is exercised by
``egress_port_reset_tail`` (both configurations, :doc:`../testplan`, "Egress port reset with
tail entries"): port 3 alone is reset 16 times while the editor untags the VLAN 1 frames sent
to it, most of them with a tail entry (:doc:`packet_editor`, "Slots"), each time after its sink
has held ``tready`` low for 150 to 450 core cycles, so that the reader drops frames back to
back during the reset. The frames dequeued for the port outside each reset's window (from the
hold, less the 500 cycles a frame needs to leave, to the end of the FIFO's reset as the editor
sees it) must leave whole, equal to the model's; the other ports lose nothing; the frames lost
are reported done and counted: the port's transmitted frames and bytes are the monitor's plus
the lost frames' (edited length), no drop counter moves, and cells and copy descriptors come
back (the leak check). The testbench drives each MAC port's reset input apart for it
(``port_rst_one_n`` of the testbench's control interface).
