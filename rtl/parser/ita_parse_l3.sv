// ita_parse_l3: IPv4 and IPv6 header decoder of parser stage L3.
// Takes the stage interface (link, header bytes, fields so far) and returns the link to the
// next header and the fields with the addresses, protocol, TTL or hop limit, TOS or traffic
// class, IPv4 checksum, length and fragment flag added. Checks, first failing one wins:
// truncation, parse depth, version, IPv4 IHL below 5, length fields against the frame. A
// failing header is not parsed and ends the chain. A parsed header sets the link's ip_end (the
// first byte after the datagram) for the extension-header and L4 length checks; its IPv4
// checksum is verified beside the chain (ita_parse_cksum). The next header is TCP (6), UDP
// (17), for IPv6 an extension header (0, 43, 44, 60), or none; an IPv4 fragment with a non-zero
// offset has no next header. A packet whose link type is neither HDR_IPV4 nor HDR_IPV6 passes.
// Combinational; no latency, no handshake.
module ita_parse_l3 #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_L3
) (
    // Stage interface in: this header and the fields so far
    input  ita_parse_pkg::ita_parse_link_t i_link,    // header type, offset, packet position
    /* verilator lint_off UNUSEDSIGNAL */
    input  ita_parse_pkg::ita_parse_hdr_t  i_hdr,     // header bytes (IPv4 identification, DF,
                                                      // IPv6 flow label are not read)
    /* verilator lint_on UNUSEDSIGNAL */
    input  ita_pkg::ita_parse_result_t     i_fields,  // result fields of earlier stages
    // Stage interface out: next header and fields
    output ita_parse_pkg::ita_parse_link_t o_link,    // next header type and offset
    output ita_pkg::ita_parse_result_t     o_fields   // fields with this header's added
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam logic [3:0] IP_VERSION_4 = 4'd4;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;
  localparam logic [3:0] IPV4_IHL_MIN = 4'(IPV4_MIN_BYTES / 4);
  localparam int unsigned LEN_CMP_W = 17;  // a 16-bit length plus the IPv6 header size

  // The header bytes viewed as either header.
  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [HDR_BITS_MAX-1:0] hdr_be;
  ita_parse_ipv4_hdr_t                    v4;
  ita_parse_ipv6_hdr_t                    v6;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    hdr_be = ita_parse_hdr_be(i_hdr);
    v4     = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_ipv4_hdr_t)];
    v6     = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_ipv6_hdr_t)];
  end

  // Frame bytes from the header's first byte on; the header is within the frame when used.
  logic [   CALC_W-1:0] frame_len;
  logic [LEN_CMP_W-1:0] room;

  // IPv4 fields
  logic [          3:0] version;
  logic [          3:0] ihl;
  logic [          7:0] v4_hdr_len;
  logic [         15:0] v4_total_len;
  logic                 v4_more_frags;
  logic [         12:0] v4_frag_offset;
  logic [          7:0] v4_proto;
  logic                 v4_len_bad;

  // IPv6 fields
  logic [         15:0] v6_payload_len;
  logic [          7:0] v6_next_hdr;
  logic                 v6_len_bad;

  always_comb begin
    frame_len      = CALC_W'(i_link.frame_len);
    room           = LEN_CMP_W'(frame_len) - LEN_CMP_W'(i_link.hdr_offset);
    version        = v4.version;  // the same bits in both headers
    ihl            = v4.ihl;
    v4_hdr_len     = {2'b00, ihl, 2'b00};
    v4_total_len   = v4.total_len;
    v4_more_frags  = v4.more_frags;
    v4_frag_offset = v4.frag_offset;
    v4_proto       = v4.proto;
    v4_len_bad     = (LEN_CMP_W'(v4_total_len) > room) || (v4_total_len < {8'd0, v4_hdr_len});
    v6_payload_len = v6.payload_len;
    v6_next_hdr    = v6.next_hdr;
    v6_len_bad     = (LEN_CMP_W'(v6_payload_len) + LEN_CMP_W'(IPV6_HDR_BYTES)) > room;
  end

  // End of the datagram; used only when the length check passed, so it is within the frame
  // and fits CALC_W bits.
  ita_parse_off_t v4_ip_end;
  ita_parse_off_t v6_ip_end;

  always_comb begin
    v4_ip_end = i_link.hdr_offset + CALC_W'(v4_total_len);
    v6_ip_end = i_link.hdr_offset + CALC_W'(v6_payload_len) + CALC_W'(IPV6_HDR_BYTES);
  end

  // The next header's link, whatever the checks say: a failing check only sets the type to
  // HDR_NONE, so the offsets do not wait for the length compares.
  ita_parse_link_t v4_link;
  ita_parse_link_t v6_link;

  always_comb begin
    // A non-first fragment carries no L4 header.
    v4_link = ita_parse_link_next(
      i_link,
      (v4_frag_offset != '0) ? HDR_NONE : ita_parse_ip_next(
        v4_proto, 1'b0
      ),
      CALC_W'(v4_hdr_len),
      {
        8'd0, v4_proto
      }
    );
    v4_link.ip_end = v4_ip_end;
    v6_link = ita_parse_link_next(i_link, ita_parse_ip_next(v6_next_hdr, 1'b1),
                                  CALC_W'(IPV6_HDR_BYTES), {8'd0, v6_next_hdr});
    v6_link.ip_end = v6_ip_end;
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_IPV4) begin
      o_link = v4_link;
      if (version != IP_VERSION_4) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IP_VERSION);
        o_link.hdr_type = HDR_NONE;
      end else if (ihl < IPV4_IHL_MIN) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IPV4_IHL);
        o_link.hdr_type = HDR_NONE;
      end else if (v4_len_bad) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IP_LENGTH);
        o_link.hdr_type = HDR_NONE;
      end else begin
        o_fields = ita_parse_mark(i_fields, PRES_IPV4, i_link.hdr_offset, CALC_W'(v4_hdr_len));
        o_fields.src_ip = {96'd0, v4.src};
        o_fields.dst_ip = {96'd0, v4.dst};
        o_fields.ip_proto = v4_proto;
        o_fields.ip_ttl = v4.ttl;
        o_fields.ip_tos = v4.tos;
        o_fields.ipv4_checksum = v4.checksum;
        o_fields.ip_length = v4_total_len;
        o_fields.fragmented = v4_more_frags || (v4_frag_offset != '0);
      end
    end else if (i_link.hdr_type == HDR_IPV6) begin
      o_link = v6_link;
      if (version != IP_VERSION_6) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IP_VERSION);
        o_link.hdr_type = HDR_NONE;
      end else if (v6_len_bad) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IP_LENGTH);
        o_link.hdr_type = HDR_NONE;
      end else begin
        o_fields = ita_parse_mark(i_fields, PRES_IPV6, i_link.hdr_offset, CALC_W'(IPV6_HDR_BYTES));
        o_fields.src_ip = v6.src;
        o_fields.dst_ip = v6.dst;
        o_fields.ip_proto = v6_next_hdr;
        o_fields.ip_ttl = v6.hop_limit;
        o_fields.ip_tos = v6.tclass;
        o_fields.ip_length = v6_payload_len;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (STAGE != STAGE_L3) begin : g_check_stage
    $error("%m: the IP decoder serves STAGE_L3 only");
  end

endmodule
