// ita_parse_check: field-by-field comparison of the block's parse result and decision for one
// packet with the reference model's, naming every field that differs. The block's values come
// from the parser and resolver probes (ita_bus_pkt); the model's from ita_switch_model.
// The packet tag is checked against the bus, not against the model (the model has no tags).
class ita_parse_check;
  static function string field(string name, logic [127:0] m, logic [127:0] b);
    if (m === b) return "";
    return $sformatf(" %s (model 0x%0h, block 0x%0h)", name, m, b);
  endfunction

  // The fields of the parse result that differ, as " name (model, block)" items; "" if none.
  static function string parse_diff(ita_pkg::ita_parse_result_t m, ita_pkg::ita_parse_result_t b);
    string s;
    s = "";
    s = {s, field("rx_error", m.rx_error, b.rx_error)};
    s = {s, field("src_port", m.src_port, b.src_port)};
    s = {s, field("frame_len", m.frame_len, b.frame_len)};
    s = {s, field("inject", m.inject, b.inject)};
    s = {s, field("presence", m.presence, b.presence)};
    for (int unsigned h = 0; h < ita_pkg::PRES_W; h++) begin
      s = {s, field($sformatf("hdr_offset[%0d]", h), m.hdr_offset[h], b.hdr_offset[h])};
    end
    s = {s, field("payload_offset", m.payload_offset, b.payload_offset)};
    s = {s, field("dmac", m.dmac, b.dmac)};
    s = {s, field("smac", m.smac, b.smac)};
    s = {s, field("ethertype", m.ethertype, b.ethertype)};
    s = {s, field("vlan[0]", m.vlan[0], b.vlan[0])};
    s = {s, field("vlan[1]", m.vlan[1], b.vlan[1])};
    s = {s, field("mpls[0]", m.mpls[0], b.mpls[0])};
    s = {s, field("mpls[1]", m.mpls[1], b.mpls[1])};
    s = {s, field("src_ip", m.src_ip, b.src_ip)};
    s = {s, field("dst_ip", m.dst_ip, b.dst_ip)};
    s = {s, field("ip_proto", m.ip_proto, b.ip_proto)};
    s = {s, field("ip_ttl", m.ip_ttl, b.ip_ttl)};
    s = {s, field("ip_tos", m.ip_tos, b.ip_tos)};
    s = {s, field("ipv4_checksum", m.ipv4_checksum, b.ipv4_checksum)};
    s = {s, field("ip_length", m.ip_length, b.ip_length)};
    s = {s, field("l4_src_port", m.l4_src_port, b.l4_src_port)};
    s = {s, field("l4_dst_port", m.l4_dst_port, b.l4_dst_port)};
    s = {s, field("tcp_flags", m.tcp_flags, b.tcp_flags)};
    s = {s, field("malformed", m.malformed, b.malformed)};
    s = {s, field("malformed_cause", m.malformed_cause, b.malformed_cause)};
    s = {s, field("fragmented", m.fragmented, b.fragmented)};
    s = {s, field("depth_exceeded", m.depth_exceeded, b.depth_exceeded)};
    s = {s, field("ipv4_cksum_bad", m.ipv4_cksum_bad, b.ipv4_cksum_bad)};
    return s;
  endfunction

  // The resolver's decision against the model's (before the join's tuser-error override):
  // the action, its reason, the destination and queue of a forward or trap, the source port
  // and the length. A forward may take another port the model allows (an entry rewritten
  // while the frame was in flight). A forward's group, flood and mirror fields and its trap
  // reason (TRAP_MIRROR for a mirror to the CPU port) are the model's.
  static function string decision_diff(ita_expect e, ita_pkg::ita_decision_t d,
                                       int unsigned cpu_port);
    string s;
    bit    port_ok;
    s = "";
    s = {s, field("src_port", e.logical_port, d.src_port)};
    s = {s, field("frame_len", e.in.len(), d.frame_len)};
    if (!e.dec_deliver) begin
      s = {s, field("action", ita_pkg::ACT_DROP, d.action)};
      s = {s, field("drop_reason", e.dec_drop_reason, d.drop_reason)};
      return s;
    end
    if (e.dec_trap_reason != ita_pkg::TRAP_NONE && e.dec_trap_reason != ita_pkg::TRAP_MIRROR) begin
      s = {s, field("action", ita_pkg::ACT_TRAP, d.action)};
      s = {s, field("trap_reason", e.dec_trap_reason, d.trap_reason)};
      s = {s, field("dst_port", cpu_port, d.dst_port)};
      return s;
    end
    s       = {s, field("action", ita_pkg::ACT_FORWARD, d.action)};
    port_ok = (d.dst_port == e.dst_port);
    foreach (e.alt_dst[i]) if (d.dst_port == e.alt_dst[i]) port_ok = 1'b1;
    if (!port_ok) s = {s, field("dst_port", e.dst_port, d.dst_port)};
    s = {s, field("queue_id", e.queue_id, d.queue_id)};
    s = {s, field("drop_reason", ita_pkg::DROP_NONE, d.drop_reason)};
    s = {s, field("trap_reason", e.dec_trap_reason, d.trap_reason)};
    s = {s, field("mcast", e.mcast, d.mcast)};
    if (e.mcast) s = {s, field("mcast_group", e.mcast_group, d.mcast_group)};
    s = {s, field("flood", e.flood, d.flood)};
    if (e.flood) s = {s, field("flood_ports", e.flood_ports[ita_pkg::MAX_PORTS:0], d.flood_ports)};
    s = {s, field("edit.bridged", e.bridged_vid >= 0, d.edit.bridged)};
    if (e.bridged_vid >= 0) s = {s, field("edit.vlan_vid", e.bridged_vid, d.edit.vlan_vid)};
    s = {s, field("mirror", e.mirror, d.mirror)};
    if (e.mirror) s = {s, field("mirror_port", e.mirror_port, d.mirror_port)};
    return s;
  endfunction
endclass
