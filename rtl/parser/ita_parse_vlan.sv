// ita_parse_vlan: VLAN tag decoder of parser stages VLAN0 (outer tag) and VLAN1 (inner tag).
// Takes the stage interface (link, header bytes, fields so far) and returns the link to the
// next header and the fields with the tag (PCP, DEI, VID, and whether the TPID announcing it
// was 0x88A8) and the ethertype after the tag added. A tag announcing a third tag ends the
// chain at the parse depth (depth_exceeded, not malformed). A packet whose link type is not
// HDR_VLAN passes unchanged.
// Combinational; no latency, no handshake.
module ita_parse_vlan #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_VLAN0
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

  localparam int unsigned TAG = (STAGE == STAGE_VLAN1) ? 1 : 0;
  localparam int unsigned PRES = (STAGE == STAGE_VLAN1) ? PRES_VLAN1 : PRES_VLAN0;
  localparam bit LAST_TAG = (STAGE == STAGE_VLAN1);

  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                [HDR_BITS_MAX-1:0] hdr_be;
  /* verilator lint_on UNUSEDSIGNAL */
  ita_parse_vlan_hdr_t                    vlan;
  logic                [            15:0] inner_type;
  ita_hdr_e                               next_type;
  ita_vlan_tag_t                          tag;

  always_comb begin
    hdr_be     = ita_parse_hdr_be(i_hdr);
    vlan       = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_vlan_hdr_t)];
    inner_type = vlan.inner_type;
    next_type  = ita_parse_l2_next(inner_type);
    tag.pcp    = vlan.pcp;
    tag.dei    = vlan.dei;
    tag.vid    = vlan.vid;
    tag.qinq   = (i_link.hdr_code == ETYPE_QINQ);
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_VLAN) begin
      o_fields = ita_parse_mark(i_fields, PRES, i_link.hdr_offset, CALC_W'(VLAN_TAG_BYTES));
      o_fields.vlan[TAG] = tag;
      o_fields.ethertype = inner_type;
      o_link = ita_parse_link_next(i_link, next_type, CALC_W'(VLAN_TAG_BYTES), inner_type);
      // A third tag is not parsed: this tag is the last parsed header.
      if (LAST_TAG && (next_type == HDR_VLAN)) begin
        o_fields        = ita_parse_too_deep(o_fields);
        o_link.hdr_type = HDR_NONE;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (!(STAGE inside {STAGE_VLAN0, STAGE_VLAN1})) begin : g_check_stage
    $error("%m: the VLAN decoder serves STAGE_VLAN0 and STAGE_VLAN1 only");
  end

endmodule
