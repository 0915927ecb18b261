Control unit
============

The control unit (``ita_ctrl``, ``rtl/control``) is the block's only software port: an AXI4-Lite
slave in the control clock, a register file, the indirect access to every table and the
interrupt aggregation in the core clock, and the request and response FIFOs between the two
domains. Its interfaces are in :doc:`../interfaces` (sections "Clocks and resets", "Table
access", "Configuration" and "Register and table-access layouts"); every register is described
in :doc:`../registers`.

Files
-----

===========================  ================================================================
File                         Contents
===========================  ================================================================
``ita_ctrl_pkg.sv``          register addresses and fields, the request and response records
                             of the crossing, timeouts, AXI response codes, the table owners
                             (``ita_tbl_owner_e``, ``tbl_owner``)
``ita_ctrl_axil_slave.sv``   AXI4-Lite channel FIFOs, issue and request register, the
                             ``TBL_CMD`` write-order rule, the two response queues
``ita_ctrl_axil_rspq.sv``    one access direction: in-order response queue of up to eight
                             accesses, tags, control-side timeout, abort in a core reset
``ita_ctrl_regfile.sv``      core-clock register file: access sequence, address decode, read
                             data multiplexer, response register; identification,
                             configuration, ``SCRATCH``, ``MISS_POLICY``, ``FREE_CELLS``,
                             scheduler registers
``ita_ctrl_port_regs.sv``    per-port configuration (``PORT_CTRL``, ``PORT_VLAN``,
                             ``PORT_LEARN_LIMIT``, ``TBL_PORT_CFG`` writes), ``AGE_CTRL``,
                             ``AGE_TIME`` and the read views of the learn and age counters
``ita_ctrl_tbl_regs.sv``     ``TBL_CMD``, ``TBL_INDEX``, ``TBL_WDATA0..3``, the read views of
                             the engine's status, data and result index, the decision which
                             accesses the control unit answers itself, the engine start
``ita_ctrl_fast_regs.sv``    fast table reads (``FAST_CTRL``, ``FAST_INDEX``,
                             ``FAST_STATUS``, ``FAST_RDATA0..3``), the snapshot window, the
                             row buffer
``ita_ctrl_irq_regs.sv``     interrupt pending and enable bits, ``o_irq``, ``SNAP_CTRL`` and
                             the snapshot go
``ita_ctrl_l3_regs.sv``      routing registers (0x0500 - 0x05FF)
``ita_ctrl_mcast_regs.sv``   multicast, flooding and mirroring registers (0x0700 - 0x07FF),
                             ``ita_mcast_cfg_t`` to the action resolver and the replicator
``ita_ctrl_tbl_engine.sv``   indirect table-access engine, table-access timeout, request
                             tracking per owner, abort
``ita_ctrl.sv``              the two FIFOs, the interrupt synchronizer, instances
===========================  ================================================================

Block diagram
-------------

::

       control clock                 |                core clock
                                     |
   AW --> [fifo 2] --+               |
   W  --> [fifo 2] --+-> issue ------+
                     |   (TBL_CMD    |   request FIFO     +---------------+  o_port_cfg, ...
   AR --> [fifo 2] --+    rule)    --+-> (ita_async_   -->| register file |--> o_snap_go/clear
                     |               |    fifo, 8)        | (decode, exec,|<-- i_insert_fail,
   B  <-- write response queue (8) <-+                    |  row, respond)|    i_evt_*, snap_done
   R  <-- read response queue (8)  <-+   response FIFO    |  fast regs    |
                                     +-- (ita_async_   <--|  rsp register |<-+
                                     |    fifo, 8)        +-------+-------+  |
   o_irq <-- ita_sync_2ff <----------+----- irq register <--------+          |
                                     |                    +-------v-------+  |
                                     |                    | table engine  |--+ held TBL_CMD
                                     |                    | (timeout 4096)|    response
                                     |                    +--+---------^--+
                                     |            o_tbl_req  |         | i_tbl_rsp

AXI4-Lite slave (control clock)
-------------------------------

Each of AW, W and AR enters a two-entry FIFO (``ita_fifo_sync``) whose ready is "not full", a
register: the channels are accepted independently, in any order and back to back, with no
combinational path from a valid to a ready. The readies are also low until the first cycle
after the slave's reset: the master sees the control reset before the slave does (the reset
passes ``ita_reset_sync``, two to three control cycles), and a transfer it starts right after
the release waits instead of being taken into a FIFO still held in reset and lost (found by
``ctrl_reset_midaccess``). A write is issued when its address and its data
are both at their FIFO heads, a read when its address is; each issued access takes the next
value of its direction's 5-bit sequence tag and goes through the single request register
(write and read alternate when both wait), which is reloaded in the cycle it empties, so one
request per control cycle reaches the request FIFO. Its valid is never withdrawn while the FIFO
runs.

Up to ``AXIL_OUTSTANDING`` = 8 writes and 8 reads are in flight at once. Each direction has an
in-order response queue (``ita_ctrl_axil_rspq``): an issued access takes the entry at its tail;
the core side answers the accesses of a direction in their order, so a response is taken only
for the oldest pending entry (its direction and tag match); any other response is a late one
(of an access that already ended) and is dropped. B and R are sent from the queues' heads in
order, each held until the master's ready, independently of each other: the master may hold
``BREADY`` low until it has its read data, or ``RREADY`` until it has its write responses,
without deadlock. While a channel offers no response (``BVALID`` or ``RVALID`` low) its
response code is OKAY: the queue entries hold no reset value, and every control output is
known out of reset (integration chapter, "Sign-off: gate level"). The AMBA AXI4-Lite rules
that this follows: one response per access, write responses in the order of the writes and
read data in the order of the reads (no IDs), a write response only after both its address and
data handshakes, a read response only after its address.

Order of write responses: the register file answers every access in the order it takes them,
except a ``TBL_CMD`` write with go, which the table engine answers when its access completes
(below); a later write would be answered before it. So no write is issued while a write to
``TBL_CMD`` is pending at the core side (``cmd_pending``: the last write issued addressed
``TBL_CMD`` and is not yet answered); reads go on meanwhile, and a read of ``TBL_STATUS``
shows the access busy. Reads are answered in order by the register file, which finishes each
read, a fast-path row read included, before the next.

Protocol assertions cover all five channels: valid held until ready with a stable payload on
AW, W and AR (the master's side) and on B and R (this side); handshake counters that require
an accepted address and data for every write response and an accepted address for every read
response, and bound the accesses accepted to what the slave holds; the request FIFO's stream
rule; one grant per cycle; no write issued behind a pending ``TBL_CMD`` write. Each response
queue asserts its pointer order (head, pending, tail), its tag order, no allocation into a full
queue and its held response. The channel checks are off from the assertion of the control
reset input, not only during the slave's synchronized reset: the master drives ``AWVALID``,
``WVALID`` and ``ARVALID`` low in reset (AMBA AXI and ACE Protocol Specification, "Reset"),
two to three control cycles before the slave's own reset. The slave takes that input before
its synchronizer on a port of its own, ``i_axil_rst_n`` (``ita_ctrl`` passes it through from
the top level's ``i_ctrl_rst_n``), which only the assertions read; it drives no logic. The
handshake counters stay on the slave's reset: a master in reset makes no ``AW``, ``W`` or
``AR`` handshake, and a ``B`` or ``R`` handshake with a held response keeps the counters in
step with the slave.

Crossing into the core clock
----------------------------

Every register access crosses through two ``ita_async_fifo`` instances of depth 8 (stream mode):
the request FIFO (``ita_reg_req_t``: direction, tag, word address, data, strobes; 56 bits) from
the control clock to the core clock, and the response FIFO (``ita_reg_rsp_t``: direction, tag,
SLVERR flag, read data; 39 bits) back. With the crossing's round trip of about eight control
cycles, eight entries keep one access per control cycle flowing; the tag (5 bits, 32 values)
outnumbers the accesses in flight per direction and the late answers still in the FIFOs
(checked at elaboration). The register file, the per-port configuration, the
table-access engine and the interrupt state all live in the core clock, so the configuration
outputs need no crossing. ``o_irq`` is a register in the core clock (OR of the enabled pending
bits) synchronized into the control clock by ``ita_sync_2ff``.

Timeouts and resets
~~~~~~~~~~~~~~~~~~~

An access that the core side does not answer within ``CTRL_TIMEOUT_CYCLES`` (8192 control
cycles, about 41 us at 200 MHz, counted while it is the oldest pending access of its
direction) is answered SLVERR by the control side (read data zero), and so are the accesses
pending behind it in its direction. This covers a stopped core clock. The longest regular core-side answer is a
table access that times out (held or not: "Request tracking per owner"): 4096 core cycles from
its start plus both crossings, about 1,330 control cycles at
the nominal clocks, so the control-side timeout holds for a core clock down to about 0.55 times
the control clock.

* Core clock stopped: the request stays in the request FIFO (or in the request register if the
  FIFO is full) and is executed when the clock runs again; its response is dropped as late. A
  write that was answered SLVERR this way may therefore still take effect later. Accesses
  that find the request register full wait in the channel FIFOs (``AWREADY``, ``WREADY`` and
  ``ARREADY`` low once those are full) until the clock runs again: only issued accesses are
  timed out.
* Core reset: ``ita_async_fifo`` resets both of its sides when either reset is low and refuses
  writes meanwhile; the request register is emptied while the request FIFO is in reset
  (``o_wr_in_reset``), so no request made before or during a core reset is executed after it.
  While the request FIFO is in reset every pending access, and every access accepted
  meanwhile, ends SLVERR at once (read data zero): their answers are gone with the FIFOs.
* Control reset: the slave's tags restart from zero while the core side may still hold or
  produce answers of accesses made before the reset (a response held in the register file's
  response register while the response FIFO is in reset, or a ``TBL_CMD`` access still waiting
  for its owner). The core side sees the control reset as the FIFOs' core-side reset
  (``o_rd_in_reset`` of the request FIFO, ``o_wr_in_reset`` of the response FIFO, each through
  its own synchronizer) and, while it lasts, the register file abandons the access in progress
  and empties its response register, and the table engine marks its access so that its write
  response is dropped when it completes (the access itself runs to its end in its owner, and
  ``TBL_STATUS`` shows its result). No access after a control reset can take an answer meant
  for one before it (asserted: no response leaves the register file the cycle after the
  control side was seen in reset).

Register file (core clock)
--------------------------

``ita_ctrl_regfile`` serves one access at a time: idle (take a request from the FIFO), decode,
execute, respond; a read that needs a table row (fast path, snapshot window) waits between
execute and respond (state ``PROC_ROW``). Four core cycles per access are 1.3 control cycles,
so the file keeps up with one access per control cycle from the AXI side only to within a
third; the figure that matters, the counter read rate, is met with it ("Fast table reads");
each step stays within one 625 MHz stage. The
registers sit in blocks by function, connected by name to the file's decoded access (select,
port and word fields, the execute-step write pulse, data and strobes) and returning their read
data for their selects: ``ita_ctrl_port_regs`` (per-port, learning and aging),
``ita_ctrl_tbl_regs`` (table access), ``ita_ctrl_irq_regs`` (interrupts and snapshot), and the
address-decoded blocks of the other units' registers (admission, routing, queue, multicast,
editor; observability through its own port). The steps:

* decode: the word address is compared with the map and reduced to a register select
  (``ita_reg_sel_e``), a port index (address bits 7:4 in the per-port range, checked against
  ``NA``) or a word index (``TBL_WDATA``/``TBL_RDATA``); the selected port's configuration
  (``ita_ctrl_port_regs``), the ``TBL_CMD`` fields merged with the write data under the
  strobes, and the decision whether a started table access is answered locally
  (``ita_ctrl_tbl_regs``) are registered;
* execute: the read data multiplexer over the select (25 inputs), or the write: every
  writable register merges the write data under the byte strobes;
* respond: the response goes to a single response register, shared with the table engine's
  held ``TBL_CMD`` response (which has priority), and from there to the response FIFO.

Unmapped addresses answer SLVERR with zero data; read-only registers ignore writes and answer
OKAY. The per-port configuration (``o_port_cfg[p]``, reset: enabled, learning off, station-move
trap off, VID 1, learn limit 0xFFFF), the aging configuration (``o_age_cfg``: ``AGE_CTRL``,
``AGE_TIME``, reset disabled and 300 s), the miss policy (reset ``MISS_TRAP``) and the per-port cell limit (reset: all cells) are outputs of
registers, quasi-static for the units that use them. ``FREE_CELLS`` reads ``i_free_cells`` (the
buffer manager's free-cell count, core clock) through one register that is loaded every cycle
(reset: all cells); it is in the same clock as the register file, so it needs no crossing.
The learning and aging counters (``0x0310``-``0x032C``), ``AGE_STATUS`` and the learned entries
of ``PORT_LEARN_LIMIT[p]`` read the exact-match engine's ``i_learn_stats`` (registers in the
engine, core clock): the event counter is chosen by address bits 5 and 3:2, the port's learned
count is registered in the decode step with the port's configuration.

Observability registers
-----------------------

Addresses ``0x0B00``-``0x0CFF`` are decoded to one select; the register file passes the word
offset within the range, the write data and the strobes to the observability unit's register
block (``o_obs_addr``, ``o_obs_wr`` pulse in the execute step, ``o_obs_wdata``,
``o_obs_wstrb``) and takes its read data and its mapped flag (``i_obs_rdata``,
``i_obs_mapped``, combinational from the registered offset) in the same step; an unmapped
offset answers SLVERR (:doc:`observability`, "Registers").

Indirect table access
---------------------

A write to ``TBL_CMD`` with go set starts an access with the table and operation of that write,
``TBL_INDEX`` and ``TBL_WDATA0..3``. The register file does not answer it: the engine answers it
when the access completes, while the register file goes on serving other accesses (a read of
``TBL_STATUS`` in the meantime shows busy). Three cases:

* The per-port configuration table (``TBL_PORT_CFG``) belongs to the control unit: ``READ`` and
  ``WRITE`` are done in the execute step (range check against ``NA``), other operations end with
  ``TBL_ERR_OP``. Undefined table codes (27-31) and operation codes (5-7) have no owner and end
  at once with ``TBL_ERR_OP``, and so do the tables whose owner is absent from the design: the
  top level passes the set of owned tables as the parameter ``TBL_OWNED`` (one bit per
  ``ita_table_e``; every defined table, 0 to 26, has its owner in the design;
  a unit that adds a table adds its bit where it is instantiated, and a configuration without
  a unit clears its bits). These accesses do not appear on the table-access bus.
* Any other table: ``ita_ctrl_tbl_engine`` drives one ``o_tbl_req`` pulse (table, op, index,
  wdata) to every unit and waits for ``i_tbl_rsp.valid`` with the access's tag
  (``i_tbl_rsp[ita_tbl_owner_e]``, each owner's response on its own input), or for ``TBL_TIMEOUT_CYCLES`` = 4096
  core cycles counted from the access's start. On the response it latches status, read data
  and index; on the timeout it sets ``TBL_ERR_TIMEOUT`` with zero data and raises interrupt
  source 0. The request is sent one cycle after the start, unless a timed-out request is
  still outstanding (below).
* A go while an access is busy is ignored as a whole and answered SLVERR. The write that started
  the running access is itself held until completion, so this only happens after that write was
  answered by the control side's timeout.

The held write response is OKAY for ``TBL_OK``, ``TBL_ERR_MISS`` and ``TBL_ERR_FULL`` and SLVERR
for a timeout, a range error, an operation error or an undefined status. ``TBL_STATUS.busy``
is high from the go until that response has left the engine, ``done`` from the completion until
the next go.

Fast table reads and the snapshot window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``ita_ctrl_fast_regs`` serves the registers of :doc:`../registers`, "Table access, fast path"
(0x1200 - 0x12FF) and the read-only snapshot window (0x8000 - 0xDFFF), with one 128-bit row
buffer and the table and index of the row it holds.

* A read of ``FAST_RDATA0`` reads one row: in its execute step the file sees that the read
  needs a row and moves to ``PROC_ROW``; there it starts the engine with a fast access (table
  ``FAST_CTRL.table_id``, ``READ``, index ``FAST_INDEX``) as soon as the engine is idle (a
  ``TBL_CMD`` access may still run), and takes the engine's end (``o_fast_done``, with the
  owner's status and data, or the timeout) into the row buffer, ``FAST_STATUS`` and the read's
  response: word 0, OKAY, or SLVERR with zero data unless the status is ``TBL_OK``,
  ``TBL_ERR_MISS`` or ``TBL_ERR_FULL``. A fast access leaves ``TBL_STATUS``, ``TBL_RDATA*``
  and ``TBL_RESULT_INDEX`` as the last ``TBL_CMD`` access set them and offers no write
  response; it follows the engine's other rules (request tracking per owner, timeout, interrupt
  source 0 on a timeout).
* Reads of ``FAST_RDATA1..3`` answer words of the buffered row in the execute step, without an
  access. The read of word ``FAST_CTRL.last_word`` adds ``FAST_CTRL.step`` to ``FAST_INDEX``
  (word 0: the cycle after its row arrived, from a register). The reset value of ``FAST_CTRL``
  reads the counter rows: ``TBL_COUNTER``, step 2, last word 3.
* A table that is undefined, whose owner is absent (``TBL_OWNED``) or ``TBL_PORT_CFG`` is
  answered ``TBL_ERR_OP`` and SLVERR by the block itself, without an access; the decision is
  registered when ``FAST_CTRL`` is written.
* A window read at byte offset ``o`` answers word ``o[3:2]`` of the ``TBL_SNAPSHOT`` row of
  the even counter index ``{o[14:4], 0}``: from the buffer when it holds that row, else after a
  row read as above. A snapshot go empties the buffer, so a window read after it reads the new
  snapshot (or answers SLVERR, ``TBL_ERR_BUSY``, while the copy runs). A write to the window
  answers SLVERR.

Row reads of the counter engine return both counters of a row (the frame counter of an even
index and the byte counter after it, :doc:`statistics`, "Table reads"), so two 64-bit
counters cost one table access and four register reads. With several reads in flight a row of
the window takes one row read (about 15 core cycles) and four passes of the register file.

Request tracking per owner
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every owner serves one table access at a time (interfaces chapter, "Table access"), so the
engine never has more than one request outstanding at one owner, a timed-out one included;
different owners are tracked apart, so that an owner that does not answer holds up only the
accesses to its own tables. The owners are the units' table ports, each with the tables it
serves (``tbl_owner`` of ``ita_ctrl_pkg``; tables that no unit serves, ``TBL_PORT_CFG`` and
the undefined codes have none):

=======================  ====================================================================
Owner                    Tables
=======================  ====================================================================
``OWN_EXACT_MATCH``      ``TBL_MAC``, ``TBL_MAC_HIT``
``OWN_BUFFER``           ``TBL_BUFFER_CELL``, ``TBL_CELL_LINK``, ``TBL_FREE_LIST``
``OWN_QUEUE``            ``TBL_QUEUE``, ``TBL_DESC``
``OWN_OBSERVE``          ``TBL_COUNTER``, ``TBL_SNAPSHOT``, ``TBL_CAPTURE``, ``TBL_TRACE``,
                         ``TBL_WATERMARK``, ``TBL_HIST``
``OWN_PREFIX``           ``TBL_ROUTE_V4``, ``TBL_ROUTE_V6``
``OWN_NEXTHOP``          ``TBL_NEXTHOP``
``OWN_MCAST``            ``TBL_MCAST``, ``TBL_MCAST_LIST``
``OWN_SCHED``            ``TBL_SCHED``
``OWN_VLAN``             ``TBL_VLAN``
``OWN_ACL``              ``TBL_ACL_RULE``, ``TBL_ACL_COUNTER``
``OWN_MULTIPATH``        ``TBL_ECMP_GROUP``, ``TBL_ECMP_BUCKET``, ``TBL_LAG_GROUP``,
                         ``TBL_LAG_BUCKET``
=======================  ====================================================================

A group may hold tables of more than one port (the observability unit's, the multipath
tables): that only makes the rule stricter than it needs to be, never looser.

* Tag: every request carries a tag (``ita_tbl_req_t.tag``, one more per request sent) that
  the owner copies into its response. The access in progress takes only its own owner's
  response with its own tag, so a response of one owner can never complete an access to
  another.
* Timed-out request: it stays outstanding at its owner. The engine sets that owner's stale
  flag and keeps the tag; the first response with that tag from that owner (the late answer)
  clears the flag and is discarded: it completes no access and changes no result register.
* Abort: a table whose owner can abort an access (parameter ``TBL_ABORTABLE``, one bit per
  ``ita_table_e``, like ``TBL_OWNED``) gets, the cycle after its access timed out, one abort
  pulse on the bus: ``o_tbl_req`` with op ``TBL_OP_ABORT`` (5) and the timed-out request's
  table, index and tag. ``TBL_OP_ABORT`` is not a software operation: a ``TBL_CMD`` access
  with op 5 to 7 ends at once with ``TBL_ERR_OP``. Every owner follows one rule for it, so
  that an owner that is silent because it waits (for an idle slot of its pipeline, a grant, a
  port, the end of a sequence) is ready for its next access within a few cycles of the
  abort:

  - the abort is answered exactly once, ``TBL_OK`` with the abort's tag and index and zero
    data, or by the answer of the aborted access itself, which carries the same tag;
  - an owner that holds the access in a wait drops it: the step that waits is not started,
    no write that it has not performed is performed later, and the abort is answered one or
    two cycles after it;
  - an access past its last wait (granted, in a fixed-latency pipeline, a read issued to a
    memory) runs to its end, and its own answer is the answer to the abort; a write already
    performed stays, and a read-modify-write is never left half done (its write is either
    done with the read's data or not at all);
  - an owner that is idle (its answer crossed the timeout, or was never owed) answers the
    abort at once, unless its answer to the aborted access is on its response output in the
    abort's cycle (that answer already carries the tag): a response output is never valid in
    two consecutive cycles;
  - a multi-cycle sequence of several writes is aborted only where the table is consistent:
    before its first write or after its last (below, per owner).

  The engine takes the first response with the stale tag from that owner (the late answer or
  the abort's answer) and clears the flag; a second one matches nothing and is ignored. An
  owner that answers the abort one cycle after it lets the next access to its tables wait a
  few cycles instead of for the slot. Per owner (``TBL_ABORTABLE`` at the top level: every
  table with an owner; the prefix-match engine's two in :doc:`prefix_match`, "Table access"):

  ======================  ================================================================
  Owner                   Where the access waits, and what the abort does there
  ======================  ================================================================
  buffer manager          a bank or link grant: dropped; a chunk write whose read is done
                          gives up its write (the cell is unchanged); a granted read or an
                          issued free-list read returns first; a free-list return issued to
                          its list runs to its end (pushed or refused), then the answer
  exact match             the sequencer (a learn or age step running): the waiting request
                          is dropped; its own probe, not yet taken by an idle lookup slot:
                          dropped, nothing written; an insert's breadth-first search runs
                          on (its moves keep every entry in its old place, its new place or
                          both) and at its end the new entry is not written; the hit-bit
                          port and the commit wait a bounded time and complete
  queue manager           an idle slot of the descriptor and queue pipeline: dropped; a
                          count write past its slot runs to its end (the byte and cell
                          counts written), then the answer
  observability           a counter row's bank reads (``TBL_COUNTER``): the reads not yet
                          taken are withdrawn, the taken ones return, then the answer; a
                          counter write's cycle (every bank of the counter in one cycle): a
                          write not yet taken is withdrawn, nothing written; the capture,
                          trace, watermark and histogram ports' read or write grant: dropped
                          (a read-and-clear watermark read not granted clears nothing, a
                          write not granted writes nothing)
  next hop, VLAN          a cycle without a forwarding read: dropped
  ECMP group and bucket   the same; a member write (row read, then write back) whose read
                          is done gives up its write back (the row is unchanged)
  replicator              a cycle without a walk read (a group write: the walks to drain):
                          dropped
  prefix match            a level's memory port: a walk that has not read its target is
                          dropped, its held read withdrawn; one past it runs to its end
                          (:doc:`prefix_match`, "Table access")
  scheduler               none (two cycles, fixed): the access's own answer
  ACL                     none for rules (a read takes at most six cycles, a write is
                          answered at once and its update runs on, refusing accesses with
                          ``TBL_ERR_BUSY`` until it ends, so it never leaves a half-written
                          rule); a hit-counter read waits for its bank: as ``TBL_COUNTER``
  ======================  ================================================================

* An access started while its owner's stale flag is set (a retry or any other access to one
  of its tables) is held: its timer runs from its start as for any access, and its request
  pulse comes two cycles after the late answer, so the owner never sees a second request
  while it holds the first. If its timeout comes first, it ends like any timed-out access
  (``TBL_ERR_TIMEOUT``, zero data, SLVERR, interrupt source 0) without having sent a
  request, and the old request stays the outstanding one. An access to another owner is
  sent at once, whatever the other owners' flags; a late answer that arrives during it, even
  in the cycle of its own answer, comes on its owner's input and does not disturb it: the
  top level gives each owner its own response input (``i_tbl_rsp[ita_tbl_owner_e]``), so two
  responses in one cycle are both seen. Local accesses (``TBL_PORT_CFG``, undefined
  codes, absent owners) do not use the bus and complete at once, flag or not.
* A response that is neither the access in progress's (its owner, its tag) nor a stale
  owner's late answer answers nothing and is ignored.
* A core reset clears every stale flag, as it clears the owners' pending accesses. An owner
  that never answers (one outside ``TBL_ABORTABLE``, or one whose abort answer does not come,
  a fault) makes every later access to its own tables end in its timeout, with SLVERR and
  ``TBL_ERR_TIMEOUT``, until a core reset; the other owners' tables are not affected. No
  AXI4-Lite access waits for it longer than the table timeout.
* A normal access (its owner has nothing outstanding) sends its request one cycle after its
  start: the owner's flag, selected by the registered owner number of the access, adds one
  term to the request's valid, and the held request is sent from the request register,
  loaded at the start.
* An access during a core reset never reaches the engine: the slave answers it SLVERR at once
  ("Timeouts and resets"; checked by ``ctrl_reset_midaccess`` with a ``TBL_CMD`` write).

Control-side timeout: a held access still ends within ``TBL_TIMEOUT_CYCLES`` of its start (the
wait for the late answer comes out of its own timeout), so the longest core-side answer and the
margin of the control-side timeout ("Timeouts and resets") are unchanged.

Core clock stopped: the engine, its timer and the owners stop together, so a stop counts
toward no timeout; the outstanding requests and the flags are kept, and the late answers arrive
once the clock runs. A ``TBL_CMD`` write that the control side answered SLVERR during a stop
leaves its access running in the engine; a go meanwhile is refused as busy (above).

Snapshot: ``SNAP_CTRL.go`` is a pulse of its own and does not use the table-access bus, so a
snapshot and a table access may run at the same time. A ``TBL_SNAPSHOT`` read during the copy
is answered at once with ``TBL_ERR_BUSY`` and leaves nothing outstanding; a ``TBL_COUNTER``
read waits for idle slots of its banks (:doc:`statistics`, "Table reads") and, where traffic
leaves none for the timeout, becomes the observability unit's outstanding request until its
late answer.

Interrupts
----------

Nine sources, each a pulse in the core clock, set bits of the pending register (``IRQ_RAW``):

=====  ==================  ===================================================================
Bit    Source              Condition
=====  ==================  ===================================================================
0      tbl_timeout         the engine ended an access with ``TBL_ERR_TIMEOUT``
1      insert_fail         ``i_insert_fail`` (exact-match engine, insert or learn)
2      ingress_overflow    ``i_evt_idrop.valid`` with reason ``DROP_INGRESS_OVERFLOW``
3      buffer_exhausted    ``i_evt_drop.valid`` with reason ``DROP_BUFFER_FULL`` or
                           ``DROP_ABORT_EXHAUSTED``
4      snap_done           ``i_snap_done`` from the counter engine
5      learn_lost          ``i_learn_lost`` (exact-match engine: a learn lost at the full learn
                           queue)
6      capture_trigger     ``i_obs_irq[0]`` (observability unit: capture trigger)
7      capture_done        ``i_obs_irq[1]`` (observability unit: capture stopped)
8      trace_done          ``i_obs_irq[2]`` (observability unit: trace record written)
10     queue_flush         ``i_flush_done`` (queue manager: a stop-and-flush command completed)
=====  ==================  ===================================================================

Bit 9 is not defined (``IRQ_IMPL`` of ``ita_ctrl_pkg``: it reads 0 and ignores writes).
The queue registers (0x0D00 - 0x0DFF: ``QUEUE_STOP``, ``FLUSH_CTRL``, ``FLUSH_STATUS``) are
decoded by the register file and held in ``ita_ctrl_qm_regs``, like the routing registers in
``ita_ctrl_l3_regs``; their outputs (``o_q_stop``, ``o_flush_go``, ``o_flush_qid``) and the
queue manager's flush status (``i_flush_busy``, ``i_flush_done``, ``i_flush_reject``,
``i_flush_pkts``) are core-clock ports of ``ita_ctrl``.

A pending bit is set whether or not it is enabled and is cleared by writing 1 to the same bit of
``IRQ_STATUS``, which reads ``IRQ_RAW & IRQ_ENABLE``; a set and a clear in the same cycle leave
the bit set. ``o_irq`` is ``|(IRQ_RAW & IRQ_ENABLE)``, registered in the core clock and
synchronized into the control clock (two to three control edges).

Counter snapshot control
------------------------

``SNAP_CTRL.go`` (refused while ``busy``: the write answers SLVERR) sends one ``o_snap_go`` pulse to the counter engine
with ``o_snap_clear`` = ``SNAP_CTRL.clear`` (a level, written in the same access); ``busy`` is
set with the pulse and cleared by ``i_snap_done``, which also sets interrupt source 4. The
snapshot itself is described in :doc:`statistics`.

Latency
-------

Counted from the RTL: holding register, request register (two control cycles), the request
FIFO crossing (about four core cycles), the register file (four core cycles), the response FIFO
crossing (about four control cycles) and the B or R register (one control cycle): about 12 to
14 control cycles at 200 MHz control and 625 MHz core clocks for a plain register access. A
standalone simulation of ``ita_ctrl`` (not part of the test suite) answered a read of ``ID``
12 control cycles after ``ARVALID``. A ``TBL_CMD`` write with go adds the owner's latency.
Throughput with accesses in flight: one request per control cycle into the request FIFO, one
access per four core cycles (1.3 control cycles) in the register file, a row read about 15
core cycles more; ``counter_read`` measures the counter rate (:doc:`../testplan`).

Parameters and checks
---------------------

``CFG`` (``ita_cfg_t``) sets the number of per-port blocks (``NA = num_ports + 1``), the
configuration register values and the cell-limit reset. Elaboration checks: a legal
configuration; ``NA`` at most 16 (the per-port address range); ``ita_port_cfg_t`` fits one data
word; both timeouts powers of two; the tag wide enough for the accesses in flight and the
late answers in the FIFOs; the response queues' depth a power of two. Assertions
(besides the AXI protocol ones above): one request pulse per access and only while waiting,
none while a timed-out request is outstanding, a held request only while waiting; the held
responses stable until taken; a table response pulse lasts one cycle; an engine start
only while idle; a snapshot done only while a snapshot runs.

Timing
------

The AXI4-Lite slave and the write sides of the FIFOs run on the control clock (200 MHz), the
register file, its register blocks, the table engine and the FIFOs' read sides on the core
clock (625 MHz); ``syn/ita_unit.sdc`` gives each its clock by port name. ``make synth
UNIT=<module>`` (OpenROAD flow synthesis for ASAP7, slow corner, before placement):

========================  =============  =============  ======================================
Unit                      Lab-min        Edge-switch    Worst path
========================  =============  =============  ======================================
``ita_ctrl``              +201.4 ps,     not timed      an owner's table-access response input
                          32,543 cells   after the      (``i_tbl_rsp``) through the selection
                                         tracking per   of the access's owner into the
                                         owner          register file's row buffer (core
                                                        clock)
``ita_ctrl``, control     +858.2 ps      not timed      an AXI4-Lite valid into the slave's
clock                                    after it       channel FIFOs
``ita_ctrl_tbl_engine``   +793.3 ps,                    the table response input into the
                          1,561 cells                   status register
``ita_ctrl_qm_regs``      +381.5 ps,     +387.2 ps,     address input to read data output
                          904 cells      890 cells      (held to 30 % of the period each way)
``ita_ctrl_mcast_regs``   +359.5 ps,     +341.4 ps,     address input to read data output
                          491 cells      784 cells
========================  =============  =============  ======================================

The abort in every owner changed no file of ``rtl/control`` (the top level only sets
``TBL_ABORTABLE``, which ``make synth UNIT=ita_ctrl`` leaves at its default): the rows above
still describe the unit. ``make synth UNIT=ita_ctrl CONFIG=edge_switch`` on this change:
+169.0 ps at the core clock, 35,803 cells (the engine 5,828), its worst path the table
response input ``i_tbl_rsp`` into the register file's registered owner response
(``own_rsp_r``), and +858.2 ps in the control-clock group; ``CONFIG=lab_min`` was not run
again (stopped behind the machine's synthesis lock). The owners' changed table ports were not
timed alone (known issues).
No path fails at either clock. The ``ita_ctrl`` rows are of the request tracking per owner
(``make synth UNIT=ita_ctrl CONFIG=lab_min``; the engine 5,862 cells, with its twelve owner
inputs of 160 bits, their selection by the registered owner of the access and a stale flag and
tag per owner); ``CONFIG=edge_switch`` and ``ita_buffer_tbl`` alone were not run for it. Before
it, the unit timed +321.0 ps with 23,832 cells (Lab-min) and +327.1 ps with 26,884 cells
(Edge-switch), control clock +863.4 ps and +866.2 ps, its worst path the same response input
through the engine's tag compare and the fast path's row word select. Those figures were of
this release's slave (eight
accesses in flight per direction), fast path and snapshot window (``make synth UNIT=ita_ctrl
CONFIG=lab_min`` and ``CONFIG=edge_switch``; the core-clock path group at 1,600 ps, the
control-clock group at 5,000 ps). Before them the unit timed +705.9 ps (Lab-min, 16,650
cells) and +723.5 ps (Edge-switch, 19,856 cells), its worst path an input through the read
multiplexer; the new worst path runs from the table-access response input through the
engine's tag compare and the row word select (one 128-to-32 multiplexer) into the response
register, and the index advance of ``FAST_INDEX`` (a 24-bit add) starts from a register (a
first version that added in the cycle of the response timed +287.5 ps there). The engine
with one request outstanding adds no path near the worst: the same tree with the engine
before that rule timed +711.3 ps and 16,787 cells (Lab-min, the same kind of worst path). The engine has no
configuration parameter (1,555 cells inside ``ita_ctrl`` in both configurations), so it was
timed alone in Lab-min only (before this release's fast path; not timed again). The unit's
constraints hold every port to the core period, stricter than the control clock needs, so
the control-clock figures above are of a 200 MHz domain with 1,600 ps port budgets.

Verification status
-------------------

Lint: Verilator ``-Wall --lint-only`` and slang on the top level in both shipped
configurations, and Verible's format check on the unit's files. The unit testbench
``ita_ctrl_tb`` (``dv/control``, ``make test``, both configurations, two seeds) is class-based:
the AXI4-Lite link of the top-level environment (``ita_axil_if``, with its handshake
counters), an interface for the unit's other ports (``ita_ctrl_if``), the register addresses
of the top-level environment (``ita_reg_addr_pkg``), its own AXI4-Lite master
(``ita_ctrl_axil_drv``; the top-level master runs one access at a time), a table-responder
model (``ita_ctrl_tbl_resp``), a register model (``ita_ctrl_reg_model``) and one class per
phase (``ita_ctrl_phase_*``, run in order by ``ita_ctrl_test``). Which addresses are mapped,
the defined interrupt bits, the go bits and the reset values of the other units' registers come
from the generated register table (``dv/tests/cases/ita_reg_table.svh``), so that a register
added to the SystemRDL description needs no edit of the bench; the register model checks at
start that the table holds each register it models at the address it models it. The phases:
every register's reset value and access type, strobes, SLVERR on unmapped addresses, the
configuration outputs, the indirect table access with its timeout and the
request tracking per owner (the table responder answers each owner on its own input and fails
a request to an owner whose request is unanswered; after a MAC timeout a counter read is sent
at once and completes before the late answer, a MAC access waits for the late answer and
returns its own data, one whose own timeout comes first ends with ``TBL_ERR_TIMEOUT`` without a
request, and a core reset clears the outstanding request), a write and a read in flight
at once in every issue order and response back-pressure mode, interrupts, the status registers
of the other units' blocks (``ADM_USED_CELLS``, ``ADM_TRAP_CELLS``, ``L3_STATUS``,
``MCAST_STATUS``, ``CAP_STATUS``, ``CAP_INDEX``, ``CAP_MATCHES``, ``TRACE_STATUS``,
``FLUSH_STATUS``: the bench drives the status inputs with random values before every phase and
the register model predicts each bit from the register reference, with the flush completion
and the observability unit's interrupt sources), the counter freeze (``FREEZE.frozen`` and the
observability register block's ``o_frozen`` predicted from the ``FREEZE`` writes and the capture
trigger's freeze input, which the bench drives: set by software and by the input, cleared only by
a release, a release and a set together leaving it set, the WO1 bits with and without their
lane strobed, then random writes and pulses; the freeze is left set for the core reset), a
stopped core clock and a core reset during an access. Besides the bus watchdog, two cycle
watchdogs end a run with a FAIL line of their own:
the driver's, on every access (a ready or a response later than 2,048 control cycles, above the
table-access timeout; only the accesses that a phase expects to end in the control-side timeout get
``CTRL_TIMEOUT`` + 64), and the whole test's (500,000 control cycles, over four times the longest
passing run seen, 122,643 in Edge-switch). The top-level register test
(``registers``) checks every register against the table generated from the same SystemRDL
description as the C header (``dv/tests/cases/ita_reg_table.svh``, :doc:`../registers`).
Under traffic at the top level:
``snapshot_live`` (snapshots with line-rate traffic across the snapshot point, ``SNAP_CTRL.go``
refused while busy, ``TBL_ERR_BUSY`` of a snapshot read during the copy) and
``table_access_live`` (a read of every table at line rate, the undefined codes' immediate
``TBL_ERR_OP``, ``TBL_PORT_CFG`` against the per-port registers, the MAC hit bits); results in
:doc:`../testplan`. ``tbl_write_all`` (both configurations, no traffic) writes every table that
the register description lists as writable through ``TBL_CMD`` and reads it back (the first,
last and random indices of each range, every bit against the layout or the owner's rule), with
``TBL_ERR_RANGE`` at each range's size and ``TBL_ERR_OP`` for the read-only tables' writes. At the top level, where every defined table has an owner that answers in
time, ``tbl_timeout`` makes one next-hop table answer late from the testbench (kept from the
control unit past the timeout and given to it while the next access waits) and checks the
timed-out access's SLVERR and status, the timeout interrupt raised and cleared, no request on
the bus until the late answer, the next access's request sent after it with the next tag and
its own data returned (the owner's answer to the abort is kept from the control unit too);
``tbl_timeout_owner`` holds the table's grant instead until the abort, so that the owner
drops the access and answers the abort within four core cycles, the late answer, with the
same checks otherwise (:doc:`../testplan`); both keep the next access on the same owner and
require exactly one abort pulse with the timed-out tag.
``tbl_owner_stall`` (both) makes an owner of each kind silent in turn (the buffer manager,
exact match, the queue manager, the counter engine, the next-hop, VLAN and ECMP tables, the
replicator, the ACL hit counters: the testbench holds low the one signal that lets the
access take its step): the silent READ ends with SLVERR and ``TBL_ERR_TIMEOUT``, one abort
pulse with its tag follows the timeout and the owner answers it once, while still silent,
another table (every other one for the buffer manager) answers within twice its normal
latency plus 32 control cycles, and the owner answers its next access with its own index;
after the traffic has drained, a written link reads back. The scheduler and the ACL rule
port have no wait to hold and are not made silent. ``axil_pipelined`` (both configurations)
runs random sequences of
reads and writes with several in flight through the pipelined master of the environment
(``ita_axil_master::pipelined``), every answer in order against the register reference;
``ctrl_reset_midaccess`` (both) cuts such sequences with control resets while the core side
still holds answers and checks that the accesses after each reset get only their own, and
that accesses in a core reset answer SLVERR at once; ``counter_read`` (both, and ``make
perf``) reads every counter of a snapshot through the driver's fast path against the model.
The same bench's line ``ita_ctrl_tb.inflight`` (both configurations, seeds 1 and 2; plusarg
``+ctrl_phases=new``) checks the fast table reads, the snapshot window and accesses in flight
against its own model of the fast path (``ita_ctrl_fast_model``) and stand-ins of every owner of
the table above (``ita_ctrl_tbl_resp``, with the owner table written from this chapter, not
taken from ``tbl_owner``), whose answers are derived from the request (table, index, tag and
operation), so that a late, stale or misrouted answer taken for an access shows in its data;
the bench's ``TBL_OWNED`` leaves out ``TBL_TRACE`` and ``TBL_LAG_BUCKET`` and its
``TBL_ABORTABLE`` holds ``TBL_VLAN``, ``TBL_ROUTE_V4`` and ``TBL_ROUTE_V6``. Phases: ``fast
table reads`` (every table code through ``FAST_RDATA0``: the row read's request, the next tag,
the local ``TBL_ERR_OP`` of ``TBL_PORT_CFG``, the undefined codes and the absent owners, row
words, index steps, ``TBL_ERR_RANGE`` answers with data not passed on, each read's latency
within about 14 control cycles plus the owner's latency plus about 15 core cycles ("Latency",
taken as 16 control cycles and 19 core cycles), a row read behind a running ``TBL_CMD`` access
that leaves its results, the timeout at a late owner and at an abortable owner with one abort
pulse naming the request the cycle after the timeout); ``snapshot window`` (zero before the
first snapshot, ``TBL_ERR_RANGE`` rows, one row read per row until a go, ``TBL_ERR_BUSY``
during the copy, the row of a counter read before a go read again from the new snapshot, the
go write in flight among reads of one row: the old snapshot up to a point, refused after it);
``accesses in flight`` (reads and writes posted back to back by a pipelined master, up to the
slave's limits, with ``TBL_CMD`` accesses, late, out-of-order and decoy owner answers, a
timeout, an abort and a ``TBL_CMD`` timeout in flight; control resets that cut accesses while a
``TBL_CMD`` access or a row read is at its owner, or at the end of a row read, each followed by
accesses that reuse the cut ones' tags and must get their own answers).
``ita_ctrl_tb.fast_miss`` gives the owners' ``TBL_ERR_MISS`` and ``TBL_ERR_FULL`` row answers
data and checks that ``FAST_RDATA0`` answers bits 31:0 of it, OKAY, as :doc:`../registers`
("Table access, fast path") gives (``ita_ctrl_fast_regs`` answered zero before; seen failing
there). The faults planted to see
each new check fail are in :doc:`../testplan` ("Control unit testbench: fast path, snapshot
window, accesses in flight"). Formal: ``make formal`` proves the engine's request rule (``dv/formal/
ita_ctrl_tbl_engine.sby``: no request to an owner while one is outstanding there, against the
bus's own record per owner, and the stale flags, their tags, the held request and the access's
owner consistent with it; k-induction, passed by sby on this version), and the same
properties run as concurrent assertions (``a_req_one_outstanding``, ``a_stale_outstanding``,
``a_out_state``). ``tbl_owner`` is written as comparisons: written as a ``case`` it became a
lookup table whose contents the proof did not keep, and the induction failed on it.
