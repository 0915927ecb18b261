Ingress aggregator
==================

The ingress aggregator (``rtl/ingress``, top module ``ita_ingress_aggregator``) takes the
``NA = CFG.num_ports + 1`` ingress streams (MAC ports ``0 .. NA-2`` and the CPU inject port
``NA-1``, each 64-bit AXI4-Stream in its own clock), checks every frame, stores complete frames
in one packet-mode asynchronous FIFO per port and puts them onto the core packet bus
(:doc:`../interfaces`, "Core packet bus") with packet-level round robin, each packet starting at
the first free 8-byte lane after the previous one and sharing words. Frames that cannot go onto
the bus are dropped whole, before the bus, and counted with their reason.

Function
--------

* Per port, in the port clock: accept every beat of a MAC port (``o_rx_tready`` is high out of
  reset), pack beats into core words and write them into the port's data FIFO; publish a frame
  (commit) only when its last beat has arrived and it passed the checks, so the core side only
  ever sees whole frames. Drop runts, oversize frames and frames the FIFO cannot take; pass a
  frame with a ``tuser`` error or a ``tkeep`` violation with ``eop_err = 1``.
* On the CPU inject port: remove the 8-byte ``ita_inject_hdr_t`` beat of every frame and carry
  its fields with the frame; hold the CPU off (``tready`` low) at frame boundaries while the
  FIFOs lack room for a maximum frame, instead of dropping.
* In the core clock: round robin over the ports that hold a complete frame (one grant per
  packet), plan every bus word, read up to two FIFOs per cycle, rotate and merge the words,
  and drive the bus with registered valid and payload. ``i_bus_ready`` low stalls the bus
  without loss. Every packet gets its tags (:doc:`../interfaces`, "Packet tags"):
  ``sop_tag`` one more than the previous packet's (from 0 after a core reset, wrapping at
  ``PKT_TAG_W`` bits) and ``sop_err``, the frame's error known at its start (``err`` of its
  descriptor: only complete frames are in the FIFOs).
* Statistics events in the core clock: ``o_evt_rx`` once per frame put on the bus,
  ``o_evt_idrop`` once per frame dropped before the bus (port, reason, bytes).

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG`` (default ``ITA_CFG_EDGE_SWITCH``); localparams
``NA = ita_num_all_ports(CFG)`` and ``CW = ita_core_bits(CFG)``.

==================  =========  ==========================  =====================================
Port                Dir        Type / width                Meaning
==================  =========  ==========================  =====================================
``i_core_clk``      in         1                           core clock
``i_core_rst_n``    in         1                           synchronized core reset, active low
``i_port_clk``      in         ``[NA-1:0]``                port clocks (CPU clock at ``NA-1``)
``i_port_rst_n``    in         ``[NA-1:0]``                synchronized per port domain
``i_rx_tdata``      in         ``[NA-1:0][63:0]``          frame data, byte 0 in bits 7:0
``i_rx_tkeep``      in         ``[NA-1:0][7:0]``           byte enables
``i_rx_tlast``      in         ``[NA-1:0]``                last beat of a frame
``i_rx_tuser``      in         ``[NA-1:0]``                frame error, on the last beat
``i_rx_tvalid``     in         ``[NA-1:0]``                beat valid
``o_rx_tready``     out        ``[NA-1:0]``                registered; MAC ports high out of
                                                           reset
``o_bus_valid``     out        1                           core bus, registered
``i_bus_ready``     in         1                           core bus
``o_bus_data``      out        ``[CW-1:0]``                core bus word, registered
``o_bus_side``      out        ``ita_bus_side_t``          core bus sideband, registered
``o_evt_rx``        out        ``ita_stat_evt_t``          a frame entered the bus
``o_evt_idrop``     out        ``ita_stat_evt_t``          a frame was dropped before the bus
==================  =========  ==========================  =====================================

Block diagram
-------------

::

   port clock p (one per port)                  |  core clock
                                                |
   rx stream --> ita_ingress_port --words-----> data FIFO (packet mode) ---words--+
    (tready)     (checks, word    --commit/drop-> ita_async_fifo, RAM            |
                  assembly, CPU   --descriptor-> descriptor FIFO ----heads---+   |
                  header strip)   --drop rec.--> drop counts ----+           |   |
                                                | (per reason,   |           |   |
                                                |  crossed as    |           |   |
                                                |  counts)       |           |   |
                                                |                |           v   v
                                                |   ita_ingress_drop_merge  ita_ingress_sched
                                                |   (round robin, 1/cycle)  (round robin,
                                                |                |          candidate, word
                                                |                v          planner, pops)
                                                |          o_evt_idrop       | plan, selects
                                                |                            v
                                                |                      ita_ingress_pack
                                                |            read (2 paths) -> rotate + merge
                                                |                            -> output buffer
                                                |                               |     |
                                                |                      o_bus_* <-+     +-> o_evt_rx

Files: ``ita_ingress_pkg.sv`` (records and sizing functions), ``ita_ingress_port.sv``,
``ita_ingress_sched.sv``, ``ita_ingress_pack.sv``, ``ita_ingress_drop_count.sv``,
``ita_ingress_drop_merge.sv``, ``ita_ingress_aggregator.sv``; list in
``rtl/ingress/ingress.f``.

Port side (ita_ingress_port)
----------------------------

There is no input register: each accepted beat is handled at the edge that accepts it.

Word assembly
  Data beat ``k`` of a frame goes to lane ``k mod NL`` of the word being assembled (``NL`` =
  8 lanes at Edge-switch, 2 at Lab-min); the first ``NL-1`` beats of a word wait in an
  assembly register, and the word is written into the data FIFO at the edge of its last beat
  (lane ``NL-1`` or ``tlast``) straight from the stream and the register. Lanes after the last
  beat of a frame's final word are left unspecified (outside the frame). A frame of ``L`` bytes
  occupies ``ceil(L / core bytes)`` FIFO words, always starting at lane 0 of a word.

Checks and drop rules
  One reason per frame, decided at the last beat in this order:

  ==========================  ===============================================================
  Reason                      Condition and action
  ==========================  ===============================================================
  ``DROP_OVERSIZE``           more than ``FRAME_MAX_BYTES``: words stop being written at the
                              first beat beyond the limit, the rest is discarded to ``tlast``
  ``DROP_RUNT``               fewer than ``FRAME_MIN_BYTES`` (also a CPU frame that is only
                              an inject header: 0 bytes)
  ``DROP_INGRESS_OVERFLOW``   a word of the frame found the data FIFO full, the descriptor
                              FIFO is full at the last beat, or one of the port's FIFOs was
                              in reset during the frame
  ==========================  ===============================================================

  A dropped frame is rewound with ``i_wr_drop`` (the FIFO discards everything after its last
  commit, the last beat's word included), so a truncated frame never reaches the core. The
  runt and oversize tests compare the beat count with constants (``8*b + k`` against the two
  limits, ``b`` full beats before a last beat of ``k`` bytes), not a byte sum, to keep the
  input-to-commit path short. Frame bytes in the drop record saturate at 2047: the beat
  count stops at 255, a flag set when it stops (and cleared at the frame's end) gives 2047 for
  a frame of more than 256 beats, and a frame of at most 256 beats records ``8*b + k``
  saturated at 2047, so every frame records ``min(L, 2047)`` for its length ``L``.

Reset released inside a frame
  After its reset the port does not know whether the stream is inside a frame. A MAC
  delivers a frame's beats in consecutive port cycles (25 Gb/s at 390.625 MHz is one 8-byte
  beat per cycle), so a cycle without ``tvalid`` marks a frame boundary, as does a ``tlast``
  beat. Until one of the two is seen, every beat is discarded (not written, not counted): a
  reset released in the middle of a frame discards the frame's tail up to its ``tlast``
  instead of taking its next beat as a frame start. A frame that starts in the first cycle
  ``tready`` is high after the reset, with ``tvalid`` already high in the cycle before, is
  discarded too (the port cannot tell it from a tail).

Errored frames
  A ``tuser`` error on the last beat does not drop: the frame is committed with ``err = 1``
  and its last bus word has ``eop_err = 1`` (the buffer manager aborts it). A ``tkeep`` other
  than all ones on a non-last beat (or on the inject header), or not contiguous from byte 0 on
  the last beat, is a protocol violation: the frame is handled the same way (``err = 1``) and
  the assertions ``a_tkeep_full`` / ``a_tkeep_contiguous`` report it in simulation as a
  warning (the violation is the stream partner's, and the frame is handled). A violating
  last beat counts as 8 bytes, so that the frame's lanes and words stay consistent.

Commit
  A good frame is committed at its last beat (``i_wr_commit`` with the last word) together
  with its descriptor (``ita_ingress_desc_t``: length in bytes, lanes = data beats, a
  one-word flag, ``err``), pushed into the descriptor FIFO in the same cycle. The data and
  descriptor FIFOs therefore hold the same frames in the same order. A dropped frame instead
  makes one ``ita_ingress_drop_t`` (reason, bytes) for the port's drop counts. A descriptor
  is offered only while the descriptor FIFO has room (assertion ``a_desc_room``): a frame
  that finds it full is dropped as an overflow.

CPU inject port
  The first beat of every CPU frame is the ``ita_inject_hdr_t``; it is captured, not written
  into the FIFO, and the descriptor of the frame carries ``ita_ingress_meta_t``:

  * ``sop_inject = {injected = 1, bypass, trace, dst_port, queue_id}`` from the header, and
    ``src_port_invalid`` (below);
  * ``sop_port`` = the CPU port index ``NA-1`` for a bypassed frame, and the header's
    ``src_port`` for a pipeline frame (handled as if received on that port; the resolver
    tells injected frames apart by ``sop_inject.injected``).

  A pipeline frame whose header names a ``src_port`` past the CPU port (``NA`` to 15) goes onto
  the bus with ``sop_port = NA-1`` and ``sop_inject.src_port_invalid = 1``, which the action
  resolver reads as a disabled ingress port (rule 2, ``DROP_PORT_DISABLED``), so the frame is
  counted under the CPU port and its reason.

  Frame lengths exclude the header. ``tready`` of the CPU port is decided one cycle ahead at
  each frame boundary: high only while the data FIFO has at least ``ceil(FRAME_MAX_BYTES /
  core bytes) + 2`` free words (the previous frame's last word may still be on its way) and the
  descriptor FIFO two free entries; inside a frame it stays high. A CPU frame is therefore
  never dropped for FIFO space; it can still be dropped as a runt or oversize frame.

Statistics ports of the events are physical ports: ``o_evt_rx.port`` and
``o_evt_idrop.port`` are the port the frame arrived on (``NA-1`` for every CPU frame, whatever
its ``sop_port``).

Clock crossing
--------------

Two ``ita_async_fifo`` per port, written in the port clock and read in the core clock, and
the port's drop counts (``ita_ingress_drop_count``, below):

=================  ============  ================================  ==============================
FIFO               Mode          Entry                             Depth
=================  ============  ================================  ==============================
data               packet        one core word                     64 (Edge), 256 (Lab-min)
descriptor         stream        ``ita_ingress_desc_t`` (21 bits;  32
                                 36 with the CPU metadata)
=================  ============  ================================  ==============================

The packet-mode FIFO publishes its write pointer only at commits, and a commit always ends a
frame, so the read side sees a frame's words all at once: when the word at the FIFO output is
the first word of a frame (the previous frame of the port has been read completely), the whole
frame is readable, and the FIFO sustains one read per cycle from then on. The descriptor is
written in the commit cycle; it crosses by the Gray path and is usually readable about two
cycles before the data. The core side therefore offers a port's frame when both the descriptor
FIFO and the data FIFO show an entry; it never compares word counts.

Drop counts (ita_ingress_drop_count)
  Drops are counted per port and per reason (oversize, runt, overflow) in the port clock:
  a running count of frames (16 bits) and of bytes (27 bits) for each reason, one update per
  dropped frame at its last beat, so no drop is ever refused whatever the drop rate (a storm
  of one-beat runts on every port makes one drop per port cycle). The counts cross as a held
  bus through the common cell ``ita_cdc_bus`` (:doc:`common_cells`): the port side copies all
  six counts (129 bits) into its hold register and toggles a request; the core side
  synchronizes the toggle (``ita_sync_2ff``, two flops), captures the bus, which has been
  stable for at least two core edges, and toggles its acknowledge back; the port side takes
  the next copy as soon as the acknowledge returns (a round trip of about four port
  cycles). The core side computes the difference to the previous capture (modulo the
  counter widths; a round trip sees far fewer than 2^16 drops), adds it to its pending counts
  in the next cycle, and offers one drop record at a time to the merge, like a FIFO head:
  the first reason with pending frames in the order oversize, runt, overflow, with at most
  2047 bytes (a frame's bytes saturate at 2047, so the pending bytes never exceed 2047 per
  pending frame and the frame counts and byte counts of the statistics come out exact). No
  record is offered in the cycle a difference is added, so each pending counter has one
  adder. The merge takes one record per cycle from all ports; a longer storm builds up in the
  pending counts (an assertion, ``a_no_wrap``, checks they never wrap: 65,535 pending frames
  per port and reason) and drains at one record per cycle, so every drop is counted, late
  but exact. A reset of either side resets both sides of the counts (as in
  ``ita_async_fifo``); drops pending at a reset are lost with it.

Core side
---------

Round robin and candidate (ita_ingress_sched)
  A port requests when its descriptor FIFO and its data FIFO both show an entry, it is not
  busy and its descriptor is not being popped. ``ita_rr_arbiter`` (no packet hold: one grant
  is one packet) picks one request into the candidate register, which holds the frame's
  descriptor, metadata and port; the descriptor is popped one cycle later. The granted port is
  busy, out of the round robin, until the frame's last word has been read, so the planner never
  reads two frames of one port at a time and the round robin sees a port's next frame one cycle
  after its last read (and after its descriptor's pop). A port that keeps requesting waits for
  at most ``NA-1`` other packets.

  Idle fast path: when no packet is in progress and the candidate register is empty, the
  planner starts the granted frame in the grant cycle ("Fresh" below, its descriptor and port
  taken from the round robin's one-hot grant through the AND-OR select instead of from the
  candidate register), and the register stays empty. A grant in a cycle in which the pipeline
  does not advance enters the register as before. A one-word frame started this way has its
  last word read in its grant cycle; its port is kept out of the round robin in the next cycle
  by the descriptor pop of that cycle. Shared words always take the candidate from the
  register (the fast path needs an idle planner).

Word planner (ita_ingress_sched)
  The planner emits one word plan per advancing cycle. Its state is the packet in progress:
  port, start lane ``s`` (which is also the rotation of all its words), the lanes not yet
  placed, and precomputed flags for the next word (last word, free lanes in it, FIFO read,
  last FIFO read), so that the FIFO pops and read selects leave registers through one or two
  gates. A plan draws each lane from one of three sources:

  * the *carry*: the previous word's rotated data (lanes below ``s`` of a continuing packet);
  * the *current path*: a FIFO word of the packet in progress, rotated up by ``s``;
  * the *head path*: the first FIFO word of the candidate, rotated up by its start lane.

  Three cases:

  * **Continue**: a packet is in progress. Lanes ``[0, s)`` come from the carry and lanes
    ``[s, NL)`` from its next FIFO word. Its last word holds its remaining lanes; the last FIFO
    read is skipped when those lanes all lie in the carry (the packet started late in its first
    word and ends in a word of its own).
  * **Share**: the packet's last word leaves free lanes (its last lane ``e < NL-1``) and a
    candidate is present: the candidate starts in the same word at lane ``e + 1``, its first
    FIFO word read on the head path and rotated by ``e + 1``; the word carries ``eop`` of the
    first packet and ``sop`` of the second, and the candidate becomes the packet in progress
    with ``s = e + 1``. The two reads are from two ports (the busy rule).
  * **Fresh**: no packet in progress and a candidate present: the candidate starts at lane 0.
    A frame of exactly ``NL`` lanes (57 to 64 bytes at Edge-switch) is then complete in the
    same word.

  When the last word leaves free lanes and no candidate is present, the word goes out with its
  free lanes empty and the next packet starts at lane 0 of a later word. As every frame covers
  at least ``NL`` lanes (``FRAME_MIN_BYTES`` = 7.5 lanes), a word holds at most one ``sop`` and
  one ``eop``, and a packet starting at lane ``s > 0`` never ends in its first word. This is
  the partially aligned start with shared words of "Design Methodology of Configurable High
  Performance Packet Parser for FPGA", section III.A.

  Example, Edge-switch, 65-byte frames (9 lanes) from several backed-up ports: the first packet
  starts fresh at lane 0 and ends at lane 0 of its second word; the next starts in that word at
  lane 1 and ends at lane 1 of the following word, and so on up to a start at lane 7, whose
  packet ends at lane 7; the next packet starts fresh. Eight packets take nine words.

Datapath (ita_ingress_pack)
  Two stages that advance together with the planner on ``adv``:

  * **read**: the current-path and head-path words are selected from all ports' FIFO outputs
    by the plan's one-hot selects (AND-OR) and registered with the plan; the FIFO pops are in
    this cycle.
  * **merge**: each word is rotated up by its start lane (a log shifter of 8-byte lanes, three
    2:1 levels at Edge-switch, one at Lab-min), the plan's lane bounds are decoded into three
    lane masks, and each lane takes the carry, the current word or the head word by its mask
    (AND-OR); the rotated word that continues its packet (the head word after a shared word,
    otherwise the current word) becomes the carry. The merged word enters the output buffer.

  The output buffer has two entries; the first is the bus register. ``adv`` is the register
  "second entry empty": a word leaving the merge stage always finds room, ``i_bus_ready``
  reaches only the buffer's registers, and a stall of ``n`` cycles stops the pipeline for
  ``n`` cycles. Because the planner emits a packet's words on consecutive advancing cycles and
  the pipeline stops only while both buffer entries are full, the bus never shows an idle cycle
  inside a packet.

Pipeline and latency
  Core cycles for one frame on an idle switch (bus ready), counted from the port-clock edge that
  accepts the frame's last beat:

  ==============================================================  ===========  ==============
  Step                                                            Stage        Cycles (time)
  ==============================================================  ===========  ==============
  last word written and frame committed at the accepting edge     port side    0
  descriptor readable at its FIFO output (Gray path compared at   FIFO         about 2
  the synchronizer's output, RAM read; a flop array's word
  offered at once)
  commit published (hold register loaded at the commit, toggle    FIFO         2.0 to 2.9
  sync, held bus used on arrival), RAM read, first word offered
  from the RAM (``OUT_REG = 0``)
  idle planner: round robin grant and plan, FIFO read, read       sched, pack  +1
  registers (busy planner: the candidate register first, +1)
  rotate and merge into the bus register: ``o_bus_valid``         pack         +1 (4.0 to 4.9)
  first word taken by the bus                                                  5.0 to 5.9
  ==============================================================  ===========  ==============

  The core-side steps are the design's cycle counts; the FIFO steps are the part measured by
  ``idle_latency`` (Edge-switch, seed 1: 5.0 to 5.9 cycles to the sop word taken, 8.1 to 8.8
  before the FIFOs offered their RAM words at once and before the idle fast path) less those
  counts; the spread is the phase of the port clock against the core clock (390.625 and
  625 MHz). They are the same in both configurations up to the sop word, and each further
  word of the frame follows one cycle later. The packet-mode publication has lost the two
  registers that could go: the hold register is loaded in the commit cycle (before, one port
  cycle later, from the registered commit pointer: 1.6 core cycles), and the read side's
  available-entry compare takes the held bus in the cycle the synchronized toggle arrives
  (before, one core cycle later, from the capture register); the synchronizer keeps its two
  flops. The data FIFO offers the word from its RAM while its output buffer is empty
  (``ita_async_fifo`` with ``OUT_REG = 0``); the descriptor FIFOs keep their output register
  where their storage is a macro (the CPU port's, whose descriptor feeds the planner's lane
  arithmetic) and offer the RAM word where it is a flop array (a register). The
  architecture's cycle budget gives 5.0 to 5.9 cycles up to the sop word taken by the parser.
  The end-to-end figure from the last ingress beat to the first egress beat is measured by
  the top-level test ``idle_latency`` (``make perf``).

Timing
  Critical path of each core-clock stage (625 MHz, ASAP7; a stage holds about one 32-bit add):

  * round robin: request vector (descriptor and data FIFO valid, busy flags, descriptor
    pops; all registers or an OR of two) -> ``NA``-input round-robin arbiter -> candidate
    register load select;
  * plan (``ita_ingress_sched``): the planner's lane arithmetic is 4-bit (start lane plus
    remaining lanes, compares against ``NL``) from registers; the FIFO pops and the read
    selects leave registers through one or two gates, and in the idle fast path the arbiter's
    one-hot grant: arbiter -> read selects (their buffer trees to ``CW`` bits) and pops, and
    arbiter -> descriptor AND-OR (from registers or flop arrays, never a macro output) ->
    4-bit lane arithmetic -> planner registers;
  * read: the data FIFO's RAM output (clock-to-out about 0.22 ns) -> the FIFO's 2:1 output
    select -> ``NA``-input one-hot AND-OR (four levels at nine ports) -> read register: selects
    only between the macro and the register;
  * merge: read register -> lane rotation (three 2:1 levels at Edge-switch, the select driving
    ``CW`` bits through a buffer tree) -> three-way AND-OR with the lane masks (decoded from
    two 4-bit compares in parallel) -> output-buffer load select -> bus register;
  * port side (port clock, 390.625 MHz): beat count compares against the two length limits
    (constants) -> commit/drop decision.

  Measured alone (``make synth UNIT=ita_ingress_aggregator CONFIG=<configuration>``, OpenROAD
  flow synthesis for ASAP7, slow corner, before placement; core clock 1,600 ps, port clocks
  2,560 ps, the unit constraints' input delay of 30 % of the core period): no failing endpoint
  in either configuration. Edge-switch: 185,926 cells, 42,479.6 um2; worst slack +278.5 ps in
  the core clock (the CPU port's data FIFO reset synchronizer on the read side, through the
  round robin's requests, the idle fast path's grant and the read selects, into another port's
  FIFO output register), +372.3 ps in the port clocks (a ``tkeep`` input through the length
  checks into the data FIFO's commit pointer). Lab-min: 62,715 cells, 14,326.1 um2; worst slack
  +338.0 ps in the port clocks (a ``tkeep`` input through the length checks into a MAC port's
  descriptor FIFO), +366.4 ps in the core clock (the drop counts' add register into the
  pending frame counts). The drop record is registered before the drop counts, so the frame's
  byte count (with the saturation flag, a register) ends at that register.

  These figures were taken on a tree that already had the dual-clock FIFO's fetch on the
  synchronized Gray pointer (:doc:`../architecture`, "Cycle budget"; the files of the FIFO and
  this unit have not changed since, nor any package definition they use). Timed again on this
  release's tree (``make synth UNIT=ita_ingress_aggregator NUM_CORES=2``), both configurations
  give the netlist size and worst paths above, no failing endpoint. ``CONFIG=lab_min``: 62,715
  cells, 14,326.1 um2; worst slack +338.0 ps (the ``tkeep`` input of a MAC port through the length
  checks into its descriptor FIFO, a port-clock register against the input delay of the core
  clock), core clock +366.4 ps (a port's drop counts into ``pend_frames_r``), the port clocks' own
  paths +1,649.7 ps and more. ``CONFIG=edge_switch``: 185,926 cells, 42,479.6 um2; worst slack
  +278.5 ps in the core clock (the CPU port's data FIFO reset synchronizer on the read side into
  another port's FIFO output register ``u_out/o_data``), +372.3 ps from a ``tkeep`` input into a
  MAC port's data FIFO commit pointer.

Throughput
  * One packet start per word. At Edge-switch a 60-byte frame is one word and starts at lane
    0, so a packet per core cycle is sustained when two or more ports are backed up (a port
    alone is granted every second cycle: grant, read, then the round robin sees its next frame).
  * With shared words a packet of ``n`` lanes takes ``n / NL`` words on average when several
    ports are backed up (65-byte frames at Edge-switch: eight packets in nine words; without
    sharing they would take two words each).
  * Edge-switch line rate, eight 25G ports: at most 0.476 packets and 0.618 words per core cycle
    (:doc:`../architecture`, "Throughput budget"), within one word per cycle.
  * Lab-min: the core bus carries one 16-byte word per cycle. With packing at 8-byte lanes, four
    ports at line rate need ``10 * ceil(L / 8) <= L + 24`` for stream length ``L``: true for
    60-64, 66-72, 76-80, 86-88 and 96 bytes; lengths just above a multiple of 8 (65, 73-75,
    81-85, 89-95 bytes) exceed one word per cycle by up to 6 percent and are dropped in part at
    the ingress FIFOs (``DROP_INGRESS_OVERFLOW``), as are long frames on four ports.

FIFO sizing
-----------

Data FIFO
  Worst case for a MAC port: its complete maximum frame (``M = ceil(1522 / core bytes)`` words:
  24 at Edge-switch, 96 at Lab-min) waits while the round robin serves a maximum frame of every
  other port (``NA-1`` ports, one word per cycle and at most one more cycle per frame); during
  that wait and the FIFO latency (16 cycles are allowed) the port, at 5 bytes per core cycle
  (25 Gb/s at 625 MHz), receives the next frame:

  ``depth >= M + ceil(((NA-1) * (M+1) + 16) * 5 / core bytes)``

  Edge-switch: ``24 + ceil((8 * 25 + 16) * 5 / 64) = 24 + 17 = 41``, rounded up to 64.
  Lab-min: ``96 + ceil((4 * 97 + 16) * 5 / 16) = 96 + 127 = 223``, rounded up to 256.
  (``ita_ingress_data_depth``.) At Edge-switch the whole round of nine maximum frames takes
  ``9 * 25 = 225`` cycles, less than the 309 cycles a port needs to receive its next 1522-byte
  frame, so the backlog never grows beyond one waiting frame. The CPU port uses the same depth;
  it needs ``M + 2`` (26 or 98) to accept a maximum frame. The space also absorbs bus stalls:
  an empty FIFO of 4,096 bytes (both configurations) fills in about 800 core cycles at line
  rate; with short frames the descriptor FIFO limits first (see below).

Descriptor FIFO
  32 entries: up to 32 complete frames may wait per port. At line rate of 60-byte frames a port
  completes one every 16.8 core cycles, so a bus stall of about 500 cycles is absorbed before
  ``DROP_INGRESS_OVERFLOW``; the data FIFO limits longer frames first.

Drop counts
  Per port three frame counts of 16 bits and three byte counts of 27 bits on each side, the
  hold copy, the core side's last capture, differences and pending counts: about 1,000 flops
  per port (see "Drop counts").

Memories
--------

Arrays over 4,096 bits go through ``ita_ram_1r1w`` inside ``ita_async_fifo``
(``ita_ram_pkg::ita_regfile_tiling``); the others are flops.

========================  ======================  ============  ===============================
Memory                    Depth x width           Accesses      Macros
========================  ======================  ============  ===============================
Data FIFO (x NA)          64 x 512 (Edge)         1 W (port),   8 x ``fakeregfile`` 64x64 per
                                                  1 R (core)    port, 72 in all
Data FIFO (x NA)          256 x 128 (Lab-min)     1 W, 1 R      4 x ``fakeregfile`` 128x64 per
                                                                port, 20 in all
Descriptor FIFO (x NA)    32 x 21, CPU 32 x 36    1 W, 1 R      flops (672 / 1,152 bits)
Drop counts (x NA)        6 counts x 4 copies     port, core    flops
Assembly register         ``NL-1`` lanes x 64     per port      flops
Pipeline and buffer       read (2 x CW), carry,   core          flops
                          2 output entries
========================  ======================  ============  ===============================

Reset
-----

Each FIFO side stays in reset while either side's reset is low. A frame being received while
one of its port's FIFOs is in reset is dropped (overflow). A port whose FIFO read side enters
reset while the planner holds one of its frames has the frame's remaining reads suppressed (a
read could otherwise take a word of a frame written after the reset); the frame is still sent
to its full length, so the bus stays framed, with ``eop_err = 1``. Such a packet is cut: its
``sop_err`` was 0 and its words after the reset are not its bytes. The cut is known only at the
packet's last word, after its head has been parsed and looked up (a read of a whole frame is
not held back for a reset: the frame's words sit in the FIFO's RAM, but its read pointer is
reset with the read side). So the side effects of a packet wait for its end rather than the
reset for the packet: the action resolver commits a packet's learn, source hit bit and ACL hit
only once its last word has been taken by the parser, and none for a cut packet (action
resolver chapter, "Learning"); the
buffer manager aborts it (every copy), so it is counted once, as a drop, and never leaves. A
reset handshake across the FIFO that told the core side before the read could only cover
frames whose read had not begun; a reset in the middle of a read still needs the hold. The
testbench's bus check binds a cut packet to the oldest frame of its port with its length whose
bytes of the first bus word are equal, and compares no byte after that word. A core reset clears the
round robin, the planner, the pipeline and the output buffer; frames in the FIFOs are lost.

Assertions
----------

``ita_ingress_port``
  ``a_tkeep_full``, ``a_tkeep_contiguous`` (stream rules, warnings), ``a_drop_recorded`` (no
  drop record refused), ``a_desc_room`` (no descriptor offered without room), ``a_mac_ready`` (a MAC port is never stalled out of reset),
  ``a_cpu_ready_in_frame`` (the CPU port is held off only between frames),
  ``a_commit_xor_drop`` (a frame is committed or dropped, its descriptor goes with the commit),
  ``a_commit_length`` (committed frames are within the length limits).

``ita_ingress_sched``
  ``a_cand_busy`` (the candidate's port is busy), ``a_share_other_port`` (two reads in one word
  come from two ports), ``a_cur_sel_onehot``, ``a_pop_readable`` (no read of an empty FIFO
  outside a reset), ``a_plan_flags`` and ``a_last_pop`` (precomputed flags agree with the lane
  count), ``a_slot_bounds`` (lane bounds ordered).

``ita_ingress_pack``
  ``a_masks_disjoint`` (each lane from one source), ``a_rot_range``, ``a_push_room`` and
  ``a_buffer_order`` (output buffer), ``a_bus_held`` (valid held, payload stable until taken).

``ita_ingress_drop_count``
  ``a_pop_valid`` (a record is taken only while offered), ``a_no_wrap`` (pending counts never
  wrap), ``a_reason_counted`` (every reported reason is counted).

``ita_ingress_drop_merge``
  ``a_pop_is_event`` (every record popped becomes an event), ``a_reason_set``.

``ita_ingress_aggregator`` (on the bus)
  ``a_side_ranges`` (``sop_lane`` and ``eop_byte`` use only their low bits: below ``NL`` and
  the word's bytes, so the upper bits are zero at Lab-min), ``a_sop_port`` (a packet's
  ``sop_port`` is below ``NA``), ``a_frame_start`` and
  ``a_frame_shared`` (a word outside a packet starts one; a start inside a packet shares the
  word with the end of the packet in progress, at the lane after its last lane; with one
  ``sop`` and one ``eop`` field per word this is at most one of each), ``a_frame_length_multi``
  and ``a_frame_length_single`` (a packet's bytes on the bus equal its ``sop_len``),
  ``a_no_gap`` (no idle cycle inside a packet), ``a_evt_rx`` and ``a_evt_rx_only`` (one
  receive event per packet start taken), ``a_data_count`` (no read of an empty data FIFO).

The common cells add their own: ``ita_async_fifo`` (held writes, pointer order, commit/drop),
``ita_rr_arbiter`` (one-hot grants to requesters), ``ita_skid_buffer``.

Limits
------

* Lab-min line rate on four ports holds for the lengths listed under "Throughput", not for all
  lengths up to 96 bytes.
* Drops beyond one per core cycle over all ports reach the statistics late (pending counts),
  but every drop is counted; more than 65,535 pending drops of one port and reason would wrap
  (assertion ``a_no_wrap``).
* After a reset, a frame whose first beat is offered with ``tvalid`` already high before
  ``tready`` rises is discarded (see "Reset released inside a frame").
* On the CPU inject port, where ``tvalid`` may be low inside a frame, a gap in the rest of a
  frame that a reset cut ends the discard early: the beat after the gap is taken for an
  ``ita_inject_hdr_t`` and the rest of that frame may be injected under it.
