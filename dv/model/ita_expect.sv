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
  bit trap;
  ita_pkg::ita_trap_reason_e trap_reason;
  ita_pkg::ita_drop_reason_e drop_reason;
  bit ingress_drop;  // dropped before the core bus
  bit has_qid;  // a queue was chosen (for queue drop counters)
  bit routed;  // a routed frame (rule 5 decided it)
  bit l3_forward;  // forwarded by a route (l3_routed in the decision)
  int unsigned nexthop;  // the route's next hop, when one was found
  int unsigned stack_class;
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

  function string sprint();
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
