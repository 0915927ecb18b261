// ita_acl_key: builds the ACL lookup keys of one parse result (ACL chapter, "Key").
// Both keys hold the same fields: ingress port, outer VID (zero when untagged), EtherType, IP
// source and destination (32 bits of each in the IPv4 key, 128 in the IPv6 key), protocol,
// traffic class, the flag byte, L4 ports, TCP flags and one bit per L4 port range checker
// (lo <= port <= hi on the source or destination port, as ACL_RANGE_SEL chooses).
// Latency: combinational (the caller registers the keys). Handshakes: none.
module ita_acl_key
  import ita_pkg::*;
  import ita_acl_pkg::*;
(
    input  ita_parse_result_t i_parse,
    input  ita_acl_cfg_t      i_cfg,
    output ita_acl_key6_t     o_key6,
    output ita_acl_key4_t     o_key4
);

  ita_acl_flags_t                  flags;
  logic           [ACL_RANGES-1:0] range_hit;

  always_comb begin : p_flags
    flags            = '0;
    flags.vlan       = i_parse.presence[PRES_VLAN0];
    flags.ipv4       = i_parse.presence[PRES_IPV4];
    flags.ipv6       = i_parse.presence[PRES_IPV6];
    flags.tcp        = i_parse.presence[PRES_TCP];
    flags.udp        = i_parse.presence[PRES_UDP];
    flags.fragmented = i_parse.fragmented;
    flags.malformed  = i_parse.malformed;
    flags.mpls       = i_parse.presence[PRES_MPLS0];
  end

  // Range checkers: two 16-bit compares each, in parallel with the key multiplexers.
  for (genvar n = 0; n < ACL_RANGES; n++) begin : g_range
    logic [15:0] l4_port;
    assign l4_port      = i_cfg.range_dst[n] ? i_parse.l4_dst_port : i_parse.l4_src_port;
    assign range_hit[n] = (l4_port >= i_cfg.range_lo[n]) && (l4_port <= i_cfg.range_hi[n]);
  end

  always_comb begin : p_key6
    o_key6           = '0;
    o_key6.range     = range_hit;
    o_key6.tcp_flags = i_parse.tcp_flags;
    o_key6.l4_dst    = i_parse.l4_dst_port;
    o_key6.l4_src    = i_parse.l4_src_port;
    o_key6.flags     = flags;
    o_key6.tos       = i_parse.ip_tos;
    o_key6.proto     = i_parse.ip_proto;
    o_key6.dst_ip    = i_parse.dst_ip;
    o_key6.src_ip    = i_parse.src_ip;
    o_key6.ethertype = i_parse.ethertype;
    o_key6.vid       = i_parse.presence[PRES_VLAN0] ? i_parse.vlan[0].vid : '0;
    o_key6.port      = i_parse.src_port;
  end

  always_comb begin : p_key4
    o_key4           = '0;
    o_key4.range     = o_key6.range;
    o_key4.tcp_flags = o_key6.tcp_flags;
    o_key4.l4_dst    = o_key6.l4_dst;
    o_key4.l4_src    = o_key6.l4_src;
    o_key4.flags     = o_key6.flags;
    o_key4.tos       = o_key6.tos;
    o_key4.proto     = o_key6.proto;
    o_key4.dst_ip    = o_key6.dst_ip[31:0];
    o_key4.src_ip    = o_key6.src_ip[31:0];
    o_key4.ethertype = o_key6.ethertype;
    o_key4.vid       = o_key6.vid;
    o_key4.port      = o_key6.port;
  end

  // The key takes the lookup fields only; the profiles are the match stage's.
  logic unused_key;
  assign unused_key = ^{i_parse, i_cfg};

endmodule
