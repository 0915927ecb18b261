Flow hash, ECMP and link aggregation
====================================

Equal-cost multipath (ECMP) spreads routed frames over the members of a next-hop group, and
link aggregation (LAG) spreads frames over the member ports of a port group. Both choose the
member by a per-frame flow hash through a per-group bucket table (resilient hashing), so that
every frame of one flow takes one path and a change of membership moves only the flows of the
member that changed. The logic sits in the action resolver (:doc:`action_resolver`); this
chapter holds its rules, entry layouts and registers.

Files
-----

============================  ============================================================
File                          Contents
============================  ============================================================
``ita_lb_pkg.sv``             sizes, hash key layout, the CRC matrix functions, bucket and
                              member entry records
``ita_flow_hash.sv``          the flow hash: key register, CRC register, delay to the merge
``ita_lb_select.sv``          one group table and its bucket table: reads, member choice
                              with failover, table access (used for ECMP; link aggregation
                              is not built)
============================  ============================================================

Sizes
-----

===============================  ===========  =======  ==============================
Quantity                         Edge-switch  Lab-min  Name
===============================  ===========  =======  ==============================
ECMP groups                      512          4        ``CFG.ecmp_groups``
ECMP members per group           16           4        ``CFG.ecmp_members``
ECMP buckets per group           64           16       ``4 * CFG.ecmp_members``
LAG groups                       8            2        ``CFG.lag_groups``
LAG member ports per group       8            4        ``CFG.lag_members``
LAG buckets per group            32           16       ``4 * CFG.lag_members``
===============================  ===========  =======  ==============================

Four buckets per member let software give every member of a full group the same share and
move a failed member's buckets to the others in a balanced way.

Flow hash
---------

One 32-bit hash per accepted parse result, ``ita_flow_hash``, computed from the parse result
and the hash registers sampled in the accept cycle (cycle A of :doc:`action_resolver`).

Key: 40 bytes, byte 0 first. Multi-byte fields are in network order (most significant byte
first). A frame is an IP frame when ``presence[PRES_IPV4]`` or ``presence[PRES_IPV6]`` is set.

======  ===========================  ==========================================  =====
Bytes   IP frame                     other frame                                 Mask
======  ===========================  ==========================================  =====
0-15    ``src_ip`` (128-bit field;   bytes 0-9 zero, 10-15 ``smac``              bit 0
        IPv4 in bytes 12-15)
16-31   ``dst_ip``                   bytes 16-25 zero, 26-31 ``dmac``            bit 1
32      ``ip_proto``                 zero                                        bit 2
33-34   ``l4_src_port`` (*)          ``ethertype``                               bit 3
                                                                                 (IP),
                                                                                 bit 7
35-36   ``l4_dst_port`` (*)          zero                                        bit 4
37      ingress port (``src_port``,  zero                                        bit 5
        zero-extended)
38-39   ``vid`` (zero-extended; the  ``vid``                                     bit 6
        frame's VLAN, as "Keys" of
        :doc:`action_resolver`)
======  ===========================  ==========================================  =====

(*) the L4 ports are taken when ``presence[PRES_TCP]`` or ``presence[PRES_UDP]`` is set and
``fragmented`` is clear, otherwise they are zero, so that every fragment of a datagram hashes
alike.

Field select (``HASH_FIELDS``, reset ``0xFF``): a field whose mask bit is clear is zero in the
key; bit 3 selects the L4 source port of an IP frame, bit 7 the EtherType of another frame.

Symmetric option (``HASH_CTRL.symmetric``, reset 0): after the field select, bytes 0-15 take
the XOR of the two address fields and bytes 16-31 are zero; bytes 33-34 take the XOR of the two
port fields and bytes 35-36 are zero. Both directions of a flow then give the same key (with a
field select that treats the source and destination fields alike).

Hash: the CRC-32 of the IEEE 802.3 frame check sequence over the 40 key bytes, with the seed
as its starting value: generator polynomial ``0x04C11DB7``, each byte fed least significant bit
first (reflected form ``0xEDB88320``), the shift register starting at ``HASH_SEED XOR
0xFFFFFFFF`` and the result inverted. With a zero seed this is the frame check sequence of the
key; in general it equals Python's ``zlib.crc32(key, seed)``. Different seeds on different
switches keep the same flows from taking the same member at every hop.

Hardware: the CRC is linear in the key and the starting value, so each hash bit is the XOR of
a constant subset of the 320 key bits and the 32 starting-value bits. ``ita_lb_pkg`` computes
these subsets at elaboration from the polynomial (``lb_crc_data_mask``, ``lb_crc_init_mask``);
the RTL is 32 XOR trees of at most 352 inputs, nine XOR levels. Pipeline:

======  ==============================================================================
Cycle   Work
======  ==============================================================================
A       Key built from the parse result (field multiplexers by frame kind, the field
        select, the symmetric XOR) and registered with the starting value.
A+1     The 32 XOR trees, registered.
A+2..   Delay registers (enabled by the valid bits) to the bridged merge, cycle E = A+5,
E       where the hash joins the packet's context: ``o_hash`` is valid in cycle E.
======  ==============================================================================

The hash is taken once per packet and carried with it; the routed path uses the same value.

ECMP
----

An ECMP next hop is a next-hop entry with action ``NH_GROUP`` and bit 74 (``ecmp``) set. Its
ECMP group is its own next-hop index ``g``, which must be below ``CFG.ecmp_groups``; the
entry's other fields are unused. A route names the group by naming that next hop. (The
next-hop entry is full, so the group has its own tables; naming the group by the next-hop
index lets the group's reads run in the same cycles as the next-hop read, so ECMP adds no
cycle to the routed path.)

Bucket index ``b = hash[5:0]`` (Edge-switch) or ``hash[3:0]`` (Lab-min): the low
``log2(buckets)`` bits.

Tables of group ``g``:

* ``TBL_ECMP_BUCKET`` (24), index ``g * buckets + b``, one entry per bucket:

  ===========  ==========  ==========================================================
  Bits         Field       Meaning
  ===========  ==========  ==========================================================
  ``[3:0]``    ``member``  the member this bucket sends to (below ``ecmp_members``)
  ===========  ==========  ==========================================================

* ``TBL_ECMP_GROUP`` (23), index ``g * ecmp_members + m``, one entry per member ``m``:

  ===========  ===========  ==========================================================
  Bits         Field        Meaning
  ===========  ===========  ==========================================================
  ``[11:0]``   ``nexthop``  the member's next hop (its edits: :doc:`packet_editor`)
  ``[15:12]``  ``port``     the member's egress port: the port of that next hop
  ``[16]``     ``enable``   the member may be chosen
  ===========  ===========  ==========================================================

Member choice, with ``E`` the group's enabled members (bit ``m`` set when member ``m`` has
``enable`` set and is not disabled by a register) and ``m`` the bucket's member:

1. ``E`` empty: no member (rule 5e2 drops the frame with ``DROP_GROUP_EMPTY``);
2. ``E[m]`` set: member ``m``;
3. otherwise the first enabled member after ``m`` in the order ``m + 1``, ``m + 2``, ... modulo
   the number of members (failover).

Disabling a member (one table write of its ``enable`` bit) therefore moves only the frames of
the buckets that chose it; every other bucket keeps its member. Software may later rewrite the
failed member's buckets to spread them over the survivors (one write per bucket, each moving
only that bucket). A clear sweep after reset zeroes every member row, one group per cycle in
the cycles without a forwarding read (no member enabled: an ECMP next hop drops until its group
is written); table accesses wait for its end. The bucket table is not cleared: every value
names a member, so software writes a group's buckets before it enables a member.

Routed merge (rule 5e of :doc:`action_resolver`, extended): for a next-hop entry with action
``NH_GROUP`` and ``ecmp`` set:

   e2. group index ``g`` not below ``CFG.ecmp_groups``, or no enabled member: drop,
       ``DROP_GROUP_EMPTY``; the chosen member's port is the CPU port: ``ACT_TRAP``,
       ``TRAP_NEXTHOP``; a disabled egress port: drop, ``DROP_EGRESS_DISABLED``; otherwise
       ``ACT_FORWARD`` to the member's port, queue as in rule 7, ``edit.l3_routed = 1`` and
       ``edit.nexthop`` the member's next hop, ``VLAN_OP_NONE``, ``vlan_vid = 0``,
       ``MPLS_OP_NONE``, ``mpls_label = 0`` (the packet editor reads the member next hop's
       edits by ``edit.nexthop``).

Mirroring is rule 10's ingress mirroring as for every routed forward.

Pipeline and timing: the route response of cycle ``R`` loads the next-hop table's address
register and, for an index below ``CFG.ecmp_groups``, the address registers of the bucket
table (``{g, b}``) and of the member table (``g``; a row holds every member of the group);
all three entries are registered in cycle ``R + 3`` = F. The member choice (a 16-bit
rotation, a priority encoder and a 16-to-1 multiplexer of 17 bits, all from registers) is in
stage F in front of the decision multiplexer. Not timed yet: ``make synth UNIT=ita_flow_hash``
(``ITA_UNIT_PARAMS="LATENCY 5"``), ``UNIT=ita_lb_select`` and ``UNIT=ita_action_resolver`` have
not been run on this logic (known issues).

Member table storage: one row per group of ``ecmp_members * 17`` bits (272 bits at
Edge-switch, 68 at Lab-min), so that one read gives every member for the failover. Bucket table
storage: words of 32 bits, ``32 / log2(ecmp_members)`` buckets each (8 at Edge-switch: 4,096
words, which the RAM wrapper's least-area tiling puts on two 2048 x 39 one-port macros instead
of 32,768 four-bit entries; 16 at Lab-min, one word per group); the bucket is selected from the
word as it is registered. A table write of one member or bucket reads its row or word and
writes it back with the entry changed (two memory cycles, each taken in a cycle without a
forwarding read); a table read returns the entry (17 bits, or the bucket's member).

Link aggregation
----------------

Not built in this release (see :doc:`../known_issues`). The specification: a destination
port of ``NP + 1 + k`` (a MAC entry, a next hop or an ECMP member) names LAG group ``k``;
``TBL_LAG_GROUP`` (25) holds each group's member ports and ``TBL_LAG_BUCKET`` (26) its buckets,
chosen by ``hash[16 +: log2(buckets)]`` with the same member choice as ECMP;
``LAG_MEMBER_DISABLE[k]`` (0x1010 + 4k, one bit per member) takes a member out in one register
write; floods and group copies go to one member per group and never to the ingress group;
learning on a member port learns the group.

Registers
---------

Hash registers, ``0x1000``-``0x10FF`` (:doc:`../registers`), written in the control clock and
taken into the core clock as quasi-static configuration; a frame is hashed under the values of
its accept cycle:

==========  ===============  =====  =======  ================================================
Address     Name             Type   Reset    Fields
==========  ===============  =====  =======  ================================================
0x1000      ``HASH_SEED``    RW     0        ``[31:0]`` starting value of the CRC
0x1004      ``HASH_FIELDS``  RW     0xFF     ``[7:0]`` field select, bits as in "Flow hash"
0x1008      ``HASH_CTRL``    RW     0        ``[0]`` ``symmetric``
==========  ===============  =====  =======  ================================================

Other addresses of the range are unmapped (SLVERR).

Assertions
----------

One hash per accepted parse result, valid exactly with the context at the bridged merge; the
member choice returns an enabled member or ``empty``; one table access outstanding.
