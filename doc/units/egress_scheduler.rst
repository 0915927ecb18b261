Egress scheduler
================

The egress scheduler (``rtl/egress``, top module ``ita_egress_scheduler``, instantiated in the
egress dispatcher) chooses the next queue to dequeue, at most one per core cycle over all
``NA`` ports (the ``NP`` MAC ports and the CPU port). It has three levels per port: the queues,
each with a token-bucket shaper; two groups, a strict-priority (SP) group and a deficit
weighted round robin (DWRR) group with its own shaper; and the port, with a port shaper, chosen
among ports by round robin when it has egress FIFO credit and no pause. Its configuration is
the indirect table ``TBL_SCHED`` (per queue, per port, per DWRR group) and three registers in
``0x0600-0x06FF``. Out of reset every queue is in the SP group and every shaper is disabled:
strict priority per port, highest queue index first, and round robin over ports, as before the
DWRR group and the shapers existed.

Throughout, ``QPP = CFG.queues_per_port``, ``NQ = NA * QPP``; queue ``q`` of port ``p`` has
``qid = p * QPP + q``. Lengths are bytes. ``L`` is a dequeued frame's ``frame_len`` (stream
bytes, no FCS), ``FRAME_MAX_BYTES = 1522``.

Levels and selection
--------------------

Every cycle ``t`` the scheduler forms, from its registers at the start of the cycle and from
its inputs in that cycle, the following sets (all per port ``p``, queue ``q`` of the port):

* ``backlogged[q]`` = ``i_q_nonempty[qid]``.
* ``q_tokens_ok[q]``: the queue's shaper is disabled, or its token count is ``>= 0``.
* ``sp_ok[q]`` = ``backlogged[q]`` and ``q_tokens_ok[q]`` and the queue is in the SP group
  (``dwrr`` bit 0 in its ``TBL_SCHED`` entry).
* ``dwrr_cand[q]`` = ``backlogged[q]`` and ``q_tokens_ok[q]`` and the queue is in the DWRR
  group; ``dwrr_ok[q]`` = ``dwrr_cand[q]`` and ``deficit[q] >= 0`` and the port's group
  shaper is disabled or its token count ``>= 0``.
* ``port_ok[p]`` = ``i_port_eligible[p]`` (from the dispatcher: no frame in progress or
  pending, an egress FIFO credit, pause low after its synchronizer, port enabled, FIFO not in
  reset) and the port's shaper disabled or its token count ``>= 0`` and the port not *held*
  (below).

Queue level inside the port:

* SP choice: the highest ``q`` with ``sp_ok[q]``.
* DWRR choice: round robin (``QPP`` requesters) among the ``dwrr_ok`` queues: the first
  ``dwrr_ok`` queue after the one served last, else the lowest. Its pointer moves past a queue
  only when the port's grant goes to it, at the end of the cycle after the grant (from the
  grant register and the registered pick; the port is held in that cycle, so its next
  decision sees the moved pointer), so the DWRR group interleaves its eligible queues frame by
  frame. (Classic DRR serves one queue until its deficit is spent; the long-run shares are the
  same, the per-round order differs.)
* Group placement: the port's ``level`` (``TBL_SCHED`` group entry, 0 to ``QPP``, reset 0)
  puts the DWRR group directly below SP queue ``level`` and above SP queue ``level - 1``: the
  DWRR choice wins when it exists and no ``sp_ok[q]`` has ``q >= level``. Level 0 is below
  every SP queue, level ``QPP`` above every one.
* The port requests (``port_req[p]``) when ``port_ok[p]`` and some ``sp_ok`` or ``dwrr_ok``
  queue exists; its choice is the winning group's queue.

Port level: round robin (``ita_rr_arbiter``, ``NA`` requesters) among the requesting ports;
the pointer moves past every granted port. The one-hot port grant and the choice of every
requesting port are registered at the end of cycle ``t``; ``o_grant_valid``, ``o_grant_port``
(the one-hot grant register) and ``o_grant_qid`` (the index of that one-hot grant and the
granted port's registered choice, encoded after the clock edge) in cycle ``t + 1`` are the
dequeue request to the queue manager (``i_deq_valid``/``i_deq_qid`` there). One grant per
cycle at most.

Holds and the dequeue gap
^^^^^^^^^^^^^^^^^^^^^^^^^

A port is *held* from the cycle after its grant until the cycle after the charge of that
dequeue (below) has been written into the deficit and token registers, and in any case for at
least ``DEQ_MIN_GAP`` cycles after the grant register. So the next decision of the port always
sees the charge of its previous frame (no DWRR or shaper decision uses a stale count), at most
one dequeue per port is in flight, and two dequeue requests of one queue are at least
``DEQ_MIN_GAP`` (``ita_pkg``, 4) cycles apart whatever the queue manager's latency; the
assertion ``a_deq_min_gap`` checks the distance per queue. The release comes from the dequeue
response, so no dequeue latency is assumed; an assertion checks that a held port gets its
response within ``HOLD_TIMEOUT = 64`` cycles. With ``DEQ_LATENCY = 2`` a port is held for 5
cycles (grant register, 2 cycles in the queue manager, response register, charge register);
the dispatcher keeps a port busy for about as long anyway (descriptor, first read), and a
64-byte frame at 25 Gb/s lasts 17.9 core cycles, so a port at line rate is not slowed.

Work conservation
^^^^^^^^^^^^^^^^^

A grant is issued in every cycle in which some port requests. The assertion
``a_work_conserving`` checks it apart from the request logic: from the inputs and the state, a
port with work (``port_ok``, and a backlogged queue with its queue shaper passing that is
strict priority, or DWRR with a non-negative deficit and the group shaper passing) gets a grant
in that cycle, and a grant goes only to a port with work.
A port with ``port_ok`` and a backlogged, queue-shaper-eligible queue requests in every cycle,
except while its DWRR group has candidates of which none has a non-negative deficit: then the
group replenishes in that cycle (next section) and requests one cycle after the replenish that
makes a candidate non-negative, at most ``ceil(C_MAX / Q_min)`` cycles (``Q_min`` the smallest
quantum of the group); the SP group is served meanwhile. Shapers are not work-conserving by
design: a queue, group or port out of tokens is not eligible.

DWRR
----

Deficit round robin (Shreedhar and Varghese, "Efficient fair queueing using deficit round
robin"), with signed deficits because a frame's length is known only from the dequeue
response, after the decision:

* Quantum of queue ``q``: ``Q_q = max(weight_q, 1) << quantum_shift``; ``weight`` 0 to 127 in
  ``TBL_SCHED`` (reset 1), ``quantum_shift`` 0 to 7 in ``SCHED_QUANTUM`` (reset 6: 64 bytes
  per unit of weight). ``Q_q`` is registered from the two fields every cycle.
* Charge: the frame dequeued from a DWRR queue subtracts ``C = L + dwrr_overhead``
  (``SCHED_OVERHEAD[15:8]``, reset 0: frame bytes as the counters count them) from its
  deficit, when its response arrives (section "Charge pipeline").
* Eligibility: a DWRR queue may be chosen while its deficit is ``>= 0``.
* Replenish of port ``p``, in cycle ``t``: when the port is not held, some ``dwrr_cand``
  queue exists and none of them has ``deficit >= 0``, every backlogged DWRR queue of the port
  with a negative deficit gets ``deficit += Q_q`` at the end of the cycle. Queues with a
  non-negative deficit, empty queues and queues of the SP group are not replenished.
* Empty queues: a DWRR queue that is not backlogged, has a positive deficit and has no
  charge in flight is set to 0 (the paper's reset on empty: an idle queue saves no credit);
  a negative deficit (a debt) is kept, so a queue that empties and refills is never served
  above its share. A queue has a charge in flight from its grant register (the cycle after
  the decision) until its frame's charge is written: the queue manager takes the last frame
  out of the queue in that interval, so the reset waits for the charge. A queue that sends
  its last frame with deficit ``D`` therefore ends at ``min(D - C, 0)``, as in the paper,
  where a queue whose packets are all sent after its turn has its deficit counter reset to
  0; a reset before the charge would leave it at ``-C`` and make a sporadic queue wait for
  a replenish at every arrival.
* SP queues hold deficit 0.

Deficit bound (asserted). Let ``C_MAX = FRAME_MAX_BYTES + dwrr_overhead``. With weights and
``quantum_shift`` unchanged, every deficit satisfies ``-C_MAX <= deficit_q < Q_q`` at all
times: a charge is applied only to a deficit that was ``>= 0`` when the frame was chosen
(the hold keeps the port from choosing again before its charge), so it stays ``>= -C_MAX``;
a replenish adds ``Q_q`` only to a negative deficit, so it stays ``< Q_q``; the reset on empty
only lowers a positive deficit. This is the paper's bound ``0 <= DC < Max`` shifted by one
frame: the paper serves a packet only when it fits the deficit, here a frame is served when
the deficit is non-negative and paid for afterwards. The assertions ``a_deficit_bound``
(``-C_MAX <= deficit < Q_MAX = 127 << 7``), ``a_replenish_negative`` and
``a_dwrr_grant_nonneg`` together imply it.

Fairness. For two DWRR queues ``i`` and ``j`` of one port that are backlogged and not blocked
by a shaper over an interval that contains ``m`` replenishes of the port, the bound gives
``m Q_i - Q_i - C_MAX < sent_i < m Q_i + Q_i + C_MAX`` charged bytes, so
``|sent_i / Q_i - sent_j / Q_j| < 2 + C_MAX / Q_i + C_MAX / Q_j``: the paper's fairness
measure, within a constant of the quanta. Over 20,000 frames of mixed sizes (about
``10^7`` bytes) and the reset quantum unit of 64 bytes, the share error bound is far below the
requirements' 2 %; it is measured as ``dwrr_share_max_error_pct`` (``make perf``).

Width: ``DEFICIT_W = 16`` signed bits hold ``-C_MAX >= -1777`` to ``Q_MAX - 1 = 16255``.

Token-bucket shapers
--------------------

One bucket per queue (``NQ``), per port (``NA``) and per port's DWRR group (``NA``): 90 in
Edge-switch, 30 in Lab-min. Each has, in ``TBL_SCHED``: ``enable`` (reset 0), ``rate`` (the
refill increment, 26 bits) and ``burst`` (bytes, 16 bits); and a signed token count.

* Token unit: ``2^-13`` byte (``TOKEN_FRAC_W = 13``). Count: ``TOKEN_W = 31`` signed bits,
  18 integer bits (``-2048`` to ``131071`` bytes).
* Time base: a counter in the core clock issues a refill tick every ``P`` core cycles,
  ``P = SCHED_TIMEBASE[9:0]`` (reset 128; values below 8 act as 8). At a tick every enabled
  bucket whose count is below its burst (``count < burst``, compared on the registered count
  one cycle earlier) adds ``rate``. A tick that meets a charge of the same bucket is applied in
  the next cycle instead (one charge per bucket is at least ``DEQ_MIN_GAP`` cycles from the
  next, and ``P >= 8``, so no tick is lost).
* Rate: ``rate_bps = rate * 8 * f_core / (P * 2^13)``; at 625 MHz and ``P = 128`` one unit is
  4,768.37 bit/s, so 25 Gb/s is ``rate = 5,242,880`` and 1 Mb/s is ``rate = 210``. The
  increment is an integer, so the step between neighbouring rates is ``1 / rate`` of the rate:
  at most 1 % for ``rate >= 100``, that is from 0.477 Mb/s to the largest rate
  (``2^26 - 1``, 320 Gb/s) with the reset time base. A larger ``P`` moves the range down
  (``P = 1023``: 1 % from 59.6 kb/s, up to 40 Gb/s). The driver computes
  ``rate = round(rate_bps * P * 2^13 / (8 * f_core))``.
* Burst: the bucket stops refilling at ``burst`` bytes; because the compare is one cycle old,
  the count stays below ``burst + rate * 2^-13`` bytes.
* Charge: the frame's wire length ``W = L + shaper_overhead`` (``SCHED_OVERHEAD[7:0]``,
  reset 24: FCS 4, preamble and start delimiter 8, inter-frame gap 12) is subtracted, in token
  units, from the queue's bucket, the port's bucket and, for a DWRR queue, the group's bucket.
* Eligibility: a bucket with a count ``>= 0`` (the sign bit) passes; a frame is admitted on any
  non-negative count and may take it negative (at least ``-W_MAX``, ``W_MAX = 1522 + 255``).
* Disabled: the count is held at 0 (so enabling starts from an empty, eligible bucket).
* Accuracy: over any interval ``T`` in which a shaper is the only limit of a backlogged
  queue or port, the wire bytes sent are ``rate * T`` within ``burst + rate * 2^-13 + W_MAX``;
  the long-run error comes only from the integer rate (at most 1 % by the range above). It is
  measured as ``shaper_rate_max_error_pct`` (``make perf``).

Charge pipeline
---------------

The charge uses the length of the frame actually dequeued, from the dequeue response
(``i_deq_valid``, ``i_deq_qid``, ``i_deq_len``), whatever its latency:

* C0: the response is registered (it comes from the queue manager's descriptor RAM).
* C1: ``W = L + shaper_overhead`` and ``C = L + dwrr_overhead`` (one 11-bit add each); the
  queue, port and group charge selects (one-hot) are registered, the group select from the
  queue's ``dwrr`` bit.
* C2: the selected deficit and token registers are updated (one add each: the register plus a
  selected operand, ``-C``/``-W``, ``+Q``/``+rate``, or hold); the port's hold is released at
  the same clock edge.

TBL_SCHED
---------

Owned by the scheduler; ``READ`` and ``WRITE`` by index, other operations ``TBL_ERR_OP``, an
index outside the three ranges ``TBL_ERR_RANGE``. The response echoes the request's tag and
index (``TBL_RESULT_INDEX``) and is a pulse two cycles after the request. A write is in force
from the cycle of its response and does not touch the token counts or deficits; the read
fields marked RO report the live state.

=================  ===============================  ==================================
Index              Entry                            Count
=================  ===============================  ==================================
``0x000 + qid``    queue ``qid``                    ``NQ`` (72 Edge-switch, 20 Lab-min)
``0x100 + p``      port ``p`` (CPU port ``NP``)     ``NA``
``0x200 + p``      DWRR group of port ``p``         ``NA``
=================  ===============================  ==================================

``wdata``/``rdata`` layout (bit 0 is ``TBL_WDATA0[0]``); fields not used by an entry kind
read 0 and ignore writes:

==========  ============  =====================  ======  =================================
Bits        Field         Entries                Reset   Meaning
==========  ============  =====================  ======  =================================
0           ``enable``    all                    0       the entry's shaper is enabled
14:8        ``weight``    queue                  1       DWRR weight; 0 acts as 1
15          ``dwrr``      queue                  0       member of the DWRR group (else SP)
19:16       ``level``     group                  0       DWRR group placement, 0 to ``QPP``
                                                         (larger values act as ``QPP``)
57:32       ``rate``      all                    0       refill increment per time-base tick
79:64       ``burst``     all                    0       bucket limit in bytes
95:80       ``deficit``   queue, RO              0       signed deficit (bytes)
127:96      ``tokens``    all, RO                0       signed token count, whole bytes
                                                         (count >> 13, sign-extended)
==========  ============  =====================  ======  =================================

Registers (0x0600 - 0x06FF)
---------------------------

Held by the control unit's register file in the core clock and sent to the dispatcher as
``ita_pkg::ita_sched_cfg_t`` (``o_sched_cfg``); byte strobes honoured; see :doc:`../registers`.

* ``0x0600`` ``SCHED_TIMEBASE`` RW: ``[9:0]`` refill period ``P`` in core cycles (reset 128;
  below 8 acts as 8).
* ``0x0604`` ``SCHED_OVERHEAD`` RW: ``[7:0]`` bytes added to ``frame_len`` for the shapers
  (reset 24), ``[15:8]`` bytes added for the DWRR deficits (reset 0).
* ``0x0608`` ``SCHED_QUANTUM`` RW: ``[2:0]`` quantum shift (reset 6).

Ports
-----

``parameter ita_pkg::ita_cfg_t CFG``; localparams ``NA``, ``NQ``.

====================  =====  ===========================  ======================================
Port                  Dir    Type / width                 Meaning
====================  =====  ===========================  ======================================
``i_clk``             in     1                            core clock
``i_rst_n``           in     1                            synchronized core reset
``i_q_nonempty``      in     ``[NQ-1:0]``                 from the queue manager
``i_port_eligible``   in     ``[NA-1:0]``                 dispatcher: a port may start a frame
``o_grant_valid``     out    1                            dequeue request (pulse, registered)
``o_grant_qid``       out    ``ita_qid_t``                encoded from registers (below)
``o_grant_port``      out    ``[NA-1:0]``                 one-hot port of the grant, registered
``i_deq_valid``       in     1                            dequeue response
``i_deq_qid``         in     ``ita_qid_t``                its queue
``i_deq_len``         in     ``ita_len_t``                its ``frame_len``
``i_cfg``             in     ``ita_sched_cfg_t``          the three registers
``i_tbl_req``         in     ``ita_tbl_req_t``            table access (pulse)
``o_tbl_rsp``         out    ``ita_tbl_rsp_t``            answer for ``TBL_SCHED`` (pulse)
====================  =====  ===========================  ======================================

Files: ``ita_egress_scheduler.sv`` (time base, charge pipeline, holds, port round robin,
grant register), ``ita_sched_port.sv`` (one port's queue level: SP, DWRR, deficits, replenish,
group placement), ``ita_sched_bucket.sv`` (one token bucket with its configuration),
``ita_sched_tbl.sv`` (``TBL_SCHED`` decode, queue configuration, read path),
``ita_sched_pkg.sv`` (widths and the table layout).

Timing and cycle budget
-----------------------

* Decision, one cycle, two parallel parts, no add. From registered state (``i_q_nonempty`` is
  a queue-manager register, sign bits of the deficit and token registers, holds,
  configuration):

  - port request: the ``QPP``-input ORs of the ``sp_ok`` and ``dwrr_ok`` sets (formed beside
    the DWRR round robin, not from its grant), then the port round robin (``NA`` inputs) into
    the one-hot grant register, the holds and the port round robin's pointer; the pointer
    update and ``o_grant_valid`` take the OR of the port requests, which equals the round
    robin's grant valid, in parallel with the round robin;
  - port choice: the SP priority encoder, the DWRR round robin and its index, and the group
    pick into the port's choice registers (``SEL_W`` bits, the DWRR flag and the one-hot DWRR
    pick per port, loaded while the port requests).

  The DWRR pointer is not written in the decision cycle: it moves one cycle later from the
  grant register and the registered pick, so no path runs from the port round robin into the
  per-port state (in step 1 of the second attempt, "Synthesis", that path, the port grant into
  the DWRR pointer's enable, was the failing one once the index encoding had left the cycle).

  After the clock edge, in cycle ``t + 1``, ``o_grant_qid`` is formed from these registers:
  the one-hot-to-index encoding of the grant register (a few ORs) and the ``NA``-to-1 AND-OR
  select of the granted port's choice. This adds no cycle: the grant register and the choice
  registers load at the same edge from the same decision, so the index in ``t + 1`` is the one
  a queue-index register would have held (assertion ``a_grant_legal`` checks it against the
  eligible sets of the decision cycle), and the dequeue request still leaves one cycle after
  ``i_q_nonempty`` rises (idle latency unchanged). The encoding moves into the consumer's
  cycle: in the queue manager ``i_deq_qid`` feeds the range check, the flush select and the
  head-pointer selects into registers, no RAM address; the queue manager is timed alone with
  30 % of the period as input delay on it, and a register's clock-to-out plus this encoding is
  well within that. The bounds of this chapter are unchanged: one grant register (one
  decision per core cycle across ports), a grant in every cycle in which a port requests (work
  conservation, now the same signal), and ``i_port_eligible`` (credits, pause, frame
  boundaries) unchanged at the port request.
* Charge: three stages (C0 to C2), one add of at most 31 bits per stage.
* Refill: the tick register, the registered below-burst compare (18 bits), the token add.
* Replenish: from sign bits and ``i_q_nonempty`` through an ``QPP``-input OR to the deficit
  adders' operand select, one 16-bit add.
* Table: request registered, read select of the addressed entry registered, response
  registered.

State sits in flops, one register per entry (no addressed array, so nothing is inferred as a
memory): every bucket refills in parallel and every eligibility bit is read every cycle.
Edge-switch: 90 buckets of 31 + 26 + 16 + 3 bits, 72 deficits of 16 bits and 72 registered
quanta of 14 bits, about 9,300 flops.

Assertions
----------

``a_grant_onehot``, ``a_grant_legal`` (a grant names a queue in the eligible set of its port:
``sp_ok`` or ``dwrr_ok``, port requesting), ``a_strict_priority`` (an SP grant is the highest
``sp_ok`` queue and, with the DWRR group present, at or above ``level``), ``a_deq_min_gap``
(per queue, two requests at least ``DEQ_MIN_GAP`` apart), ``a_hold_response`` (a response
comes only for a held port, and within ``HOLD_TIMEOUT``), ``a_work_conserving``,
``a_deficit_bound``, ``a_replenish_negative``, ``a_dwrr_grant_nonneg``, ``a_tokens_bound``
(``-W_MAX * 2^13 <= count < (burst + rate * 2^-13 + 1) * 2^13`` for enabled buckets),
``a_tbl_one_outstanding``; for the timing forms of "Timing and cycle budget":
``a_grant_valid_any_req`` (the OR of the port requests equals the port round robin's grant
valid), ``a_dwrr_pick`` (the DWRR pick is one of the ``dwrr_ok`` queues, present exactly when
one is, and the pointer is one-hot) and ``a_granted_requested`` (a port's grant register is
set only after a cycle in which it requested, and the port does not request in the cycle its
DWRR pointer moves). ``a_grant_legal`` checks the registered dequeue request against the
eligible sets of its decision cycle; ``a_strict_priority`` and ``a_dwrr_grant_nonneg`` check
every port's choice in every cycle in which it requests.

Synthesis
---------

``make synth UNIT=ita_egress_scheduler CONFIG=<edge_switch|lab_min>`` (OpenROAD flow synthesis
for ASAP7, timed at the slow corner before placement, 625 MHz, 30 % of the period as input and
output delay). The last rows are the RTL of this chapter; the rows before are earlier forms of
the decision cycle, kept for the record:

.. list-table::
   :header-rows: 1
   :widths: 14 26 10 10 10 30

   * - Config
     - RTL
     - Cells
     - Area (um2)
     - Worst slack
     - Worst path
   * - Lab-min
     - first attempt: queue index encoded before the grant register
     - 32,185
     - 4,080
     - +305.6 ps
     - ``i_q_nonempty`` through a port's SP and DWRR select to the port round robin state
   * - Edge-switch
     - first attempt, as above
     - 92,529
     - 11,926
     - +22.2 ps
     - ``i_q_nonempty`` through the SP and DWRR selects and the 9-port round robin to the
       grant's queue register
   * - Edge-switch
     - as above, merged design
     - 92,395
     - 11,889
     - **-9.5 ps** (1 endpoint)
     - ``i_q_nonempty[25]`` through port 3's SP and DWRR selects, the 9-port round robin and
       its one-hot-to-index encoding into bit 4 of the grant's queue register
   * - Edge-switch
     - second attempt, step 1: index encoded after the edge, DWRR pointer still written in the
       decision cycle
     - 94,247
     - 12,067
     - **-8.5 ps** (1 endpoint)
     - ``i_q_nonempty[19]`` through port 2's request (mapped through its DWRR round robin's
       grant, the logically equal signal), the 9-port round robin and port 3's DWRR accept
       into its round-robin pointer
   * - Edge-switch
     - as below, before the reset on empty waited for the charge
     - 93,921
     - 12,038
     - +283.0 ps
     - ``i_q_nonempty[18]`` through port 2's request and the 9-port round robin into port 6's
       hold register
   * - Lab-min
     - as below, before the reset on empty waited for the charge
     - 32,419
     - 4,117
     - +483.5 ps
     - ``i_q_nonempty[9]`` through port 2's request and the 5-port round robin into its
       held-grant register
   * - Edge-switch
     - the reset on empty after the queue's charge (the charge-in-flight register per queue),
       before the table port's abort of an access in flight
     - 92,535
     - 11,961
     - +293.5 ps
     - ``i_q_nonempty[19]`` through port 2's request and the 9-port round robin into port 6's
       hold register
   * - Lab-min
     - as above
     - 32,602
     - 4,126
     - +473.9 ps
     - ``i_q_nonempty[9]`` through the port request and the 5-port round robin into its
       held-grant register
   * - Edge-switch
     - this chapter (with the table port's abort)
     - 95,282
     - 12,175
     - +272.3 ps
     - ``i_q_nonempty[27]`` through the port requests and the 9-port round robin into its
       held-grant register (``u_port_arb.held_grant_r``)
   * - Lab-min
     - this chapter
     - 31,414
     - 4,019
     - +485.3 ps
     - ``i_q_nonempty[13]`` through the port request and the 5-port round robin into a port's
       hold register (``hold_r``)

The first attempt met the clock in both configurations with a small Edge-switch margin, and
missed it by 9.5 ps on the merged design (Lab-min was not timed on the merged design with it).
The second attempt made the change of "Timing and cycle budget": the one-hot port grant and each
port's choice are registered and the queue index is formed from them after the edge (no added
latency), and the DWRR pointer moves one cycle after the grant, from registers. With the first
half alone (step 1) the port grant into the DWRR pointer's enable missed by 8.5 ps; with both,
no path from the port round robin reaches per-port state, and the decision path ends at the
grant, hold and gap registers and the port round robin's state, with 283 ps (Edge-switch) and
483.5 ps (Lab-min) to spare before placement (480 ps of input delay on ``i_q_nonempty``, which
at the top level comes from a queue-manager register). No placed run of the scheduler exists (it
is placed as part of the egress dispatcher by ``make pnr``).

Verification status
-------------------

With the RTL of this chapter (the second attempt's decision cycle): lint (Verilator
``-Wall``, slang) of the top level in both configurations (``make lint-top``), Verible format;
Yosys elaboration of the top level in both configurations (``make elab-top``);
``ita_sched_tb`` in all four runs of its variants and with ``PERF=1`` (Edge-switch, seed 1,
``dwrr_share_max_error_pct`` 0.607 %, ``shaper_rate_max_error_pct`` 0.106 %), ``sched_top``
(Lab-min, seed 1), ``sched_corner`` (Lab-min and Edge-switch, seed 1) and ``sched_top_perf``
(Edge-switch, seed 1, ``dwrr_share_max_error_pct_top`` 0.130 % over 20,821 DWRR frames): all
pass (figures in the test plan); ``line_rate`` (Edge-switch, seed 1, 20,000 frames, no drop) and
``random_unicast`` (Lab-min, seed 1) pass, and ``idle_latency`` (Edge-switch, seed 1)
measures 45.6 cycles, the figure of the known issues before the change (its known failure):
the change adds no cycle. The other top-level tests were not run again with it. With the
first attempt's RTL: lint and Yosys
elaboration of the top level in both configurations, Verible format; the top-level tests of
``make test`` with the reset configuration (strict priority, no shaping): ``registers``
(including the three scheduler registers from the register description), ``random_unicast``
(both configurations, seeds 1 and 2), ``line_rate``, ``burst_accept``, ``cpu_write_race``,
``counters``, ``rx_error``, ``exhaustion``, ``mac_fill``, ``sim``, ``sw_driver``: all pass;
``idle_latency`` stays at 42.4 cycles (its known failure, unchanged). At the top level,
``sched_top`` (Lab-min, ``make test``) and ``sched_top_perf`` (Edge-switch, ``make perf``) set
up a DWRR group between strict-priority queues, a queue shaper and a port shaper through the
driver, and check the bounds of this chapter on the dequeues seen at the queue manager's
interface (see the test plan for what was run). The scheduler testbench and the reference model of the
eligible set, DWRR and shapers are written from this chapter apart from the RTL
(``dv/egress``); its results and the figures ``dwrr_share_max_error_pct`` and
``shaper_rate_max_error_pct`` are reported with it, not here.
