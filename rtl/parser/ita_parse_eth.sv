// ita_parse_eth: Ethernet header decoder of the parser's first stage.
// Takes the stage interface (link with the header type, offset and packet position, the
// header bytes, the result fields of earlier stages) and returns the link to the next header
// and the fields with the destination and source MAC and the ethertype added. The next
// header is a VLAN tag (0x8100, 0x88A8), an MPLS label (0x8847, 0x8848), IPv4 (0x0800), IPv6
// (0x86DD) or none. A packet whose link type is not HDR_ETH passes unchanged.
// Combinational; no latency, no handshake.
module ita_parse_eth #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_ETH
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

  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [HDR_BITS_MAX-1:0] hdr_be;
  /* verilator lint_on UNUSEDSIGNAL */
  ita_parse_eth_hdr_t                    eth;
  logic               [            15:0] etype;

  always_comb begin
    hdr_be = ita_parse_hdr_be(i_hdr);
    eth    = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_eth_hdr_t)];
    etype  = eth.ethertype;
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_ETH) begin
      o_fields = ita_parse_mark(i_fields, PRES_ETH, i_link.hdr_offset, CALC_W'(ETH_HDR_BYTES));
      o_fields.dmac = eth.dmac;
      o_fields.smac = eth.smac;
      o_fields.ethertype = etype;
      o_link = ita_parse_link_next(i_link, ita_parse_l2_next(etype), CALC_W'(ETH_HDR_BYTES), etype);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (STAGE != STAGE_ETH) begin : g_check_stage
    $error("%m: the Ethernet decoder serves STAGE_ETH only");
  end

endmodule
