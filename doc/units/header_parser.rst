Header parser
=============

The header parser (``ita_parser``, ``rtl/parser``) finds the headers of every packet on the
core bus from L2 to L4, extracts their fields into one ``ita_parse_result_t`` per packet, and
passes the bus words on, unchanged and in order, to the buffer manager. It is the chain of
per-protocol stages of the reference parser design ("Design Methodology of Configurable High
Performance Packet Parser for FPGA", section III.B, Parser Submodules, and section III.C,
Parser Top Level), on the packet-convey bus of its section III.A (Input Packet Interface),
with the reduced field multiplexers of its section IV. Its interfaces are in
:doc:`../interfaces`, sections "Core packet bus" and "Parse results".

Supported stack: Ethernet; up to two VLAN tags (TPID 0x8100 or 0x88A8, in any order); up to
two MPLS labels (0x8847, 0x8848); IPv4 (with options) or IPv6; up to two IPv6 extension
headers (hop-by-hop options, routing, fragment, destination options); TCP or UDP. One packet
per core cycle; constant latency for a given stage-register mask.

Files
-----

=================================  ===========================================================
File                               Contents
=================================  ===========================================================
``ita_parse_pkg.sv``               stage interface (``ita_parse_link_t``), slot, header
                                   layouts, header byte sets, fixed parts, depths and
                                   latency, decode helpers
``ita_parse_in_buf.sv``            input buffer: two entries, registered ready, fall-through
``ita_parse_issue.sv``             packet tracking, slot forming
``ita_parse_getbyte.sv``           field extractor of one stage (reduced multiplexers)
``ita_parse_stage.sv``             one stage: per packet of the slot an extractor, the
                                   fixed-part checks and a decoder; capture register; the
                                   optional registers (after the extractors, at the output)
``ita_parse_eth.sv``               Ethernet decoder
``ita_parse_vlan.sv``              VLAN tag decoder (stages VLAN0, VLAN1)
``ita_parse_mpls.sv``              MPLS label decoder (stages MPLS0, MPLS1)
``ita_parse_l3.sv``                IPv4 and IPv6 decoder
``ita_parse_ext.sv``               IPv6 extension header decoder (stages EXT0, EXT1)
``ita_parse_l4.sv``                TCP and UDP decoder
``ita_parse_slot_reg.sv``          a register of the chain: data word and slot, valid flags
                                   reset
``ita_parse_opt_reg.sv``           an optional chain register of a value beside the slot
``ita_parse_cksum.sv``             IPv4 header checksum beside the chain (after ``STAGE_L3``)
``ita_parse_result_queue.sv``      result queue (each result offered when finished), chain hold
``ita_parser.sv``                  top: buffers, issue, nine stages, queue, port checks
``parser.f``                       file list (needs ``rtl/pkg/ita_pkg.sv`` and
                                   ``rtl/common/ita_skid_buffer.sv`` before it)
=================================  ===========================================================

Block diagram
-------------

::

   i_bus  +-----------+   +-------+  slot  +-----+   +-------+       +----+   +--------+
  ------->| input buf |-->| issue |------->| ETH |-R?| VLAN0 |-R? .. | L4 |-R?| result |--> o_result
   ready  | (2, fall- |   |       |        +-----+   +-------+       +----+   | queue  |
  <-------|  through) |   +---+---+   each stage: per packet of the slot a    +---+----+
          +-----------+       | take      getbyte, the fixed-part checks and     | advance
                              v           a decoder; a capture register; the       v
                         +-----------+    register R of its REG_MASK bit issue and
                         | skid buf  |--> o_bus (pass-through)                 every stage
                         +-----------+

Ports
-----

``module ita_parser #(parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
parameter int unsigned REG_MASK = CFG.parser_reg_mask)``; ``CW = ita_core_bits(CFG)``.

===================  =====  ==========================  =======================================
Port                 Dir    Type                        Meaning
===================  =====  ==========================  =======================================
``i_clk``            in     logic                       core clock
``i_rst_n``          in     logic                       synchronous active-low reset
``i_bus_valid``      in     logic                       core bus in (from the aggregator)
``o_bus_ready``      out    logic                       registered
``i_bus_data``       in     ``[CW-1:0]``
``i_bus_side``       in     ``ita_bus_side_t``
``o_bus_valid``      out    logic                       pass-through to the buffer manager,
                                                        registered
``i_bus_ready``      in     logic
``o_bus_data``       out    ``[CW-1:0]``                registered
``o_bus_side``       out    ``ita_bus_side_t``          registered
``o_result_valid``   out    logic                       one result per packet, bus order
``i_result_ready``   in     logic                       registered in the resolver (credits)
``o_result``         out    ``ita_parse_result_t``      from the queue's entry registers
===================  =====  ==========================  =======================================

``REG_MASK`` bits above bit 8 stop elaboration, as does an illegal ``CFG``.

Terms
-----

Packet offset
  Byte index within the frame; byte 0 is the first byte of the destination MAC.

Lane, sop word
  A packet starts at byte ``8 * sop_lane`` of its sop word (``ita_bus_side_t``).

Word index, word's packet offset
  The sop word has index 0, the next word of the packet index 1, and so on. The packet
  offset of byte 0 of word ``w`` is ``w * core_bytes - 8 * lane`` (negative for the sop word
  when ``lane > 0``).

Byte position
  ``bpos = 8 * lane + packet offset``: the byte's distance from byte 0 of the sop word. A
  packet byte at ``bpos`` lies in word ``bpos / core_bytes`` at byte ``bpos % core_bytes``.

Parse depth
  The first ``PARSE_DEPTH_BYTES`` = 128 bytes of the frame. No header byte beyond it is read.
  They span up to ``ita_parse_words(CFG)`` words: 3 at 64 bytes (Edge-switch, a packet
  starting in lane 7), 9 at 16 bytes (Lab-min, lane 1).

Last word of a packet
  The word that holds packet offset ``min(frame_len, 128) - 1``. The packet's result is
  complete when that word has passed the last stage.

Fixed part of a header
  The bytes a stage needs whatever the header's length fields say: Ethernet 14, VLAN tag 4,
  MPLS label 4, IPv4 20, IPv6 40, IPv6 extension header 8, TCP 20, UDP 8.

Stage chain and stage interface
-------------------------------

Nine stages in ``ita_parse_stage_e`` order: ``STAGE_ETH``, ``STAGE_VLAN0``, ``STAGE_VLAN1``,
``STAGE_MPLS0``, ``STAGE_MPLS1``, ``STAGE_L3`` (IPv4 or IPv6), ``STAGE_EXT0``,
``STAGE_EXT1``, ``STAGE_L4`` (TCP or UDP). The chain order is the order in which these
headers follow each other in a frame, so every header is met by its stage after the stages
of all headers before it.

Every stage is an instance of ``ita_parse_stage`` with the same ports:

* in: the data word (``CW`` bits) and a slot ``ita_parse_slot_t``;
* out: the same word and the slot as updated by the stage;
* clock, reset and ``i_advance`` (the chain moves one slot).

Per packet the slot carries an ``ita_parse_link_t``, the stage interface proper:

==================  ========================================================================
Field               Meaning
==================  ========================================================================
``valid``           the link describes a packet in this slot
``sop``             the packet starts in this word; for ``link_b``: a packet starts after
                    ``link_a``'s end, whether or not the slot was issued
``last``            this is the packet's last word (its result is complete after this slot)
``lane``            the packet's start lane
``word_idx``        this word's index within the packet (saturates at 15); with ``lane`` it
                    gives the word's packet offset
``frame_len``       the packet length in bytes
``hdr_type``        input: the header this stage may parse (``ita_hdr_e``); output: the next
                    header's type. ``HDR_NONE`` ends the chain.
``hdr_offset``      input: that header's packet offset; output: the next header's offset
                    (``CALC_W`` = 12 bits: an extension header of up to 2,048 bytes can
                    place the next header far beyond the parse depth)
``hdr_bpos``        ``8 * lane + hdr_offset`` (9 bits, meaningful while ``hdr_offset`` is
                    within the parse depth), carried so that no stage adds the lane again
``hdr_code``        the ethertype, MPLS version nibble or IP next-header value that announced
                    the header (the TPID of a VLAN tag; the kind of an extension header)
``ip_end``          set by ``STAGE_L3``: the packet offset after the IP datagram (``ip_end``
                    of "Result rules"), for the extension-header and L4 length checks
==================  ========================================================================

and the slot carries the result fields built so far (``fields_a``, an ``ita_parse_result_t``):
every stage adds its header's fields and passes all other fields unchanged.

Internal bypass: a stage whose input ``hdr_type`` is not one of its types passes the link
and the fields unchanged. The two checks every header starts with (its fixed part within the
frame, then within the parse depth; "Result rules", General) are made once, in the stage, for
every header type: a decoder sees only headers whose fixed part is there. Every slot crosses every stage and every enabled stage register, so
the chain latency is the same for every packet whatever its headers.

Inside a stage the protocol work is done by a decoder module (``ita_parse_eth``,
``ita_parse_vlan``, ``ita_parse_mpls``, ``ita_parse_l3``, ``ita_parse_ext``,
``ita_parse_l4``). All decoders have the same ports: ``i_link`` (header type, offset and the
packet's position), ``i_hdr`` (the header's bytes as extracted, ``ita_parse_hdr_t``, 40
bytes), ``i_fields`` (fields so far), ``o_link`` (next header type and offset), ``o_fields``;
``ita_parse_l4`` also takes ``i_room``, the link's room to the datagram's end, which its stage
computes a cycle earlier ("Register mask and latency").
Adding a protocol means writing a decoder with these ports and a stage in the chain. A
decoder reads its header's fields by name, never by byte offset: ``ita_parse_pkg`` has the
layout of every header's first bytes as a packed structure in wire order
(``ita_parse_eth_hdr_t``, ``ita_parse_vlan_hdr_t``, ``ita_parse_mpls_hdr_t`` with the byte
after the label, ``ita_parse_ipv4_hdr_t``, ``ita_parse_ipv6_hdr_t``, ``ita_parse_ext_hdr_t``,
``ita_parse_tcp_hdr_t``, ``ita_parse_udp_hdr_t``), laid over the extracted bytes by
``ita_parse_hdr_be`` (header byte 0 in the most significant byte).

Result rules
------------

These rules define ``ita_parse_result_t`` exactly; the reference model follows them.

General
~~~~~~~

#. ``src_port``, ``frame_len``, ``inject``, ``tag`` and ``rx_error`` are the packet's
   ``sop_port``, ``sop_len``, ``sop_inject``, ``sop_tag`` and ``sop_err``
   (:doc:`../interfaces`, "Packet tags"). ``rx_error`` does not change the parse: an errored
   frame is parsed like any other.
#. The chain is a sequence of headers, each announced by the one before (Ethernet is
   always first at offset 0). Parsing stops at the first header that is not supported
   (``HDR_NONE``), at the first header that fails a check, at the parse depth (below), or
   after L4.
#. A header is *parsed* when it passes all its checks. Only a parsed header sets its
   ``presence`` bit (index ``ita_pres_e``), its ``hdr_offset`` entry (its packet offset) and
   its fields. A header that fails a check is not parsed: its presence bit, offset and
   fields stay zero, and ``malformed`` is set with that check's cause.
#. Every field of a header that is not parsed is zero; so is every ``hdr_offset`` entry of
   an absent header.
#. ``payload_offset`` is the packet offset of the first byte after the last parsed header,
   using that header's full length (Ethernet 14, VLAN 4, MPLS 4, IPv4 ``IHL * 4``, IPv6 40,
   extension header its length below, TCP ``data offset * 4``, UDP 8). It may exceed
   ``frame_len`` (for example TCP options cut by the frame end). It saturates at 255 (the
   field's 8 bits): 255 means 255 or more, which only a long extension header can reach.
#. ``malformed_cause`` is the cause of the first failing check; since parsing stops there,
   there is exactly one. ``MAL_NONE`` and ``malformed = 0`` when no check fails. The causes
   (``ita_malformed_e``): ``MAL_TRUNCATED``, ``MAL_IP_VERSION``, ``MAL_IPV4_IHL``,
   ``MAL_IP_LENGTH``, ``MAL_L4_LENGTH``, ``MAL_IPV6_EXT_LEN``, ``MAL_L4_HEADER``. A header
   whose parsing ends the chain without a check failing (an unsupported next header, an IPv4
   or IPv6 non-first fragment, the parse depth) is not malformed.
#. The checks of one header are made in the order listed for it; the first that fails
   wins. Two checks come first for every header, on its fixed part of ``F`` bytes at packet
   offset ``off``: ``off + F > frame_len`` is ``MAL_TRUNCATED``; otherwise ``off + F > 128``
   ends the chain at the parse depth.
#. *Parse depth exceeded.* A legal frame may hold more than the parser reads: a third VLAN
   tag, a third MPLS label, a third IPv6 extension header, or a header whose fixed part lies
   within the frame but ends past the 128-byte parse window. Such a header is not parsed and
   is not malformed: the chain ends before it, every header before it keeps its fields, and
   ``depth_exceeded`` is set. The frame is bridged on its L2 header; a frame for the router
   is trapped or dropped by ``PARSE_CTRL`` (:doc:`action_resolver`, rule 3, and
   :doc:`../registers`, "Header parser"). ``depth_exceeded`` and ``malformed`` are never both
   set.
#. ``ipv4_cksum_bad`` is set when the IPv4 header is parsed and the one's-complement sum
   of its ``IHL * 2`` 16-bit words (options and the checksum field included, RFC 791) is not
   0xFFFF. It does not end the chain and is not malformed: the parse goes on, and the action
   resolver drops a routed frame with a bad checksum (``DROP_IPV4_CHECKSUM``); a bridged
   frame is forwarded unchanged with the flag in its parse result (capture key, trace record),
   as a bridge does not own the IP header.
#. ``ip_end`` (an internal value, not a result field) is the packet offset of the first byte
   after the IP datagram: ``off + TL`` for IPv4, ``off + 40 + PL`` for IPv6. The extension
   headers and L4 are checked against it.

Ethernet (``STAGE_ETH``, offset 0)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields: ``dmac`` = bytes 0..5, ``smac`` = bytes 6..11 (byte 0 most significant),
``ethertype`` = bytes 12..13. Next header at offset 14, by the ethertype ``T``:
0x8100 or 0x88A8 a VLAN tag; 0x8847 or 0x8848 an MPLS label; 0x0800 IPv4; 0x86DD IPv6; any
other ends the chain.

VLAN tags (``STAGE_VLAN0`` outer, ``STAGE_VLAN1`` inner)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields of tag ``i`` (``vlan[i]``): ``pcp`` = byte 0 bits 7..5, ``dei`` = byte 0 bit 4, ``vid``
= byte 0 bits 3..0 and byte 1, ``qinq`` = 1 when the TPID that announced the tag (the
ethertype of the header before) was 0x88A8. ``ethertype`` is overwritten with the tag's
inner type (bytes 2..3): the result's ``ethertype`` is the type after the last parsed tag.
Next header at ``off + 4`` by the inner type, as for Ethernet. An inner type of 0x8100 or
0x88A8 in the second tag: the second tag is parsed, then the chain ends with
``depth_exceeded`` (a third tag is not parsed).

MPLS labels (``STAGE_MPLS0`` top, ``STAGE_MPLS1``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Fields of label ``i`` (``mpls[i]``): ``label`` = the 20 bits from byte 0, ``tc`` = byte 2
bits 3..1, ``bos`` = byte 2 bit 0, ``ttl`` = byte 3. Next header at ``off + 4``:

* ``bos = 0``: another label; after the second label: the second label is parsed, then the
  chain ends with ``depth_exceeded``;
* ``bos = 1``: by the high nibble of the byte at ``off + 4``: 4 IPv4, 6 IPv6, any other
  value ends the chain; when ``off + 5 > frame_len`` (no byte after the label) the chain
  ends.

IPv4 (``STAGE_L3``)
~~~~~~~~~~~~~~~~~~~

Checks after the fixed-part checks (``F = 20``): version (byte 0 bits 7..4) not 4:
``MAL_IP_VERSION``; IHL (byte 0 bits 3..0) below 5: ``MAL_IPV4_IHL``; total length ``TL``
(bytes 2..3) ``> frame_len - off`` or ``< IHL * 4``: ``MAL_IP_LENGTH``. Then the header
checksum is verified (``ipv4_cksum_bad``, "General"); a bad checksum is not a failing
check.

Fields: ``ip_tos`` = byte 1, ``ip_length`` = ``TL``, ``ip_ttl`` = byte 8, ``ip_proto`` = byte
9, ``ipv4_checksum`` = bytes 10..11, ``src_ip`` = bytes 12..15 and ``dst_ip`` = bytes 16..19
in bits 31:0 (bits 127:32 zero), ``fragmented`` = MF (byte 6 bit 5) or fragment offset (byte 6
bits 4..0, byte 7) not zero. Header length ``IHL * 4``. Next header at ``off + IHL * 4``: when
the fragment offset is not zero, none (a non-first fragment carries no L4 header); else
protocol 6 TCP, 17 UDP, any other ends the chain (also 0, 43, 44 and 60: IPv4 announces no
IPv6 extension header).

IPv6 (``STAGE_L3``)
~~~~~~~~~~~~~~~~~~~

Checks after the fixed-part checks (``F = 40``): version not 6: ``MAL_IP_VERSION``; payload
length ``PL`` (bytes 4..5) with ``PL + 40 > frame_len - off``: ``MAL_IP_LENGTH``.

Fields: ``ip_tos`` = traffic class (byte 0 bits 3..0, byte 1 bits 7..4), ``ip_length`` =
``PL``, ``ip_proto`` = next header (byte 6), ``ip_ttl`` = hop limit (byte 7), ``src_ip`` =
bytes 8..23, ``dst_ip`` = bytes 24..39. Next header at ``off + 40``, by the next header
``NH``: 0, 43, 44, 60 an extension header; 6 TCP; 17 UDP; any other ends the chain.

IPv6 extension headers (``STAGE_EXT0``, ``STAGE_EXT1``)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The kind ``K`` is the next-header value that announced the header. Length: 8 for a
fragment header (``K = 44``), else ``(HdrExtLen + 1) * 8``, up to the largest the header can
state (Hdr Ext Len 255: 2,048 bytes, ``IPV6_EXT_MAX_BYTES``). Checks after the fixed-part
checks (``F = 8``): ``off + length > ip_end`` (the header runs past the IPv6 payload):
``MAL_IPV6_EXT_LEN``. A header that passes is parsed wherever its end is: a header that follows
it beyond the frame fails its own fixed-part checks (``MAL_TRUNCATED``), one within the frame
but past the parse window ends the chain with ``depth_exceeded``.

Fields:
``ip_proto`` is overwritten with the header's next header (byte 0), so the result's
``ip_proto`` is the next-header value of the last parsed IP or extension header. A fragment
header sets ``fragmented`` (whatever its offset and M flag). Next header at ``off +
length``: a fragment header with fragment offset (byte 2 and byte 3 bits 7..3) not zero:
none, and no further check; else by byte 0 as for IPv6. An extension header announced by the
second one: the second is parsed, then the chain ends with ``depth_exceeded``.

TCP and UDP (``STAGE_L4``)
~~~~~~~~~~~~~~~~~~~~~~~~~~

TCP, checks after the fixed-part checks (``F = 20``): data offset (byte 12 bits 7..4) below
5: ``MAL_L4_HEADER``; ``off + data offset * 4 > ip_end`` (the header runs past the IP
payload): ``MAL_L4_LENGTH``. Fields: ``l4_src_port`` = bytes 0..1, ``l4_dst_port`` = bytes
2..3, ``tcp_flags`` = byte 13. Length ``data offset * 4``.

UDP, checks after the fixed-part checks (``F = 8``): length ``UL`` (bytes 4..5) below 8:
``MAL_L4_HEADER``; ``off + UL > ip_end`` in an unfragmented packet (``fragmented`` zero; a
first fragment's UDP length counts every fragment): ``MAL_L4_LENGTH``. Fields: the ports as
for TCP (``tcp_flags`` zero). Length 8.

The chain ends after L4.

Fragments
~~~~~~~~~

``fragmented`` is set by a parsed IPv4 header with MF set or a non-zero fragment offset, and
by any parsed IPv6 fragment header. A non-first fragment (fragment offset not zero) ends the
chain after its IPv4 header or fragment header: no L4 header is parsed, ``ip_proto`` keeps
the protocol or next-header value of that header, ``payload_offset`` is the end of that
header.

Examples
~~~~~~~~

===========================================================  ===============  ===========  ==========
Frame                                                        presence         payload off  cause
===========================================================  ===============  ===========  ==========
Eth / IPv4 (IHL 5) / TCP (data offset 5)                     ETH IPV4 TCP     54           NONE
Eth / VLAN / VLAN / MPLS / MPLS(BoS) / IPv6 / TCP            all but IPV4,    90           NONE
                                                             EXT0, EXT1, UDP
Eth / VLAN / VLAN / VLAN / IPv4                              ETH VLAN0 VLAN1  22           NONE (depth)
Eth / IPv6 / Hop-by-hop (len 7) / Dst. options (len 3) /     ETH IPV6 EXT0    150          NONE (depth)
TCP                                                          EXT1
Eth / IPv4 / UDP with UDP length past the IPv4 total length  ETH IPV4         34           L4_LENGTH
Eth / IPv6 / Hop-by-hop (len 0) / Fragment (offset 1) / UDP  ETH IPV6 EXT0    70           NONE
                                                             EXT1             (frag. 1)
Eth / IPv4 with version 5                                    ETH              14           IP_VERSION
Eth / IPv6 / TCP in a 60-byte frame                          ETH IPV6         54           TRUNCATED
===========================================================  ===============  ===========  ==========

Field extractors
----------------

Each stage extracts the header bytes it decodes (``ita_parse_byte_mask``): Ethernet 0..13,
VLAN 0..3, MPLS 0..4 (byte 4 is the version nibble after the label), L3 0..59 (the union of
the IPv6 fixed part and the longest IPv4 header, for its checksum), extension headers 0..3,
L4 0, 1, 2, 3, 4, 5, 12, 13. Header byte ``i`` of stage ``s`` can only occupy the word positions
``ita_field_positions(core_bytes, ita_stage_offsets(s), i)``: the packet offsets the header
can start at (from the header sizes that can precede it) plus ``i`` plus any start lane,
modulo the word size. The extractor (``ita_parse_getbyte``) is an AND-OR multiplexer over
exactly these positions, selected by ``(hdr_bpos + i) % core_bytes``; the byte belongs to the
current word when ``(hdr_bpos + i) / core_bytes`` equals the word index. Both are formed
without an add per byte: ``hdr_bpos % core_bytes`` is decoded once into a one-hot start (over
the possible start positions only), position ``p`` of byte ``i`` is selected by start bit
``(p - i) % core_bytes``, and byte ``i``'s word is the start's word plus ``i / core_bytes``
plus one where the start lies at ``core_bytes - i % core_bytes`` or later. A stage with a single
possible header offset (Ethernet 0, VLAN0 14, VLAN1 18) derives ``hdr_bpos`` from the lane
alone.

Header offsets (``ita_stage_offsets``):

=========  ============================================  ======================
Stage      Possible header offsets                       Byte range
=========  ============================================  ======================
ETH        0                                             0 .. 13
VLAN0      14                                            14 .. 17
VLAN1      18                                            18 .. 21
MPLS0      14, 18, 22                                    14 .. 26
MPLS1      18, 22, 26                                    18 .. 30
L3         14, 18, 22, 26, 30                            14 .. 89
EXT0       54, 58, 62, 66, 70                            54 .. 73
EXT1       62 to 126 in steps of 4                       62 .. 127
L4         34 to 126 in steps of 4                       34 .. 127
=========  ============================================  ======================

Multiplexer widths (``ita_pos_count``), the same for every byte of a stage:

=========  ===========  ============================  ============================
Stage      Bytes        Edge-switch (64-byte word)    Lab-min (16-byte word)
=========  ===========  ============================  ============================
ETH        14           8:1 (positions ``i + 8k``)    2:1
VLAN0      4            8:1                           2:1
VLAN1      4            8:1                           2:1
MPLS0      5            16:1 (positions ``≡ i + 2``   4:1
                        mod 4)
MPLS1      5            16:1                          4:1
L3         60           16:1                          4:1
EXT0       4            16:1                          4:1
EXT1       4            16:1                          4:1
L4         8            16:1                          4:1
=========  ===========  ============================  ============================

A full multiplexer would be 64:1 (Edge-switch) and 16:1 (Lab-min) for every byte: the
position sets make every extractor 4 or 8 times smaller, as the reference design's
section IV describes for header lengths that are multiples of 4.

Headers that span words
-----------------------

A header may start in one word and end in a later one (a packet's parse depth spans up to 3
words at 64 bytes and up to 9 at 16 bytes). Every stage keeps a capture register of its
header bytes for the last packet that passed it. In a slot, the packet's byte ``i`` is taken
from the word when it is in the word, otherwise from the capture register, which holds it if
an earlier word of the packet carried it. The decoders run on every slot of the packet; the
result fields are taken from the packet's last slot, when every header byte inside the frame
and the parse depth has passed its stage. Two facts make this exact:

* the bytes that decide a header's offset and type (length and type fields of the headers
  before it) lie at lower packet offsets, so in the same or an earlier word: when a header's
  byte is in a word, its stage knows the header's true offset in that slot;
* a byte captured while a header's offset was not yet known (an earlier word, decoded from
  bytes not yet seen) is overwritten when the word that really holds it passes.

Shared words: one extractor per packet
--------------------------------------

A word may carry the tail of packet A and the head of packet B (A ends before B's lane).
Every stage has two extractors, decoders and fixed-part checks, one per packet of the slot
(``link_a`` = A, ``link_b`` = B): both packets are parsed in the same slot, whatever headers
they have, and no word is ever held. The reference design ("Design Methodology of
Configurable High Performance Packet Parser for FPGA", section III.C) has one extractor per
stage and holds the second packet one cycle when one word carries the same header type for
two packets; the requirements repeat that rule. With a second extractor the condition that
makes the hold necessary (two packets needing one extractor) cannot arise, so the parser
accepts one word per cycle on any mix of shared words. The cost is one more extractor and
decoder per multi-offset stage (area, see "Timing"); latency is unchanged and the two
extractors of a stage work in parallel on the same word, so no path grows.

In the shared slot, A takes each header byte from the word where it is there and from the
capture register otherwise (its earlier words); B takes its bytes from the word alone (the
word is its sop word). The capture register is then loaded with B's bytes, since B always
continues into the next word (fewer than ``FRAME_MIN_BYTES`` of it fit after another packet)
and A has no later slot. B's result fields are rebuilt in its later slots from the capture
registers and the new words; in the shared slot only its link (next header type and offset)
is carried on.

Where the second extractor is built
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The second extractor is needed in a stage only where both packets of one shared word can hold
bytes of that stage's header; it is built from the configuration's parameters
(``ita_parse_two_extractors``), and so is B's decoder (``ita_parse_b_decoder``). From the lane
rules: B starts at lane ``l >= 1``, so the word holds B's packet offsets ``0`` to
``core_bytes - 8l - 1``; A ends before byte ``8l`` and is at least ``FRAME_MIN_BYTES`` = 60
bytes long, so the word holds only A's offsets from ``60 - 8l`` on. A stage whose header bytes
lie at packet offsets ``first`` to ``last`` (table "Header offsets"; ``last`` capped at 127)
needs two extractors when, for one lane ``l``, ``first < core_bytes - 8l`` (B) and ``last >= 60
- 8l`` (A).

* Lab-min (``core_bytes`` = 16, lanes 0 and 1): ``l = 1`` only. B holds its offsets 0 to 7,
  A only offsets from 52 on. Only ``STAGE_ETH`` starts below 8 (bytes 0 to 13), and it ends
  below 52; every other stage starts at 14 or later. No stage can see both packets, so every
  stage has one extractor: ``STAGE_ETH`` serves B in a shared slot (A's Ethernet bytes are in
  its earlier words, read from the capture register), every other stage serves A. No stage
  after ``STAGE_ETH`` can hold B's bytes, so no stage has B's decoder: B's link passes
  unchanged, and B is parsed as ``link_a`` from its next word on. The same-type collision of
  the requirements cannot occur in a 128-bit word.
* Edge-switch (64 bytes, lanes 1 to 7): every stage but ``STAGE_EXT1`` (offsets from 62,
  beyond B's 56 bytes) can see both packets; ``STAGE_EXT1`` has one extractor, serving A, and
  B's decoder is left out of ``STAGE_EXT1`` and ``STAGE_L4`` (no later stage uses B's link).

In a stage with one extractor, the extractor takes B's position in a shared slot where B
can hold the stage's bytes at its lane, and A's otherwise; A then takes all its bytes of that
stage from the capture register, which is exact since none of them is in the word.

Register mask and latency
-------------------------

Bit ``s`` of ``REG_MASK`` places a register at the boundary after stage ``s``
(``CFG.parser_reg_mask`` by default). The register holds the data word, both links and the
fields; its valid flags are reset, the rest has an enable and no reset. Where it sits at that
boundary is a constant of the design (``ita_parse_reg_place``): after stage ``s``'s decoders,
except at two boundaries where the neighbouring logic is moved across it so that the chain's
first and last cycles, which share their cycle with the ports' delays, hold less:

* bit 0 (``STAGE_ETH``): the register sits between the Ethernet stage's extractors and its
  decoders, and also holds the extracted header bytes of both packets; the Ethernet decode
  (ethertype to next header type) runs in the next cycle, with the VLAN pair;
* bit 7 (``STAGE_EXT1``): the register sits between ``STAGE_L4``'s extractors and its
  decoders, and also holds the L4 header bytes and the L4 room (below); the L4 extractors,
  capture register and room subtract run in the ``STAGE_EXT1`` cycle, and the L4 cycle holds
  only the fixed-part checks, the TCP and UDP header checks and the fields.

``STAGE_L4``, with its register before its decoders, also computes before that register, from
its input link and beside the extractors, the room ``ip_end - offset`` (13 bits, negative in
its top bit) that the TCP and UDP length checks compare with; the register holds it with the
header bytes (assertion: it equals the room of the registered link), so the length checks of
the last cycle need one compare each and no add. The fixed-part checks stay after the register:
before it they would follow ``STAGE_EXT1``'s next-offset add in the same cycle (timed so, they
left +112.7 ps in Edge-switch, "Timing").

Either way the register holds the same slot in the same cycle: latency, results and the
stage interface are those of a register after the stage. A stage with such a register keeps
its capture register on the extractors' side (it reads and loads it in the same cycle as the
extractors).

A packet's result is finished when its last word (the word holding packet offset
``min(frame_len, 128) - 1``) has passed the last stage, and it is offered then. Latency from
the input handshake of that *last parse word* to ``o_result_valid``, with the input buffer
empty, no stall of the chain and no result back-pressure (``ita_parse_latency``)::

  latency = popcount(REG_MASK[8:0])

the stage registers: the result queue, while empty, offers the result in the cycle it leaves
the last stage (fall-through, "Back-pressure and the result queue"). It is the same for every packet,
whatever its headers, lane and length (the reference design's constant latency, section
III.C). Counted from the sop word, a packet takes ``k`` more cycles, where ``k`` is the number
of its later words within the parse depth: 0 to ``ita_parse_words - 1`` (2 at Edge-switch, 8
at Lab-min), so the full-stack latency from the sop word is at most
``ita_parse_latency_sop = ita_parse_words - 1 + popcount``.

==============================  ===========  =======================  =======================
Mask                            Registers    Edge-switch: last word,  Lab-min: last word,
                                             sop word (at most)       sop word (at most)
==============================  ===========  =======================  =======================
``0x000``                       0            0, 2                     0, 8
``0x0F5`` (shipped, both)       6            **6, 8**                 6, 14
``0x0FC``                       6            6, 8                     6, 14
``0x0FF``                       8            8, 10                    8, 16
``0x1FF``                       9            9, 11                    9, 17
==============================  ===========  =======================  =======================

Both shipped configurations use ``CFG.parser_reg_mask = 0x0F5``: a register after
``STAGE_ETH``, ``STAGE_VLAN1``, ``STAGE_MPLS1``, ``STAGE_L3``, ``STAGE_EXT0`` and
``STAGE_EXT1``; none after ``STAGE_VLAN0`` and ``STAGE_MPLS0`` (each pair of tag or label
stages shares one cycle) and none after ``STAGE_L4`` (its output goes to the resolver through
the result queue's 2:1 fall-through select, or into an entry register when the queue holds a
result). The full-stack parse latency is therefore at most **8 core cycles at Edge-switch**
from the sop word (the requirement's limit is 10), 6 from the last parse word; a minimum frame
at lane 0 is one word and is offered 6 cycles after its sop word. These are
the design's counts (``ita_parse_latency``). The checking model bound to every parser
instance in simulation (``dv/parser/ita_parser_checker.sv``) asserts for every packet whose
chain did not stand and whose result was not back-pressured after its last parse word that
the result is offered exactly ``ita_parse_latency`` cycles after that word was taken; the unit
testbench also measures both figures on an idle parser.

Cycle by cycle, for a slot issued in cycle ``c`` (the cycle its word is taken from the input
buffer). A packet's last parse word issued in cycle ``c`` has its result offered in cycle
``c + 6``:

=======  ========================================  ==================================
Cycle    Logic (register at the end)               Critical path (see "Timing")
=======  ========================================  ==================================
c        input buffer output, issue (links),       input-buffer select -> 8:1 lane
         ``STAGE_ETH``'s extractors and capture    byte select -> capture select
         register (register, mask bit 0)
c + 1    ``STAGE_ETH``'s decoders,                 ethertype decode; 8:1 lane byte
         ``STAGE_VLAN0``, ``STAGE_VLAN1`` (bit 2)  selects -> two TPID and
                                                   inner-type decodes in series
c + 2    ``STAGE_MPLS0``, ``STAGE_MPLS1`` (bit 4)  start position decode ->
                                                   16:1 byte select -> BoS decode ->
                                                   MPLS1 position add -> decode ->
                                                   16:1 select -> BoS and nibble
                                                   decode
c + 3    ``STAGE_L3`` (bit 5)                      start decode -> 16:1 select ->
                                                   IPv4 total-length check (12-bit
                                                   subtract and compare) -> cause and
                                                   next-type select
c + 4    ``STAGE_EXT0`` (bit 6)                    start decode -> 16:1 select ->
                                                   header length -> next offset add
                                                   and depth compare
c + 5    ``STAGE_EXT1``, ``STAGE_L4``'s            as EXT0 -> L4 start decode and
         extractors, capture register and room     word compare -> 16:1 select ->
         subtract (bit 7)                          capture select; beside it the
                                                   room subtract
c + 6    ``STAGE_L4``'s decoders,                  fixed-part checks; TCP and UDP
         ``o_result_valid`` for the packet's last  header checks (data offset and
         slot (fall-through), or the result queue  length, each compared with the
         entry write                               registered room) -> L4 field
                                                   selects -> 2:1 fall-through
                                                   select -> the receivers' cycle A;
                                                   every other field: register -> 2:1
                                                   select
=======  ========================================  ==================================

The VLAN pair fits one cycle because both tags have a single possible offset (14, 18): their
extractors select by the start lane alone (8:1 at Edge-switch). The MPLS pair fits because a
label stage's logic is short (one 4-byte header, a BoS bit and a nibble): two of them in
series stay below the L3 stage.

Timing
------

The target is 625 MHz in ASAP7, where a stage holds about one 32-bit add and a few multiplexer
levels. The parser's arithmetic is narrow: header offsets and length checks are 12 bits
(``CALC_W``), byte positions 9 bits; no stage has an adder wider than 12 bits. Per registered
cycle (table above):

* cycle ``c`` (issue, ETH's extractors): the slot's links and fields are selected by
  registers and the sideband; there is no issue decision beyond valid and ready. The data
  path starts at the input port's delay and the input buffer's fall-through select
  (``count_r`` drives the select of every data and sideband bit), then the 8:1 byte selects by
  the start lane (three levels) and the capture select into the register of mask bit 0,
  which sits before the Ethernet decoders.
* ETH's decoders, VLAN0, VLAN1: the ethertype decode of the registered Ethernet bytes, lane
  byte selects from registers, then two 16-bit equalities and next-type selects in series.
* MPLS0, MPLS1: per label the start decode (``hdr_bpos`` modulo the word, one-hot), 16:1
  byte select (four levels), the capture select and the BoS decode; the second label's
  position follows the first label's next-offset select.
* L3: start decode and 16:1 select as above, then the IPv4 total-length check
  ``TL > frame_len - off`` (12-bit subtract and compare) and the next offset ``off + IHL * 4``
  (8-bit add) in parallel, then the cause and next-type select. This is the longest stage.
* EXT0, EXT1: start decode, 16:1 select, ``(HdrExtLen + 1) * 8`` (a shift), next offset add
  (12 bits) and next byte position (one 6-bit subtract, in 8-byte units); the next stage's
  fixed-part compares. After EXT1 in the same cycle, L4's start decode and word compares (one
  equality each, below), 16:1 selects and capture select into the register of mask bit 7,
  which sits before the L4 decoders.
* L4 and the result queue: from the registered L4 bytes, link and room, the fixed-part
  checks, the data-offset and UDP length compares and the length checks (the header length or
  UDP length against the registered room ``ip_end - offset``, one compare each), ``payload_offset`` add
  and saturation, then the field selects of the fields L4 writes and the queue's fall-through
  select to the output, or the entry write select. The fields L4 does not write leave the
  stage's register through the queue's 2:1 select alone (``ita_parse_l4_fields``: the
  decoder is a module of its own in the hierarchical netlist, so the stage's select between
  the decoder's record and its input is not removed by synthesis and put every field behind
  the L4 checks). These outputs are named in :doc:`../integration`, "Timing between units".
* Common to every stage: ``i_advance`` and the register enables fan out to every slot
  register (``CW`` data bits, the slot record and the capture register, about 1,600 flops
  per stage at Edge-switch) and need a buffer tree; ``advance`` is a register, so the tree
  starts at a flop.

What keeps the chained stages short (each a rule of ``ita_parse_stage`` and the decoders):

* a packet's position fields (valid, sop, last, lane, word index, frame length) are wires
  from the stage input to its output, so no stage's extractor waits for an earlier decoder;
* a stage whose header has one possible offset (ETH, VLAN0, VLAN1) decodes at that constant
  offset, and its fixed-part checks, which cannot fail in a frame of ``FRAME_MIN_BYTES``, are
  left out;
* every decoder computes its next header's offset and byte position with one add from the
  link (and the header length), and a failing check or the bottom-of-stack bit selects only
  the next header's type; the second MPLS label, always 4 bytes after the first, is so
  extracted by ``STAGE_MPLS1`` from a position that waits for no byte of the first label;
* the length checks against ``ip_end`` compare with the room ``ip_end - offset``, a subtract
  of link fields beside the extractor (at L4, whose checks end at the output port, made in the
  cycle before and registered);
* an extractor decodes the header's start position in the word once into a one-hot select;
  header byte ``i`` at word byte ``p`` takes the start bit of ``p - i``, so no byte adds its
  index to the position before its multiplexer, and whether the byte is in the word follows
  from the start's word and a carry decoded from the same one-hot;
* the start's word is compared with the current word index once per word step ``k`` (header
  byte ``i`` lies ``i / core_bytes`` words, or one more, after the start), and ``k`` is added
  on the side that arrives first: to the position where it comes from a register, and taken
  off the word index (a register) where the position follows the previous stage's decoder in
  the same cycle (``ita_parse_late_pos``: no output register after the previous stage;
  ``STAGE_MPLS1`` and ``STAGE_L4`` at the shipped mask), so that a late position meets one
  equality, not an add and an equality. At ``STAGE_L4`` this is the path that follows
  ``STAGE_EXT1``'s next byte position (the worst path of the design before this rule);
* the two fixed-part checks of a stage compare the offset with the fixed-part sizes of the
  stage's own header types, which are constants (one for ETH, VLAN, MPLS and the extension
  headers; IPv4 and IPv6 at L3, TCP and UDP at L4, both compared and the link's type
  selecting the result), never with a size looked up from the link's type: in a stage pair
  that shares a cycle the second stage's type arrives late, from the first stage's checks and
  bottom-of-stack decode, and a type-dependent size put a multiplexer and a variable add in
  front of each compare (the worst path of the previous design, VLAN1 register through both
  MPLS stages' checks);
* a single extractor is selected by ``link_b``'s ``sop``, not by its valid flag, which the
  issue logic decides late in the cycle.

Synthesis and timing of the parser alone (``make synth UNIT=ita_parser CONFIG=<c>``, the
OpenROAD flow's synthesis for ASAP7, timed before placement at the slow corner, 1,600 ps, the
unit's SDC: 30 % of the period as input and output delay; wires and placement not included):

.. list-table::
   :header-rows: 1
   :widths: 40 12 12 36

   * - Design, configuration
     - Cells
     - Slack
     - Worst path
   * - Before this chapter's parse-depth, checksum and sizing changes, Edge-switch
     - 153,392
     - +48.3 ps
     - ETH register through VLAN0 and VLAN1 into the VLAN1 register
   * - The same, Lab-min
     - 99,786
     - +58.5 ps
     - VLAN1 register through MPLS0 and MPLS1
   * - This design, Edge-switch, before the single-offset, offset-add and ``sop`` rules above
     - 165,726
     - +78.9 ps
     - VLAN1 register through MPLS0 and MPLS1
   * - This design, Lab-min
     - 80,269
     - +109.0 ps
     - input sideband through the issue into ``STAGE_ETH``'s extractor select; register to
       register +138.3 ps (VLAN1 register through MPLS0 and MPLS1)
   * - The previous design, Edge-switch
     - 165,853
     - +73.4 ps
     - VLAN1 register through MPLS0 and MPLS1 into the MPLS1 register's fields, through
       MPLS1's own-type and check selects (their fan-out to the record): each stage's
       fixed-part checks added a size looked up from the link's type
   * - The design with fixed-part checks on the stage's constant sizes, Edge-switch
     - 165,745
     - +181.9 ps
     - input sideband (30 % of the period as input delay) through the input buffer's select
       and the issue into ``STAGE_ETH``'s extractor and ethertype decode; register to
       register +229.0 ps (into the IPv4 checksum's register after ``STAGE_L3``), the MPLS
       pair +253.4 ps
   * - The same with the result queue's fall-through while empty, every register after its
       stage's decoders, Edge-switch
     - 163,436
     - -84.2 ps
     - ``STAGE_EXT1``'s register through ``STAGE_L4``'s extractor, length checks and field
       selects and the queue's fall-through select to ``o_result`` (30 % of the period as
       output delay); the input sideband into ``STAGE_ETH``'s next-header type +151.5 ps
   * - The same, Lab-min
     - 81,697
     - -91.7 ps
     - the same output path; the input path +145.0 ps; the checksum's 30-word add +142.1 ps
   * - The previous design (the registers of mask bits 0 and 7 before ``STAGE_ETH``'s
       decoders and after ``STAGE_L4``'s extractors, one-hot extractor starts, the L4 length
       checks by one three-operand add, the checksum in two halves), Edge-switch
     - 163,325
     - +173.2 ps
     - ``STAGE_MPLS1``'s register through ``STAGE_L3``'s extractor and IPv4 decode into its
       register; the next, +193.4 ps, ``STAGE_EXT0``'s register through ``STAGE_EXT1``'s
       extractor and ``STAGE_L4``'s start decode and extractor into L4's capture register;
       all of the report's 20 worst paths run register to register
   * - The same, Lab-min
     - 79,940
     - +198.6 ps
     - the register of mask bit 7 (before ``STAGE_L4``'s decoders) through L4's decoders,
       field selects and the result queue's fall-through select to ``o_result`` (30 % of the
       period as output delay); all of the report's 20 worst paths end at ``o_result``. Every
       field of ``o_result`` passed ``STAGE_L4``'s decode select: the L4 fields left at about
       920 ps, the others at about 760 ps (Edge-switch 870 and 800 ps)
   * - The design before the late-position word compare (``STAGE_L4``'s unwritten fields
       from its register, ``ita_parse_l4_fields``; the L4 room registered before its
       decoders, the fixed-part checks after it), Edge-switch
     - 160,696
     - +130.8 ps
     - ``STAGE_EXT0``'s register through ``STAGE_EXT1``'s decoder (its next byte position)
       and ``STAGE_L4``'s start decode, word compares (add of the word step, then the
       equality) and extractor into L4's capture register (+193.4 ps in the previous design);
       the room subtract beside it was not on that path (its register +313.7 ps); the
       outputs: the L4 fields at +383.2 ps (736.8 ps after the clock edge), every other field
       at +714.6 ps or more (405.4 ps at most). With the fixed-part checks also registered
       before the decoders: +112.7 ps, into that register (not kept)
   * - The same, Lab-min
     - 79,189
     - +269.9 ps
     - ``STAGE_MPLS1``'s register through ``STAGE_L3`` into its register (the L4 capture
       register +316.9 ps); the outputs: the L4 fields at +398.9 ps (721.1 ps after the clock
       edge), every other field at +779.8 ps or more (340.2 ps at most)
   * - This design (the word step taken off the word index where the position is late,
       ``ita_parse_late_pos``: ``STAGE_MPLS1`` and ``STAGE_L4``), Edge-switch
     - 160,515
     - +189.0 ps
     - inside the IPv4 checksum, ``STAGE_L3``'s register into ``STAGE_EXT0``'s (the half
       sums; logic unchanged); next ``STAGE_EXT0``'s register through ``STAGE_EXT1``'s
       decoder and ``STAGE_L4``'s start decode, word compares and extractor into L4's
       capture register +192.9 ps, ``STAGE_MPLS1``'s register through ``STAGE_L3`` +193.9 ps;
       the L4 room's register +313.7 ps; the outputs: the L4 fields at +383.2 ps (736.8 ps
       after the clock edge), every other field at +714.6 ps or more (405.4 ps at most)
   * - This design, Lab-min
     - 80,055
     - +269.9 ps
     - ``STAGE_MPLS1``'s register through ``STAGE_L3`` into its register (logic unchanged);
       the L4 capture register +312.4 ps; the outputs: the L4 fields at +402.3 ps (717.7 ps
       after the clock edge), every other field at +779.8 ps or more (340.2 ps at most)

A variant in which every stage writes only its own result fields (the other fields of the
record put back from the stage input, so that its selects fan out to fewer bits) was timed
too: Edge-switch 158,210 cells but +29.9 ps (VLAN1 register through MPLS0 into MPLS1's
malformed and depth flags); it was not kept. Two variants of this design's change were timed
and not kept: the word step taken off the word index in every stage's extractor, Edge-switch
at +180.4 ps (into ``STAGE_L3``'s register; the L4 capture register at +206.0 ps) and Lab-min
at +254.9 ps on the L4 capture path (``STAGE_EXT1``'s own word compares, whose position comes
from a register, came out about 57 ps slower than with the add on the position; ``STAGE_L3``
at +257.4 ps); and with it, ``ita_parse_ext``'s next byte position as a carry-select add (each
upper half added for both carries of the lower half, then a select), Edge-switch at +156.0 ps
and Lab-min at +179.2 ps, both on the L4 capture path (after technology mapping the select's
path was no shorter than the 6-bit add's).

In Lab-min every stage has one extractor and decoder (two at Edge-switch where a shared word
can need them) and the result queue two entries. The target of at least +160 ps for the unit
alone is met in both configurations on this design (``make synth UNIT=ita_parser
CONFIG=edge_switch``: +189.0 ps; ``CONFIG=lab_min``: +269.9 ps; rows "This design"; the
figures of other endpoints and the output arrivals read from the same netlists with
OpenROAD's timer, outside the make target); the design before it missed it in Edge-switch
(+130.8 ps). The shipped mask ``0x0F5``, the latency of "Register mask and latency" and every
result are unchanged: the two forms of the word compare are the same modulo the compare's
width. The chain's first cycle holds no Ethernet decode (it runs in the VLAN cycle) and its
last cycle no L4 extractor (they run in the ``STAGE_EXT1`` cycle), so the two cycles that
share their time with the unit's port delays hold less logic than the others. The last
cycle's logic is that of the design before: the L4 fields arrive at 736.8 ps in Edge-switch,
as before, and at 717.7 ps in Lab-min (721.1 ps before).

On the previous design (``make test TESTS=...``, seeds of ``dv/tests.list``): every
``ita_parser_tb`` line (Edge-switch, Lab-min, ``perf`` and the masks ``0x000``, ``0x0FC``,
``0x1FF`` in both) and ``parser_corpus_check`` pass; at the top level in Edge-switch
``line_rate`` passes (0 drops of 20,000) and ``idle_latency`` measures
``parse_latency_full_stack_cycles`` 7 (limit 10) and stays within its known-fail bounds. On
the design before the late-position word compare: every ``ita_parser_tb`` line and
``parser_corpus_check`` pass, and ``make lint``; no top-level test was run on it. On this
design (``JOBS=2``): every ``ita_parser_tb`` line (``edge`` and ``lab`` seeds 1 and 2,
``perf``, the six mask variants) and ``parser_corpus_check`` pass; at the top level
``parse_depth`` (Edge-switch and Lab-min, seed 1) and ``acl`` (Edge-switch, seed 1) pass;
``make lint`` passes. The rest of the suite was not run on it.

IPv4 header checksum
--------------------

The checksum (``ipv4_cksum_bad``, "Result rules") needs every 16-bit word of the IPv4
header, options included: the L3 extractor takes 60 bytes (``IPV4_MAX_BYTES``), and
``ita_parse_cksum`` takes ``STAGE_L3``'s header bytes of the ``link_a`` packet beside the chain.
It spreads the work over the stage boundaries that follow, with a register exactly where
``REG_MASK`` has one, moving with ``advance``, so the flag meets its own slot at the chain end:
in the ``STAGE_L3`` cycle the words past ``IHL * 2`` are zeroed; in the ``STAGE_EXT0`` cycle the
two halves of 15 words each are added (two multi-operand adds: a carry-save tree and one
20-bit carry chain each); in the ``STAGE_EXT1`` cycle the two half sums are added, then one
end-around fold and the compare with 0xFFFF (the fold is at most
0xFFFF + 0x1F, and its carry is set only with low bits of at most 0x1E, so the sum is 0xFFFF
exactly when the fold is 0x0FFFF); nothing in the ``STAGE_L4`` cycle. At the chain end the flag
is set for a packet whose result has ``presence[PRES_IPV4]``: that packet's last slot decoded
its IPv4 header, so the bytes the checksum saw in that slot are the header's.

Pass-through
------------

A word is pushed into the pass-through buffer (``ita_skid_buffer``: registered valid, data
and ready) in the cycle it is taken from the input buffer, that is after its last issue; the
buffer manager sees every bus word unchanged, in order, one cycle later. The pass-through is
not held by the chain: ``i_bus_ready`` low stops taking input words, which the chain sees as
a gap between a packet's words; the packets already in the chain complete and their results
leave, so the buffer manager never waits for a result the parser holds back.

Back-pressure and the result queue
----------------------------------

The chain never stalls inside: in every cycle with ``advance`` high it moves one slot, with or
without a packet. A finished result (the packet's last slot leaving the last stage; at most
one per slot, since a packet's last parse word is never the shared word of a later packet's
end) enters a queue of ``ita_parse_queue_depth`` entries (4 at Edge-switch, where a
minimum frame fits one word and a result can finish every cycle; 2 at Lab-min, where every
frame spans at least four words, so results finish at least three cycles apart, and two
entries are the least the registered chain stop needs). While the queue is empty the result
is offered in the cycle it leaves the last stage and stored only if it is not taken then
(fall-through); otherwise it is stored and offered from the queue's head in order. When the queue would be full the registered ``advance`` goes low: the
issue and every stage hold, and the input buffer fills and drops ``o_bus_ready``.
``i_result_ready`` low therefore stalls the parser and then the bus; nothing is lost. Results
leave in bus order: packets end on the bus in order and a packet's last parse word is at or
before its end.

Input buffer
------------

Two entries with a registered ``o_bus_ready`` (high while at most one entry is held) and
fall-through: an arriving word goes straight to the issue logic when the buffer is empty, so
the buffer costs no latency; a word not taken in its cycle (pass-through full or
queue full) is stored. The aggregator sees no combinational path from the parser.

Assertions
----------

Concurrent assertions at the end of each clocked module (``ifndef SYNTHESIS``):

* ``ita_parser``: input word held stable until taken (checks the aggregator); pass-through
  and result valid held with stable payload until taken.
* ``ita_parser_checker`` (``dv/parser``, bound into every ``ita_parser`` by the unit and the
  top-level testbenches): every forwarded word equals the taken word, in order; the n-th
  result belongs to the n-th packet taken (port, length and tag); every result is offered
  exactly ``ita_parse_latency`` cycles after its last parse word was taken, unless the chain
  stood or an older result was back-pressured in between.
* ``ita_parse_issue``: every word belongs to a packet; a word starting a packet while one is
  open ends it before the start; a word holding a whole packet has its end after its start;
  lane and byte indices inside the word; frames of at least ``FRAME_MIN_BYTES``.
* ``ita_parse_stage``: a header is at an offset that ``ita_stage_offsets`` lists (checked in
  the packet's last slot, for headers whose smallest part fits the depth); a second packet
  only with a first; in a slot with a packet, ``link_b``'s ``sop`` (which selects a single
  extractor and the capture register) equals its valid flag; the chain only moves forward;
  the registers (at the output, after the extractors) hold while the chain stands.
* ``ita_parse_result_queue``: no push into a full queue; result valid held with stable
  payload.
* ``ita_parse_in_buf``: no overflow; count in range; input held; stored word held; ready
  high with room.

Elaboration checks: configuration legal, ``REG_MASK`` within nine bits, no stage given the
registers of both its boundaries after its extractors and none after the last stage's
decoders moved past a next stage (``ita_parse_reg_place``), core width 16, 32 or 64 bytes,
every stage has a possible offset, queue depth in range, the checksum's words split in two
halves.

Verification
------------

The unit testbench (``dv/parser/ita_parser_tb.sv``, tests ``ita_parser_tb.edge`` and
``ita_parser_tb.lab`` of ``make test``) is written from this chapter with scapy as the
expected-value source; it is described in the test plan. Its variants ``ita_parser_tb.m000``,
``.m0fc``, ``.m1ff`` and ``.lab_m000``, ``.lab_m0fc``, ``.lab_m1ff`` build the parser with the
stage-register masks 0x000, 0x0FC and 0x1FF (parameter ``REG_MASK_SEL``) under the checker's
constant-latency assertion. The top-level test ``parse_depth`` checks the parse-depth and
checksum rules with the action resolver's policy (test plan, "Header parser"). It also measures the latency of
"Register mask and latency" on an idle parser, and in a perf variant (``ita_parser_tb.perf``,
run by ``make perf``) the figures ``parser_holds_without_same_type_collision`` and
``parser_accept_per_cycle_shared_words`` on a backlog of random 60 to 128-byte frames of every
header stack packed with shared words at every lane. The checking model ``ita_parser_checker``
(see "Assertions") is bound into the parser in the unit and the top-level testbenches.

Checks run on this RTL for both configurations: Verilator ``-Wall`` and slang with
``ita_parser`` as the top and with the whole top level (``make lint``), Verible's format
check, and Yosys elaboration of ``ita_parser`` and of the top level (``make elab``).

Known limitations
-----------------

* The parser does not hold the second packet of a word that carries the same header type
  for two packets, which the requirements describe: it has no need to, having one extractor
  per packet ("Shared words: one extractor per packet"). Listed in :doc:`../known_issues` as
  a deliberate difference.
* ``payload_offset`` saturates at 255.
* ``word_idx`` saturates at 15; no header byte is that far at any supported width.
