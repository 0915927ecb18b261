// ita_parse_ext: IPv6 extension header decoder of parser stages EXT0 and EXT1.
// Takes the stage interface (link, header bytes, fields so far) and returns the link to the
// next header and the fields with the next-header value (ip_proto) and, for a fragment
// header, the fragment flag added. The header announced by next-header value 44 is a
// fragment header of 8 bytes; 0, 43 and 60 are (Hdr Ext Len + 1) * 8 bytes, up to
// IPV6_EXT_MAX_BYTES. A header that runs past the IPv6 payload (link ip_end) is MAL_IPV6_EXT_LEN;
// any other length is parsed (the next header's own checks find it beyond the parse depth).
// A fragment with a non-zero offset ends the chain; a third extension header ends it at the
// parse depth (depth_exceeded). A packet whose link type is not HDR_IPV6_EXT passes unchanged.
// Combinational; no latency, no handshake.
module ita_parse_ext #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_EXT0
) (
    // Stage interface in: this header and the fields so far
    input  ita_parse_pkg::ita_parse_link_t i_link,    // header type, offset, packet position
    /* verilator lint_off UNUSEDSIGNAL */
    input  ita_parse_pkg::ita_parse_hdr_t  i_hdr,     // header bytes (common width: bytes past
                                                      // the fragment offset are not read)
    /* verilator lint_on UNUSEDSIGNAL */
    input  ita_pkg::ita_parse_result_t     i_fields,  // result fields of earlier stages
    // Stage interface out: next header and fields
    output ita_parse_pkg::ita_parse_link_t o_link,    // next header type and offset
    output ita_pkg::ita_parse_result_t     o_fields   // fields with this header's added
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned PRES = (STAGE == STAGE_EXT1) ? PRES_EXT1 : PRES_EXT0;
  localparam bit LAST_EXT = (STAGE == STAGE_EXT1);

  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [HDR_BITS_MAX-1:0] hdr_be;
  ita_parse_ext_hdr_t                    ext;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                  is_frag;
  logic               [             7:0] next_hdr;
  logic               [             7:0] ext_len;
  logic               [            12:0] frag_offset;
  ita_parse_off_t                        hdr_len;
  ita_hdr_e                              next_type;
  logic                                  past_payload;  // the header ends after the IPv6 payload
  logic               [        CALC_W:0] ip_room;  // bytes from the header to the datagram's end
  localparam int unsigned UNIT_W = BPOS_W - 3;  // byte positions in 8-byte units
  logic [UNIT_W-1:0] len_units;  // the header length less 8, in 8-byte units
  logic [BPOS_W-1:0] next_bpos;

  always_comb begin
    hdr_be       = ita_parse_hdr_be(i_hdr);
    ext          = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_ext_hdr_t)];
    // The previous header's next-header value names this header.
    is_frag      = (i_link.hdr_code[7:0] == IPPROTO_FRAGMENT);
    next_hdr     = ext.next_hdr;
    ext_len      = ext.hdr_ext_len;
    frag_offset  = ext.frag_offset;
    // (Hdr Ext Len + 1) * 8: 8 to 2,048 bytes.
    hdr_len      = is_frag ? CALC_W'(FRAG_HDR_BYTES) : CALC_W'({ext_len, 3'b000}) + CALC_W'(8);
    // The next header's byte position (within the parse depth) in 8-byte units, as the next
    // stage's extractor waits for it: position + units + 1 as one narrow subtract of the
    // inverted units (its carry-in adds the first 8 bytes), not an increment and an add.
    len_units    = is_frag ? '0 : UNIT_W'(ext_len);
    next_bpos    = {i_link.hdr_bpos[BPOS_W-1:3] - ~len_units, i_link.hdr_bpos[2:0]};
    // The room comes from the link alone (registers), beside the extractor; a header starts
    // within its datagram (the checks before it), so the room is not negative.
    ip_room      = {1'b0, i_link.ip_end} - {1'b0, i_link.hdr_offset};
    past_payload = ip_room[CALC_W] || ({1'b0, hdr_len} > ip_room);
    if (is_frag && (frag_offset != '0)) begin
      next_type = HDR_NONE;
    end else begin
      next_type = ita_parse_ip_next(next_hdr, 1'b1);
    end
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_IPV6_EXT) begin
      // One offset add from the link and the header length; the length compare and the
      // header count select only the type.
      o_link          = ita_parse_link_next(i_link, next_type, hdr_len, {8'd0, next_hdr});
      o_link.hdr_bpos = next_bpos;
      if (past_payload) begin
        o_fields        = ita_parse_malformed(i_fields, MAL_IPV6_EXT_LEN);
        o_link.hdr_type = HDR_NONE;
      end else begin
        o_fields          = ita_parse_mark(i_fields, PRES, i_link.hdr_offset, hdr_len);
        o_fields.ip_proto = next_hdr;
        if (is_frag) o_fields.fragmented = 1'b1;
        // A third extension header is not parsed: this one is the last parsed header.
        if (LAST_EXT && (next_type == HDR_IPV6_EXT)) begin
          o_fields        = ita_parse_too_deep(o_fields);
          o_link.hdr_type = HDR_NONE;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (!(STAGE inside {STAGE_EXT0, STAGE_EXT1})) begin : g_check_stage
    $error("%m: the extension decoder serves STAGE_EXT0 and STAGE_EXT1 only");
  end

endmodule
