Prefix-match engine
===================

The prefix-match engine (``ita_lpm``, ``rtl/lookup``) holds the IPv4 and IPv6 route tables and
answers one longest-prefix lookup per core cycle, with a fixed latency, in parallel with the
exact-match lookups. Each family is a pipelined multibit trie with one SRAM per level. A route
update is done by the engine's own update sequencer, which builds new nodes in free node memory
while lookups continue and makes a change visible with one write of an entry (a pointer swap)
or, at the root and the short table, one flip of the register that names their live bank; an
internal prefix's range is built in a spare node or in the other bank first ("Update rule").
A node that deletes leave with one prefix is merged back into its parent entry (one write
again), and its memory is reclaimed only after every lookup that could still read it has left
the pipeline.
The routes are reached through the table access (``TBL_ROUTE_V4``, ``TBL_ROUTE_V6``) and the
driver in ``sw/``. The next-hop table the lookup result points to is part of the action resolver
(:doc:`action_resolver`).

Files
-----

===============================  ===============================================================
File                             Contents
===============================  ===============================================================
``ita_lpm_pkg.sv``               level plans of both configurations, entry record, contents
                                 record of a node, lookup request and response, sequencer states,
                                 constant functions of the geometry
``ita_lpm_level.sv``             one trie level: node memory and second memory (the other bank
                                 at the root and the short table, the spare node below), their
                                 ports shared by lookup and sequencer, the level's part of the
                                 lookup (result and leaf compare), the clear sweep after reset
``ita_lpm_update.sv``            update sequencer of one family: the walk's state machine, its
                                 next state split by function (memory operation, walk
                                 position, contents changes and allocation), its submodules
``ita_lpm_update_seq.sv``        sequencer's sequence of states: the state, the state after the
                                 memory operation and after a contents update, the memory
                                 port's issue, the abort and its commit flag
``ita_lpm_update_req.sv``        sequencer's request capture and decode, the request's fields
``ita_lpm_update_mem.sv``        sequencer's memory-operation port and read-data capture
``ita_lpm_update_result.sv``     status, result data, installed-prefix count, default route,
                                 table-access response
``ita_lpm_update_range.sv``      range of a new node's or an internal prefix's entries (the
                                 latter in batches of four, read back to back and buffered; a
                                 copy pass over the whole node), a delete's replacement probe,
                                 the range entry words
``ita_lpm_update_node.sv``       pushed-down leaf and new node, the entry words the sequencer
                                 writes (new node's entries and contents record, leaf, merged
                                 prefix in the parent entry)
``ita_lpm_update_reclaim.sv``    merged nodes awaiting their drain and the entries to clear in
                                 each, drain count, release to the free lists
``ita_lpm_update_swap.sv``       commit of an internal prefix's range: the pass and the nodes or
                                 banks it reads and writes, the swap's parent-entry word, the
                                 live-bank register, the linked spare nodes, the swap's drain
``ita_lpm_alloc.sv``             node allocation of one family: never-used counts, free FIFOs
                                 and each level's free-node count
``ita_lpm_trie.sv``              one family: short table, levels, default route, sequencer
``ita_lpm.sv``                   both families, latency alignment, table-access routing
===============================  ===============================================================

Keys and prefixes
-----------------

The key of a family is ``W`` bits: the IPv4 destination address (``W = 32``), or the first 64
bits of the IPv6 destination address (``W = 64``, address bits 127:64). Key position ``p`` (from
0) is key bit ``W - 1 - p``: position 0 is the first address bit on the wire. A prefix is a pair
``(v, L)`` of a key and a length ``0 <= L <= W``; the bits of ``v`` at positions ``L`` and
beyond are ignored everywhere (the engine clears them). IPv6 prefixes longer than /64 are
refused (``TBL_ERR_RANGE``). The default route is the prefix of length 0.

A lookup of key ``k`` returns the next-hop index of the longest installed prefix that matches
``k`` (``v`` and ``k`` agree at positions ``0 .. L-1``), or a miss when none does (no default
route installed). The reference model's routing is exactly this definition, a plain search over
the installed prefixes; it needs no knowledge of the trie.

Data structure
--------------

Each family is a multibit trie of ``K`` levels. Level ``k`` consumes the key positions
``[b_k, e_k)`` (``s_k = e_k - b_k`` bits, its stride; ``b_0 = 0``, ``b_(k+1) = e_k``,
``e_(K-1) = W``, so the levels cover the whole key). A node of level ``k`` is an array of
``2^s_k`` entries, indexed by the node's chunk of the key, ``key[b_k .. e_k)``. Level 0 has one
node, the root, indexed directly by the first ``e_0`` key positions. A short table of
``2^S`` entries (``S`` = ``SHORT_BITS``), indexed by the first ``S`` key positions, is read in
the same cycle as the root.

Every prefix of length ``L >= 1`` is held in exactly one place:

* **Short prefix** (``L <= S``): in the short table, expanded (below).
* **Internal prefix** of a node at level ``k``: ``lo_k < L <= e_k`` (``lo_0 = S``,
  ``lo_k = b_k`` for ``k >= 1``), in the node its first ``b_k`` positions lead to.
  It is recorded in the node's slot (below) and expanded into the result fields of the
  ``2^(e_k - L)`` entries whose chunk starts with the prefix's positions ``[b_k, L)``.
  Each such entry holds the longest internal prefix of its node that covers it (prefix
  expansion, without leaf pushing: a node's results never copy the results of a level above).
* **Leaf**: a prefix with ``L > e_k`` that is alone below entry ``e`` of a node at level ``k``
  is held in that entry's link as a leaf: its length, its next hop and its key positions
  ``[e_k, W)`` (the tail; the positions before ``e_k`` are the path to the entry). A lookup
  that reaches a leaf compares the key with the tail at the positions ``[e_k, L)``. An entry
  holds either a child pointer or a leaf, never both.

Placement of a new prefix ``(v, L)``, from the root: at level ``k``, if ``L <= e_k`` the prefix
is internal to this node. Otherwise the entry ``e`` of ``v``'s chunk is read: a child pointer is
followed; an empty link takes the prefix as a leaf; a leaf ``Q`` of another prefix is pushed
down one level (a new node at level ``k + 1`` is built holding ``Q``, internal or as a leaf, and
``e``'s link is rewritten from leaf ``Q`` to a pointer to the new node), and the placement
continues in the new node. Since every level ``k < K - 1`` has ``e_k < W``, and a leaf below
the last level would need ``L > W``, the placement always ends; it fails only when a level has
no free node (``TBL_ERR_FULL``).

Lookup: the result starts as the default route (a register); at stage 0 the short table's entry
and then the root entry's result replace it when valid; at each level ``k`` the entry's result
replaces it when valid, a matching leaf replaces it and ends the walk, a child pointer continues
it, an empty link ends it. Every later result is longer than every earlier one (short < root
internal < ... ; a leaf at level ``k`` is longer than ``e_k``), so the last valid one is the
longest match.

Entry record (``ita_lpm_entry_t`` of ``ita_lpm_pkg``, most significant field first;
``LEN_W = 7``, ``NH_W = NEXTHOP_W = 12``, ``TAIL_W_k = W - e_k`` at level ``k``; the record's
tail field has the widest plan's 56 bits, right-aligned, of which level ``k`` stores the low
``TAIL_W_k``):

================  ==========  ================================================================
Field             Bits        Meaning
================  ==========  ================================================================
``res_valid``     1           an internal prefix of this node covers the entry
``res_len``       ``LEN_W``   its length (absolute)
``res_nh``        ``NH_W``    its next hop
``link``          2           ``LINK_EMPTY`` 0, ``LINK_CHILD`` 1, ``LINK_LEAF`` 2
``link_len``      ``LEN_W``   leaf: length
``link_ref``      ``NH_W``    leaf: next hop; child: the child node's index (low bits)
``link_tail``     56          leaf: key positions ``[e_k, W)``: tail bit ``j`` is key bit ``j``
                              (position ``W - 1 - j``); level ``k`` stores ``TAIL_W_k`` bits
================  ==========  ================================================================

Stored width of level ``k``: the 41 bits above the tail and ``TAIL_W_k``. Edge-switch: IPv4 61
bits at the root and 59 down to 41 (two fewer a level) at levels 1 to 10, IPv6 93 at the root
and 89 down to 41 (four fewer a level) at levels 1 to 13; Lab-min: IPv4 65, 61, 57, 49, 41,
IPv6 97, 89, 81, 73, 65, 57, 49, 41. The last level holds no
leaf and stores no tail. The sequencer passes the full record; a level keeps its own bits, and
the bits it does not store read back as zero.

A short-table entry is ``{res_valid, res_len, res_nh}``.

Slots and contents records
--------------------------

Lookups read only the entries. For updates each level also keeps, in memories that lookups never
read:

* **Slots**: one per possible internal prefix of each node, ``{valid, nh}``: the internal prefix
  ``(v, L)`` of a node at level ``k`` is slot ``2^(L - b_k) + v[b_k .. L)`` of the node's
  ``2^(s_k + 1)`` slots (address ``{node, slot}``). A delete finds the prefix that takes over
  the deleted one's entries here (the longest valid slot of a shorter length that covers it),
  and a search by prefix reads it. The short table has slots in the same form (``b = 0``,
  ``s = S``).
* **Contents records** (levels 1 and up, ``ita_lpm_count_t``, 44 bits): per node, the number
  of valid slots (9 bits), the XOR of their slot indices (9), the number of child links (9),
  the number of leaf links (9) and the XOR of the leaf entries' indices (8). While a node
  holds one slot or one leaf and nothing else, the XOR is that prefix's index, so the
  sequencer reads it without searching the node.

Node merge. A node of level ``k >= 1`` that holds one prefix alone (one valid slot, or one leaf,
and no child link) is merged into its parent entry: the prefix becomes the parent entry's leaf
(a leaf keeps its length, next hop and tail and gains the node's chunk, its entry index, as the
tail positions ``[b_k, e_k)``; the slot ``2^r + v`` is the prefix of length ``b_k + r`` whose
chunk starts with the ``r`` bits of ``v``), its length is above ``e_(k-1) = b_k``, so it is a
legal leaf there. The parent's record changes from a child to a leaf, which may leave the parent
with one leaf alone and merge it in turn, up to level 1. Invariant: every node below the root
holds at least two prefixes in its subtree (a node exists exactly where two or more prefixes
longer than ``e_(k-1)`` share its parent entry), so no node ever becomes empty.

Capacity after deletes. With the merge, the set of nodes after any sequence of inserts and
deletes is the set a fresh fill of the installed routes builds: an insert creates the node
below an entry when a second prefix longer than the entry's level reaches it, and a delete that
leaves one prefix below the entry merges the node back. A table after deletes therefore needs
no more nodes than a fresh fill of the routes it holds. The prefix-match testbench fills each
family to its configured count, deletes 90 % of the routes, and fills it to the count again,
and builds chains of node-hungry host-route pairs to the deepest levels' node count, deletes one
route of each pair and builds as many chains again. Without the merge the kept routes' chains
would hold every node of the deepest levels and the second round would be refused; a run with
the merge disabled stops earlier, at the assertion that no node becomes empty.

Level plans
-----------

=====================  ========  ======================================  =============================
Family, configuration  Short S   Strides ``s_0 .. s_(K-1)``              Nodes per level
=====================  ========  ======================================  =============================
IPv4 Edge-switch       8         12, then 2 at levels 1 .. 10 (K = 11)   1, then 2,048 at each level
IPv6 Edge-switch       8         12, then 4 at levels 1 .. 13 (K = 14)   1, then 512 at each level
IPv4 Lab-min           4         8, 4, 4, 8, 8 (K = 5)                   1, then 16 at each level
IPv6 Lab-min           4         8, 8, 8, 8, 8, 8, 8, 8 (K = 8)          1, then 4 at each level
=====================  ========  ======================================  =============================

The node count of every level below the root is the capacity bound of the next section for the
configuration's prefix count ``N``: ``N / 2`` (4,096 IPv4 and 1,024 IPv6 prefixes at
Edge-switch, 32 and 8 at Lab-min). Why these strides:

* **Capacity for any distribution.** The node counts are the worst case, not an estimate
  ("Capacity bound"), so the stride of a level sets only its memory: a level of ``n`` nodes
  of stride ``s`` holds ``n * 2^s`` entries. Below the root the worst case has ``N / 2`` nodes
  at every level at once (``N / 2`` pairs of host routes, each pair a chain of nodes down to
  the last level), so the memory grows with the number of key positions below the root times
  ``2^s / s`` per position: stride 2 costs 2 entries per position and node, stride 4 costs 4,
  stride 8 costs 32. IPv4 at Edge-switch takes stride 2 (its level count does not set the
  latency); IPv6 takes stride 4, which keeps it at 14 levels (stride 2 would need 27).
  Lab-min's counts are small enough for the strides of 8 (at most 4,096 entries a level).
* **Root.** The root is one node indexed by the first 12 key positions at Edge-switch (8 at
  Lab-min); at most ``2^12`` nodes can hang below it, more than the ``N / 2`` bound only for
  IPv4, whose level 1 is therefore sized by ``N / 2`` too.
* **Update time.** An internal prefix expands into at most ``2^(s_k - 1)`` entries: 2 at the
  IPv4 levels below the root, 8 at the IPv6 ones and in both Edge-switch roots for a /9, 128
  in the short table for a /1 and at the stride-8 levels of Lab-min. A push-down writes only
  the pushed prefix's entries, so the longest updates are the short table's and Lab-min's
  ranges and, at Edge-switch, the walk and push-downs through the 14 IPv6 levels
  ("Cycle budget").
* **Latency.** Two core cycles per level; the IPv6 trie's 14 levels at Edge-switch set the
  latency of both families (``LPM_LATENCY`` 31), 8 at Lab-min (19). Each IPv6 level saved by
  wider strides costs about a further megabit a level (stride 5 doubles a level's entries).

Capacity bound
--------------

What the structure guarantees. The node merge keeps the invariant that every node of level
``k >= 1`` holds at least two prefixes longer than ``b_k`` in its subtree, and the subtrees of
the nodes of one level are disjoint. With ``N`` prefixes of a family, level ``k`` therefore
never holds more than ``floor(N / 2)`` nodes, nor more than ``2^(b_k)`` (one per path), nor
more than the entries of level ``k - 1``. An insert builds only nodes that the route set after
it holds (a refused insert merges back the nodes it built), and a delete returns its merged
nodes before it answers, so an insert that leaves at most ``N`` prefixes always finds a free
node. Every level below the root is built with ``floor(N / 2)`` nodes (the two other terms are
larger at every level of the plans above): IPv4 Edge-switch 2,048, IPv6 Edge-switch 512,
Lab-min 16 and 4. Every set of at most ``N`` prefixes of a family fits, whatever their lengths
and addresses: consecutive /24s, host routes, /64s inside one /48 and spread prefixes alike.
The bound is tight: ``N / 2`` pairs of host routes that differ only in their last key position,
each pair below its own root entry, take ``N / 2`` nodes at every level (the testbench's pair
chains build exactly that and check that one more pair is refused).

Memories
--------

Every memory is an ``ita_ram_1p`` (one-port; ``LATENCY = 1``, the level registers its read data
itself), so every array over 4,096 bits is tiled onto the platform's one-port SRAM macros; a
small one stays in flops (or goes onto macros between 1,024 and 4,096 bits where their
footprint is smaller). Entries (one per node and chunk, ``n * 2^s``) and widths; the second
memories of the update rule are the root's and the short table's bank 1 and the spare node of
every level below the root (``2^s`` entries of the level's width):

=========================  ======================================  ==============  ================
Memory                     Entries x bits                          Bits            Read by
=========================  ======================================  ==============  ================
IPv4 levels, Edge-switch   4096 x 61; 8192 x 59, 57, .., 41 (two   4,345,856       lookups and
                           bits fewer a level, levels 1 .. 10)                     sequencer
IPv6 levels, Edge-switch   4096 x 93; 8192 x 89, 85, .., 41 (four  7,303,168       lookups and
                           bits fewer a level, levels 1 .. 13)                     sequencer
Short tables               256 x 20 each family, two banks         20,480          lookups and
                                                                                   sequencer
Root bank 1, Edge-switch   4096 x 61 (IPv4), 4096 x 93 (IPv6)      630,784         lookups and
                                                                                   sequencer
Spare nodes, Edge-switch   4 x 59, 57, .., 41 (IPv4 levels 1 ..    15,520          lookups and
                           10); 16 x 89, 85, .., 41 (IPv6 levels                   sequencer
                           1 .. 13)
IPv4 slots, Edge-switch    8192; 10 x 16384; x 13                  2,236,416       sequencer only
IPv6 slots, Edge-switch    8192; 13 x 16384; x 13                  2,875,392       sequencer only
Short-table slots          512 x 13 each family                    13,312          sequencer only
Records, Edge-switch       (10 x 2048 + 13 x 512) nodes x 44       1,193,984       sequencer only
**Total, Edge-switch**                                             **18.63 Mbit**
IPv4 levels, Lab-min       256 x 65, 256 x 61, 256 x 57,           415,488         lookups and
                           4096 x 49, 4096 x 41                                    sequencer
IPv6 levels, Lab-min       256 x 97, 1024 x 89, 81, .., 41         490,752         lookups and
                                                                                   sequencer
Root bank 1, Lab-min       256 x 65 (IPv4), 256 x 97 (IPv6)        41,472          lookups and
                                                                                   sequencer
Spare nodes, Lab-min       16 x 61, 16 x 57, 256 x 49, 256 x 41    141,408         lookups and
                           (IPv4); 256 x 89, 81, .., 41 (IPv6)                     sequencer
Other memories, Lab-min    short tables (two banks), slots,        454,224         as above
                           records
**Total, Lab-min**                                                 **1.54 Mbit**
=========================  ======================================  ==============  ================

The update rule's second memories cost 656,544 bits at Edge-switch (3.7 %, almost all the root's
bank 1) and 183,520 bits at Lab-min (13.5 %, mostly the spare nodes of the stride-8 levels). The
rest is the cost of the worst-case guarantee with fixed ``2^s``-entry nodes: 17.98 Mbit at
Edge-switch against 4.74 Mbit for the previous plan sized from a uniform model (which refused
clustered sets at a quarter of the configured counts), about twice the packet buffer (8.4 Mbit).
In the worst case most entries are empty (a node of a host-route chain uses one of its entries),
so a compressed node format (tree bitmap: a child bitmap and an internal bitmap with base
pointers, children stored together) would need far fewer bits for the same guarantee if its
variable-size child and result arrays were allocated with a stated fragmentation bound; that
allocator is not built. About a third of the total is the update-only slot and record memory.

Lookups use the read side of a level's memory in every cycle a lookup is at that level; the
sequencer takes the cycles in which no lookup is at the level (line rate at Edge-switch leaves
at least half of the cycles free, "Throughput budget" of :doc:`../architecture`). Each memory
has its own port: one that no lookup can read at the time (the root's and the short table's
bank that is not live, a spare node that no pointer leads to) takes the sequencer's access in
every cycle.

Lookup pipeline
---------------

``valid only``, one lookup per cycle, fixed latency ``LPM_LATENCY = 2 * K_MAX + 3`` core cycles
(``K_MAX``: the deeper family's level count; 31 at Edge-switch, 19 at Lab-min), from the request
(``i_lkp_valid``, ``i_lkp`` = ``{ipv6, key}``, driven from the action resolver's registers) to
the response (``o_rsp_valid``, ``o_rsp`` = ``{hit, nexthop}``, from registers). Both tries see
every request; only the family of ``i_lkp.ipv6`` is valid; the shallower trie's response is
delayed to the common latency. The request cycle is cycle 0:

========  =================================================================================
Cycle     Work (level ``k`` from 0 to ``K - 1``)
========  =================================================================================
0         Root and short-table addresses (the live-bank register and the key positions) into
          the address registers of the live bank, multiplexed with the sequencer's request
2k + 1    Level ``k`` address register at the memory (address, enable and write data all
          from registers)
2k + 2    Level ``k`` read data (macro output through the macro-row multiplexer and the 2-to-1
          multiplexer of the level's two memories, selected by a register) into the entry
          register; at the same edge the child index field of the read data with the spare
          bit above it, joined with the registered key chunk of level ``k + 1`` and multiplexed
          with the sequencer's request (a 2-to-1 multiplexer), into the level-``k + 1``
          address registers; the spare bit also sets which of the two memories is enabled
2k + 3    Level ``k`` evaluation from the entry register: result replace, leaf tail compare
          (XOR and mask of at most 56 bits, the mask decoded from the 7-bit length), link
          decode; into the carried best-result and walk-alive registers
2K + 2    The family's last stage register (a shallower family carries its result through
          plain stages to this cycle)
2K + 3    Response register of ``ita_lpm``: the valid family's last stage
========  =================================================================================

Every macro pin is driven by a register and every macro output goes into a register through at
most the macro-row multiplexer and two 2-to-1 multiplexers (and the enable's AND-OR). The
next-level address is taken for every lookup whatever the link type (the node counts are powers
of two, so any index is a legal address, and the spare bit names the spare node); a walk that
has ended may so read a level's spare node while the sequencer writes it, and the walk-alive
bit, evaluated one cycle later, discards what a lookup reads past the end of its walk. A lookup
reads level ``k`` only while its walk is still alive in the stage register of cycle ``2k``
(after level ``k - 2``'s step): a walk that ended there leaves the ports of the later levels to
the sequencer. Level ``k - 1``'s own step comes one cycle after level ``k``'s address register
is loaded, so a walk that ends at level ``k - 1`` still takes level ``k``'s port.

Update sequencer
----------------

One update at a time per family (updates are control-plane operations; the table access has one
access outstanding). The sequencer reaches the memories through one operation port: a read or
write of a level's entry memory or its second memory (granted in a cycle in which no lookup is
at that level, or in any cycle when no lookup can read that memory: "Memories"), of a level's
slot or count memory, or of the short table. The root's and the short table's entries are read
in the live bank; a write of the live bank writes the same word into both banks in that cycle. A
read's data returns three cycles after its grant. Every sequencer access leaves a register. The
next operation may be issued at the grant edge of the one before, so that runs of operations
take one granted cycle each: a new node's entries, the clear of a merged node, and the reads of
a batch of range entries (reads return in order; at most four are outstanding). The exception is
an entry access of the root or the short table: their lookup valid is the engine's request input
(``i_lkp_valid`` with the family bit), so their entry grant reaches only their own port
registers and the operation register's valid, and the next operation is issued in the cycle
after such a grant. With a lookup in every other cycle this costs nothing (the next grant of
that port comes two cycles later anyway); on an idle engine a run of root or short-table
accesses takes two cycles each. An access of the bank that is not live is granted whatever the
lookup input, so its runs take one cycle each.

``INSERT (v, L, nh)``:

1. ``L > W`` or ``nh >= next_hops``: ``TBL_ERR_RANGE`` at once. ``L = 0``: the default-route
   register takes ``nh``.
2. Walk from the root as in "Placement". At a leaf of another prefix ``Q``: allocate a node of
   level ``k + 1`` (none free: ``TBL_ERR_FULL``), write the entries that hold ``Q`` (its leaf
   entry, or the ``2^(e - L_Q)`` entries of its internal expansion; the node's other entries
   are empty, see "Node clearing"), one per granted cycle, write ``Q``'s slot if it is internal
   to the new node, write the new node's record (one slot or one leaf), and then write entry ``e``
   with the pointer to the new node, keeping ``e``'s result fields; the record of ``e``'s node
   (level ``k >= 1``) changes from a leaf to a child. The new node becomes visible with that one
   write; a lookup before it reads leaf ``Q`` in ``e``, a lookup after it reads ``Q`` in the new
   node. An insert that finds no free node after pushing leaves down answers ``TBL_ERR_FULL``
   and merges the nodes it built back, from the node it stopped in upward, so the table is as
   before the insert.
3. Internal prefix of a node: write the slot ``{1, nh}`` (the node's record gains the slot if it
   was empty); then the ``2^(e_k - L)`` entries of the range, each entry whose result is empty
   or has ``res_len <= L`` taking ``{1, L, nh}``, committed as "Update rule" says (in place for
   a range of one entry, else through the spare node or the other bank). A pass over entries
   goes in batches of four: the batch's reads back to back, the wait for the last one's data,
   and the batch's writes.
4. Empty link: write the leaf into the entry (keeping its result fields); the node's record
   gains the leaf. A leaf of the same prefix: rewrite its next hop.

``DELETE (v, L)``:

1. ``L > W``: ``TBL_ERR_RANGE``. ``L = 0``: clear the default route (``TBL_ERR_MISS`` when none).
2. Internal prefix: read its slot (empty: ``TBL_ERR_MISS``); clear it; read the slots of lengths
   ``L - 1`` down to ``lo_k + 1`` that cover it, and take the first valid one as the
   replacement (none: an empty result); each entry of the range whose ``res_len == L`` takes the
   replacement result, committed as for an insert. The node's record loses the slot. A node
   of level ``k >= 1`` that the delete leaves with one prefix alone is merged instead (step 4),
   its range left as it is.
3. Leaf of the same prefix: write the entry's link empty; the node's record loses the leaf.
   Anything else: ``TBL_ERR_MISS``.
4. Merge ("Node merge"): a node of level ``k >= 1`` left with one slot or one leaf alone: read
   that slot or leaf entry (its index is the record's XOR), write the parent entry with it as
   a leaf (the parent's result fields kept), clear a merged slot in the node, and change the
   parent's record from a child to a leaf; repeat for the parent. Before that write a lookup
   reads the prefix in the node (whose other entries carry no result, as the node has no other
   slot), after it in the parent entry: the same route set. ``LPM_LATENCY + 2`` cycles after
   the grant of the last parent entry's write (the sequencer waits), every lookup that read a
   pointer to a merged node before the merge has left the pipeline; the sequencer then writes
   empty every entry that still holds a merged node's prefix (its leaf entry, or the slot's
   range of ``2^(e_k - L)`` entries; all ``2^s`` entries of the node whose deleted internal
   prefix's range was left as it was), one per granted cycle, and only then returns the nodes
   to their levels' free lists.

``SEARCH (v, L)``: the exact prefix: the default-route register, the slot of an internal prefix,
or a leaf of the same prefix; ``TBL_OK`` with its next hop, or ``TBL_ERR_MISS``.

Update rule
~~~~~~~~~~~

A lookup sees the route set before or after the whole update, never a mix: every update
changes what lookups can read with exactly one step (the commit: one entry write, or the flip
of the live-bank register), and every other write of the update goes where no lookup can read
at that time (a free node, the spare node while no pointer leads to it, the bank that is not
live, a node no pointer leads to after the drain) or moves a route without changing the set (a
pushed-down leaf, a merge). Lookups issued before the commit (counted at the level it writes,
or at the request for the flip) see the set before, lookups issued after it the set after; for
the lookup that reads the entry in the cycle of its write, which of the two is not specified.
Each sequencer write is one entry in one granted memory cycle (at the root and the short table
the live bank's write goes into both banks in that cycle).

* **One-entry changes** commit with that write: a leaf placed, removed or given a new next
  hop; an internal prefix whose range is one entry (``L = e_k``, or ``L = S`` in the short
  table); a push-down (the new node is built in a free node, then the parent entry's pointer
  is written); a merge (the parent entry's leaf); and a delete of an internal prefix that
  leaves its node ``X`` (level ``k >= 1``) with one prefix alone: ``X`` is merged (one write
  of its parent entry, which from then on holds the other prefix as a leaf) and the deleted
  prefix's range in ``X`` is not rewritten; the clear after the drain empties all ``2^s``
  entries of ``X``.
* **Internal prefix at a level** ``k >= 1`` with a range of two or more entries (insert,
  delete, next-hop change), in node ``X`` below parent entry ``E``: (1) the slot and the
  contents record are written (memories lookups never read); (2) the level's spare node
  ``X'`` (below) receives all ``2^s`` entries of ``X``, read in batches of four, the range's
  entries with the change applied; (3) commit: ``E`` is rewritten with the pointer to ``X'``
  (its result fields kept); (4) drain, ``LPM_LATENCY + 2`` cycles; (5) ``X``, which no lookup
  reads any more, gets the change in place (the range's read-modify-write); (6) ``E`` is
  rewritten with the pointer to ``X`` (both nodes now hold the same entries: no change of the
  set); (7) drain again, and the spare is free for the next update. ``X`` keeps its index, so
  its slots, its record and the walk's parent bookkeeping stay where they are.
* **Spare node**: every level below the root has one node beyond its pool, index
  ``2^NODE_LOG2`` (the pointer's bit above the node index), in a memory of its own with its
  own port (``2^s`` entries), never handed out by the allocator, used only as an update's copy;
  one update at a time per family, so one spare suffices. From the issue of step 3's write to
  the end of step 7 the spare is linked: lookups may read it, and the sequencer's accesses to
  it wait for a cycle without a lookup at the level, as at the level's node memory; otherwise
  no pointer leads to it and its port takes the copy's writes in every cycle (a walk that has
  already ended may read it then and discards what it reads). Every copy writes all of its
  entries, so it needs no clear (the sweep after reset writes it too). The node-pool bound of
  "Capacity bound" is untouched: an update never needs a free node of the pool for its copy,
  whatever the route set. The cost is ``2^s`` entries a level (4 and 16 at the IPv4 and IPv6
  levels of Edge-switch, 16 and 256 at Lab-min's).
* **Root and short table** (no parent entry): each is stored in two memories (banks 0 and 1,
  each with its own port), and one register per family (the live bank, 0 after reset), read
  by every lookup at its request, names the live bank of both. Outside a range update the two
  banks are equal. A range of two or more entries gets the change in the other bank (a
  read-modify-write of the range there: it equals the live one), the register flips (the
  commit), and after the drain the same change goes into the first bank (the range's
  read-modify-write in it, now the bank no lookup reads): the banks are equal again. Every
  other write of the root or the short table is a write of the live bank and goes into both
  banks in one cycle (the live bank's write is the commit; the other bank, which no lookup
  reads, has its own port). The bank that is not live takes the sequencer's accesses in every
  cycle, so no access of a root or short-table range waits for a lookup. Flipping for a root
  range also flips the short table's live bank, and the other way round. The cost is one more
  root and short table per family: 0.64 Mbit at Edge-switch, 42 kbit at Lab-min.

Worst-case cycles of the rule, with a lookup in every other cycle (costs of "Cycle budget": a
copy that reads the node's memory and writes the spare about 15 cycles a batch of four, a
read-modify-write in place about 20 a batch, one in a bank no lookup reads about 12; a drain
``D = LPM_LATENCY + 2``, 33 at Edge-switch and 21 at Lab-min): an internal prefix at level
``k >= 1`` takes about ``7(k + 1) + 20 + 15E/4 + 5R + 2D`` (``E = 2^s``: the walk, slot and
record, copy, in-place range, two drains), at the root or in the short table ``7 + 20 + 6R +
D`` (the walk, slot, a pass in each bank, one drain). The worst of each:

==========================  ===============================  ============  ==================
Family, configuration       deepest level below the root     root          short table /1
                                                             (``R = 8``)   (``R = 2^(S-1)``)
==========================  ===============================  ============  ==================
IPv4 Edge-switch            ``E = 4``, ``R = 2``: 188        108           828
IPv6 Edge-switch            ``E = 16``, ``R = 8``: 284       108           828
IPv4 Lab-min                ``E = 256``, ``R = 128``: 1,697  96            96 (``R = 8``)
IPv6 Lab-min                ``E = 256``, ``R = 128``: 1,718  96            96 (``R = 8``)
==========================  ===============================  ============  ==================

Add the walk's push-downs for an INSERT and the merges and clear for a DELETE ("Cycle budget").
Every case is within the control unit's 4,096-cycle timeout; Lab-min's stride-8 levels (a copy
of 256 entries) exceed the 1,024-cycle target of ``lpm_update_max_cycles``, which is measured
at Edge-switch.

Node allocation: per level, a counter of never-used nodes and a FIFO of freed ones; a node is
taken from the FIFO when it holds one, else from the counter. Level 0 is never allocated. The
status READ of "Table access" returns a level's free nodes (the counter's remainder plus the
FIFO's count); with no route installed it equals the level's node count of "Level plans",
which is how a test sees that every merged node came back.

Node clearing: a free node is empty, entries and slots. The sweep after reset empties every
node. A node is freed only by a merge, when it holds one prefix and no child link: its only
non-empty entries are that prefix's leaf entry or its slot's range (a delete rewrites a removed
prefix's entries at once), the merge clears the slot, and the sequencer clears those entries
after the drain and before the release. An allocated node therefore needs only its record and
the entries of the prefix pushed into it.

Clear sweep after reset: every level's entry, slot and record memory and the short table write
empty words to every address, one per cycle, all memories in parallel; the longest are the slot
memories of the levels below the root at Edge-switch, 16,384 cycles (8,192 at Lab-min;
``LPM_INIT_CYCLES`` is the largest memory depth of the configuration). The strides of the plans
keep every slot memory at or below that depth: a stride-4 level of 2,048 IPv4 nodes would need
65,536 cycles. Lookups during the sweep miss: a lookup accepted before the family
is ready (``o_ready``, the registered AND of every level's sweep-done) starts with its walk ended
and no result, so no level's step acts on an entry for it. While a level sweeps, its memory port
writes and a lookup's read is not performed, so its entry register still holds a word read
before the reset (or a random one); masking the hit only at the response would let a lookup
accepted in the sweep's last ``LPM_LATENCY`` cycles return such a word's route after ``o_ready``
rises. A table request during the sweep is answered after it. ``L3_STATUS`` (:doc:`../registers`) shows when each family is ready;
software waits for it after a reset before its first route access (the driver's
``ita_route_init`` does), since an access held longer than the control unit's timeout ends with
SLVERR.

Table access
------------

``TBL_ROUTE_V4`` and ``TBL_ROUTE_V6`` (``wdata``/``rdata`` bit positions; the key of
"Keys and prefixes"):

==============  ====================================================================
Bits            Field
==============  ====================================================================
``[63:0]``      key: IPv4 address in ``[31:0]``; IPv6 address bits 127:64 in ``[63:0]``
``[70:64]``     prefix length
``[91:80]``     next-hop index (``INSERT``; returned by ``SEARCH``)
==============  ====================================================================

=========  ===================================================  ======================================
Operation  Result                                               Status
=========  ===================================================  ======================================
INSERT     route added, or its next hop replaced                ``OK``, ``ERR_FULL``, ``ERR_RANGE``
DELETE     route removed                                        ``OK``, ``ERR_MISS``, ``ERR_RANGE``
SEARCH     ``rdata`` as the request with the next hop           ``OK``, ``ERR_MISS``, ``ERR_RANGE``
READ       ``rdata``: the raw entry (``index[23:20]`` level,    ``OK``, ``ERR_RANGE``
           15 the short table; ``index[19:0]`` address; the
           root and the short table in the live bank, a
           spare node not readable); with
           ``index[23:20]`` 14, ``rdata[11:0]``: the free
           nodes of level ``index[19:0]`` (never handed out
           or returned by a merge; 0 for the root,
           ``ERR_RANGE`` past the family's levels)
WRITE      none                                                 ``ERR_OP``
=========  ===================================================  ======================================

``TBL_RESULT_INDEX`` (the response's ``index``) of ``INSERT``, ``DELETE`` and ``SEARCH`` is the
number of prefixes of the family installed after the operation (the default route counted),
so a capacity test reads the count at its first ``TBL_ERR_FULL``. ``TBL_ERR_RANGE`` and
``TBL_ERR_OP`` are answered four cycles after the request, without a walk; every response echoes
``i_tbl_req.tag``. An ``ERR_FULL`` insert leaves the route set unchanged (a leaf it pushed down is
the same route).

Abort (``TBL_OP_ABORT``, sent by the control unit the cycle after an access to ``TBL_ROUTE_V4``
or ``TBL_ROUTE_V6`` timed out, with that access's tag; :doc:`control_unit`, "Table access"):

* No access in progress (the sequencer idle or answering, or an access still held during the
  clear sweep after reset, which is dropped): the abort is answered the cycle after it.
* A walk still reading its way down (its next entry or slot not yet read): a read held for a
  grant is withdrawn, a granted one is awaited (its data is discarded), and the abort is
  answered; nothing was written, no node taken, no count changed. This is where an access
  waits when lookups hold a level's port in every cycle.
* An access that has read its target (the entry or slot it acts on, a ``READ``'s word) runs
  to its end: its writes are what keep the route set whole, a node it took or a merged node
  waiting for its drain must be linked or released, and a range it started must leave the
  spare node unlinked or the two banks equal again. Its accesses of a level's node memory, and
  of the live bank of the root and the short table, still wait for a cycle without a lookup
  there (the passes of a root or short-table range, in the bank no lookup reads, never wait).
  Its response is the abort's answer.

The answer is ``TBL_OK`` with the abort's tag, zero index and zero data; the engine is then
ready for the next access. An access dropped by an abort has not changed the route set.

Cycle budget
------------

Lookup: ``LPM_LATENCY`` = 31 core cycles at Edge-switch (19 at Lab-min), plus three cycles of the
next-hop read in the resolver. Bridged frames do not wait for it unless a routed frame is ahead
of them (:doc:`action_resolver`, "Pipeline").

Update, with a lookup in every other cycle (each entry-memory access granted within two cycles;
the slot and record memories at once). Costs of one step: an entry read to its data about 7
cycles, a record read-modify-write about 8, an entry write 2; ``R = 2^(s - 1)`` is the largest
range of a level (2 at the IPv4 levels below the root of Edge-switch, 8 at the IPv6 ones and
in both Edge-switch roots, 128 at a stride-8 level of Lab-min and in the short table for a /1).

* INSERT: the walk, ``7K``; each push-down about ``12`` plus the pushed prefix's entries (1, or
  up to ``R`` writes at the last one, ``2R``); an internal prefix's range of ``R`` entries as
  the update rule commits it: at a level ``k >= 1`` with nodes of ``E = 2^s`` entries the copy
  (``15E/4``: its reads wait for the lookups, its writes into the spare node do not), the
  range in place (``5R``) and two drains (``2D``, ``D = LPM_LATENCY + 2``); at the root and in
  the short table a pass in each bank (``3R`` each: no access waits for a lookup) and one
  drain. Worst case: a new prefix that pushes a lone prefix of relative length 1 down to the
  deepest level and is itself of relative length 1 there: ``7K + 12(K - 1) + 2R + 15E/4 + 5R +
  2D``; or a /1 in the short table, ``R = 2^(S - 1)``: ``6R + D`` and the decode.
* DELETE: the walk ``7K``, the replacement probe (at most ``s - 1`` slot reads, about 5 each),
  then either the range as for an insert, or, when the node is left with one prefix, a merge
  per level (about 15 each), the drain (``D``) and the clear of the merged nodes (all ``E``
  entries of the deleted prefix's node and one entry per other level, ``2(E + K)``); or a /1
  of the short table: the probe and ``6R + D``.
* An insert refused after push-downs merges them back (about 15 cycles a level, the drain and
  the clear).

==========================  =====  =====  =====  ===================  ===================
Family, configuration       K      R      E      INSERT (push-downs,  DELETE (range or
                                                 short-table /1)      merges, short /1)
==========================  =====  =====  =====  ===================  ===================
IPv4 Edge-switch            11     2      4      292, 830             295, 865
IPv6 Edge-switch            14     8      16     436, 830             401, 865
IPv4 Lab-min                5      128    256    1,981, 100           1,712, 115
IPv6 Lab-min                8      128    256    2,038, 100           1,733, 115
==========================  =====  =====  =====  ===================  ===================

These are estimates from the step costs, each rounded up (``R`` is the largest range of a level
below the root; the short table's /1 has ``R = 128`` at Edge-switch, 8 at Lab-min); the
testbench's directed cases build exactly these worst cases at every level, and its longest
measured INSERT or DELETE is in "Figures". At Edge-switch the short table's /1 is the longest
update, about a fifth of the control unit's 4,096-cycle timeout. Under a lookup in every cycle a
sequencer access to the entry memory of a busy level waits, so an update can still time out
(SLVERR) while the switch accepts one packet per cycle; line rate leaves free cycles.

Figures
-------

Measured by the prefix-match testbench with ``PERF=1`` at Edge-switch (``make perf``, its
``ita_lpm_tb`` part: each set inserted up to twice the configured count with a lookup in every
other cycle and emptied by deletes after its first ``TBL_ERR_FULL``; seeds 1 to 4, ``make perf``
reports the worst seed). The runs below are single runs of that build and its four seeds, on
the engine that rewrote an internal prefix's range in place (before the update rule was built),
built and run by hand with the commands of ``run_perf.sh`` (its aggregation and the rest of
``make perf`` were not run); the ``PERF`` build was not run on the engine with the update rule
(its update time below comes from the suite's runs):

==================================================  ================  ========  ===========
Figure                                              Seeds 1 to 4      Target    Verdict
==================================================  ================  ========  ===========
``lpm_lookup_accept_per_cycle``                     1.000             1.0       PASS
``lpm_v4_prefixes_at_first_insert_failure``         6,902 to 7,080    4,096     PASS
``lpm_v6_prefixes_at_first_insert_failure``         2,048 (none       1,024     PASS
                                                    refused)
``lpm_v4_sequential_24_at_first_insert_failure``    7,918 to 7,958    4,096     PASS
``lpm_v4_host_routes_at_first_insert_failure``      7,921 to 7,944    4,096     PASS
``lpm_v6_clustered_64_at_first_insert_failure``     2,048 (none       1,024     PASS
                                                    refused)
``lpm_update_max_cycles``                           657               1,024     PASS
==================================================  ================  ========  ===========

The realistic mix has addresses uniform over 1.0.0.0 to 223.255.255.255 and 2000::/3; the
clustered sets are consecutive /24s from 10.0.0.0, /32 host routes four per /24 (one in each
quarter) in consecutive /24s from 10.1.0.0, and random /64s inside one random /48. Every set
fits past its configured count because the bound is a worst case: these sets need fewer nodes
than ``N / 2`` pairs of host routes (the IPv6 sets stop at twice the configured count, the
most the test asks, without a refusal). The previous plan, sized from a uniform model, measured
(same testbench, seeds 1 to 4): IPv4 realistic 4,785 to 4,907, IPv6 realistic 1,467 to 1,630,
consecutive /24s 989 to 997, host routes 62 to 65, /64s in one /48 64 to 91, longest update 842
to 852 cycles.

Update time with the update rule (``dv/run_tests.sh``, the three ``ita_lpm_tb`` lines of
``dv/tests.list``): at Edge-switch (``ita_lpm_tb.edge``, ``+short``, seed 2) the longest INSERT
or DELETE is the directed delete of the /1 in the short table, 887 cycles (the two bank passes
of 128 entries; 865 estimated in "Cycle budget"), within the 1,024-cycle target of
``lpm_update_max_cycles``. At Lab-min
(``ita_lpm_tb`` behavioural and macro builds, seeds 1 to 3, and ``ita_lpm_tb.init``): every
set of the configured counts fits, every access within the timeout, 0 updates seen mixed, the
longest INSERT or DELETE 1,714 to 1,742 cycles (the directed insert of an IPv6 /57 that pushes
the other /57 down to level 7 and then changes a 128-entry range of its 256-entry node through
the spare node; 2,038 estimated).

Synthesis
~~~~~~~~~

The sequencer's sequence of states in its own module, ``ita_lpm_update_seq``, is the same
logic with the same registers: a Yosys ``equiv_make``/``equiv_simple``/``equiv_induct`` run on
the flattened ``ita_lpm_update`` of the tree before and after proved all 8,680 compared nets
equal at Lab-min (IPv4) and all 22,642 at Edge-switch (IPv6), and left three bits of the next
state unproven on a fault planted in a copy (``ST_FLIP`` followed by ``ST_RESP``). ``make synth
UNIT=ita_lpm`` was not run after the split;
the figures below are from the tree before it.

With the update rule (``make synth UNIT=ita_lpm``, one run each; OpenROAD flow synthesis for
ASAP7, slow corner, before placement): ``CONFIG=edge_switch`` 261,287 cells, 1,025,930 um2 with
the macros (2,343 macros: 80 ``fakeram7_2048x39``, 650 ``fakeram_256x64``, 1,540
``fakeram_512x8``, 16 ``fakeram_64x20``, 14 ``fakeram_32x46``, 43 register files), the 1.6 ns
clock met with a worst slack of +236.3 ps, above the design margin of 160 ps: the pushed-down
leaf's level register (``u_node``) through the leaf and fill words into the IPv6 sequencer's
memory-operation register. ``CONFIG=lab_min`` 132,499 cells, 97,845 um2 with the macros (244
macros: 45 ``fakeram7_256x32``, 20 ``fakeram7_256x34``, 51 ``fakeram_256x64``, 128
``fakeram_512x8``), worst slack +309.7 ps (the same path, into the IPv4 sequencer's
memory-operation register). The update rule's second memories take 44 of the Edge-switch macros
(the IPv4 root's bank 1 on 16 ``fakeram_256x64``, the IPv6 root's on 6 ``fakeram7_2048x39``,
the short tables' on 8 ``fakeram_64x20``, the spare nodes of IPv6 levels 1 to 7 on 14
``fakeram_32x46``; the other spare nodes are 6,896 bits of flops) and 21 of Lab-min's (9
``fakeram7_256x32``, 7 ``fakeram7_256x34``, 5 ``fakeram_256x64``; 2,528 bits of flops). A copy
pass's in-range test of each entry is decided as its read returns and kept beside the word, off
the path of the write's word.

Level plans sized from the worst-case bound, before the cut: ``make synth UNIT=ita_lpm
CONFIG=edge_switch`` (one run): 201,664 cells, 985,652 um2 with the macros (2,299 macros: 74 ``fakeram7_2048x39``,
634 ``fakeram_256x64``, 1,540 ``fakeram_512x8``, 8 ``fakeram_64x20``, 43 register files), the
1.6 ns clock met with a worst slack of +130.1 ps, below the design margin of 160 ps: the same
path as before, the family bit of the request (``i_lkp``, with the unit SDC's external delay of
480 ps) through the level-0 grant and the memory port's "next operation at the grant" select
into the IPv6 sequencer's memory-operation register. The area is 3.8 times the previous plans'
(the memory, 25 levels instead of 14); the 1,540 small macros hold the 13-bit slot memories.
``CONFIG=lab_min`` with the new plans was not run.

Previous plans (Edge-switch 5 IPv4 and 9 IPv6 levels, 4.74 Mbit): ``make synth UNIT=ita_lpm CONFIG=edge_switch`` (OpenROAD flow synthesis for ASAP7, slow corner,
before placement): 111,880 cells, 261,669 um2 with the macros (578 macros: 25
``fakeram7_2048x39``, 6 ``fakeram7_256x32``, 1 ``fakeram7_128x64``, 131 ``fakeram_256x64``, 400
``fakeram_512x8``, 8 ``fakeram_64x20``, 2 ``fakeram_64x22``, 1 ``fakeram_32x46``, 4 register
files), the 1.6 ns clock met with a worst slack of +165.5 ps: the family bit of the request
(``i_lkp``, an input with the unit SDC's external delay of 480 ps; a register of the action
resolver in the switch) through the level-0 grant and the memory port's "next operation at
the grant" select into the IPv6 sequencer's memory-operation register. Before this release's
sequencer changes: 105,355 cells, +314.5 ps (the walk's level register through the
merged-leaf word into the same register). The 400 small
macros hold the 13-bit slot memories; packing two or three slots per word onto wider macros
would cut the macro count, not done. ``make synth UNIT=ita_lpm CONFIG=lab_min``: 85,746 cells,
39,591 um2 with the macros (95 macros), the clock met with a worst slack of +194.8 ps (the same
path, into the IPv4 sequencer's memory-operation register; before this release's sequencer
changes 79,028 cells, +373.5 ps). Before the earlier release's node merge and narrower deep levels: 86,790 cells, +515 ps
(Edge-switch), 61,045 cells, +660 ps (Lab-min).

Assertions
----------

A sequencer access granted only at a level without a lookup; an operation issued only while the
port can take it, read data only for an outstanding read and at most four outstanding; a range
batch's writes only after all its reads returned, and no batch index past the batch; the level-0 request and the
response one ``LPM_LATENCY`` apart; one family valid per request; node indices below the level's
node count; a leaf never at the last level; a lookup's walk starts only after the clear sweep;
no number of a node's record below zero; a node below the root never empty; a merge moves the
leaf or the valid slot its record names, of a length above the parent level; only a leaf pushed
down; a range index never past its range's last; a delete's replacement shorter than the deleted
prefix; an unknown operation answered ``TBL_ERR_OP``; a freed node not handed out before its
wait has passed; one table response per request; an operation held unchanged until its grant
or a withdraw, a withdraw never with an issue, a grant that lets the next operation follow only
with a grant; an aborted walk has written nothing; no request while an abort waits for its
answer; the sequencer's response and an abort answered without it never in one cycle; a
sequencer access of an entry memory never granted over a lookup of that memory; exactly one
bank of the root and the short table live, lookups reading it, and a write into the other bank
alone never in a cycle with a lookup of it; a walk still alive at a level never having read its
spare node while it was not linked; a swap only of a parent entry that points to the range's
node, below the root; a flip only in a bank pass; at most one spare node linked; a pass other
than a copy only inside the prefix's range. Every property is disabled while the reset is
asserted (the sequencer's range and node modules take the reset for their assertions alone): at
the first clock edge, before the reset has set them, the registers hold random initial values,
which no property may judge.
