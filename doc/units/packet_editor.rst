Packet editor
=============

The packet editor (``rtl/egress``, top module ``ita_editor``) rewrites the headers of every frame
copy on its way out: MAC rewrite, VLAN push, pop and rewrite, per-port egress untagging, MPLS push,
swap and pop, TTL and hop-limit decrement, the ternary ACL's DSCP rewrite, the incremental IPv4
header checksum and the padding of a shortened frame. It sits in the egress dispatcher
(:doc:`egress_dispatcher`) between the buffer manager's cell-read responses and the egress FIFO
writes, in the core clock. Its inputs are the copy's dequeue descriptor (``ita_deq_desc_t``: edit
index, header summary, frame length, for a bridged packet its VLAN, and the packet's DSCP rewrite),
the next-hop entry that the edit index names, read through the next-hop table's editor port, the
VLAN table entry of the copy's VLAN, read through the VLAN table's egress copy
(:doc:`action_resolver`, "802.1Q bridging"), the egress port's router MAC and its editor settings.

Edit index and next-hop entry
-----------------------------

Every dequeued copy carries ``edit_idx`` (``EDIT_IDX_W = 12`` bits). ``edit_idx = 0``: the copy
gets no next-hop edit. ``edit_idx = i > 0``: the copy is edited as a routed copy of next-hop
entry ``i`` (index below ``CFG.next_hops``; the upper index bits are ignored, so an index past
the table reads entry ``i mod next_hops``). A routed frame carries its next hop as its edit
index (queue manager); a multicast copy carries the index of its replication-list node. The
next-hop entry 0 therefore never edits: software that routes through entry 0 gets the frame
forwarded unedited, and normally keeps entry 0 as a drop. There is no separate edit table
(``TBL_EDIT`` is not used): the next-hop entry holds every field, and the ``action`` and
``port`` fields are not used by the editor.

Next-hop entry (``TBL_NEXTHOP`` ``wdata``/``rdata``, ``ita_nexthop_t`` of ``ita_res_pkg``,
128 bits); the fields the editor uses:

==============  =================  ========================================================
Bits            Field              Meaning
==============  =================  ========================================================
``[3:2]``       ``vlan_op``        ``VLAN_OP_NONE`` 0, ``PUSH`` 1, ``POP`` 2, ``REWRITE`` 3
``[19:8]``      ``vlan_vid``       VID of a pushed tag, new VID of a rewrite
``[21:20]``     ``mpls_op``        ``MPLS_OP_NONE`` 0, ``PUSH`` 1, ``POP`` 2, ``SWAP`` 3
``[22]``        ``mpls_two``       a push adds two labels (``label0`` outer, ``label1`` inner)
``[23]``        ``vlan_tpid``      TPID of a pushed tag: 0 ``0x8100``, 1 ``0x88A8``
``[43:24]``     ``label0``         first pushed label, or the new label of a swap
``[63:44]``     ``label1``         second pushed label
``[111:64]``    ``dmac``           destination MAC
``[114:112]``   ``vlan_pcp``       PCP of a pushed tag, new PCP of a rewrite
``[115]``       ``vlan_dei``       DEI of a pushed tag
``[118:116]``   ``mpls_tc``        TC of every pushed label
``[119]``       ``mpls_ttl_set``   0: pushed labels take the IP TTL; 1: they take ``mpls_ttl``
``[127:120]``   ``mpls_ttl``       TTL of pushed labels when ``mpls_ttl_set``
==============  =================  ========================================================

The entry used is the one the table holds when the copy is dequeued (read three cycles after the
descriptor, :doc:`action_resolver`, "Next-hop table"), not the one of the routing decision.

Per-port settings
-----------------

``EDIT_PORT[p]`` (0x0A00 + 4p, ``p`` from 0 to ``NP``, the CPU port last; :doc:`../registers`):
bit 0 ``untag_default``, reset 0. With ``untag_default`` set, port ``p`` sends its default VLAN
(``PORT_VLAN[p].default_vid``) untagged (rule 3 below). The source MAC of a routed copy is the
egress port's router MAC (``ROUTER_MAC_LO/HI[p]``).

``EDIT_CTRL`` (0x0A40, one register for every port): bit 0 ``mpls_ttl_uniform``, reset 0. It
selects the TTL model of an MPLS pop (RFC 3443, "Time To Live (TTL) Processing in
Multi-Protocol Label Switching (MPLS) Networks", sections 3.1 and 3.2; rule 4 below): 0 the
pipe model, 1 the uniform model (driver: ``ita_edit_ctrl_set``, ``ita_edit_ctrl_get``).
Software changes it only while no MPLS traffic is popped: a copy takes the value of the cycle
its record is built (``t + 3``).

Input stack
-----------

The editor does not parse: the descriptor's header summary ``hdr`` (``ita_hdr_sum_t``, written by
the queue manager from the parse result) gives ``v`` (VLAN tags, 0 to 2), ``m`` (MPLS labels,
0 to 2) and the L3 kind (none, IPv4, IPv6). With ``L`` the frame length in stream bytes, the
input frame is

* bytes 0-5 destination MAC, 6-11 source MAC;
* bytes ``12 + 4i`` to ``15 + 4i``: VLAN tag ``i`` (``i < v``, tag 0 outer): TPID, then TCI
  (PCP 3 bits, DEI 1 bit, VID 12 bits);
* bytes ``12 + 4v``, ``13 + 4v``: the ethertype;
* bytes ``14 + 4v + 4i`` to ``17 + 4v + 4i``: MPLS label ``i`` (``i < m``, label 0 on top): label
  20 bits, TC 3, S 1, TTL 8;
* ``H = 14 + 4v + 4m``: the L3 header (IPv4: TOS at ``H + 1``, TTL at ``H + 8``, protocol at
  ``H + 9``, checksum at ``H + 10``; IPv6: traffic class in ``H`` bits 3:0 and ``H + 1`` bits
  7:4, hop limit at ``H + 7``), then the rest of the frame.

All of it lies in the first 42 bytes, so in Edge-switch every edited field is in the frame's
first core word; in Lab-min (16-byte words) the header spans words 0 and 1 and the TTL and
checksum lie in word 1 or 2.

Edit semantics
--------------

Rules 1 to 7 are applied in this order to produce the output frame (rule 6, the padding, last
of all). A *routed copy* is one with ``edit_idx > 0``; ``nh`` is its next-hop entry. Rules 1,
2, 4 and 5 apply to routed copies only; rules 3 and 6 to every copy (bridged, routed, trapped,
mirrored) but a *VLAN-tagged copy*, to which rules 2b and 6 apply instead; rule 7 to every copy
of a packet with a DSCP rewrite but a mirror copy.

A VLAN-tagged copy is one with ``VLAN_CTRL.enable`` set, whose packet was bridged
(``bridged`` in the descriptor: a forward of the action resolver's rule 6; its ``vid`` is the
frame's VLAN), with ``edit_idx = 0`` (a group node with an edit index is a routed copy),
action ``ACT_FORWARD`` and not a mirror copy (a mirror copy leaves as stored). ``U`` is bit
``p`` of the VLAN's ``untagged`` set for the egress port ``p`` (a VID past the table: 0).

2b. **VLAN tagging by the VLAN table.** With ``v >= 1`` (the outer tag carries the VLAN) and
    ``U`` set, the outer tag is removed (as a pop). With ``v = 0`` and ``U`` clear, the tag
    {TPID ``0x8100``, PCP 0, DEI 0, VID ``vid``} is inserted at byte 12 (as a push). Otherwise
    the frame is unchanged. No MAC, TTL or MPLS edit.

1. **MAC rewrite.** Destination MAC := ``nh.dmac``; source MAC := the egress port's router MAC.
2. **VLAN operation** (``nh.vlan_op``):

   * ``PUSH``: a new outer tag {TPID ``0x8100`` or ``0x88A8`` by ``vlan_tpid``, PCP
     ``vlan_pcp``, DEI ``vlan_dei``, VID ``vlan_vid``} is inserted at byte 12, before the
     received tags (a frame may leave with three tags);
   * ``POP``: the outer tag (bytes 12-15) is removed; no-op when ``v = 0``;
   * ``REWRITE``: the outer tag's VID := ``vlan_vid`` and PCP := ``vlan_pcp``; its TPID and DEI
     are kept; no-op when ``v = 0``.

3. **Egress untagging** (``EDIT_PORT[p].untag_default`` of the egress port ``p``): after rule 2,
   the frame's outer tag is removed when it exists, rule 2 was not a ``POP``, and its VID equals
   ``PORT_VLAN[p].default_vid``. The outer tag is then the pushed tag (VID ``vlan_vid``: the
   push is cancelled and the frame keeps its received tags), the rewritten tag (VID
   ``vlan_vid``) or the received outer tag (its VID from bytes 14-15). At most one tag is removed
   by rules 2 and 3 together.
4. **MPLS operation** (``nh.mpls_op``):

   * ``PUSH``: ``label0`` (and, with ``mpls_two``, ``label1`` below it) is inserted right after
     the ethertype, above the received labels; every pushed label has TC ``mpls_tc`` and TTL
     ``mpls_ttl`` when ``mpls_ttl_set``, else the IP TTL or hop limit as sent (after rule 5);
     the S bit is 1 on the innermost pushed label when ``m = 0``, else 0; when ``m = 0`` the
     ethertype becomes ``0x8847``, otherwise it is kept;
   * ``SWAP``: the top label's label field := ``label0``, its TC and S are kept and its TTL is
     decremented (a TTL of 0 stays 0); no-op when ``m = 0``;
   * ``POP``: the top label is removed. With ``m = 2`` the ethertype is kept; with ``m = 1`` it
     becomes ``0x0800`` (IPv4) or ``0x86DD`` (IPv6) as the summary's L3 kind says; no-op when
     ``m = 0``, or when ``m = 1`` and no IP header follows. The TTL of a pop that takes place
     follows ``EDIT_CTRL.mpls_ttl_uniform``:

     - pipe model (0): the popped label's TTL is discarded; the IP header is edited by rule 5
       as on any routed copy (its TTL or hop limit decremented);
     - uniform model (1): the popped label's TTL ``LT``, decremented (``T' = LT - 1``, 0 stays
       0), goes into the header below it. With ``m = 2``: the TTL of the label that becomes
       the top label := ``T'``, and the IP header is not touched (rule 5 does not apply; the
       header lies under a label). With ``m = 1``: the IPv4 TTL or the IPv6 hop limit :=
       ``T'``, in place of rule 5's decrement, with the IPv4 checksum updated as rule 5 says
       for a TTL change from ``T`` to ``T'``.

5. **TTL.** The IPv4 TTL or the IPv6 hop limit is decremented (a value of 0 stays 0, with the
   checksum unchanged), except under an MPLS swap that takes place (rule 4): a swap is a
   label switch, whose TTL is the top label's (RFC 3443, "Time To Live (TTL) Processing in
   Multi-Protocol Label Switching (MPLS) Networks", in both its uniform and pipe models), and
   the bytes under the labels are not touched, whatever they hold. The IPv4 header checksum ``HC`` is updated incrementally as in RFC
   1624 ("Computation of the Internet Checksum via Incremental Update"), equation 3:
   ``HC' = ~(~HC + ~m + m')`` in one's-complement arithmetic, with ``m`` the 16-bit word
   {TTL, protocol} before and ``m'`` after. Because ``m' = m - 0x0100``, ``~m + m'`` is the
   constant ``0xFEFF``, and the editor computes ``HC' = ~(~HC +' 0xFEFF)`` (``+'``: 16-bit
   add with end-around carry). The header is never summed again; options do not matter. A
   frame without an IP header (possible for a multicast copy) is not changed by this rule.
   Under the uniform model's pop of the last label (rule 4) the TTL changes from ``T`` to
   ``T'`` (the popped label's TTL, decremented) instead: ``~m + m' = ~{T, P} +' {T', P} =
   {~T, 0xFF} +' {T', 0x00}`` (``P`` the protocol byte, which cancels), and ``HC' = ~(~HC +'
   ({~T, 0xFF} +' {T', 0x00}))``; for ``T' = T`` the term is ``0xFFFF``, which adds nothing.

7. **DSCP rewrite** (ternary ACL, :doc:`acl`, "Action profiles"). The dequeue descriptor's
   ``dscp`` (``ita_dscp_edit_t``: ``set`` and the 6-bit ``dscp``) is the packet's: set by the
   action resolver's rule 11 on a forward that matched a rule whose profile has ``dscp_set``,
   carried by the queue manager's packet information to every copy of the packet (unicast,
   group, flood). Every copy of such a packet but a mirror copy (which leaves as stored), with
   an IP header in its summary (L3 kind IPv4 or IPv6, under labels too), gets DSCP := ``dscp``
   and keeps its ECN bits: IPv4 TOS byte ``H + 1`` := ``{dscp, TOS[1:0]}``; IPv6 traffic class
   bits 7:2, which are byte ``H`` bits 3:0 (DSCP 5:2) and byte ``H + 1`` bits 7:6 (DSCP 1:0).
   The rewrite applies to bridged, VLAN-tagged and routed copies alike and under every MPLS
   operation (a swap leaves the IP TTL alone, not the ACL's rewrite); it changes no length.
   The IPv4 header checksum is updated by RFC 1624 equation 3 with ``m`` the word {version and
   IHL, TOS}: ``~m + m' = ~{0x00, TOS} +' {0x00, TOS'}`` (the version byte cancels). With rule
   5's TTL decrement (or the uniform model's TTL copy, its term as in rule 5) in the same
   header, both terms are added, the TTL term first:
   ``HC' = ~((~HC +' 0xFEFF) +' (~{0x00, TOS} +' {0x00, TOS'}))``, the TTL term only when rule
   5 changes the TTL (not for a TTL of 0). A rewrite to the received DSCP leaves the frame
   unchanged (its checksum term is ``0xFFFF``, which adds nothing). The IPv6 header has no
   checksum. A copy without an IP header is not changed by this rule.

6. **Padding.** An output shorter than 60 stream bytes is padded with zero bytes to 60.

Length change: ``D = 4 (push_v - del_v) + 4 (n_push - pop_m)``, with ``push_v`` 1 for a push
that rule 3 did not cancel, ``del_v`` 1 when rule 2 or 3 removed a tag, ``n_push`` the labels
pushed (0, 1, 2) and ``pop_m`` 1 for a pop that took place; ``D`` is -8 to +12. The output
length is ``L' = max(L + D, 60)``, at most 1534 bytes.

Precedence and corner cases, in short: one VLAN operation and one MPLS operation per copy (the
encodings exclude two); untagging never removes a second tag and undoes a push rather than
removing a received tag; the IP TTL is decremented on every routed copy except under a swap,
which decrements the label TTL only, and under the uniform model's pop, which copies the
popped label's TTL, decremented, into the label or IP header below it. TTL 0 and 1: the
action resolver traps a routed frame whose TTL or hop limit is 0 or 1 (:doc:`action_resolver`,
rule 5b), so a routed frame reaches the editor with 2 or more and leaves with 1 or more; a
multicast copy with an edit index, a swapped label, or a label popped under the uniform model
(whose TTL the resolver does not check) may carry 0 or 1: 1 becomes 0, 0 stays 0, and the
editor sends the frame (it drops nothing).

Bridged frames (``edit_idx = 0``) are changed by rule 3 only, and then by rule 6; with 802.1Q
bridging on, by rule 2b and rule 6; either way by rule 7 when their packet has a DSCP
rewrite.

Trap header, counters, credits: the trap header's ``frame_len`` on the CPU port, the transmit
byte counters (``o_evt_tx.bytes``), the egress FIFO credits and the FIFO start threshold use the
edited length ``L'``. The egress scheduler's DWRR deficits and shaper tokens are charged at the
dequeue, with the stored length ``L`` (the edit is not known then).

Microarchitecture
-----------------

Files (``rtl/egress``):

===========================  =================================================================
File                         Contents
===========================  =================================================================
``ita_edit_pkg.sv``          per-port edit record, slot and step records, position functions
``ita_edit_rec.sv``          edit record: next-hop read request, record build, per-port records
``ita_edit_inplace.sv``      same-position edits of one word: MACs, TCI, label swap, ethertype,
                             TTL, DSCP, checksum, zeroing past the frame end
``ita_edit_shift.sv``        the multi-stage byte rotator (log2 stages of 4-byte multiples)
``ita_edit_overlay.sv``      output header assembly (pushed tag and labels, moved tags)
``ita_editor.sv``            slot pipeline E0 to E2: steps, untag decision, carry, merge, FIFO
                             entries
``ita_edit_out.sv``          stage T (the tail entry) and the output registers, one per port:
                             the FIFO write, the slot's credit back, the drop after a FIFO reset
===========================  =================================================================

**Record.** When a descriptor arrives (cycle ``t``, the reader's arrival cycle), its edit index
goes to the next-hop table's editor port (address register in the table at ``t``, entry
registered at ``t + 3``); the descriptor's header summary, length and port are registered. At
``t + 3`` the record for the egress port is built (the entry's fields, the router MAC and
settings of the port, the byte positions of the edits from ``v`` and ``m``) and written into the
port's record register, ready at ``t + 4``, the earliest cycle of the frame's first read
response (pick at ``t``, request register ``t + 1``, ``RD_LATENCY = 3``).

**Slots.** The reader issues one slot per core word of the stored frame (a cell read) and then
``X`` extra slots with no buffer read behind them. With ``N = ceil(L / CB)`` and
``N' = ceil(L' / CB)``, ``X = F + G``: ``F = 1`` in configurations whose core word is narrower
than a cell (Lab-min: the slot that flushes the one-word look-ahead below), else 0; ``G = 1``
only when the edited frame has one more word than the stored one (``N' = N + 1``, a frame that
grows and needs the end step, step ``N``, for its last output word), else 0. A frame that
shrinks (``D < 0``) never takes the end step: when it ends a word earlier (``N' = N - 1``) its
last output word ``N' - 1`` is written at step ``N - 1`` (its output word ``w`` is written at
step ``w + 1``); when it keeps its word count (``N' = N >= 2``) its last two output words both
become known at step ``N - 1``, which writes output word ``N - 2``, and the last word is the
frame's *tail entry*, written one cycle later from the port's carry register (stage T below),
in a cycle in which the port's output register is free of slots; a frame of one word
(``N = 1``, ``L <= CB``, Edge-switch) is *folded*: it has no next word to wait for, so its one
output word (60 bytes) is written at step 0. A frame with ``D = 0`` takes no end step either.
So a frame takes exactly ``N + F`` slots unless it grows into one more word; in Edge-switch
every frame that keeps or loses length takes one slot per stored word. ``D`` is known at
``t + 3`` from the record (the VLAN and MPLS operations, the VLAN table's untagged bit, and for
rule 3 the pushed or rewritten VID, or the received outer VID, which is the copy's ``vid`` for
a bridged packet); only for a routed copy without a VLAN operation, with a received tag, on an
``untag_default`` port the received VID is not known before the first word, and the end step
is then taken when either outcome (tag kept or removed) needs it (a frame that takes the end
step without needing it writes no entry at that step). The record gives ``X`` to the reader at
``t + 3``; a port issues its extra slots after its last read and is idle only when they are
issued. An extra slot goes through the read request register like a read, without
``o_rd_valid``; a delay line of ``RD_LATENCY`` cycles returns it in the read-response stream,
in the hole that its missing read leaves, so responses and extra slots stay in request order
and share the read context FIFO. The reader does not pick a frame's first slot while its read
request register holds a slot of the same port (the port's previous frame's last slot), so
consecutive frames of one port are at least one cycle apart in the response stream and in the
editor's stages: the cycle after a frame's last slot leaves stage E2 has no slot of that port
there, and the tail entry takes the port's output register in it. Each slot ends with at most
one FIFO entry, written no earlier than the slot's end: every slot takes one egress-FIFO
credit, returned when its entry is written or when the slot ends without one; the step-0 slot
of a frame with a tail entry (it writes no entry, its output word is ``-1``) ends with the tail
entry and returns its credit then, so the credit rule of the dispatcher is unchanged and every
entry is covered by the credit of one slot.

**Steps.** A *step* processes one input word ``k`` of the frame (``k = 0`` to ``N - 1``,
``N = ceil(L / CB)``, ``CB`` bytes per word) and, as step ``N``, an all-zero word. In Edge-switch
step ``k`` is slot ``k``. In Lab-min the editor holds each slot's word one slot per port (the
*look-ahead*): step ``k`` is slot ``k + 1`` and sees words ``k`` and ``k + 1``, so that the whole
header (bytes 0 to 31) is known at step 0.

Stage E0 registers the slot (the read response or the extra slot, with its context) and the
edit record of its port, selected there: the record is static for the frame, and the wide port
multiplexer stays out of E1. E0 also selects the port's per-port E1 state that E1 reads before
its in-place edits: the slot count, the look-ahead word (Lab-min), the received TTL-zero flag
and the received TOS. The slot in E1 may write that state for the same port in the same cycle;
its new values are forwarded into the E0 register (a 2-to-1 multiplexer behind the port
select), so E1 sees what a select in E1 would have seen. From the selected slot count and the
slot's ``first`` bit E0 forms the slot index (0 for a first slot, else the count), the step
index (the slot index, in Lab-min minus one), the step's valid bit (Lab-min: slot index not 0)
and the step-0 test, and registers them: E1's word-index compares, its TTL and step-0 selects
and the slot count's update start at these registers. E0 also zeroes the word of an extra
slot, so that the ``phantom`` bit's fan-out to every data bit lies in E0.

Stage E1 (one step per cycle, shared by all ports):

* same-position edits of the step's word (``ita_edit_inplace``; in Lab-min also of the
  look-ahead word, for the header copy): MACs (rule 1), outer TCI (rewrite), top label (swap,
  TTL), ethertype (push onto ``m = 0``, pop of the last label), TTL or hop limit (rule 5), the
  DSCP (rule 7), the checksum (rules 5 and 7), and bytes at or past ``L`` set to zero. The
  record's ``dscp_edit`` (the descriptor's ``dscp.set``, not a mirror copy, an IP header) and
  ``dscp`` select rule 7. In Lab-min the TOS (byte ``H + 1``) can lie in the word before the
  checksum's (``H + 10``): the received TOS is kept per port (``tos_r``, loaded at the step whose
  word or look-ahead word holds it) for the checksum term, as the TTL's zero test is;
* the uniform MPLS TTL model (the record's ``ttl_copy`` for the pop of the last label,
  ``lttl_copy`` for the pop of one of two; both from ``EDIT_CTRL`` at ``t + 3``): the new IP TTL
  is ``T' = LT - 1`` (0 stays 0) of the popped label's TTL ``LT`` (byte ``17 + 4v``) instead
  of the decrement, and with ``lttl_copy`` the second label's TTL (byte ``21 + 4v``, always in
  the popped label's word) takes ``T'``. In Lab-min the label TTL can lie a word before the IP
  TTL (``v = 2``: bytes 25 and 33 or 34), and the IP TTL a word before a word-aligned checksum
  (``v = 1``, IPv4: bytes 30 and 32): the label's TTL and the IP TTL as received and as sent
  are kept per port beside the TOS. The copy's checksum is formed beside the decrement's as
  one four-word one's-complement sum, ``HC' = ~(~HC +' {~T, 0xFF} +' {T', 0x00} +' dscp)``
  (rule 5's term and the DSCP term without the TTL; a carry-save addition and two end-around
  folds; against rules 5 and 7 applied one after the other it gave the same 16 bits on 2
  million random and edge-value combinations of checksum, TTLs and DSCPs in a Python
  comparison run outside the repository), and the record's ``ttl_copy``
  selects one of the two results, so the decrement's path keeps its one addition;
* the checksum update of rules 5 and 7 in one 16-bit one's-complement addition: the sum of the
  two differences is formed first (RFC 1624, equation 3, sums the differences of all changed
  words), beside the byte selects, from the received DSCP ``d`` (TOS bits 7:2) and the new one
  ``d'``. With ``s = d' + ~d`` (a 7-bit sum, ``d' - d + 63``) the sum is ``{1111111, s, 11}``
  with the TTL term, ``{00000000, d' - d, 00}`` without it when ``s >= 64``, and ``{11111111,
  s[5:0], 11}`` without it when ``s < 64`` (binary); ``0xFEFF`` for the TTL term alone, 0 for
  neither. Then ``HC' = ~(~HC +' sum)``. One's-complement addition is associative and
  commutative, and this sum is the value in 1 .. ``0xFFFF`` that rule 7's addition of the terms
  one by one takes, so ``HC'`` is rule 7's bit for bit (all 2^32 combinations of ``HC``, TOS,
  new DSCP, TTL term and DSCP term compared in a simulation of the two forms). The received TOS
  for the sum is taken from the checksum's word when the checksum lies at byte 9 of its word or
  later, else from ``tos_r`` (Lab-min): chosen by position, so that the arithmetic does not wait
  for the step's word index;
* at step 0: the untag decision (rule 3: a 12-bit compare of the received VID or of
  ``vlan_vid`` with the default VID), then ``D``, ``L'``, the output word count
  ``N' = ceil(L' / CB)``, the rotation ``r = D mod CB``, the *shrink* flag ``D < 0``, the
  fold and the *tail* flag (a frame that shrinks and keeps its word count, ``N' = N >= 2``:
  with ``D`` of -4 or -8, ``(L - 1) mod CB >= -D``, a test of the record's length beside the
  untag compare, not of ``L'``); the
  header (bytes 0 to 31 with the edits above but the checksum update: the overlay reads the
  header copy below ``14 + 4v`` only, at most byte 21, and the checksum lies at byte 24 or
  later, so the checksum addition stays out of the copy's paths) and these values go into the
  port's step registers; the
  IP TTL as sent is kept for rule 4's TTL copy;
* done and transmit event on the frame's last slot (``o_done``, ``o_evt_tx`` with ``L'``).

Stage E2 (one step per cycle):

* ``ita_edit_shift`` rotates the word by ``r`` bytes towards higher positions (stages of 4, 8,
  16 and 32 bytes as the word width needs, one 2-to-1 multiplexer level each);
* the merge with the port's *carry register* (the previous step's rotated word, one per port,
  since responses of different ports interleave): output bytes below ``r`` from the carry, the
  others from the rotated word; then carry := rotated word. A folded frame (``fold``, decided
  at step 0: ``D < 0`` and ``L <= CB``, Edge-switch only) takes the bytes below ``r`` from its
  own rotated word and zeros from ``r`` on (past its 60 bytes, or its padding when it lost
  eight bytes). A step ``k`` yields output word ``w = k`` when the frame grows, keeps its
  length or is folded, ``w = k - 1`` when it shrinks otherwise; it writes an entry when
  ``0 <= w < N'``. A growing frame may need step ``N`` (an extra slot) for its last output
  word; a frame with a tail writes its output word ``N - 2`` at step ``N - 1`` and its last
  word from stage T;
* the header overlay (``ita_edit_overlay``), for a frame that inserts or removes bytes, on
  output bytes below ``14 + 4v' + 4 n_push`` (``v'`` the tags sent, at most 34 bytes): bytes
  0-11 from the header copy
  at their own position, the pushed tag at byte 12, the kept tags and the ethertype from the
  header copy moved by the VLAN change (``-4``, 0 or ``+4`` bytes), the pushed labels (with the
  copied TTL), and from there on the merged stream, which already holds the remaining labels and
  the L3 header moved by ``D``;
* the FIFO entry: ``{trap header (CPU port, frame_len = L'), start threshold
  min(N', START_ENTRIES), last, bytes - 1, word}`` into the output register of the slot's
  port.

Stage T and the output registers are ``ita_edit_out``, below E2 of ``ita_editor``. Stage T
(the tail entry, at most one per cycle; a frame's last slot is in E2 in the cycle before): the
final step of a frame with a tail loads a shared tail register in E2 (its port,
the byte mask of the bytes below ``r``, the last word's byte count ``(L' - 1) mod CB``); the
port's carry register holds that step's rotated word. In the next cycle the port's output
register loads the tail entry: no trap-header flag, the trap header and start threshold as the
port's register holds them (those of the same frame), last, the byte count, and the carry
register's bytes below ``r`` with zeros above (the bytes from ``L'`` on are already zero). The
FIFO write follows one cycle later, with the step-0 slot's credit back (``o_slot_done``). The
tail word is output word ``N - 1 >= 1`` (Edge-switch) or ``>= 3`` (Lab-min, whose frames have
four words or more), past the header overlay's 34 bytes, so it needs no overlay. The reader's
rule (a frame's first slot never right behind the previous frame's last slot of its port, in
the read request register) keeps every slot of the port out of E2 in the tail's cycle;
an assertion checks it. A frame whose entries are being dropped (a FIFO reset met inside it)
drops its tail entry too; the tail entry ends the frame's drop interval.

The output registers, one per port, drive the egress FIFOs' write ports (RAM inputs) in the
next cycle: each port's register loads only with that port's slots and drives only that port's
FIFO (in Edge-switch about twelve macros per port instead of about 110 from one register; the
MAC ports' registers hold no trap header bits, which synthesis removes). The per-port
registers load in the same cycle as one shared register would: the latency is unchanged.
Padding needs no stage of its own: the bytes past ``L`` are zero after E1, and the end step
rotates zeros into the rest of the last output word (a tail entry's mask keeps only the bytes
below ``r``).

A frame that keeps its stack layout (``D = 0`` and nothing inserted or removed, e.g. a routed
frame with MAC rewrite, TTL, checksum, VLAN rewrite or label swap) rotates by 0 and is written
one entry per slot with no extra slot in Edge-switch; this is the line-rate case.

Port reset: an entry for a port whose FIFO is in reset is dropped by the FIFO; from that entry
to the end of the frame the editor writes nothing more of the frame (as the reader did before),
so no frame is sent without its head.

Cycle budget and latency
------------------------

In core cycles, from the read response (``t_r``) of a frame's word:

=================================================  ==============  =========================
Step                                               Edge-switch     Lab-min
=================================================  ==============  =========================
Response register (buffer manager)                 ``t_r``         ``t_r``
E0: slot and record register                       ``t_r``         ``t_r``
E1: in-place edits, untag, lengths (register)      ``t_r + 1``     ``t_r + 1`` of the next
                                                                   slot of the port
E2: rotate, merge, overlay, entry (register)       ``t_r + 2``     + 1
FIFO write                                         ``t_r + 3``     + 1
=================================================  ==============  =========================

The editor adds three cycles between the read response and the FIFO write (0 before it). Each
edit's place: MAC rewrite, TCI rewrite, swap, ethertype, TTL, DSCP and checksum in E1; VLAN push and
pop, untag and MPLS push and pop in E2 (rotation, merge, overlay); the length and count updates
in E1. A frame with an extra slot writes its last entry ``RD_LATENCY + 4`` cycles after the
slot is issued; a frame with a tail entry writes it one cycle after its last slot's entry
(stage T, ``t_r + 4`` of its last word in Edge-switch); a one-word frame that shrinks
(Edge-switch) is folded and written as early as one that keeps its length.
The idle latency with the editor in the path is measured by ``idle_latency`` (bridged) and
``idle_latency_routed`` (``make perf``); both keep the limit of 40 cycles as their target.

Throughput
----------

One step per cycle: the editor takes every read response and every extra slot at the read
port's rate, and writes at most one entry per cycle into each port's FIFO (the tail entry in
the cycle after its frame's last slot, which no slot of the port takes). Frames that keep their
length or shrink use no extra slot in Edge-switch, so the cell-read budget of
:doc:`egress_dispatcher` ("Throughput") stands for them: every frame untagged on all eight
ports at 25G wire timing (frames arriving as ``L`` bytes) needs ``40 ceil(L / 64) / (L + 24)``
slots per cycle, at most 0.899 (65 bytes; computed), measured by
``line_rate_vlan_untag_sweep_worst_drops`` (every length from 60 to 200 bytes, ``make perf``)
and at 64 bytes, where the copy is folded, by ``line_rate_64b_vlan_untag_drops``; routed
frames of 64 bytes with a MAC rewrite, TTL and checksum by ``line_rate_64b_edited_drops``. A
frame takes one more read-port slot (Edge-switch) only when it grows into one more word (a
growth of ``D`` bytes on a frame whose last word holds more than ``64 - D`` bytes): a tag
pushed onto a frame of 61 to 64, 125 to 128 or 189 to 192 bytes, and so on. A tag pushed on every frame, offered at the egress
wire rate of the tagged frame, stays at or below 0.90 slots per cycle (61 bytes; computed),
measured by ``line_rate_vlan_tag_sweep_worst_drops``. Lab-min takes ``ceil(L / 16) + 1``
slots per frame, one more for a frame that grows into one more word; four of its ports at 25G
need more than one slot per cycle at every length (at least 1.14, at 64 bytes), three need at
most one but at 65 bytes (1.01; computed, not measured; it has no throughput target,
:doc:`../known_issues`).

Timing
------

All stage inputs are registers: the response data (the buffer manager's output register), the
context FIFO, the per-port record and step registers. E0 holds the 9-to-1 port select of the
record, the narrow per-port selects of the E1 state (slot count, look-ahead word, TTL values,
TOS, label TTL), the step index formed from the slot count and the extra slot's zeroing of the
word. E1 holds the per-port select of the frame values, the word-index compares (from the
registered step index), the byte-position multiplexers of the in-place edits (five checksum
positions, ten TTL positions, five TOS positions), one 16-bit one's-complement add with its
end-around increment (the checksum; its other operand, the sum of the TTL and DSCP terms, comes
from a 6-bit add beside the byte-position multiplexers), and the untag compare followed by small
adds (``D``, ``L + D``, the 60-byte maximum). E2 holds the 9-to-1 selects of the carry register
and of the header copy, four 2-to-1 levels of the rotator, the merge multiplexer and the overlay
multiplexer (at most a 6-to-1 select per byte); beside them the tail register's byte mask (a
compare of the byte index with ``r``). T holds the AND of the port's carry register with the
registered byte mask and a 2-to-1 select in front of the port's output register, whose other
input is E2's entry. E1's tail flag is a compare of the record's length bits with 4 or 8,
beside the untag compare. The next-hop table's editor copy follows the
timing rule of the buffer core: address, enable and data from registers, the read data
registered before the record logic.

Timed alone (``make synth UNIT=<module> CONFIG=<configuration>``, OpenROAD flow synthesis for
ASAP7, slow corner, 1,600 ps, before placement), worst slack:

=======================  ==========================  ==========================
Module                   Edge-switch                 Lab-min
=======================  ==========================  ==========================
``ita_editor``           +180.8 ps (91,394 cells,    +287.4 ps (35,072 cells,
                         with ``ita_edit_out``; see  with ``ita_edit_out``;
                         below)                      see below)
``ita_edit_rec``         +229.9 ps (8,344 cells,     +219.9 ps (4,914 cells,
                         end step for growth only)   end step for growth only)
``ita_egress_reader``    +313.3 ps (8,446 cells,     +423.9 ps (6,177 cells,
                         arrival port from the       the same)
                         grants; see below)
``ita_nexthop_table``    +880.9 ps (2 x 16           +870.4 ps (flops)
                         ``fakeram_256x128``)
``ita_ctrl_edit_regs``   +467.6 ps                   not run (the same logic)
``ita_ctrl_regfile``     +572.0 ps                   not run
=======================  ==========================  ==========================

Stage T and the output registers in their own module, ``ita_edit_out`` (the same logic and
registers; a Yosys ``equiv_make``/``equiv_simple``/``equiv_induct`` run on the flattened
``ita_editor`` of the tree before and after proved all 15,559 compared nets equal at Lab-min;
the Edge-switch run, 50,591 nets, had not ended when this was written): ``make synth
UNIT=ita_editor CONFIG=lab_min`` +287.4 ps, no failing endpoint, 35,072 cells, 4,615.8 um2
(``u_out`` 5,448 cells); the tree before the split, run the same day, gave +309.5 ps, 34,386
cells, 4,539.9 um2. Both worst paths run from ``e1_rec_r`` through the TTL and checksum logic
of ``u_inplace_cur`` into ``e2_r``; that module's source did not change, but the flow mapped it
to 2,820 cells after the split against 2,880 before, with another chain of cells on the path,
so the 22 ps are not attributed to the split. The 686 cells more were not broken down (the
flow keeps every module's hierarchy, so logic shared inside ``ita_editor`` before may now be in
both modules; the unchanged modules vary too: ``u_overlay`` 1,514 cells against 1,373,
``g_inplace_next`` 2,788 against 2,958). ``CONFIG=edge_switch`` after the split: +180.8 ps, no
failing endpoint, 91,394 cells, 12,239.5 um2 (``u_out`` 29,456 cells), the worst path again
from ``e1_rec_r`` through ``u_inplace_cur`` into ``e2_r``, all of its cells inside that
unchanged module; the tree before the split was not synthesized again at Edge-switch (the
+223.7 ps and 90,356 cells below are from its last run). The 160 ps design margin holds in
both configurations.

The tail entry (stage T) and the end step for growth only (the tree of this chapter): ``make
synth UNIT=ita_editor CONFIG=edge_switch`` +223.7 ps, no failing endpoint, 90,356 cells,
12,038.3 um2, the worst path from the record register (``e1_rec_r``) through the TTL and
checksum logic of ``ita_edit_inplace`` into ``e2_r``, the same kind of path as the +154.7 ps of
the tree before (78,601 cells, 11,049.4 um2); the logic on that path did not change, so the
difference is not attributed to the change; the cells added are about 11,700, mostly the tail's AND of each
port's carry register with the byte mask and the 2-to-1 select in front of each port's output
register (9 x 512 bits); no path through them is among the 20 worst. ``CONFIG=lab_min``
+309.5 ps, no failing endpoint, 34,386 cells, 4,539.9 um2, worst path from ``e1_rec_r`` into
``e2_r`` (before: +299.1 ps, 32,212 cells). ``UNIT=ita_edit_rec``: Edge-switch +229.9 ps,
8,344 cells, 1,300.2 um2, worst path from ``i_nh_entry`` (the MPLS operation decode) to
``o_rec_extra``, an input-to-output path with both 30 % port delays; Lab-min +219.9 ps, 4,914
cells, 774.0 um2, the same kind of path (its count is no longer the constant 2).
``UNIT=ita_egress_reader`` with the first-slot rule: Edge-switch +137.9 ps, 8,246 cells,
1,107.1 um2, worst path from ``i_deq_valid`` (the descriptor's arrival) into the read context
FIFO, the unit's longest path as its chapter gives it (:doc:`egress_dispatcher`, "Timing"),
below the design margin of 160 ps (before: +122.2 ps); Lab-min +280.4 ps, 6,185 cells,
857.3 um2, worst path from ``i_deq_valid`` into the port state ``act_r`` (before: +310.4 ps).
With the arriving port from the reader's delay line of the grants and each port's next state
formed beside the read arbitration (:doc:`egress_dispatcher`, "Timing"): Edge-switch
+313.3 ps, 8,446 cells, 1,142.9 um2, worst path from a port's ``i_fifo_in_reset`` through its
credit and the read round robin into the read context FIFO (no path from the descriptor among
the 20 worst); Lab-min +423.9 ps, 6,177 cells, 876.3 um2, worst path from ``i_fifo_in_reset``
through the credit to ``o_port_credit``.

``ita_edit_rec`` with the VLAN table's egress read and the end-step rule, before the change
below: +134.1 ps in Edge-switch, below the aim of +160 ps, on the path from the VLAN entry input through the
untagged-bit select, the VLAN operation and the length-change index to ``o_rec_extra`` (an
input-to-output path that takes both 30 % port delays; in the design the entry comes from the
table's output register). A first version that added and compared the edited length there
missed by -102.6 ps; the end-step tests of the six possible length changes are now taken from
the descriptor's length at its arrival and only selected at ``t + 3``. Before the change the
unit had +238.8 ps. Since then the extra-slot count is formed twice, for the VLAN's untagged
bit set and clear, from the registered descriptor fields and the next-hop entry, and the
untagged bit (the VLAN entry's port select) only picks one of the two at the output; the
record register still takes the full path. ``make synth UNIT=ita_edit_rec CONFIG=edge_switch``
after that change (with the DSCP fields): +136.8 ps, 8,132 cells, 1,280.8 um2, no failing
endpoint; the worst path now starts at the next-hop entry input (``i_nh_entry``, the MPLS and
VLAN operation decode) and ends at ``o_rec_extra``, again an input-to-output path with both
30 % port delays (in the design both ends are registers: the table's output register and the
reader's extra-slot count). The VLAN entry's path left the top of the report, but the unit was
still below the aim of +160 ps.

The fold (a one-word frame that shrinks takes no end step) changes only the registered
end-step flags (``end_at``, formed from the descriptor's length at its arrival). ``make synth
UNIT=ita_edit_rec CONFIG=edge_switch`` on the tree before it (with the MPLS TTL models):
+96.9 ps, 8,249 cells, worst path from ``i_nh_entry`` to ``o_rec_extra``; with the fold's flags:
+63.2 ps, 8,216 cells, the same kind of path, through the rule-3 compare of the next hop's VID
with the port's default VID, the length-change index and the end-step select. That compare now
only selects: the end step is looked up for both of its outcomes (the index with the default
VID, whose tag is cancelled or removed, and with another VID), beside it: +222.5 ps, 8,384
cells, 1,305.4 um2, no failing endpoint (worst path from ``i_nh_entry[2]``, the VLAN operation
decode, to ``o_rec_extra``), above the aim. ``CONFIG=lab_min``: +618.6 ps, 4,487 cells,
750.3 um2, worst path from ``i_deq`` to ``o_nh_rd_index`` (the read request passes through; the
count is the constant 2 there).

The DSCP rewrite adds to E1 the TOS byte select (five positions), the checksum's sum of the two
differences and the per-port received-TOS register; the per-port output registers add 4,754
flops in Edge-switch (9 rows, 8 x 521 + 586 bits) and 740 in Lab-min. With the DSCP term added
to the TTL term's result in a second one's-complement addition, and the received TOS chosen by
the step's word index, ``make synth UNIT=ita_editor CONFIG=edge_switch`` gave -96.7 ps, 228
failing endpoints, 76,438 cells, 10,642.4 um2: the worst path ran from the E1 slot's port
register through the per-port slot-count select and the word-index compares of
``ita_edit_inplace`` (the TOS source) into the two additions and the checksum bytes of ``e2_r``
and ``hdr_r``. With the sum of the differences formed first and the TOS chosen by position
(stage E1 above): +237.0 ps, no failing endpoint, 75,842 cells, 10,580.5 um2; the worst path now
runs from the E1 slot register through the checksum addition into the checksum bytes of
``e2_r``. ``make synth UNIT=ita_editor CONFIG=lab_min`` (not run before this change): -137.5 ps,
364 failing endpoints, 29,541 cells, 3,951.4 um2, every one a header-copy bit (``e2_r.hdr``,
``hdr_r``) at a checksum position, from the E1 slot's port register through its fan-out buffers
(about 570 ps) and the per-port received-TOS and TTL-zero selects into the checksum of the
look-ahead word (worst) and of the step word; the step word's own checksum bytes into
``e2_r.word`` met timing. The header copy's checksum bytes (byte 24 or later) are never read, so
the copy now leaves out the checksum update (stage E1 above): Lab-min -60.5 ps, 28 failing
endpoints, 30,130 cells, 4,043.6 um2, now the step word's checksum bits of ``e2_r.word``, on the
same kind of path (the port register's fan-out buffers and the per-port TOS and TTL-zero selects
into the addition); Edge-switch +264.7 ps, no failing endpoint, 77,636 cells, 10,813.8 um2
(worst path from the E1 slot register into the checksum bytes of ``e2_r.word``). That Lab-min miss is
fixed by the E0 selects below. ``make synth UNIT=ita_edit_rec CONFIG=edge_switch`` on the same
tree: +136.8 ps, 8,132 cells, unchanged (the unit did not change).

**E0 selects of the per-port E1 state.** The Lab-min miss above (-60.5 ps) ran from the E1 slot's
port register through about ten levels of fan-out buffers (to about 550 ps) into the per-port
selects of the look-ahead word (``hold_r``, 128 bits), the slot count, the received TOS and the
TTL-zero flag, and from there into the checksum addition. With those four selected at E0 by the
input slot's port (with the E1 slot's writes forwarded, "Microarchitecture" above), the E1 slot's
port register drives only the per-port register enables and the E2 port field: ``make synth
UNIT=ita_editor CONFIG=lab_min`` gave +395.7 ps, no failing endpoint, 30,493 cells,
4,132.2 um2 (worst path from the E0-selected slot count through the word-index compares of
``ita_edit_inplace`` into ``e2_r``); a first step with only the TOS and TTL-zero flag selected at
E0 gave -52.4 ps (the look-ahead word's select was the rest of the path). ``make synth
UNIT=ita_editor CONFIG=edge_switch`` was not run on this change (its figure above is from
before it).

The MPLS TTL models (rule 4) add to E1 the label's TTL select and its decrement, the
four-word checksum sum beside the decrement's one addition and a 2-to-1 select of the two
results, and at E0 the selects of the per-port received IP TTL, IP TTL as sent and label TTL;
``make synth UNIT=ita_editor CONFIG=lab_min`` after that change: +23.6 ps, no failing
endpoint, 32,415 cells, 4,355.7 um2, below the aim of +160 ps (:doc:`../known_issues`): the
worst path runs from the E1 slot's ``first`` bit through the step index (``first ? 0 : slot
count``, minus one with the look-ahead) and the word-index compares of ``ita_edit_inplace``
that place the label and IP TTL bytes, through the uniform model's label-TTL decrement and the
four-word checksum sum, into the checksum bits of ``e2_r.word``. ``make synth
UNIT=ita_editor CONFIG=edge_switch`` on the same tree: +12.3 ps, no failing endpoint, 79,133
cells, 11,024.8 um2, the worst path again from the E1 slot's ``first`` bit into ``e2_r.word``
(the E0 selects alone were not timed at Edge-switch). ``UNIT=ita_edit_rec`` was not run after
the change.

**E0 step index and extra-slot zeroing.** That path (Lab-min, 20 worst paths, all from
``first``) spent about 270 ps from the ``first`` register through the slot-index multiplexer,
the look-ahead's decrement and their fan-out buffers before the first word-index compare of
``ita_edit_inplace``. With the slot index, the step index, the step's valid bit and the
step-0 test formed at E0 and registered (stage E0 above; no added cycle), ``make synth
UNIT=ita_editor`` gave +199.5 ps at Lab-min (32,344 cells, 4,375.5 um2; worst path from the
record's header summary, ``vlan_tags``, through the field positions and byte selects of
``ita_edit_inplace`` into ``e2_r.word``) and +131.0 ps at Edge-switch (78,896 cells,
11,010.1 um2; worst path from the E1 slot's ``phantom`` bit through the fan-out buffers of the
extra slot's zeroing of the 512-bit word, about 300 ps, into the in-place edits and
``e2_r.word``). With the extra slot's word also zeroed at E0 (the E0 register loads zero for an
extra slot): Edge-switch +201.3 ps, no failing endpoint, 78,400 cells, 10,959.9 um2; Lab-min
+234.9 ps, no failing endpoint, 32,880 cells, 4,380.3 um2; in both the worst path runs from the
record's header summary (``vlan_tags``, ``mpls_labels``) through the field positions, the byte
selects and the in-place edits of ``ita_edit_inplace`` into ``e2_r.word``. ``make synth
UNIT=ita_egress_dispatcher CONFIG=lab_min`` on the same tree: +224.2 ps at the core clock, no
failing endpoint, ``u_editor`` 32,667 cells; the unit's worst core-clock path lies outside the
editor (:doc:`egress_dispatcher`, "Timing").

With the E0 step index, the extra slot's zeroing at E0 and the fold together (the tree of this
chapter): ``make synth UNIT=ita_editor CONFIG=edge_switch`` +154.7 ps, no failing endpoint,
78,601 cells, 11,049.4 um2, below the design margin of 160 ps, the worst path from the record
register (``e1_rec_r``) through the TTL and checksum logic of ``ita_edit_inplace`` into
``e2_r``; ``CONFIG=lab_min`` +299.1 ps, no failing endpoint, 32,212 cells, 4,294.4 um2.

The fold adds to E1 one AND of the shrink flag with the one-word test of the record's length
(``fold``, one bit more in the per-port frame values) and to E2 a 2-to-1 select of each merge
operand (the carry or the slot's own rotated word, the rotated word or zero) and of the step's
output index. ``make synth UNIT=ita_editor CONFIG=edge_switch`` with it: +119.1 ps, no failing
endpoint, 79,225 cells, 11,066.2 um2, the worst path from the E1 slot's ``first`` bit
(``e1_slot_r[83]``) into ``e2_r``, as before; the merge's paths are not among the five worst.
The tree before the fold was not timed again, so the difference from +12.3 ps above is not
attributed to the fold. ``CONFIG=lab_min`` (the fold is the constant 0 there): +30.7 ps, no
failing endpoint, 32,068 cells, 4,295.8 um2, worst path from the E1 slot count register
(``e1_slot_cnt_r``) into ``e2_r``, still below the aim of +160 ps (:doc:`../known_issues`).

``ita_editor`` was timed with its edit trace tap (a register loaded at step 0 from the E1
slot, the record and the frame values); without it the same target gave +415.9 ps (59,755
cells) and +300.4 ps (25,424 cells). Its worst paths, in both configurations, run from the E1
slot register through the per-port selects and in-place edits of E1 into the E1-to-E2
register (and at Lab-min the per-port header register); no failing endpoint; area 7,943.9 um2
(Edge-switch) and 3,328.5 um2 (Lab-min). The tap's register has +621.4 ps at Edge-switch (read
from the same netlist with OpenROAD's ``report_checks``, outside the make target). The other
rows predate the tap and were not run again.

The first version of ``ita_editor`` selected the record by the slot's port in E1 and missed by
-598 ps (the port's fan-out buffer chain into the record multiplexer); the E0 record register
fixed it. Lab-min missed by -11 ps until the look-ahead word's TTL-zero input stopped waiting
for the step word's TTL.

Memories
--------

============================  ===============================  ================================
Memory                        Edge-switch                      Lab-min
============================  ===============================  ================================
Next-hop table, editor copy   4096 x 128 in ``ita_ram_1p``     16 x 128, flops
                              (16 ``fakeram_256x128``)
Per-port records              9 x about 300 bits, flops        5 x about 300 bits, flops
Carry and header registers    9 x (512 + 256) bits, flops      5 x (128 + 256 + 128), flops
Output registers (FIFO        8 x 521 + 586 bits, flops        4 x 135 + 200 bits, flops
entries, one per port)
============================  ===============================  ================================

The next-hop table (:doc:`action_resolver`) holds two copies of its entries: the routed read
uses the first, the editor the second; the clear sweep and every table write update both in
one cycle, taken when neither copy is read (reads have priority; a table access waits). A
table read returns the first copy.

Assertions
----------

An extra slot never meets a read response in the same cycle; every slot has its context; a step
for a port whose record is not loaded never happens; at most one entry per slot; the carry is
used only inside a frame; the output length lies in 60 .. 1534; the number of entries written
for a frame is ``N'`` (unless the FIFO is in reset), the tail entry included; the FIFO is
never written while full; no slot of a port is in E2 in the cycle its tail entry takes the
port's output register; a frame with a tail entry has no end step.

Verification status
-------------------

This chapter is the specification from which the reference model's editor and the tests are
written; the expected frames come from scapy (see :doc:`../testplan`). Run on the final RTL
(``make test TESTS=...``, Lab-min): ``edit`` seeds 1 and 2 (the scapy corpus at the top level,
then random next-hop edits, untagging and routed IPv4, IPv6 and MPLS traffic under
back-pressure and pause, against the model), ``routing`` and ``sw_driver`` seeds 1 and 2,
``edit_corpus_check`` and ``ita_edit_model_tb``: all pass; both configurations ``counters``,
``rx_error`` and ``cpu_write_race`` pass, Edge-switch ``line_rate`` passes and ``idle_latency``
measures 45.6 cycles (known issue); Edge-switch ``line_rate_edited`` passes
(``line_rate_64b_edited_drops`` 0 of 20,000) and ``idle_latency_routed`` measures 65.7 cycles
against 40 (known issue). On the first RTL version (before the E0 stage)
``registers`` (the ``EDIT_PORT`` registers) and ``random_unicast`` passed in both
configurations.

With the DSCP rewrite (rule 7), the per-port output registers and the extra-slot count formed
for both untagged values (``dv/run_tests.sh``, Lab-min only): ``edit`` seeds 1 and 2,
``vlan_bridging`` seeds 1 and 2, ``registers``, ``queue_tables``, ``acl`` (93 and 77 frames
with a rewritten DSCP, checked against the model), ``obs_trace``, ``trace_under_load``,
``ita_edit_model_tb`` and ``edit_corpus_check`` (1,090 cases) pass. A last change of
``ita_edit_inplace`` that only names the checksum's edit condition (``ck_edit``) ran in no
Lab-min test. Edge-switch, seed 1, on the committed tree (which has that
change): ``edit`` passes (every top-level corpus case and the random phase), ``acl`` passes
(60 and 58 frames with a rewritten DSCP in the two key modes), and ``idle_latency`` measures 45.6 cycles as before (its known fail): the per-port output
registers add no cycle.

With the checksum's differences summed before the one addition of E1 (``dv/run_tests.sh``, seed
1 unless named): Lab-min ``edit`` seeds 1 and 2, ``acl``, ``vlan_bridging`` seeds 1 and 2 and
``ita_edit_model_tb`` pass; Edge-switch ``edit``, ``acl`` (67 and 1,055 frames with a rewritten
DSCP), ``line_rate_edited`` (``line_rate_64b_edited_drops`` 0 of 20,000) and ``idle_latency``
(39.3 cycles) pass. With the header copy also leaving out the checksum update (the committed
tree): Lab-min ``edit`` seeds 1 and 2, ``acl`` (81 and 92 rewritten frames) and
``vlan_bridging`` seeds 1 and 2 pass; Edge-switch ``edit``, ``acl`` (67 and 1,055 rewritten
frames), ``line_rate_edited`` (0 drops of 20,000) and ``idle_latency`` (39.3 cycles) pass.
``ita_edit_model_tb`` passes on the first of the two trees (the reference model did not change).

With the E0 selects of the per-port E1 state (``dv/run_tests.sh``, Lab-min): ``edit`` seeds 1
and 2, ``vlan_bridging`` seeds 1 and 2, ``acl`` and ``ita_edit_model_tb`` pass; Edge-switch
was not run on this change.

With the MPLS TTL models (``dv/run_tests.sh``, Lab-min): ``edit`` seeds 1 and 2 pass (every one
of the 1,019 top-level corpus cases, the 126 pipe and uniform pop cases among them, leaves as
scapy's frame; random phases of 1,659 frames with the model set at random), ``acl``,
``vlan_bridging`` seeds 1 and 2, ``ita_edit_model_tb`` (1,222 cases), ``edit_corpus_check``,
``registers`` (``EDIT_CTRL`` reset value and write) and ``obs_trace`` pass. Edge-switch was not
run on this change.

With the fold (``make test TESTS=...``, and ``dv/top/ita_top_run.sh`` for the full forms of
``make perf``, seed 1 unless named): Lab-min ``edit`` seeds 1 and 2, ``vlan_bridging`` seeds 1
and 2 (its scapy cases and the extra-slot count against the rule: two per copy),
``ita_edit_model_tb`` and ``trace_under_load`` pass; Edge-switch ``vlan_bridging`` seeds 1 and
2 (29 scapy cases, the seven copies untagged to 60 bytes with no extra slot, the count equal to
the rule's), ``edit`` (1,053 top-level corpus cases equal to scapy's frames; a random phase of
2,013 frames, 473 routed copies that shrank) and ``trace_under_load`` pass;
``line_rate_vlan_untag +vlan_full``:
``line_rate_64b_vlan_untag_drops`` 0 of 20,000, offered 0.4544 packets per core cycle (line rate
0.4545), one slot per frame; ``line_rate_vlan_tag_sweep +vlan_lens=all`` in its eight parts:
``line_rate_vlan_tag_sweep_worst_drops`` 0 over every length from 60 to 200 bytes (282,000
packets), each length offered at 0.9957 or more of the tagged frame's wire rate. On the editor
before the fold, the same Edge-switch ``vlan_bridging`` counted 15 extra slots against the rule's
8 (:doc:`../testplan`).

With the E0 step index (``make test TESTS='^(edit|ita_edit_model_tb)$' CONFIG=lab_min``):
``edit`` seeds 1 and 2 and ``ita_edit_model_tb`` pass. With the extra slot's word also zeroed at
E0 (``make test TESTS='^edit$' CONFIG=lab_min``): ``edit`` seeds 1 and 2 pass, and ``make
lint-top`` passes; Edge-switch (``make test TESTS='^(edit|line_rate_edited|idle_latency)$'
CONFIG=edge_switch``, seed 1): ``edit`` and ``line_rate_edited`` (``line_rate_64b_edited_drops``
0 of 20,000) pass, ``idle_latency`` measures 39.3 cycles at 60 bytes (target met; the longer
frames' figures stay within its known-fail bounds).

With the tail entry, the end step for growth only and the reader's first-slot rule (``make test
TESTS=...``, seed 1 unless named): Edge-switch ``line_rate_vlan_untag_sweep`` (no extra slot at
any of its eight lengths, 0 drops), ``line_rate_vlan_untag`` and ``line_rate_vlan_tag_sweep``
(extra slots per length equal to the rule), ``vlan_bridging`` seeds 1 and 2 (5 extra slots, as
the rule gives), ``edit``, ``line_rate_edited``, ``trace_under_load``, ``core_reset_egress`` and
``random_unicast`` seeds 1 and 2 pass; Lab-min ``edit`` seeds 1 and 2, ``vlan_bridging`` seeds 1
and 2 (26 copies, 26 extra slots), ``trace_under_load``, ``core_reset_egress``,
``random_unicast`` seeds 1 and 2, ``ita_edit_model_tb``, ``edit_corpus_check`` and
``vlan_corpus_check`` pass. ``make lint`` and ``make elab`` pass. The ``make perf`` form of
``line_rate_vlan_untag_sweep`` (every length from 60 to 200 bytes) passes with 0 drops and no
extra slot (:doc:`../testplan`).

The tail entry's drop and the end of the drop interval at it ("Microarchitecture", stage T) are
exercised by ``egress_port_reset_tail`` (both configurations; :doc:`egress_dispatcher`,
"Verification status"): a probe bound into ``ita_edit_out`` counts, for the reset port, the
tail entries written, dropped with the FIFO in reset and dropped after it (a drop interval that
outlived the reset, ended by the tail entry), and requires both kinds of drop; no other port's
tail entry may be dropped.
