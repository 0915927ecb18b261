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
    trace    = new(cfg.num_ports, cfg.queues_per_port);
    reset();
  endfunction

  // State after a reset of the block (the probes' records start again too).
  function void reset();
    ita_obs_probe::clear();
    wm.reset();
    hist.reset();
    cap.reset();
    trace.reset();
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

  // One frame's decision, in bus order, bound to its ingress frame e.
  function void decision(ita_expect e, ita_bus_pkt pkt);
    longint dec_now;
    bit     trig;
    dec_now = ita_obs_probe::dec_now.exists(int'(pkt.tag)) ? ita_obs_probe::dec_now[int'(pkt.tag)] :
        ita_obs_probe::now;
    trig = cap.decision(pkt.result, pkt.dec, pkt.tag, e.in.data, e.in.err, pkt.injected, dec_now);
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
