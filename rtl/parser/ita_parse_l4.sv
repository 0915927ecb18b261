// ita_parse_l4: TCP and UDP header decoder of parser stage L4, the last stage.
// Takes the stage interface (link, header bytes, fields so far) and returns the link (the
// chain ends: HDR_NONE at the payload offset) and the fields with the ports, the TCP flags
// and the payload offset (TCP data offset * 4, UDP 8) added. Checks, first failing one wins:
// truncation, parse depth, TCP data offset below 5 or UDP length below 8 (MAL_L4_HEADER), the
// TCP header or the UDP datagram (unfragmented packets) past the IP payload (MAL_L4_LENGTH).
// A failing header is not parsed. A packet whose link type is neither HDR_TCP nor HDR_UDP
// passes unchanged.
// Combinational; no latency, no handshake.
module ita_parse_l4 #(
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_L4
) (
    // Stage interface in: this header and the fields so far
    input ita_parse_pkg::ita_parse_link_t i_link,  // header type, offset, packet position
    // i_link's room to the datagram's end, ip_end - hdr_offset (negative in the top bit),
    // computed by the stage from the link before its register
    input logic [ita_parse_pkg::CALC_W:0] i_room,
    /* verilator lint_off UNUSEDSIGNAL */
    input ita_parse_pkg::ita_parse_hdr_t i_hdr,  // header bytes (TCP sequence numbers and
                                                 // reserved bits are not read)
    /* verilator lint_on UNUSEDSIGNAL */
    input ita_pkg::ita_parse_result_t i_fields,  // result fields of earlier stages
    // Stage interface out: next header and fields
    output ita_parse_pkg::ita_parse_link_t o_link,  // HDR_NONE after this header
    output ita_pkg::ita_parse_result_t o_fields  // fields with this header's added
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam logic [3:0] TCP_DOFF_MIN = 4'(TCP_MIN_BYTES / 4);
  localparam logic [15:0] UDP_LEN_MIN = 16'(UDP_HDR_BYTES);

  // Header bytes and fields this decoder does not read are left unused.
  /* verilator lint_off UNUSEDSIGNAL */
  logic               [HDR_BITS_MAX-1:0] hdr_be;
  ita_parse_tcp_hdr_t                    tcp;
  ita_parse_udp_hdr_t                    udp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic               [             3:0] data_offset;
  logic               [             7:0] tcp_hdr_len;
  logic               [            15:0] udp_len;
  logic                                  tcp_past;  // the TCP header runs past the IP payload
  logic                                  udp_past;  // the UDP datagram runs past the IP payload
  logic               [      CALC_W-1:0] room;  // the room when not negative

  always_comb begin
    hdr_be      = ita_parse_hdr_be(i_hdr);
    tcp         = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_tcp_hdr_t)];
    udp         = hdr_be[HDR_BITS_MAX-1-:$bits(ita_parse_udp_hdr_t)];
    data_offset = tcp.data_offset;
    tcp_hdr_len = {2'b00, data_offset, 2'b00};
    udp_len     = udp.length;
    // A header or datagram past the IP payload is longer than the room (the link's subtract
    // was made in the cycle before): one compare with the length, no add in this cycle.
    room        = i_room[CALC_W-1:0];
    tcp_past    = i_room[CALC_W] || (CALC_W'(tcp_hdr_len) > room);
    // A first fragment's UDP length counts the whole datagram, not this fragment.
    udp_past    = !i_fields.fragmented && (i_room[CALC_W] || (udp_len > 16'(room)));
  end

  always_comb begin
    o_link   = i_link;
    o_fields = i_fields;
    if (i_link.hdr_type == HDR_TCP) begin
      o_link.hdr_type = HDR_NONE;
      if (data_offset < TCP_DOFF_MIN) begin
        o_fields = ita_parse_malformed(i_fields, MAL_L4_HEADER);
      end else if (tcp_past) begin
        o_fields = ita_parse_malformed(i_fields, MAL_L4_LENGTH);
      end else begin
        o_fields = ita_parse_mark(i_fields, PRES_TCP, i_link.hdr_offset, CALC_W'(tcp_hdr_len));
        o_fields.l4_src_port = tcp.src_port;
        o_fields.l4_dst_port = tcp.dst_port;
        o_fields.tcp_flags = tcp.flags;
        o_link = ita_parse_link_next(i_link, HDR_NONE, CALC_W'(tcp_hdr_len), i_link.hdr_code);
      end
    end else if (i_link.hdr_type == HDR_UDP) begin
      o_link.hdr_type = HDR_NONE;
      if (udp_len < UDP_LEN_MIN) begin
        o_fields = ita_parse_malformed(i_fields, MAL_L4_HEADER);
      end else if (udp_past) begin
        o_fields = ita_parse_malformed(i_fields, MAL_L4_LENGTH);
      end else begin
        o_fields = ita_parse_mark(i_fields, PRES_UDP, i_link.hdr_offset, CALC_W'(UDP_HDR_BYTES));
        o_fields.l4_src_port = udp.src_port;
        o_fields.l4_dst_port = udp.dst_port;
        o_link = ita_parse_link_next(i_link, HDR_NONE, CALC_W'(UDP_HDR_BYTES), i_link.hdr_code);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (STAGE != STAGE_L4) begin : g_check_stage
    $error("%m: the L4 decoder serves STAGE_L4 only");
  end

endmodule
