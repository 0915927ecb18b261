// ita_parse_model: the header parser of the reference model, on frame bytes.
// Follows the parser's rules of the specification (header parser chapter): the chain Ethernet,
// up to two VLAN tags (0x8100, 0x88A8), up to two MPLS labels (0x8847, 0x8848; the label with
// bottom of stack ends the chain, the first nibble after it selects IPv4 or IPv6), IPv4 or
// IPv6, up to two IPv6 extension headers (hop-by-hop, routing, fragment, destination
// options), then TCP or UDP. Produces the ita_parse_result_t the block's parser must produce:
// presence, header offsets, payload offset, the extracted fields, malformed with its first
// cause in chain order, fragmented, parse depth exceeded (a third tag, label or extension
// header, or a header past the 128-byte window: not malformed) and the IPv4 checksum flag.
class ita_parse_model;
  static function logic [15:0] get16(ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1]};
  endfunction

  static function logic [31:0] get32(ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  // Marks the first malformed cause only.
  static function void set_mal(ref ita_pkg::ita_parse_result_t r,
                               input ita_pkg::ita_malformed_e cause);
    if (!r.malformed) begin
      r.malformed       = 1'b1;
      r.malformed_cause = cause;
    end
  endfunction

  // The two checks that come first for every header, on its fixed part of n bytes at off:
  // past the frame end is MAL_TRUNCATED, otherwise past the parse depth ends the chain with
  // depth_exceeded. True when both pass.
  static function bit fits(ref ita_pkg::ita_parse_result_t r, input int unsigned off,
                           input int unsigned n, input int unsigned len);
    if (off + n > len) begin
      set_mal(r, ita_pkg::MAL_TRUNCATED);
      return 1'b0;
    end
    if (off + n > ita_pkg::PARSE_DEPTH_BYTES) begin
      r.depth_exceeded = 1'b1;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // RFC 791: the one's-complement sum of the header's 16-bit words is 0xFFFF.
  static function bit checksum_ok(ref byte unsigned b[$], input int unsigned off,
                                  input int unsigned ihl);
    int unsigned sum;
    sum = 0;
    for (int unsigned w = 0; w < 2 * ihl; w++) sum += get16(b, off + 2 * w);
    while (sum > 32'hFFFF) sum = (sum & 32'hFFFF) + (sum >> 16);
    return sum == 32'hFFFF;
  endfunction

  // payload_offset saturates at the field's maximum (255: 255 or more).
  static function ita_pkg::ita_offset_t end_offset(int unsigned off);
    return (off > 255) ? ita_pkg::ita_offset_t'(255) : ita_pkg::ita_offset_t'(off);
  endfunction

  static function ita_pkg::ita_parse_result_t parse(
      ref byte unsigned b[$], input int unsigned src_port, input ita_pkg::ita_inject_meta_t inj);
    ita_pkg::ita_parse_result_t        r;
    int unsigned                       len;
    int unsigned                       off;
    logic                       [15:0] etype;
    ita_pkg::ita_hdr_e                 nxt;
    logic                       [ 7:0] proto;
    int unsigned                       ip_end;
    r                               = '0;
    len                             = b.size();
    r.src_port                      = ita_pkg::ita_port_t'(src_port);
    r.frame_len                     = ita_pkg::ita_len_t'(len);
    r.inject                        = inj;
    // Ethernet.
    r.presence[ita_pkg::PRES_ETH]   = 1'b1;
    r.hdr_offset[ita_pkg::PRES_ETH] = '0;
    for (int i = 0; i < 6; i++) begin
      r.dmac[8*(5-i)+:8] = b[i];
      r.smac[8*(5-i)+:8] = b[6+i];
    end
    etype = get16(b, 12);
    off   = ita_pkg::ETH_HDR_BYTES;
    nxt   = ita_pkg::HDR_NONE;
    // VLAN tags.
    for (int unsigned t = 0; t < 2; t++) begin
      if (etype != ita_pkg::ETYPE_VLAN && etype != ita_pkg::ETYPE_QINQ) break;
      if (!fits(r, off, ita_pkg::VLAN_TAG_BYTES, len)) begin
        r.payload_offset = end_offset(off);
        return r;
      end
      r.presence[ita_pkg::PRES_VLAN0+t]   = 1'b1;
      r.hdr_offset[ita_pkg::PRES_VLAN0+t] = ita_pkg::ita_offset_t'(off);
      r.vlan[t].pcp                       = b[off][7:5];
      r.vlan[t].dei                       = b[off][4];
      r.vlan[t].vid                       = {b[off][3:0], b[off+1]};
      r.vlan[t].qinq                      = (etype == ita_pkg::ETYPE_QINQ);
      etype                               = get16(b, off + 2);
      off += ita_pkg::VLAN_TAG_BYTES;
    end
    r.ethertype = etype;
    if (etype == ita_pkg::ETYPE_VLAN || etype == ita_pkg::ETYPE_QINQ) begin
      r.depth_exceeded = 1'b1;
      r.payload_offset = end_offset(off);
      return r;
    end
    // MPLS labels.
    if (etype == ita_pkg::ETYPE_MPLS_UC || etype == ita_pkg::ETYPE_MPLS_MC) begin
      bit bos;
      bos = 1'b0;
      for (int unsigned t = 0; t < 2 && !bos; t++) begin
        logic [31:0] w;
        if (!fits(r, off, ita_pkg::MPLS_LABEL_BYTES, len)) begin
          r.payload_offset = end_offset(off);
          return r;
        end
        w                                   = get32(b, off);
        r.presence[ita_pkg::PRES_MPLS0+t]   = 1'b1;
        r.hdr_offset[ita_pkg::PRES_MPLS0+t] = ita_pkg::ita_offset_t'(off);
        r.mpls[t].label                     = w[31:12];
        r.mpls[t].tc                        = w[11:9];
        r.mpls[t].bos                       = w[8];
        r.mpls[t].ttl                       = w[7:0];
        bos                                 = w[8];
        off += ita_pkg::MPLS_LABEL_BYTES;
      end
      if (!bos) begin
        r.depth_exceeded = 1'b1;
        r.payload_offset = end_offset(off);
        return r;
      end
      if (off < len && b[off][7:4] == 4'd4) nxt = ita_pkg::HDR_IPV4;
      else if (off < len && b[off][7:4] == 4'd6) nxt = ita_pkg::HDR_IPV6;
    end else if (etype == ita_pkg::ETYPE_IPV4) begin
      nxt = ita_pkg::HDR_IPV4;
    end else if (etype == ita_pkg::ETYPE_IPV6) begin
      nxt = ita_pkg::HDR_IPV6;
    end
    proto            = 8'hFF;
    ip_end           = 0;
    // L3. A header that fails a check is not parsed: presence, offset and fields stay zero and
    // the payload offset is the end of the last parsed header.
    r.payload_offset = end_offset(off);
    if (nxt == ita_pkg::HDR_IPV4) begin
      int unsigned        ihl;
      logic        [15:0] tl;
      bit                 non_first;
      if (!fits(r, off, ita_pkg::IPV4_MIN_BYTES, len)) return r;
      ihl = b[off][3:0];
      tl  = get16(b, off + 2);
      if (b[off][7:4] != 4'd4) set_mal(r, ita_pkg::MAL_IP_VERSION);
      else if (ihl < 5) set_mal(r, ita_pkg::MAL_IPV4_IHL);
      else if (tl > len - off || tl < ihl * 4) set_mal(r, ita_pkg::MAL_IP_LENGTH);
      if (r.malformed) return r;
      r.presence[ita_pkg::PRES_IPV4]   = 1'b1;
      r.hdr_offset[ita_pkg::PRES_IPV4] = ita_pkg::ita_offset_t'(off);
      r.ip_tos                         = b[off+1];
      r.ip_length                      = tl;
      non_first                        = ({b[off+6][4:0], b[off+7]} != 0);
      r.fragmented                     = b[off+6][5] || non_first;
      r.ip_ttl                         = b[off+8];
      r.ip_proto                       = b[off+9];
      r.ipv4_checksum                  = get16(b, off + 10);
      r.src_ip                         = 128'(get32(b, off + 12));
      r.dst_ip                         = 128'(get32(b, off + 16));
      r.ipv4_cksum_bad                 = !checksum_ok(b, off, ihl);
      ip_end                           = off + tl;
      off += ihl * 4;
      r.payload_offset = end_offset(off);
      // A non-first fragment carries no L4 header.
      if (non_first) return r;
      proto = r.ip_proto;
    end else if (nxt == ita_pkg::HDR_IPV6) begin
      logic [15:0] pl;
      if (!fits(r, off, ita_pkg::IPV6_HDR_BYTES, len)) return r;
      pl = get16(b, off + 4);
      if (b[off][7:4] != 4'd6) set_mal(r, ita_pkg::MAL_IP_VERSION);
      else if (pl + ita_pkg::IPV6_HDR_BYTES > len - off) set_mal(r, ita_pkg::MAL_IP_LENGTH);
      if (r.malformed) return r;
      r.presence[ita_pkg::PRES_IPV6]   = 1'b1;
      r.hdr_offset[ita_pkg::PRES_IPV6] = ita_pkg::ita_offset_t'(off);
      r.ip_tos                         = {b[off][3:0], b[off+1][7:4]};
      r.ip_length                      = pl;
      proto                            = b[off+6];
      r.ip_proto                       = proto;
      r.ip_ttl                         = b[off+7];
      for (int i = 0; i < 16; i++) begin
        r.src_ip[8*(15-i)+:8] = b[off+8+i];
        r.dst_ip[8*(15-i)+:8] = b[off+24+i];
      end
      ip_end = off + ita_pkg::IPV6_HDR_BYTES + pl;
      off += ita_pkg::IPV6_HDR_BYTES;
      r.payload_offset = end_offset(off);
      // Extension headers: at most two; one announced by the second exceeds the parse depth.
      for (int unsigned t = 0; t < 3; t++) begin
        int unsigned n;
        bit          is_frag;
        if (!(proto inside {ita_pkg::IPPROTO_HOPOPT, ita_pkg::IPPROTO_ROUTING,
                            ita_pkg::IPPROTO_FRAGMENT, ita_pkg::IPPROTO_DSTOPTS}))
          break;
        if (t == 2) begin
          r.depth_exceeded = 1'b1;
          return r;
        end
        if (!fits(r, off, ita_pkg::IPV6_EXT_MIN_BYTES, len)) return r;
        is_frag = (proto == ita_pkg::IPPROTO_FRAGMENT);
        // Every length up to IPV6_EXT_MAX_BYTES is parsed; a header after it beyond the parse
        // depth fails its own fixed-part checks.
        n       = is_frag ? 8 : (b[off+1] + 1) * 8;
        if (off + n > ip_end) begin
          set_mal(r, ita_pkg::MAL_IPV6_EXT_LEN);
          return r;
        end
        r.presence[ita_pkg::PRES_EXT0+t]   = 1'b1;
        r.hdr_offset[ita_pkg::PRES_EXT0+t] = ita_pkg::ita_offset_t'(off);
        proto                              = b[off];
        r.ip_proto                         = proto;
        if (is_frag) r.fragmented = 1'b1;
        off += n;
        r.payload_offset = end_offset(off);
        // A non-first fragment ends the chain, with no further check.
        if (is_frag && {b[off-6], b[off-5][7:3]} != 0) return r;
      end
    end else begin
      return r;
    end
    // L4.
    if (proto == ita_pkg::IPPROTO_TCP) begin
      if (!fits(r, off, ita_pkg::TCP_MIN_BYTES, len)) return r;
      if (b[off+12][7:4] < 5) begin
        set_mal(r, ita_pkg::MAL_L4_HEADER);
        return r;
      end
      if (off + b[off+12][7:4] * 4 > ip_end) begin
        set_mal(r, ita_pkg::MAL_L4_LENGTH);
        return r;
      end
      r.presence[ita_pkg::PRES_TCP]   = 1'b1;
      r.hdr_offset[ita_pkg::PRES_TCP] = ita_pkg::ita_offset_t'(off);
      r.l4_src_port                   = get16(b, off);
      r.l4_dst_port                   = get16(b, off + 2);
      r.tcp_flags                     = b[off+13];
      off += b[off+12][7:4] * 4;
    end else if (proto == ita_pkg::IPPROTO_UDP) begin
      if (!fits(r, off, ita_pkg::UDP_HDR_BYTES, len)) return r;
      if (get16(b, off + 4) < 8) begin
        set_mal(r, ita_pkg::MAL_L4_HEADER);
        return r;
      end
      // A first fragment's UDP length counts the whole datagram.
      if (!r.fragmented && off + get16(b, off + 4) > ip_end) begin
        set_mal(r, ita_pkg::MAL_L4_LENGTH);
        return r;
      end
      r.presence[ita_pkg::PRES_UDP]   = 1'b1;
      r.hdr_offset[ita_pkg::PRES_UDP] = ita_pkg::ita_offset_t'(off);
      r.l4_src_port                   = get16(b, off);
      r.l4_dst_port                   = get16(b, off + 2);
      off += ita_pkg::UDP_HDR_BYTES;
    end
    r.payload_offset = end_offset(off);
    return r;
  endfunction
endclass
