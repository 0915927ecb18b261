Ternary ACL
===========

The ternary ACL stage (``ita_acl``, ``rtl/acl``) looks up every parse result that the action
resolver accepts in a table of prioritized value-and-mask rules, at one lookup per core cycle
and a fixed latency, beside the exact-match and prefix lookups. Its result (the lowest-numbered
matching rule and that rule's action) meets the resolver's bridged merge in the same cycle as
the exact-match response, so the stage adds no cycle to any frame's latency. The resolver
applies it to the decision by rule 11 (:doc:`action_resolver`). A 64-bit frame counter and a
64-bit byte counter per rule count the hits in SRAM.

Files
-----

===========================  =============================================================
File                         Contents
===========================  =============================================================
``ita_acl_pkg.sv``           key layouts, flag byte, action profile, registers as held in
                             the core clock, result record, sizes of a configuration
``ita_acl_key.sv``           key of a parse result, the eight L4 port range checkers
``ita_acl_match.sv``         match pipeline: the configuration's match structure (chunk
                             memories, AND of the chunk vectors, override of the rule under
                             update; or ``ita_acl_direct``), priority encoder, action profile
``ita_acl_direct.sv``        direct compare of a small table: rule registers, one masked
                             compare per rule, their one-cycle write
``ita_acl_prio.sv``          balanced-tree priority encoder (lowest index wins)
``ita_acl_update.sv``        ``TBL_ACL_RULE`` access, staged rule, rule memory, update and
                             clear sequences
``ita_acl.sv``               the stage: lookup condition, hit counters (``ita_stats_bank``
                             without its snapshot memory), ``TBL_ACL_COUNTER``
===========================  =============================================================

The merge into the decision is ``rtl/resolver/ita_res_acl_merge.sv``; the registers are
``rtl/control/ita_ctrl_acl_regs.sv``.

Sizes
-----

==============================  ===================  =======================
Parameter                       Edge-switch          Lab-min
==============================  ===================  =======================
Rules, IPv4 key (``R4``)        512                  16
Rules, IPv6 key (``W = R4/2``)  256                  8
Match structure                 chunk memories       direct compare
Chunk width ``CW``              8 bits               none
Chunk memories ``NS``           46 of 256 x 256      none
Rule registers                  none                 16 rows of 2 x 184 bits
Rule memory                     512 x 373            16 x 373
Hit counters                    512 x 128            16 x 128
==============================  ===================  =======================

``CFG.acl_rules`` (``ita_cfg_t``) gives ``R4``, a power of two from 4 to 512. The match
structure follows from ``R4`` at elaboration ("Structure").

Key
---

Two key modes, chosen by ``ACL_CTRL.ipv6_key`` for the whole table: the IPv4 key of 184 bits
(all ``R4`` rules) and the IPv6 key of 368 bits (``W`` rules). Both hold the same fields in the
same order from bit 0; the IPv4 key takes bits 31:0 of both addresses, the IPv6 key all 128.

=================  ======  ============  ============================================================
Field              Bits    From          Meaning
=================  ======  ============  ============================================================
``port``           4       ``src_port``  ingress port (the logical port of an injection)
``vid``            12      ``vlan[0]``   VID of the outer tag, 0 when ``presence[PRES_VLAN0]`` is
                                         clear
``ethertype``      16                    type after the VLAN tags
``src_ip``         32/128                source address
``dst_ip``         32/128                destination address
``proto``          8       ``ip_proto``  IPv4 protocol or last IPv6 next header
``tos``            8       ``ip_tos``    DSCP in 7:2, ECN in 1:0
``flags``          8                     0 outer tag, 1 IPv4, 2 IPv6, 3 TCP, 4 UDP, 5 fragmented, 6
                                         malformed, 7 MPLS
``l4_src``         16                    L4 source port
``l4_dst``         16                    L4 destination port
``tcp_flags``      8
``range``          8                     bit n: range checker n (below)
``pad``            16/8                  zero
=================  ======  ============  ============================================================

Range checker ``n`` (``ACL_RANGE[n]``, ``ACL_RANGE_SEL`` bit ``n``) sets key bit ``range[n]``
when ``lo <= port <= hi``, ``port`` the L4 destination port when the select bit is set, else
the source port; a checker with ``lo > hi`` never sets its bit. A rule that needs an L4 port
range uses a range bit instead of many prefix rules.

Matching: rule ``r`` matches when it is valid and ``((key ^ value) & mask) == 0``; the
lowest-numbered matching rule wins. A bypassed injection (``inject.injected`` and
``inject.bypass``), every packet while ``ACL_CTRL.enable`` is clear, and every packet before the
clear sweep after reset has finished are not looked up and miss.

Structure
---------

ASAP7 has no ternary memory. A table of up to ``ACL_DIRECT_MAX_RULES`` = 64 rules
(``acl_direct(CFG)`` in ``ita_acl_pkg``; Lab-min) compares the key with every rule's value and
mask held in flops ("Direct compare"); a larger table (Edge-switch) splits each rule's match by
key chunks into chunk memories ("Chunk memories"). ``ita_acl_match`` selects one of the two by a
generate at elaboration; everything around it (key, lookup condition, rule memory and table
access, profiles, result, hit counters) is the same for both.

Threshold. Up to 64 rules the chunk width is 4 bits, and a chunk memory of ``16 x W`` bits
(at most 512) is at or below the RAM wrapper's threshold of 1,024 bits for a macro, so the
chunk memories are flops: ``NS x 16 x W`` = 736 bits per rule, each memory with a 16-to-1
read select of ``W`` bits. The direct compare holds 368 bits per rule (value and mask of the
IPv4 key's 184 bits, or half an IPv6 rule) and has no read select: half the flops and a
fraction of the logic at every size up to 64 (Lab-min: 11,776 flop bits of chunk memories
against 5,888 rule-register bits). From 128 rules the chunk width is 8 bits and every chunk
memory (256 x 64 bits or more) maps to macros, while the direct compare would be 47,104 flops
or more (188,416 at Edge-switch's 512 rules) with a 368-bit compare per rule: there the chunk
memories stay. ``ita_acl_match`` checks at elaboration that a chunk-memory table has memories
above the wrapper's flop threshold (else the direct compare applies) and that a direct table
has at most 64 rules.

Direct compare
~~~~~~~~~~~~~~

``ita_acl_direct`` holds ``R4`` rows of 184-bit value and mask and a valid bit per rule. Row
``j`` compares its value and mask with key bits 183:0, except rows ``W`` to ``R4-1`` with the
IPv6 key, which take key bits 367:184. IPv4 key: row ``r`` is rule ``r``, whose match bit is its
valid bit AND its row's compare. IPv6 key: rule ``r < W`` is rows ``r`` (low half) and ``r + W``
(high half), its match bit the valid bit of ``r`` AND both rows' compares; rules ``W`` and up
do not match. The same rows serve both modes: the mode changes only the key half of rows
``W`` to ``R4-1`` and the AND, as the chunk memories' halves do.

A rule is written in one cycle, from the update's staged value and mask (``i_up_req`` with
``i_up_we``, always granted; the registers are not a memory, so a lookup and a write share the
cycle): IPv4 key, row ``r`` and valid bit ``r``; IPv6 key, rows ``r`` and ``r + W`` with the low and
high halves, valid bit ``r``, and valid bit ``r + W`` cleared (so that every rule invalid means
every valid bit clear in both modes). The valid bits are reset; value and mask are datapath
registers written only with their row's write enable. The rule memory keeps its role (table
reads; it holds the profile index and the rule as written).

Chunk memories
~~~~~~~~~~~~~~

Each rule's match is split by key chunks. The key is cut into
``NS`` chunks of ``CW`` bits; chunk memory ``s`` has ``2**CW`` entries of ``W`` bits, and bit
``c`` of entry ``v`` is set when rule column ``c`` accepts the value ``v`` in that chunk
(``((v ^ value_chunk) & mask_chunk) == 0``) and the rule is valid. A lookup reads, in every
memory, the entry its chunk value addresses; the AND of the vectors over a rule's chunks is the
rule's match bit.

* IPv4 key: memories 0 to ``NC4-1`` (``NC4 = 184 / CW``) are addressed by the key's chunks and
  hold rules 0 to ``W-1``; memories ``NC4`` to ``NS-1`` are addressed by the same chunks and hold
  rules ``W`` to ``R4-1``. Match vector: the two halves' ANDs side by side.
* IPv6 key: all ``NS`` memories are addressed by the 368-bit key's chunks and hold rules 0 to
  ``W-1``; the match vector is the AND of both halves.

The same memories serve both modes: the mode changes only the address multiplexer and the AND.
Every memory is an ``ita_ram_1p`` (Edge-switch: one ``fakeram7_256x256`` macro each; a table of
64 rules or fewer has none, "Direct compare"). The rule memory (``ita_ram_1p``, one-port) holds each rule's valid bit,
profile index and the low 184 bits of value and mask at entry ``r``; with the IPv6 key, entry
``r + W`` holds the high halves. It serves table reads and the update only, never a lookup.

Area (memory footprints of ``ita_ram_pkg``, macro outline plus halo): Edge-switch 46 chunk
macros of 3,278 um2 (150,788 um2), the rule memory and the counter register files on top; the
flops of the lookup pipeline are dominated by the read-data register of the chunk memories
(``NS x W`` = 11,776 bits). Lab-min (direct compare): 5,888 flop bits of rule registers and 16
valid bits, 16 compares of 184 bits (each an XOR, an AND and a 184-input OR reduction per row),
no chunk memory and no read select; the rule memory (5,968 bits) is on macros as before. The
figures measured by synthesis are under "Timing".

Lookup pipeline
---------------

=======  ================================================================================
Cycle    Work
=======  ================================================================================
A        The resolver accepts the parse result. Key, range checkers, chunk addresses of the
         mode; request registers of the chunk memories (every macro pin from a register).
         Direct compare: the key of the mode registered.
P1=A+1   Memory access. The rule under update (if any) is compared with its old value and
         mask from the override registers (368-bit XOR, AND, OR-reduce).
         Direct compare: every row's 184-bit masked compare with its key half (XOR, AND,
         OR-reduce), the two rows of an IPv6 rule and the valid bit ANDed: ``R4`` match bits,
         registered. A rule written in this cycle is matched by its old value.
P2=A+2   Read data registered (the memory output drives nothing but this register and the
         update's column multiplexer in front of it).
         Direct compare: the match bits pass one register.
P3=A+3   AND of ``NC4`` (``NS`` with the IPv6 key) vector bits per rule, the override bit put
         in place, priority encoder of ``R4`` bits (a balanced tree of ``log2(R4)`` levels).
         Direct compare: the priority encoder of ``R4`` bits only.
P4=A+4   Profile index of the rule (``R4 x 4`` flops), its profile (16 registers); the result
         register.
A+5      Result at the resolver's bridged merge (cycle E); the resolver commits the hit to
         the counter bank after the packet's end ("Hit counters").
=======  ================================================================================

One packet per cycle, nothing stalls; ``o_res_valid`` follows every accepted parse result by
five cycles with its tag (assertion), whether or not it was looked up. Both structures have
this latency, so the resolver's merge and every other user are unchanged.

Action profiles
---------------

Each rule names one of 16 profiles (``ACL_PROFILE[n]``): ``kind`` (0 permit, 1 deny, 2 trap,
3 permit), ``mirror``, ``queue_set`` with ``egress_queue``, ``dscp_set`` with ``dscp``. With
``dscp_set``, a permit's forward carries ``dscp`` in its decision (``edit.dscp``), the queue
manager keeps it with the packet, and the packet editor rewrites the DSCP of every copy but a
mirror copy, with the IPv4 checksum (:doc:`packet_editor`, rule 7). The
profile indirection keeps the per-rule action at 4 bits, so the action read of cycle P4 is a
2,048-bit flop table instead of a memory whose read data would arrive a cycle after the merge.
At most 16 distinct actions are in use at once.

Priority rules
--------------

Rule 11 of the action resolver: a hit changes only a decision made by rules 5 and 6 (a frame
decided by rules 1 to 4, a bypass or a drop for an invalid inject header, a disabled ingress
port, a tuser error, a malformed frame or an invalid source MAC, keeps its decision; a bypass is
never looked up):

* ``deny``: drop with ``DROP_ACL_DENY``, whatever rules 5 and 6 decided (forward, trap for any
  CPU trap reason, or another drop); no copy, no mirror.
* ``trap``: a forward or a drop of rules 5 and 6 becomes ``ACT_TRAP`` to the CPU port, queue 0,
  with ``TRAP_ACL``; a trap of rules 5 and 6 keeps its own reason.
* ``permit``: a forward (unicast, group or flood) takes ``egress_queue`` (its low
  ``log2(QPP)`` bits) with ``queue_set``, the DSCP rewrite with ``dscp_set``, and gets a mirror
  copy to ``MIRROR_CTRL.port`` with
  ``mirror`` when rule 10's mirror-port condition holds and rule 10 did not already mirror it
  (``TRAP_MIRROR`` when that port is the CPU port). A trap or a drop is unchanged.

The hit counters count every lookup that matched, whatever the decision (a frame dropped by
rules 2 to 4 is counted under the rule it matched), except the lookup of a packet cut by a port
reset ("Hit counters").

Rule updates
------------

``TBL_ACL_RULE``, index ``rule * 8 + word``; words:

======  =====================================================================================
Word    Contents
======  =====================================================================================
0       bit 0 ``valid``, bits 7:4 profile index. A write commits the rule.
1 - 3   value, key bits 127:0, 255:128, 367:256 (IPv4 key: bits 183:0 only)
4 - 6   mask, the same
======  =====================================================================================

A write of words 1 to 6 stages value or mask (the staged words persist); a write of word 0
commits the staged value and mask with its valid bit and profile to the rule and is answered
``TBL_OK`` at once; the update then runs with ``ACL_STATUS.busy`` set, and every
``TBL_ACL_RULE`` access until it ends is refused with ``TBL_ERR_BUSY``. A read of any word
returns the stored rule. A rule past the mode's rules or a word of 7 is ``TBL_ERR_RANGE``,
other operations ``TBL_ERR_OP``.

The update of rule ``r`` with chunk memories:

1. Read the old rule from the rule memory into the override registers, then set the override:
   from the next lookup on, the match stage takes rule ``r``'s match bit from the direct
   compare of the old rule and carries the old profile index.
2. Write the new rule into the rule memory.
3. For every entry ``v`` of the chunk memories: read entry ``v`` of every memory in a cycle
   without a lookup; in the data cycle the read-data register takes the entry with column ``r``
   replaced by the new rule's bit; write it back from that register in the next cycle. When a
   lookup takes that cycle, the register is overwritten and the entry is read again. One entry
   of all memories per read-modify-write.
4. End the override and write the new profile index, in one cycle.

Atomicity: a lookup reads the memories either while the override is on (it takes rule ``r``'s
old compare and old profile, whatever the half-written column holds) or after it (the whole new
column and the new profile index, which is in place before that lookup reads it three cycles
later). So a lookup sees the old rule or the new one, never a mix (assertion: every chunk write
of an update is covered by the override).

Update cost: ``2 ** CW`` read-modify-writes of three cycles each when the memories are idle
(768 cycles, 1.23 us, at Edge-switch) plus the rule-memory steps (up to six cycles). The writes
take only cycles without a lookup: at line rate of 64-byte frames (about one packet every two
core cycles at Edge-switch) they progress; with a lookup in every cycle (a backlog of minimum
frames) an update waits until the traffic leaves idle cycles.

The update of rule ``r`` with the direct compare (no old-rule read, no override):

1. Write the new rule into the rule registers in one cycle ``T`` (row ``r``, with the IPv6 key
   also row ``r + W``, and the valid bits), and request the new profile index.
2. Write the new rule into the rule memory (one entry, two with the IPv6 key), in the cycles
   after ``T``; then the update ends.

The match stage writes the profile index three cycles after the rule registers, in cycle
``T + 3``. Atomicity: a lookup compares every rule in the one cycle P1. One whose P1 is ``T`` or
earlier sees the old rule and reads the profile index at P4 (``T + 3`` or earlier), before the
new index is in place; one whose P1 is ``T + 1`` or later sees the new rule and reads the index
at ``T + 4`` or later, after it. So a lookup sees the old rule with its old profile or the new
one with its new profile, never a mix (assertion in ``ita_acl_direct``: no profile write
without the rule write three cycles before). Update cost: two cycles (three with the IPv6
key) with ``ACL_STATUS.busy`` set, whatever the traffic: the rule registers take a write in a
cycle with a lookup.

Clear sweep after reset: the rule memory is written invalid (``R4`` cycles), then every chunk
entry is cleared by the same read-modify-write; the direct compare's valid bits are reset and it
has no entry to clear. ``ACL_STATUS.ready`` is set at the end, and no packet is looked up
before. Changing ``ACL_CTRL.ipv6_key`` is defined only while every rule is
invalid (all vectors zero in both modes): after reset, or after every rule was written invalid.

Trace record
------------

The packet tracer records the ACL result of the traced frame (``o_res`` with the frame's tag):
hit, rule and the rule's profile, whether or not rule 11 applied it (observability chapter,
"Packet tracer", word 6).

Hit counters
------------

``ita_stats_bank`` with ``R4`` rows and no snapshot memory: one row per rule (frames, bytes),
one read-modify-write pipeline with forwarding, so back-to-back hits of one rule all count.
The match does not count: the action resolver commits each packet's hit (``i_hit_valid``,
``i_hit_rule``, ``i_hit_bytes``: the result's rule and the parse result's ``frame_len``) after the
packet's end has been taken from the core bus, and none for a packet cut by a port reset (it
ends with ``eop_err`` although its ``sop_err`` was 0; :doc:`action_resolver`, "Learning"), so an
aborted cut frame leaves no count. The commits come from a register of the resolver, at most one
a cycle in packet order, and pass one register here into the bank's event port, which takes one
event every cycle; the bank's read port serves ``TBL_ACL_COUNTER`` as before. A read sees a hit
once the commit has passed the bank's pipeline: a packet's count lands a few cycles after its
end on the bus.
``TBL_ACL_COUNTER`` ``READ`` of index ``r`` returns frames in ``rdata[63:0]`` and bytes in
``rdata[127:64]``; the counters are read only and count from reset. A ``READ`` of an index of
``R4`` or more is ``TBL_ERR_RANGE``; every other operation, ``WRITE`` at any index included, is
``TBL_ERR_OP`` (SLVERR; the package's ``tbl_err_status`` with ``read_only`` set).

Registers (0x1100 - 0x11FF)
---------------------------

``ACL_CTRL`` (0x1100: bit 0 ``enable``, bit 1 ``ipv6_key``), ``ACL_STATUS`` (0x1104, read only:
bit 0 ``ready``, bit 1 ``busy``), ``ACL_RANGE_SEL`` (0x1108), ``ACL_RANGE[n]`` (0x1140 + 4n,
``lo`` 15:0, ``hi`` 31:16), ``ACL_PROFILE[n]`` (0x1180 + 4n). Every field resets to 0. The
register reference has the fields (:doc:`../registers`).

The software driver's ACL calls: ``ita_acl_config`` (``ACL_CTRL``), ``ita_acl_profile_set`` and
``ita_acl_profile_get`` (one profile's fields, ``ITA_ERR_ARG`` for a profile past 15 or a
queue or DSCP past its field), ``ita_acl_wait_idle`` (``ACL_STATUS.ready`` and not ``busy``),
``ita_acl_rule_write`` (words 1 to 6, then word 0; each access retried while
``TBL_ERR_BUSY``), ``ita_acl_rule_read`` and ``ita_acl_counter_read``. The range checkers have
no call (``ACL_RANGE_SEL`` and ``ACL_RANGE[n]`` are plain register writes).

Timing
------

Every memory pin comes from a register (the request registers of cycle A, the read-data
register as write data) and every memory output is registered before the AND. The direct compare
starts P1 from the key register and the rule registers and ends in the match-bit register:
per rule an XOR, an AND and an OR reduction of 184 bits and a three-input AND, no memory. The registers
(``ACL_CTRL``, ranges, profiles) pass through one register at the stage's input, so the key-mode
multiplexers, the AND and the priority encoder start from flops. The deepest stage is P3: an AND
of 23 (IPv6 key: 46) inputs and a 512-bit priority encoder of nine levels.

``make synth UNIT=ita_acl CONFIG=edge_switch`` (the OpenROAD flow's synthesis, ASAP7 slow
corner, before placement, 625 MHz, 30 % of the period as input and output delay): worst slack
+395.9 ps, no failing endpoint, 106,243 cells, 152,325.7 um2 with the macros (the match stage
81,393 cells and 138,391.6 um2 of them, the rule table 10,339 cells, the counter bank 11,235),
on the path from the key-mode register through the mode multiplexer of the AND, the priority
encoder and the override compare of the rule index into ``p4_use_ovr_r``. Before the
configuration register the same target gave +22.5 ps (104,834 cells), on the same path from the
``i_cfg`` input with its 480 ps input delay. ``make synth UNIT=ita_acl CONFIG=lab_min``: worst
slack +507.0 ps, no failing endpoint, 94,561 cells, 14,031.3 um2 (no macro: the 92 chunk
memories of 128 bits are flops with their 16-to-1 read multiplexers, 77,773 cells of the match
stage; the rule memory of 5,968 bits is on macros), on a path from the parse-result input
through the lookup condition and the update port's grant into the clear of its captured rule
(``cap_hi_value_r``). Both runs: ``NUM_CORES=2``, 326 s (Lab-min) and 626 s (Edge-switch) of
wall-clock time on a shared machine, with the ``read_only`` refusal and without the hit
commit input. With the hit commit input (``i_hit_valid``, ``i_hit_rule``, ``i_hit_bytes``
registered into the counter bank's event port, the frame length no longer carried through the
match pipeline) and without the ``read_only`` refusal, the same targets give no failing
endpoint: Edge-switch +378.9 ps (105,439 cells, 152,289.2 um2; the
counter bank 11,459 cells), on the same path into ``p4_use_ovr_r``, and Lab-min +458.4 ps
(93,807 cells, 13,987.3 um2), from the parse-result input into the update's read-modify-write
data register. With both and the chunk memories in Lab-min, ``CONFIG=edge_switch`` gives
+378.9 ps with no failing endpoint; ``CONFIG=lab_min`` was not run on it.

With the direct compare in Lab-min (the tree of this chapter), ``make synth UNIT=ita_acl
CONFIG=lab_min`` (``NUM_CORES=2``, 303 s of wall-clock time on a shared machine): worst slack
+527.1 ps, no failing endpoint, 46,473 cells, 7,944.3 um2 with the macros (the match stage
29,571 cells and 4,639.5 um2, of them ``ita_acl_direct`` 26,476 cells: 5,947 flops, about 12,300
cells of the rule registers' write-enable selects, two cells a bit, about 5,000 of the compares
and 2,700 buffers; the rule table 9,524 cells, the counter bank 4,126, the key 1,517), on the
path from the parse-result input through the key's L4 range checkers into the key register of
the match stage (``p1_key_r``). Every path the report lists starts at the parse-result input
or ends at the table response; the direct compare's stage (P1: the key register through the
row compares into the match-bit register) is among none of them, so its slack is above
+527.1 ps. ``make synth UNIT=ita_acl CONFIG=edge_switch`` on the same tree (chunk memories,
``NUM_CORES=2``, 947 s of wall-clock time on a shared machine): worst slack +434.0 ps, no
failing endpoint, 108,850 cells, 152,497.7 um2 with the macros (the match stage 83,926 cells
and 138,519.6 um2, the rule table 10,438 cells, the counter bank 11,211), on the path from the
parse-result input through the lookup condition and the update port's grant into the clear of
the captured rule (``cap_hi_value_r``). The match stage has 2,533 cells more than in the first
run above (81,393) with the same chunk logic, moved into the generate branch; the difference
was not analysed.

Inputs from the parser. The parse result's fields that ``STAGE_L4`` writes (L4 ports, TCP
flags, the TCP and UDP presence bits, ``malformed``) leave the parser after its L4 decode, the
other fields from a register through a 2:1 select (:doc:`../integration`, "Timing between
units"). Cycle A budgets for them: its deepest logic from the parse result is the L4 port range
checkers into the key register (Lab-min, ``p1_key_r``) or the chunk-memory request registers
(Edge-switch, ``req_addr_r``), 592.9 ps in Lab-min and 578.5 ps in Edge-switch (1,120 ps less
the slack from ``i_parse.l4_dst_port`` in the two runs of ``make synth UNIT=ita_acl`` on the
direct-compare tree above, read from their netlists with OpenROAD's timer, outside the make
target); from the presence bits, flags and every other field 226 ps or less into the same
registers, and from the inject bits 690 ps into the update port's captured rule (Edge-switch,
``cap_hi_value_r``, through the lookup condition and the grant). With the parser's arrival of
its L4 fields (header parser chapter, "Timing") the sum stays within 1,440 ps.

Lab-min size
------------

With chunk memories, 77,773 of the 94,561 cells of ``ita_acl`` in Lab-min were the match stage,
whose 92 chunk memories (16 x 8 bits, 11,776 bits in all) were flops with their 16-to-1 read
selects: each is below the RAM wrapper's threshold of 1,024 bits for a macro, and 92 of the
platform's smallest one-port macro (``fakeram_64x20``) would take about 13,000 um2 of footprint
against about 9,000 um2 of flops by ``ita_ram_pkg``'s figures. The direct compare ("Structure")
replaces them: 46,473 cells and 7,944.3 um2 ("Timing"), the match stage 29,571 cells.
What remains of it is mostly the rule registers: 5,947 flops and their write-enable selects
(about 12,300 cells; the platform's flop has no enable). A clock gate per row
(``ita_clock_gate``, enabled by the row's write) would drop the selects, about 12,000 cells
(computed, not built: the design has no clock gate yet, and its synthesis, layout and
gate-level checks have none).

Known limitations
-----------------

* With chunk memories (Edge-switch), an update makes progress only in cycles without a
  lookup; the direct compare (Lab-min) has no such limit.
* One key mode for the whole table.
