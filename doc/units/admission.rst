Admission
=========

Admission (``rtl/queue/ita_queue_admit.sv``, inside the queue manager) decides, for every
unicast packet and every replicated copy that the queue manager is about to enqueue, whether
the shared buffer may hold it. It is the dynamic-threshold scheme of shared-memory switches
(Choudhury and Hahne, "Dynamic queue length thresholds for shared-memory packet switches"):
a queue may grow while its length is below ``alpha`` times the unused buffer, so that the
threshold of every active queue falls as the buffer fills and some buffer always stays free
for queues that become active. Around it: a guaranteed minimum per queue, a limit per egress
port, a global limit and a separate limit for the CPU trap queues. The buffer manager applies
no admission of its own; it keeps its exhaustion aborts (``DROP_BUFFER_FULL`` at a frame's
start, ``DROP_ABORT_EXHAUSTED`` in the middle) and its free-cell count.

Quantities
----------

All in 64-byte cells, counted by the admission unit:

* ``Q[q]``: cells held by queue ``q``: a copy's cells are charged when it is admitted (J stage)
  and discharged when it is dequeued (D1 stage). A packet of ``k`` copies charges ``k`` times
  its cell count, once in each copy's queue.
* ``P[p] = sum of Q[q]`` over the queues of egress port ``p`` (kept as its own counter).
* ``G = sum of Q[q]`` over every queue (its own counter); readable as ``ADM_USED_CELLS``.
* ``T = P[cpu]``: cells held by the CPU port's queues; readable as ``ADM_TRAP_CELLS``.
* ``F``: the buffer manager's free-cell count (``o_free_cells``, cells on the free lists of
  both banks; register ``FREE_CELLS``). It is the unused buffer of the scheme.

Rule
----

A copy of ``n`` cells (``n = cell_count``) for queue ``q`` of port ``p`` is admitted when

::

  G + n <= GLOBAL_LIMIT
  and ( Q[q] + n <= MIN[q]
        or ( DYN_OK and PORT_OK ) )

  DYN_OK  = (ALPHA[q] >= 10)  or  Q[q] < alpha(ALPHA[q]) * F
  alpha(a) = 2 ** (a - 6)                 for a = 0 .. 9: 1/64, 1/32, ... 1, 2, 4, 8
  PORT_OK = P[p] + n <= PORT_LIMIT[p]     for a MAC port p
          = T + n    <= TRAP_LIMIT        for the CPU port

``alpha * F`` is computed as ``F << (a - 6)`` for ``a >= 6`` and ``F >> (6 - a)`` for ``a < 6``
(the right shift truncates). The comparison is strict, as in the scheme (``Q < T``), so a queue
of zero cells is admitted whenever ``F > 0`` and alpha is at least ``1/F``. A refused copy is
dropped with ``DROP_TRAP_OVERFLOW`` when ``q`` is a CPU queue, else ``DROP_ADMISSION``; the drop
event carries its ingress port, its queue and its bytes, so the drop counters per port, per
queue and per reason count it. The guaranteed minimum wins over the dynamic threshold and the
port limits but never over the global limit.

``MIN[q]`` and ``ALPHA[q]`` are per queue index within a port (``queue_id``, register
``ADM_QUEUE[k]``): every port's queue ``k``, the CPU port's included, uses ``ADM_QUEUE[k]``.
Codes 10 to 15 of ``ALPHA`` switch the dynamic threshold off for that queue index. Reset values
admit everything the buffer can hold: ``ALPHA = 15`` (off), ``MIN = 0``, every limit the number
of cells ``NC``; the top-level tests that measure admission program the registers.

Copy descriptors
----------------

A replicated copy also needs one of the queue manager's ``NCD`` copy descriptors (2048 in
Edge-switch, 32 in Lab-min) from its admission until its dequeue. They are a pool shared by
every queue like the cells, and are admitted by the same scheme, counted in descriptors:

* ``DQ[q]``: descriptors held by queue ``q`` (charged with the copy's admission in J,
  discharged when the copy is dequeued, flushed included);
* ``DP[p] = sum of DQ[q]`` over the queues of egress port ``p``, the CPU port included;
* ``DG = sum of DQ[q]`` over every queue; ``FD = NCD - DG``, the unused descriptors.

A copy for queue ``q`` (queue index ``k``) of port ``p`` that the cell rule admits is admitted
on descriptors when

::

  DQ[q] < DMIN[k]
  or ( DDYN_OK and DP[p] < DPORT_LIMIT[p] )

  DDYN_OK = (DALPHA[k] >= 10)  or  DQ[q] < alpha(DALPHA[k]) * FD

with ``alpha`` and its shifts as for cells. A copy for which no descriptor is left is dropped
with ``DROP_BUFFER_FULL``, as before; a copy refused by this rule while descriptors are left is
dropped with ``DROP_COPY_ADMISSION`` (also for a CPU queue); its drop event carries its ingress
port, queue and bytes. Unicast packets take no descriptor and are not subject to the rule.
Order of the reasons: the cell rule's (``DROP_TRAP_OVERFLOW``, ``DROP_ADMISSION``), then
``DROP_BUFFER_FULL`` (no descriptor left), then ``DROP_COPY_ADMISSION``. At the reset values
the rule refuses no copy while a descriptor is left, but for the late discharge ("Timing of the
values used"): a port that holds every descriptor is at its ``DPORT_LIMIT`` of ``NCD`` (the
only term of the rule that can refuse at the reset values) until its dequeue's discharge
reaches the counts, one cycle late, so a copy to that port in that cycle is refused with
``DROP_COPY_ADMISSION`` although the released descriptor is on its way in the free list (seen
twice in ``mcast_desc_exhaustion``, Lab-min, seed 1, both within ``ita_adm_check``'s slack).

With a dynamic threshold, a paused or congested port's queues hold at most ``alpha / (1 +
alpha)`` of the pool each (the fixed point of ``DQ = alpha * (NCD - DQ)``), and a port limit
caps the port as a whole, so the copies to the other ports keep finding descriptors. Reset
values admit every copy a descriptor exists for: ``DALPHA = 15`` (off), ``DMIN = 0``, every
``DPORT_LIMIT`` ``NCD``.

The descriptor counts follow the cell counts' timing (below): the counts as A reads them with
U's and the previous J's charges forwarded, and ``FD`` with U's charge (J takes ``alpha * FD``
or, after a charge of the previous J, ``alpha * (FD - 1)``, both shifted in A), so the rule is
exact for consecutive copies; discharges are seen one cycle late.

Timing of the values used
-------------------------

The admission of the copy in J at cycle ``t`` uses ``Q``, ``P``, ``G`` and ``T`` as the counters
hold them in cycle ``t - 1`` (the A stage selects them) plus the charges of the copies
admitted in J at cycles ``t - 2`` (in U at ``t - 1``, reaching the counters at its end) and
``t - 1``, so consecutive copies to one queue or port see each other's charges exactly;
discharges of dequeues in cycle ``t - 1`` are seen one cycle late (for these the unit admits
slightly less, never more). ``F`` is the buffer manager's free-cell count of two
cycles before A: cells taken from the free lists in those two cycles (a long packet's own last
two among them) still count as free, so the rule may admit up to alpha x 2 cells more than
with the exact count. A register write takes effect for copies whose A stage comes two cycles
after the write reaches the core clock.

Registers (0x0200 - 0x02FF)
---------------------------

=================  ======================  ====  ===================================================
Address            Name                    Acc.  Fields (reset)
=================  ======================  ====  ===================================================
``0x0200``         MISS_POLICY             RW    unchanged (action resolver)
``0x0204``         FREE_CELLS              RO    ``[14:0]`` F (all cells)
``0x0208``         ADM_GLOBAL_LIMIT        RW    ``[14:0]`` GLOBAL_LIMIT (``NC``)
``0x020C``         ADM_TRAP_LIMIT          RW    ``[14:0]`` TRAP_LIMIT (``NC``)
``0x0210``         ADM_USED_CELLS          RO    ``[17:0]`` G
``0x0214``         ADM_TRAP_CELLS          RO    ``[17:0]`` T
``0x0220 + 4p``    ADM_PORT_LIMIT[p]       RW    ``[14:0]`` PORT_LIMIT of MAC port ``p < NP``
                                                 (``NC``)
``0x0240 + 4k``    ADM_QUEUE[k]            RW    ``[3:0]`` ALPHA code (15), ``[30:16]`` MIN cells
                                                 (0), for queue index ``k < queues_per_port``
``0x0260 + 4k``    ADM_DESC_QUEUE[k]       RW    ``[3:0]`` DALPHA code (15), ``[27:16]`` DMIN
                                                 descriptors (0), for queue index
                                                 ``k < queues_per_port``
``0x0280 + 4p``    ADM_DESC_PORT_LIMIT[p]  RW    ``[11:0]`` DPORT_LIMIT of port ``p <= NP``, the CPU
                                                 port at ``p = NP`` (``NCD``)
=================  ======================  ====  ===================================================

The former ``PORT_CELL_LIMIT`` (``0x0208``, cells one ingress port may hold, applied by the
buffer manager) is withdrawn: its address now holds ``ADM_GLOBAL_LIMIT``. Per-queue occupancy
(packets, bytes, cells) is read through ``TBL_QUEUE`` (:doc:`queue_manager`). ``G`` and ``T``
have 18 bits because a copy counts its cells in its own queue, so that their sum over the queues
can exceed the number of cells.

The control unit holds these registers in the core clock domain and sends them as one record,
``ita_adm_cfg_t`` (``ita_pkg``), to the queue manager.

Pipeline
--------

A (select, registered), formed for each candidate of the queue manager's A stage (the pair
at the heads at the queue of its decision's ``dst_port``, the same pair as a trap at the CPU
port's queue of its ``queue_id``, and the head copy): the candidate's queue ``q``, port ``p``,
cells ``n``;
``Q[q]``, ``P[p]``, ``G``, ``T`` as the counters hold them (``NQ``:1 and ``NA``:1 selects, no
add after them); ``MIN[k] - n``, ``ALPHA[k]``, ``PORT_LIMIT[p] - n`` (or ``TRAP_LIMIT - n``),
``GLOBAL_LIMIT - n``; the threshold ``alpha * F`` (a shift of the sampled ``F``); one forwarded
charge per count: U's charge when it names the same queue or port (always for ``G``) plus the
previous J's when it does and that J charges in this cycle (a compare of registered queue
indices and one add of two cell counts for each case; the previous J's charge signal selects
between them). The join's pick and the pair's trap flag (a compare of the decision's action),
which arrive late, only select between the candidates'
results at the J registers' inputs, as an AND-OR (a multiplexer after two operators of one
kind lets synthesis share one operator behind a multiplexer of the operands, which puts the
pick in front of the add). J (decide): every comparison of the rule is the sign of one
three-operand sum of J registers (a count, its forwarded charge, a limit less ``n`` or a
threshold), then the rule; U: the charge is registered at the end of J and reaches the
counters at the end of U. The descriptor counts take the same path: ``DQ[q]``, ``DP[p]`` with
their forwarded charges (0 to 2 descriptors), ``DMIN[k]``, ``DPORT_LIMIT[p]`` and the
thresholds ``alpha * FD`` and ``alpha * (FD - 1)`` (``FD`` with U's charge) selected and
registered in A, the compares in J. D1 (discharge): the dequeued copy's cells are subtracted
from its queue, port and the totals. A counter with a charge and a discharge in one cycle
takes their difference (one add).

Assertions: no counter goes below zero or above ``NC`` times the largest number of copies;
``G`` equals the sum of the port counters (checked every cycle in simulation); a refusal has a
reason and names the queue.

Verification
------------

The formula above is the model's: the chained buffer-and-queue testbench fills queues with the
egress stopped (no discharges), where every admission is predicted exactly from the model's
counts and the free count, and checks each refusal's reason and counters. Its results are in
:doc:`../known_issues`. The copy descriptor rule is the model's too: the same testbench's
phase ``copy_admission`` (random descriptor registers, the egress held) predicts the fate of
every copy, and the top-level test ``mcast_paused_port`` (Edge-switch) checks a paused port's
port limit with 1-to-8 multicast at line rate to the other seven ports
(:doc:`../testplan`); ``mcast_desc_exhaustion`` (both configurations) runs the pool out while
the egress dequeues, where the outcomes at the pool's edge depend on the release timing and
are judged by the checker below rather than predicted.

At the top level the model has no admission; a checker bound into the queue manager
(``dv/env/ita_adm_check.sv``) judges every outcome of the admission tap (``o_trace_adm``,
observability chapter, "Trace taps") against the rule above. It keeps its own ``Q``, ``P``,
``G``, ``T``, ``DQ``, ``DP`` and ``DG`` from the kept outcomes (each charges the cells of its
head cell's stored record) and the D1 discharges, and takes ``F`` from ``i_free_cells``. With the
timing of the values used (above), for an outcome of J at ``t`` loaded by A at ``a``: a refusal
must be refused by the rule with every charge before ``t``, the discharges before ``a`` and the
smallest ``F`` of cycles ``a - 3`` to ``a - 1``; a kept outcome must be admitted with every
discharge up to ``t`` and the largest of those ``F``; an outcome between the two (the late
discharge and the late ``F``) passes and is counted. A copy refused with ``DROP_BUFFER_FULL``
must find every descriptor in use but those released in the seven cycles before (a released
descriptor is handed out five cycles later, queue manager chapter); the order of the reasons
is checked. Outcomes within eight cycles of a register change are counted, not judged. The
tests that expect refusals require judged refusals (test plan, "Admission outcomes").
