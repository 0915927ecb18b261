// ita_parse_mpls: MPLS label decoder of parser stages MPLS0 (top label) and MPLS1.
// Takes the stage interface (link, header bytes, fields so far) and returns the link to the
// next header and the fields with the label (label, TC, bottom of stack, TTL) added. Without
// bottom of stack the next header is another label; after the second label the chain ends at
// the parse depth (depth_exceeded, not malformed). With bottom of stack the high nibble of the
// byte after the label selects IPv4 (4) or IPv6 (6); any other nibble, or no byte after the
// label, ends the chain.
// A packet whose link type is not HDR_MPLS passes unchanged.
// Combinational; no latency, no handshake.
module ita_parse_mpls #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_MPLS0
) (
    // Stage interface in: this header and the fields so far
    input  ita_parse_pkg::ita_parse_link_t i_link,    // header type, offset, packet position
    /* verilator lint_off UNUSEDSIGNAL */
    input  ita_parse_pkg::ita_parse_hdr_t  i_hdr,     // header bytes (common width: bytes past
                                                      // this header are not read)
    /* verilator lint_on UNUSEDSIGNAL */
    input  ita_pkg::ita_parse_result_t     i_fields,  // result fields of earlier stages
    // Stage interface out: next header and fields
    output ita_parse_pkg::ita_parse_link_t o_link,    // next header type and offset
    output ita_pkg::ita_parse_result_t     o_fields   // fields with this header's added
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned LABEL = (STAGE == STAGE_MPLS1) ? 1 : 0;
  localparam int unsigned PRES = (STAGE == STAGE_MPLS1) ? PRES_MPLS1 : PRES_MPLS0;
  localparam bit LAST_LABEL = (STAGE == STAGE_MPLS1);
  localparam logic [3:0] IP_VERSION_4 = 4'd4;
  localparam logic [3:0] IP_VERSION_6 = 4'd6;

  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [HDR_BITS_MAX-1:0] hdr_be;
  ita_parse_mpls_hdr_t                    mpls;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [      CALC_W-1:0] frame_len;
  ita_mpls_label_t                        label;
  logic                [             3:0] version;
  ita_hdr_e                               after_bos;

  always_comb begin
    hdr_be      = ita_parse_hdr_be(i_hdr);
    mpls        = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_mpls_hdr_t)];
    frame_len   = CALC_W'(i_link.frame_len);
    label.label = mpls.label;
    label.tc    = mpls.tc;
    label.bos   = mpls.bos;
    label.ttl   = mpls.ttl;
    version     = mpls.next_version;
    // The byte after a bottom-of-stack label starts the payload; its version nibble names it.
    if (ita_parse_beyond(i_link.hdr_offset, MPLS_PEEK_BYTE + 1, frame_len)) begin
      after_bos = HDR_NONE;
    end else if (version == IP_VERSION_4) begin
      after_bos = HDR_IPV4;
    end else if (version == IP_VERSION_6) begin
      after_bos = HDR_IPV6;
    end else begin
      after_bos = HDR_NONE;
    end
  end

  // The next header is 4 bytes on whatever the label says: one offset add, from the link
  // alone, and the bottom-of-stack bit selects only the type and the code. The next stage's
  // extractor (the second label's, always 4 bytes after this one) so waits for no byte of
  // this label.
  ita_hdr_e        next_type;
  logic     [15:0] next_code;

  always_comb begin
    if (label.bos) begin
      next_type = after_bos;
      next_code = {12'd0, version};
    end else begin
      // A third label is not parsed: this label is the last parsed header.
      next_type = LAST_LABEL ? HDR_NONE : HDR_MPLS;
      next_code = i_link.hdr_code;
    end
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_MPLS) begin
      o_fields = ita_parse_mark(i_fields, PRES, i_link.hdr_offset, CALC_W'(MPLS_LABEL_BYTES));
      o_fields.mpls[LABEL] = label;
      o_link = ita_parse_link_next(i_link, next_type, CALC_W'(MPLS_LABEL_BYTES), next_code);
      if (LAST_LABEL && !label.bos) o_fields = ita_parse_too_deep(o_fields);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (!(STAGE inside {STAGE_MPLS0, STAGE_MPLS1})) begin : g_check_stage
    $error("%m: the MPLS decoder serves STAGE_MPLS0 and STAGE_MPLS1 only");
  end

endmodule
