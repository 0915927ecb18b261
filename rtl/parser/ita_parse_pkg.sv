// ita_parse_pkg: types, constants and constant functions of the header parser.
// The stage interface (ita_parse_link_t with the data word and the result fields), the slot
// that travels down the stage chain, the header bytes each stage extracts, the fixed part of
// every header type (checked once per stage), and the derived depths and latencies. The byte
// positions themselves come from ita_pkg's ita_stage_offsets and ita_field_positions.
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_parse_pkg;

  import ita_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------

  localparam int unsigned HDR_BYTES_MAX = 60;  // bytes a stage can extract (IPv4 with options)
  localparam int unsigned BPOS_W = 9;  // byte position from byte 0 of the sop word
  localparam int unsigned WORD_IDX_W = 4;  // word index within a packet, saturating
  localparam int unsigned WORD_IDX_MAX = 15;
  localparam int unsigned CALC_W = 12;  // width of offset and length arithmetic
  localparam int unsigned PARSE_QUEUE_DEPTH = 4;  // result queue entries, one result a cycle

  // A header's packet offset inside the chain: a parsed header is below PARSE_DEPTH_BYTES and
  // at most IPV6_EXT_MAX_BYTES long, so the next offset stays below 2^CALC_W.
  typedef logic [CALC_W-1:0] ita_parse_off_t;

  // Header bytes of one stage: element i is header byte i (the first byte on the wire).
  typedef logic [HDR_BYTES_MAX-1:0][7:0] ita_parse_hdr_t;
  typedef logic [HDR_BYTES_MAX-1:0] ita_parse_byte_mask_t;
  typedef logic [PARSE_STAGES-1:0] ita_parse_stage_mask_t;

  // ------------------------------------------------------------------------------------------
  // Stage interface
  // ------------------------------------------------------------------------------------------

  // What a stage receives about one packet and passes to the next stage: where the packet's
  // bytes are in the current word, and the header the next stage may parse. The word's packet
  // offset (packet offset of word byte 0) is word_idx * core_bytes - 8 * lane. hdr_bpos is the
  // header's byte position counted from byte 0 of the packet's sop word (8 * lane +
  // hdr_offset), so that a stage finds header byte i in word (hdr_bpos + i) / core_bytes at
  // byte (hdr_bpos + i) % core_bytes without adding the lane again.
  typedef struct packed {
    logic                  valid;       // the link describes a packet in this slot
    logic                  sop;         // the packet starts in this word (link_b: a packet
                                        // starts after link_a's end, valid or not)
    logic                  last;        // the last word of the packet within the parse depth
    logic [LANE_W-1:0]     lane;        // the packet's start lane in its sop word
    logic [WORD_IDX_W-1:0] word_idx;    // this word's index within the packet (sop word 0)
    ita_len_t              frame_len;   // packet length in bytes
    ita_hdr_e              hdr_type;    // header type for the next stage (HDR_NONE: chain ended)
    ita_parse_off_t        hdr_offset;  // its packet offset
    logic [BPOS_W-1:0]     hdr_bpos;    // its byte position from the sop word
    logic [15:0]           hdr_code;    // the ethertype, nibble or IP protocol that announced it
    ita_parse_off_t        ip_end;      // first byte after the IP datagram (set by STAGE_L3)
  } ita_parse_link_t;

  // One slot of the stage chain. A slot carries one data word (a separate port) and at most
  // two packets: link_a for the packet whose bytes come first in the word (with the result
  // fields being built), link_b for a packet that starts in the same word after the end of the
  // link_a packet. Every stage serves both (one extractor and decoder per packet).
  typedef struct packed {
    ita_parse_link_t   link_a;
    ita_parse_link_t   link_b;
    ita_parse_result_t fields_a;
  } ita_parse_slot_t;

  // ------------------------------------------------------------------------------------------
  // Header sizes
  // ------------------------------------------------------------------------------------------

  localparam int unsigned MPLS_PEEK_BYTE = 4;  // first byte after a label: the IP version
  localparam int unsigned FRAG_HDR_BYTES = 8;

  // Header bytes each stage extracts (bit i: header byte i).
  function automatic ita_parse_byte_mask_t ita_parse_byte_mask(ita_parse_stage_e stage);
    ita_parse_byte_mask_t mask;
    mask = '0;
    unique case (stage)
      STAGE_ETH:                mask[ETH_HDR_BYTES-1:0] = '1;
      STAGE_VLAN0, STAGE_VLAN1: mask[VLAN_TAG_BYTES-1:0] = '1;
      STAGE_MPLS0, STAGE_MPLS1: mask[MPLS_PEEK_BYTE:0] = '1;
      STAGE_L3:                 mask[IPV4_MAX_BYTES-1:0] = '1;  // IPv6 40, IPv4 up to 60
      STAGE_EXT0, STAGE_EXT1:   mask[3:0] = '1;
      default: begin  // L4: ports, UDP length, TCP data offset and flags
        mask[5:0]   = '1;
        mask[13:12] = '1;
      end
    endcase
    return mask;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Header layouts: the named fields of each header's first bytes, header byte 0 in the most
  // significant bits (the wire order). A decoder views its bytes through ita_parse_hdr_be.
  // ------------------------------------------------------------------------------------------

  localparam int unsigned HDR_BITS_MAX = 8 * HDR_BYTES_MAX;

  typedef struct packed {
    logic [MAC_W-1:0] dmac;
    logic [MAC_W-1:0] smac;
    logic [15:0]      ethertype;
  } ita_parse_eth_hdr_t;  // 14 bytes

  typedef struct packed {
    logic [2:0]  pcp;
    logic        dei;
    ita_vid_t    vid;
    logic [15:0] inner_type;  // the type after the tag
  } ita_parse_vlan_hdr_t;  // 4 bytes (the TPID is the header before)

  typedef struct packed {
    logic [MPLS_LABEL_W-1:0] label;
    logic [2:0]              tc;
    logic                    bos;
    logic [7:0]              ttl;
    logic [3:0]              next_version;  // high nibble of the byte after the label
    logic [3:0]              next_low;
  } ita_parse_mpls_hdr_t;  // 4 bytes and the byte after

  typedef struct packed {
    logic [3:0]  version;
    logic [3:0]  ihl;
    logic [7:0]  tos;
    logic [15:0] total_len;
    logic [15:0] ident;
    logic        reserved;
    logic        dont_frag;
    logic        more_frags;
    logic [12:0] frag_offset;
    logic [7:0]  ttl;
    logic [7:0]  proto;
    logic [15:0] checksum;
    logic [31:0] src;
    logic [31:0] dst;
  } ita_parse_ipv4_hdr_t;  // 20 bytes (options follow)

  typedef struct packed {
    logic [3:0]   version;
    logic [7:0]   tclass;
    logic [19:0]  flow_label;
    logic [15:0]  payload_len;
    logic [7:0]   next_hdr;
    logic [7:0]   hop_limit;
    logic [127:0] src;
    logic [127:0] dst;
  } ita_parse_ipv6_hdr_t;  // 40 bytes

  typedef struct packed {
    logic [7:0]  next_hdr;
    logic [7:0]  hdr_ext_len;  // in 8-byte units beyond the first (not in a fragment header)
    logic [12:0] frag_offset;  // fragment header only
    logic [1:0]  reserved;
    logic        more_frags;   // fragment header only
  } ita_parse_ext_hdr_t;  // the first 4 bytes of every extension header

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [31:0] seq;
    logic [31:0] ack;
    logic [3:0]  data_offset;
    logic [3:0]  reserved;
    logic [7:0]  flags;
  } ita_parse_tcp_hdr_t;  // the first 14 bytes (the extractor fills 0..5, 12 and 13)

  typedef struct packed {
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [15:0] length;
    logic [15:0] checksum;
  } ita_parse_udp_hdr_t;  // 8 bytes

  // The header bytes as one big-endian vector: header byte 0 in the most significant byte, so
  // that a layout of B bytes is the vector's top 8 * B bits.
  function automatic logic [HDR_BITS_MAX-1:0] ita_parse_hdr_be(ita_parse_hdr_t hdr);
    logic [HDR_BITS_MAX-1:0] value;
    for (int unsigned i = 0; i < HDR_BYTES_MAX; i++) begin
      value[HDR_BITS_MAX-8-8*i+:8] = hdr[i];
    end
    return value;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Offset sets
  // ------------------------------------------------------------------------------------------

  function automatic int unsigned ita_parse_set_min(ita_offset_set_t offsets);
    for (int unsigned off = 0; off < PARSE_DEPTH_BYTES; off++) begin
      if (offsets[off]) return off;
    end
    return 0;
  endfunction

  function automatic int unsigned ita_parse_set_count(ita_offset_set_t offsets);
    int unsigned count;
    count = 0;
    for (int unsigned off = 0; off < PARSE_DEPTH_BYTES; off++) begin
      if (offsets[off]) count++;
    end
    return count;
  endfunction

  // Packet offsets of the first and the last byte a stage can extract (within the depth).
  function automatic int unsigned ita_parse_stage_first(ita_parse_stage_e stage);
    return ita_parse_set_min(ita_stage_offsets(stage));
  endfunction

  function automatic int unsigned ita_parse_stage_last(ita_parse_stage_e stage);
    ita_offset_set_t      offsets;
    ita_parse_byte_mask_t need;
    int unsigned          last;
    offsets = ita_stage_offsets(stage);
    need    = ita_parse_byte_mask(stage);
    last    = 0;
    for (int unsigned off = 0; off < PARSE_DEPTH_BYTES; off++) begin
      for (int unsigned b = 0; b < HDR_BYTES_MAX; b++) begin
        if (offsets[off] && need[b] && (off + b < PARSE_DEPTH_BYTES) && (off + b > last)) begin
          last = off + b;
        end
      end
    end
    return last;
  endfunction

  // Shared words (the packet-convey rules): packet A ends in the word before the lane of packet
  // B, which starts there. B holds its packet offsets [0, core_bytes - 8 * lane) in the word;
  // A, at least FRAME_MIN_BYTES long, only offsets of at least FRAME_MIN_BYTES - 8 * lane.
  // Bit lane: in a shared word with B at that lane, packet B (b = 1) or packet A (b = 0) can
  // hold a byte of the stage's header.
  function automatic logic [MAX_LANES-1:0] ita_parse_shared_lanes(ita_cfg_t cfg,
                                                                  ita_parse_stage_e stage, bit b);
    logic [MAX_LANES-1:0] lanes;
    lanes = '0;
    for (int unsigned lane = 1; lane < ita_num_lanes(cfg); lane++) begin
      lanes[lane] = b ? (ita_parse_stage_first(stage) < cfg.core_bytes - LANE_BYTES * lane) :
          (ita_parse_stage_last(stage) + LANE_BYTES * lane >= FRAME_MIN_BYTES);
    end
    return lanes;
  endfunction

  // A stage needs an extractor per packet of the slot only where both packets of one shared
  // word can hold bytes of its header (at the 64-byte word; never at 16 bytes, where B holds
  // its first 8 bytes and A its offsets from 52 on). Otherwise one extractor serves the packet
  // that can.
  function automatic bit ita_parse_two_extractors(ita_cfg_t cfg, ita_parse_stage_e stage);
    return (ita_parse_shared_lanes(cfg, stage, 1'b0) & ita_parse_shared_lanes(cfg, stage, 1'b1)) !=
        '0;
  endfunction

  // B's decoder in a stage gives the link of B's next header to the later stages' extractors;
  // it is needed only where B can hold bytes of this stage and of a later one (a header that
  // is not in the word puts every later one further out).
  function automatic bit ita_parse_b_decoder(ita_cfg_t cfg, ita_parse_stage_e stage);
    bit later;
    later = 1'b0;
    for (int unsigned s = 32'(stage) + 1; s < PARSE_STAGES; s++) begin
      if (ita_parse_shared_lanes(cfg, ita_parse_stage_e'(s), 1'b1) != '0) later = 1'b1;
    end
    return later && (ita_parse_shared_lanes(cfg, stage, 1'b1) != '0);
  endfunction

  // Header types a stage decodes.
  function automatic logic ita_parse_stage_has(ita_parse_stage_e stage, ita_hdr_e hdr_type);
    unique case (stage)
      STAGE_ETH:                return hdr_type == HDR_ETH;
      STAGE_VLAN0, STAGE_VLAN1: return hdr_type == HDR_VLAN;
      STAGE_MPLS0, STAGE_MPLS1: return hdr_type == HDR_MPLS;
      STAGE_L3:                 return hdr_type inside {HDR_IPV4, HDR_IPV6};
      STAGE_EXT0, STAGE_EXT1:   return hdr_type == HDR_IPV6_EXT;
      default:                  return hdr_type inside {HDR_TCP, HDR_UDP};
    endcase
  endfunction

  // The header type of a stage whose header has one type (for the others, the longer one).
  function automatic ita_hdr_e ita_parse_stage_hdr(ita_parse_stage_e stage);
    unique case (stage)
      STAGE_ETH:                return HDR_ETH;
      STAGE_VLAN0, STAGE_VLAN1: return HDR_VLAN;
      STAGE_MPLS0, STAGE_MPLS1: return HDR_MPLS;
      STAGE_L3:                 return HDR_IPV6;
      STAGE_EXT0, STAGE_EXT1:   return HDR_IPV6_EXT;
      default:                  return HDR_TCP;
    endcase
  endfunction

  // The other header type of a stage with two (IPv4 beside IPv6, UDP beside TCP); for a stage
  // whose header has one type, that type.
  function automatic ita_hdr_e ita_parse_stage_hdr_alt(ita_parse_stage_e stage);
    unique case (stage)
      STAGE_L3: return HDR_IPV4;
      STAGE_L4: return HDR_UDP;
      default:  return ita_parse_stage_hdr(stage);
    endcase
  endfunction

  // Fixed part of a header: the bytes its stage needs whatever its length fields say.
  function automatic int unsigned ita_parse_fixed_bytes(ita_hdr_e hdr_type);
    unique case (hdr_type)
      HDR_ETH:      return ETH_HDR_BYTES;
      HDR_VLAN:     return VLAN_TAG_BYTES;
      HDR_MPLS:     return MPLS_LABEL_BYTES;
      HDR_IPV4:     return IPV4_MIN_BYTES;
      HDR_IPV6:     return IPV6_HDR_BYTES;
      HDR_IPV6_EXT: return IPV6_EXT_MIN_BYTES;
      HDR_TCP:      return TCP_MIN_BYTES;
      default:      return UDP_HDR_BYTES;
    endcase
  endfunction

  // ------------------------------------------------------------------------------------------
  // Depths and latency
  // ------------------------------------------------------------------------------------------

  // Words that the first PARSE_DEPTH_BYTES of a packet can span (start in the last lane).
  function automatic int unsigned ita_parse_words(ita_cfg_t cfg);
    return (LANE_BYTES * (ita_num_lanes(cfg) - 1) + PARSE_DEPTH_BYTES + cfg.core_bytes - 1) /
        cfg.core_bytes;
  endfunction

  // Result queue entries: four where a result can finish every cycle (a minimum frame fits one
  // word), two where results are at least three cycles apart (a 128-bit word: every frame
  // spans at least four words, and only its last parse word finishes it); two are the least
  // the registered chain stop needs.
  function automatic int unsigned ita_parse_queue_depth(int unsigned core_bytes);
    return (core_bytes >= FRAME_MIN_BYTES) ? PARSE_QUEUE_DEPTH : 2;
  endfunction

  // Stage-boundary registers selected by a mask.
  function automatic int unsigned ita_parse_reg_count(int unsigned reg_mask);
    int unsigned count;
    count = 0;
    for (int unsigned s = 0; s < PARSE_STAGES; s++) begin
      if (((reg_mask >> s) & 1) != 0) count++;
    end
    return count;
  endfunction

  // Where the register of REG_MASK bit s (the boundary after stage s) sits. It holds the same
  // slot in the same cycle wherever it sits; only the logic on either side of it moves:
  // after stage s's decoder (REG_AFTER_STAGE); between stage s's extractors and its decoders
  // (REG_BEFORE_DECODER: STAGE_ETH, whose cycle begins at the input port's delay, so its
  // ethertype decode runs in the cycle of the VLAN pair); between stage s + 1's extractors and
  // decoders (REG_AFTER_NEXT_EXTRACTOR: before STAGE_L4's decoder, whose cycle ends at the
  // output port through the result queue's fall-through select, so its extractors run in the
  // cycle of STAGE_EXT1).
  typedef enum logic [1:0] {
    REG_AFTER_STAGE,
    REG_BEFORE_DECODER,
    REG_AFTER_NEXT_EXTRACTOR
  } ita_parse_reg_place_e;

  function automatic ita_parse_reg_place_e ita_parse_reg_place(ita_parse_stage_e stage);
    unique case (stage)
      STAGE_ETH:  return REG_BEFORE_DECODER;
      STAGE_EXT1: return REG_AFTER_NEXT_EXTRACTOR;
      default:    return REG_AFTER_STAGE;
    endcase
  endfunction

  function automatic bit ita_parse_mask_bit(int unsigned reg_mask, int unsigned stage);
    return ((reg_mask >> stage) & 1) != 0;
  endfunction

  // Stage s has a register at its output.
  function automatic bit ita_parse_out_reg(int unsigned reg_mask, ita_parse_stage_e stage);
    return ita_parse_mask_bit(reg_mask, 32'(stage)) &&
        (ita_parse_reg_place(stage) == REG_AFTER_STAGE);
  endfunction

  // Stage s has a register between its extractors and its decoders: its own boundary's,
  // moved before its decoder, or the previous boundary's, moved after its extractors.
  function automatic bit ita_parse_extract_reg(int unsigned reg_mask, ita_parse_stage_e stage);
    bit own;
    bit prev;
    own = ita_parse_mask_bit(reg_mask, 32'(stage)) &&
        (ita_parse_reg_place(stage) == REG_BEFORE_DECODER);
    prev = (stage != STAGE_ETH) && ita_parse_mask_bit(reg_mask, 32'(stage) - 1) &&
        (ita_parse_reg_place(ita_parse_stage_e'(32'(stage) - 1)) == REG_AFTER_NEXT_EXTRACTOR);
    return own || prev;
  endfunction

  // Stage s's extractors take a header position that stage s - 1's decoder computes in the
  // same cycle (no output register after stage s - 1; STAGE_ETH's comes from the issue logic).
  function automatic bit ita_parse_late_pos(int unsigned reg_mask, ita_parse_stage_e stage);
    return (stage != STAGE_ETH) && !ita_parse_out_reg(reg_mask, ita_parse_stage_e'(32'(stage) - 1));
  endfunction

  // Both boundaries around a stage would put their registers between its extractors and its
  // decoders.
  function automatic bit ita_parse_place_conflict(ita_parse_stage_e stage);
    return (stage != STAGE_ETH) && (ita_parse_reg_place(stage) == REG_BEFORE_DECODER) &&
        (ita_parse_reg_place(ita_parse_stage_e'(32'(stage) - 1)) == REG_AFTER_NEXT_EXTRACTOR);
  endfunction

  // Core cycles from the input handshake of a packet's last parse word (input buffer empty) to
  // its o_result_valid, without stalls: the stage registers (the result queue falls through
  // while empty).
  function automatic int unsigned ita_parse_latency(int unsigned reg_mask);
    return ita_parse_reg_count(reg_mask);
  endfunction

  // The same from the sop word, at most: the later words of the parse depth come first.
  function automatic int unsigned ita_parse_latency_sop(ita_cfg_t cfg, int unsigned reg_mask);
    return ita_parse_words(cfg) - 1 + ita_parse_latency(reg_mask);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Next-header decoding
  // ------------------------------------------------------------------------------------------

  // Header announced by an ethertype (Ethernet and VLAN tags).
  function automatic ita_hdr_e ita_parse_l2_next(logic [15:0] etype);
    unique case (etype)
      ETYPE_VLAN, ETYPE_QINQ:       return HDR_VLAN;
      ETYPE_MPLS_UC, ETYPE_MPLS_MC: return HDR_MPLS;
      ETYPE_IPV4:                   return HDR_IPV4;
      ETYPE_IPV6:                   return HDR_IPV6;
      default:                      return HDR_NONE;
    endcase
  endfunction

  // IPv6 extension headers the parser decodes.
  function automatic logic ita_parse_is_ext(logic [7:0] proto);
    return (proto == IPPROTO_HOPOPT) || (proto == IPPROTO_ROUTING)
        || (proto == IPPROTO_FRAGMENT) || (proto == IPPROTO_DSTOPTS);
  endfunction

  // Header announced by an IP protocol or next-header value. IPv4 announces no extension
  // header (ipv6 = 0): its protocol numbers 0, 43, 44 and 60 end the chain.
  function automatic ita_hdr_e ita_parse_ip_next(logic [7:0] proto, logic ipv6);
    if (ipv6 && ita_parse_is_ext(proto)) return HDR_IPV6_EXT;
    if (proto == IPPROTO_TCP) return HDR_TCP;
    if (proto == IPPROTO_UDP) return HDR_UDP;
    return HDR_NONE;
  endfunction

  // True when the bytes [offset, offset + size) do not fit below limit (a frame length or
  // the parse depth).
  function automatic logic ita_parse_beyond(ita_parse_off_t offset, int unsigned size,
                                            logic [CALC_W-1:0] limit);
    return (32'(offset) + size) > 32'(limit);
  endfunction

  // Packet offset of the first byte after a header, saturated to the result field's width.
  function automatic ita_offset_t ita_parse_end(ita_parse_off_t offset, ita_parse_off_t hdr_len);
    ita_parse_off_t end_offset;
    end_offset = offset + hdr_len;
    return (end_offset > ita_parse_off_t'({OFFSET_W{1'b1}})) ? '1 : ita_offset_t'(end_offset);
  endfunction

  // A parsed header: its presence bit, its offset (below the parse depth) and the payload
  // offset after it.
  function automatic ita_parse_result_t ita_parse_mark(ita_parse_result_t fields, int unsigned pres,
                                                       ita_parse_off_t offset,
                                                       ita_parse_off_t hdr_len);
    ita_parse_result_t result;
    result                  = fields;
    result.presence[pres]   = 1'b1;
    result.hdr_offset[pres] = ita_offset_t'(offset);
    result.payload_offset   = ita_parse_end(offset, hdr_len);
    return result;
  endfunction

  // The link to the header that follows a parsed header of hdr_len bytes.
  function automatic ita_parse_link_t ita_parse_link_next(
      ita_parse_link_t link, ita_hdr_e next_type, ita_parse_off_t hdr_len, logic [15:0] code);
    ita_parse_link_t result;
    result            = link;
    result.hdr_type   = next_type;
    result.hdr_offset = link.hdr_offset + hdr_len;
    result.hdr_bpos   = link.hdr_bpos + BPOS_W'(hdr_len);
    result.hdr_code   = code;
    return result;
  endfunction

  // Ends the chain at the parse depth: a header that is not parsed, the frame not malformed.
  function automatic ita_parse_result_t ita_parse_too_deep(ita_parse_result_t fields);
    ita_parse_result_t result;
    result                = fields;
    result.depth_exceeded = 1'b1;
    return result;
  endfunction

  // The result fields of the last stage (STAGE_L4): those its decoder and checks write taken
  // from its result, every other field from its input. The last stage's fields leave the
  // parser, so a field the stage does not write reaches o_result from the stage's register
  // through the result queue's 2:1 select alone, not through the decode select (the decoder is
  // a module of its own in a hierarchical netlist, where its pass-through is not seen).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ita_parse_result_t ita_parse_l4_fields(ita_parse_result_t passed,
                                                            ita_parse_result_t decoded);
    ita_parse_result_t result;
    result                      = passed;
    result.presence[PRES_TCP]   = decoded.presence[PRES_TCP];
    result.presence[PRES_UDP]   = decoded.presence[PRES_UDP];
    result.hdr_offset[PRES_TCP] = decoded.hdr_offset[PRES_TCP];
    result.hdr_offset[PRES_UDP] = decoded.hdr_offset[PRES_UDP];
    result.payload_offset       = decoded.payload_offset;
    result.l4_src_port          = decoded.l4_src_port;
    result.l4_dst_port          = decoded.l4_dst_port;
    result.tcp_flags            = decoded.tcp_flags;
    result.malformed            = decoded.malformed;
    result.malformed_cause      = decoded.malformed_cause;
    result.depth_exceeded       = decoded.depth_exceeded;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Marks the packet malformed with its first cause.
  function automatic ita_parse_result_t ita_parse_malformed(ita_parse_result_t fields,
                                                            ita_malformed_e cause);
    ita_parse_result_t result;
    result                 = fields;
    result.malformed       = 1'b1;
    result.malformed_cause = cause;
    return result;
  endfunction

endpackage
