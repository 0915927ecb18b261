// ita_expect: the reference model's verdict on one ingress frame, and the scoreboard's record
// of what became of it. A delivered frame is expected on egress port dst_port (the CPU port
// for a trap, with the trap header fields) in order with the other frames of the same
// (ingress port, queue); a dropped frame carries its drop reason and where it was dropped.
// alt_dst lists further egress ports the frame may take instead (a table entry rewritten
// while the frame was in flight); ingress_port is the port the frame arrived on (the CPU port
// for an injected frame).
class ita_expect;
  ita_frame in;
  ita_pkg::ita_parse_result_t pr;
  bit parsed;  // the frame reached the parser (pr valid)
  int unsigned ingress_port;
  int unsigned logical_port;  // port used for lookup and counting (src_port of injects)
  bit deliver;
  int unsigned dst_port;
  int unsigned queue_id;
  int unsigned qid;
  int unsigned alt_dst[$];
  int unsigned alt_nh[$];  // next hop of each alt_dst of a routed frame
  // The frame the copy must leave with on each egress port it may take (the packet editor's
  // output, ita_edit_model); a port without an entry expects the ingress bytes.
  ita_frame exp_out[int unsigned];
  bit trap;
  ita_pkg::ita_trap_reason_e trap_reason;
  ita_pkg::ita_drop_reason_e drop_reason;
  bit ingress_drop;  // dropped before the core bus
  bit has_qid;  // a queue was chosen (for queue drop counters)
  bit routed;  // a routed frame (rule 5 decided it)
  bit l3_forward;  // forwarded by a route (l3_routed in the decision)
  int unsigned nexthop;  // the route's next hop, when one was found
  int unsigned stack_class;
  int acl_rule = -1;  // the ternary ACL rule the frame matched (-1: none or not looked up)
  // Load balancing (load-balancing chapter, "Trace"): the frame's flow hash; the ECMP group of
  // rule 5e2 and its chosen member (-1: none); the LAG group the deciding rule's destination
  // port named and its chosen member (-1: none).
  logic [31:0] flow_hash;
  bit ecmp;
  int unsigned ecmp_group;
  int ecmp_member = -1;
  bit lag;
  int unsigned lag_group;
  int lag_member = -1;
  bit dscp_set;  // a forward whose ACL rule rewrites the DSCP (packet editor rule 7)
  logic [5:0] dscp;
  // Replication (multicast replicator chapter): the decision's group, flood and mirror
  // fields; a replicated decision's copies (each an expectation of its own, in slot order).
  // A copy names its packet (parent), its mirror flag, and whether it may also not come
  // (optional: a group changed while the frame was in flight). rep_handoff: the block handed
  // the packet to the replicator (1), did not (0), or no probe saw it (-1).
  bit mcast;
  int unsigned mcast_group;
  bit flood;
  bit [15:0] flood_ports;  // a flood: the flood domain (all ones without one)
  int bridged_vid = -1;  // a forward of the bridging rules: its VLAN (-1: not bridged)
  bit mirror;
  int unsigned mirror_port;
  bit replicated;
  ita_expect copies[$];
  bit is_copy;
  bit mirror_copy;
  bit optional;
  ita_expect parent;
  int rep_handoff;
  int unsigned rep_copies;  // N of the block's first copy, when rep_handoff is 1
  int unsigned ver_mask;  // a copy of a group in change: the versions that make it
  int unsigned ver_all;  // a packet of a group in change: one bit per version
  int unsigned ver_fit;  // the versions that fit the copies the replicator sent (0: not seen)
  // The resolver's decision as the model makes it, before the join's tuser-error override.
  bit dec_deliver;
  ita_pkg::ita_drop_reason_e dec_drop_reason;
  ita_pkg::ita_trap_reason_e dec_trap_reason;
  // The block's view of the frame (parser and resolver probes), once bound to it.
  bit blk_seen;
  ita_pkg::ita_pkt_tag_t blk_tag;
  ita_pkg::ita_parse_result_t blk_pr;
  ita_pkg::ita_decision_t blk_dec;
  string blk_diff;  // the fields in which the block and the model differ ("" if none)
  // Released by a queue's stop-and-flush command while queued (set by the test that flushes):
  // counted as enqueued and dropped with DROP_QUEUE_FLUSH on its queue, never delivered.
  bit flushed = 1'b0;
  // Scoreboard state.
  bit matched;
  bit missing;
  int unsigned lists_left;  // expectation FIFOs still holding this frame
  int unsigned out_port;
  ita_frame out;

  function new(ita_frame in);
    this.in         = in;
    parsed          = 1'b0;
    pr              = '0;
    ingress_port    = in.port;
    logical_port    = in.port;
    deliver         = 1'b0;
    dst_port        = 0;
    queue_id        = 0;
    qid             = 0;
    trap            = 1'b0;
    trap_reason     = ita_pkg::TRAP_NONE;
    drop_reason     = ita_pkg::DROP_NONE;
    ingress_drop    = 1'b0;
    has_qid         = 1'b0;
    routed          = 1'b0;
    l3_forward      = 1'b0;
    nexthop         = 0;
    stack_class     = 0;
    mcast           = 1'b0;
    mcast_group     = 0;
    flood           = 1'b0;
    mirror          = 1'b0;
    mirror_port     = 0;
    replicated      = 1'b0;
    is_copy         = 1'b0;
    mirror_copy     = 1'b0;
    optional        = 1'b0;
    parent          = null;
    rep_handoff     = -1;
    rep_copies      = 0;
    ver_mask        = 0;
    ver_all         = 0;
    ver_fit         = 0;
    dec_deliver     = 1'b0;
    dec_drop_reason = ita_pkg::DROP_NONE;
    dec_trap_reason = ita_pkg::TRAP_NONE;
    blk_seen        = 1'b0;
    blk_tag         = '0;
    blk_pr          = '0;
    blk_dec         = '0;
    blk_diff        = "";
    matched         = 1'b0;
    missing         = 1'b0;
    lists_left      = 0;
    out_port        = 0;
    out             = null;
  endfunction

  function ita_frame out_for(int unsigned port);
    if (exp_out.exists(port)) return exp_out[port];
    return in;
  endfunction

  function bit out_matches(ita_frame f);
    ita_frame x;
    x = out_for(f.port);
    return x.same_bytes(f);
  endfunction

  function string sprint();
    if (replicated) begin
      string s;
      s = "";
      // A string-valued ?: is padded to its longer operand by this simulator.
      foreach (copies[i]) begin
        s = {s, $sformatf(" %0d/%0d", copies[i].dst_port, copies[i].queue_id)};
        if (copies[i].mirror_copy) s = {s, "m"};
        if (copies[i].optional) s = {s, "?"};
        if (copies[i].matched) s = {s, "+"};
      end
      return $sformatf("%s -> %0d copies:%s", in.sprint(), copies.size(), s);
    end
    if (is_copy) begin
      string m;
      m = "";
      if (mirror_copy) m = " (mirror)";
      return $sformatf("%s -> copy port %0d queue %0d%s", in.sprint(), dst_port, queue_id, m);
    end
    if (deliver) begin
      return $sformatf(
          "%s -> port %0d queue %0d%s",
          in.sprint(),
          dst_port,
          queue_id,
          trap ? $sformatf(
              " (trap %s)", trap_reason.name()
          ) : ""
      );
    end
    return $sformatf("%s -> drop %s", in.sprint(), drop_reason.name());
  endfunction
endclass
