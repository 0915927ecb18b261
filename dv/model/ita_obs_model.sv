// ita_obs_model: the observability unit of the reference model (observability chapter): the
// watermarks (ita_obs_wm_model), the latency histogram (ita_obs_hist_model), the capture
// buffer (ita_obs_cap_model) and the packet tracer (ita_obs_trace_model), with the counter
// freeze state. The switch model owns one; the environment hands it every frame in decision
// order (decision()), with the parse result and decision the block presented, and keeps the
// frames injected with the trace flag for the tracer tests. The block's own timing enters only
// through ita_obs_probe (the interfaces the chapter names as the unit's inputs).
class ita_obs_model;
  ita_pkg::ita_cfg_t  cfg;
  ita_obs_wm_model    wm;
  ita_obs_hist_model  hist;
  ita_obs_cap_model   cap;
  ita_obs_trace_model trace;
  bit                 frozen;
  // Frames injected with the trace flag, and the matching bus packets, in decision order.
  ita_expect          traced             [$];
  ita_bus_pkt         traced_pkt         [$];
  // Every frame in decision order since reset (for the trigger-trace and capture tests).
  ita_expect          by_decision        [$];
  ita_bus_pkt         by_decision_pkt    [$];
  bit                 keep_decisions          = 1'b0;
  // now of the decision of the last capture trigger frame that froze the counters (-1: none).
  longint             trigger_freeze_now;

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg = cfg;
    wm       = new(cfg.num_ports, cfg.queues_per_port);
    hist     = new(ita_pkg::ita_num_queues(cfg));
    cap      = new(cfg.capture_entries);
    trace    = new(cfg);
    reset();
  endfunction

  // State after a reset of the block (the probes' records start again too).
  function void reset();
    ita_obs_probe::clear();
    wm.reset();
    hist.reset();
    cap.reset();
    trace.reset();
    trace.reset_config();
    frozen             = 1'b0;
    trigger_freeze_now = -1;
    traced.delete();
    traced_pkt.delete();
    by_decision.delete();
    by_decision_pkt.delete();
  endfunction

  // Watermarks are fed every cycle only while enabled (the per-cycle work costs simulation
  // time at Edge-switch).
  function void watch_occupancy(bit on);
    ita_obs_probe::wm = on ? wm : null;
  endfunction

  // The parse result of frame e as the model makes it, with the packet tag the core bus gave
  // the frame (the model has no tags).
  static function ita_pkg::ita_parse_result_t model_parse(ita_expect e, ita_bus_pkt pkt);
    ita_pkg::ita_parse_result_t pr;
    pr     = e.pr;
    pr.tag = pkt.tag;
    return pr;
  endfunction

  // The resolver's decision on frame e as the action resolver chapter (rule 9) forms it from
  // the model's verdict: a drop has dst_port and queue_id 0, a trap the CPU port, a group or a
  // flood dst_port 0; the group, flood and mirror fields and the edit's l3_routed and next hop
  // are the model's (the records carry no other edit field; those stay zero here). Taken from the bus: the tag, and a forward's port when the block took another
  // port the model allows (an entry rewritten in flight, alt_dst).
  function ita_pkg::ita_decision_t model_decision(ita_expect e, ita_bus_pkt pkt);
    ita_pkg::ita_decision_t d;
    int unsigned            np;
    np          = cfg.num_ports;
    d           = '0;
    d.tag       = pkt.tag;
    d.src_port  = ita_pkg::ita_port_t'(e.logical_port);
    d.frame_len = ita_pkg::ita_len_t'(e.in.len());
    d.trace     = e.in.is_cpu && e.in.inj.trace;
    if (!e.dec_deliver) begin
      d.action      = ita_pkg::ACT_DROP;
      d.drop_reason = e.dec_drop_reason;
      return d;
    end
    if (e.dec_trap_reason != ita_pkg::TRAP_NONE && e.dec_trap_reason != ita_pkg::TRAP_MIRROR) begin
      d.action      = ita_pkg::ACT_TRAP;
      d.dst_port    = ita_pkg::ita_port_t'(np);
      d.queue_id    = ita_pkg::ita_queue_t'(e.queue_id);
      d.trap_reason = e.dec_trap_reason;
      return d;
    end
    d.action         = ita_pkg::ACT_FORWARD;
    d.dst_port       = ita_pkg::ita_port_t'(e.dst_port);
    d.queue_id       = ita_pkg::ita_queue_t'(e.queue_id);
    d.trap_reason    = e.dec_trap_reason;
    d.mcast          = e.mcast;
    d.mcast_group    = e.mcast ? ita_pkg::MCAST_GROUP_W'(e.mcast_group) : '0;
    d.flood          = e.flood;
    d.mirror         = e.mirror;
    d.mirror_port    = e.mirror ? ita_pkg::ita_port_t'(e.mirror_port) : '0;
    d.edit.l3_routed = e.l3_forward;
    d.edit.nexthop   = e.l3_forward ? ita_pkg::NEXTHOP_W'(e.nexthop) : '0;
    foreach (e.alt_dst[i]) begin
      if (pkt.dec.dst_port == e.alt_dst[i]) begin
        d.dst_port = ita_pkg::ita_port_t'(e.alt_dst[i]);
        if (e.l3_forward && i < e.alt_nh.size()) d.edit.nexthop = ita_pkg::NEXTHOP_W'(e.alt_nh[i]);
      end
    end
    return d;
  endfunction

  // One frame's decision, in bus order, bound to its ingress frame e. The capture buffer is
  // given the model's parse result and decision (the environment compares the block's with
  // them at the parser's and resolver's interfaces).
  function void decision(ita_expect e, ita_bus_pkt pkt);
    longint dec_now;
    bit     trig;
    dec_now = ita_obs_probe::dec_now.exists(int'(pkt.tag)) ? ita_obs_probe::dec_now[int'(pkt.tag)] :
        ita_obs_probe::now;
    trig = cap.decision(
        model_parse(
            e, pkt
        ),
        model_decision(
            e, pkt
        ),
        pkt.tag,
        e.in.data,
        e.in.err,
        e.in.is_cpu,
        dec_now
    );
    if (trig && cap.freeze_en) begin
      frozen             = 1'b1;
      trigger_freeze_now = dec_now;
    end
    if (e.in.is_cpu && e.in.inj.trace) begin
      traced.push_back(e);
      traced_pkt.push_back(pkt);
    end
    if (keep_decisions) begin
      by_decision.push_back(e);
      by_decision_pkt.push_back(pkt);
    end
  endfunction
endclass
