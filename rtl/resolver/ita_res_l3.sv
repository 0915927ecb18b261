// ita_res_l3: the routing checks of the action resolver's stage A (combinational). Decides
// whether a parse result is a routed frame (destination MAC equal to the ingress port's router
// MAC, IPv4 or IPv6 with its family enabled; a frame past the parse depth to a router MAC with
// either family enabled), gives the drops of rule 3 that apply to routed frames only (past the
// parse depth under PARSE_CTRL.depth_drop, a bad IPv4 header checksum), applies the traps that
// need no lookup in their priority order (past the parse depth, addressed to the router, TTL or
// hop limit 0 or 1, IPv4 options), and builds the route lookup request of a routed frame that
// passed them.
// Latency: none (the resolver registers the outputs). Handshakes: none.
module ita_res_l3
  import ita_pkg::*;
  import ita_lpm_pkg::*;
  import ita_res_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  ita_parse_result_t          i_parse,
    input  logic                       i_lookup,      // the frame reaches rule 5
    input  ita_mac_t          [NA-1:0] i_router_mac,
    input  ita_l3_cfg_t                i_l3_cfg,
    output res_route_ctx_t             o_route,
    output ita_drop_reason_e           o_pre_drop,    // rule 3: DROP_NONE, or the drop
    output logic                       o_lkp_valid,   // with i_lookup: look the route up
    output ita_lpm_req_t               o_lkp
);

  localparam int unsigned IPV4_HDR_MIN = IPV4_MIN_BYTES;

  logic        is_v4;
  logic        is_v6;
  ita_mac_t    router_mac;
  logic        to_router;
  logic        ttl_expired;
  ita_offset_t ipv4_end;
  ita_offset_t ipv4_hdr_bytes;
  logic        ipv4_options;
  logic        for_router;  // destination MAC is the ingress port's router MAC
  logic        depth_routed;  // past the parse depth, for the router: PARSE_CTRL decides

  assign is_v4 = i_parse.presence[PRES_IPV4] && i_l3_cfg.v4_enable;
  assign is_v6 = i_parse.presence[PRES_IPV6] && i_l3_cfg.v6_enable;
  // A port index past the CPU port has no router MAC (the frame is bridged).
  assign router_mac = (32'(i_parse.src_port) < NA) ? i_router_mac[i_parse.src_port] : '0;

  assign to_router = (is_v4 && i_l3_cfg.trap_router_ipv4
                      && (i_parse.dst_ip[31:0] == i_l3_cfg.router_ipv4))
                  || (is_v6 && i_l3_cfg.trap_router_ipv6
                      && (i_parse.dst_ip == i_l3_cfg.router_ipv6));
  assign ttl_expired = (i_parse.ip_ttl <= 8'd1);
  assign for_router = (i_parse.dmac == router_mac);
  assign depth_routed = for_router && i_parse.depth_exceeded
                     && (i_l3_cfg.v4_enable || i_l3_cfg.v6_enable);

  // Rule 3: a routed frame past the parse depth (drop policy) or with a bad IPv4 checksum is
  // dropped before any lookup; the two never meet (an IPv4 stack ends within the depth).
  always_comb begin
    if (depth_routed && i_l3_cfg.parse_depth_drop) begin
      o_pre_drop = DROP_PARSE_DEPTH;
    end else if (for_router && is_v4 && i_parse.ipv4_cksum_bad) begin
      o_pre_drop = DROP_IPV4_CHECKSUM;
    end else begin
      o_pre_drop = DROP_NONE;
    end
  end

  // IPv4 header length: from the header's offset to the next parsed header or the payload.
  always_comb begin
    if (i_parse.presence[PRES_TCP]) begin
      ipv4_end = i_parse.hdr_offset[PRES_TCP];
    end else if (i_parse.presence[PRES_UDP]) begin
      ipv4_end = i_parse.hdr_offset[PRES_UDP];
    end else begin
      ipv4_end = i_parse.payload_offset;
    end
  end

  assign ipv4_hdr_bytes = ipv4_end - i_parse.hdr_offset[PRES_IPV4];
  assign ipv4_options   = is_v4 && (32'(ipv4_hdr_bytes) > IPV4_HDR_MIN);

  // Rules 5a to 5c in priority order.
  always_comb begin
    o_route           = '0;
    o_route.routed    = i_lookup && for_router && (is_v4 || is_v6 || depth_routed);
    o_route.miss_trap = i_l3_cfg.miss_trap;
    o_route.trap      = TRAP_NONE;
    if (depth_routed) begin
      o_route.trap = TRAP_PARSE_DEPTH;
    end else if (to_router) begin
      o_route.trap = TRAP_ROUTER_IP;
    end else if (ttl_expired) begin
      o_route.trap = TRAP_TTL_EXPIRED;
    end else if (ipv4_options && i_l3_cfg.trap_ipv4_options) begin
      o_route.trap = TRAP_IP_OPTIONS;
    end
  end

  // The routing checks read only the L2 addresses, presence, offsets, addresses and TTL.
  logic unused_parse;
  assign unused_parse = ^i_parse;

  assign o_lkp_valid = o_route.routed && (o_route.trap == TRAP_NONE);
  assign o_lkp.ipv6 = is_v6;
  assign o_lkp.key   = is_v6 ? i_parse.dst_ip[IP_ADDR_W-1-:LPM_KEY_W] :
                               LPM_KEY_W'(i_parse.dst_ip[31:0]);

endmodule
