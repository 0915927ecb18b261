// ita_switch_model: the transaction-level reference model of the whole pipeline.
// For every frame that completed on an ingress stream it decides what the block must do:
// the ingress aggregator's drops (runt, oversize; overflow is timing-dependent and accounted
// by the scoreboard), the parse (ita_parse_model), the resolver's decision
// (ita_resolver_model over the model's MAC table and configuration), the join's order of drop
// reasons (the stored packet's abort reason, here a tuser error, before the decision's), the
// queue (qid = dst_port * queues_per_port + queue_id) and the counters it implies.
class ita_switch_model;
  ita_pkg::ita_cfg_t  cfg;
  ita_mac_table_model mac;
  ita_resolver_model  res;
  ita_counter_model   cnt;
  ita_l3_model        l3;
  int unsigned        np;
  bit                 learning       = 1'b1;  // the model learns from the frames it processes
  // Learn outcomes of the model since the last reset.
  longint unsigned    n_learn_new;
  longint unsigned    n_learn_moves;
  longint unsigned    n_learn_limit;

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg = cfg;
    np       = cfg.num_ports;
    mac      = new();
    res      = new(cfg, mac);
    l3       = new(cfg);
    res.l3   = l3;
    cnt      = new();
  endfunction

  // State after a reset of the block: registers at their reset values, empty table, zero
  // counters.
  function void reset();
    res.reset();
    l3.reset();
    mac.clear();
    cnt.clear();
    n_learn_new   = 0;
    n_learn_moves = 0;
    n_learn_limit = 0;
  endfunction

  function ita_expect process(ita_frame f);
    ita_expect                 e;
    ita_pkg::ita_inject_meta_t meta;
    int unsigned               len;
    e    = new(f);
    len  = f.len();
    meta = '0;
    if (f.is_cpu) begin
      meta.injected  = 1'b1;
      meta.bypass    = f.inj.bypass;
      meta.trace     = f.inj.trace;
      meta.dst_port  = f.inj.dst_port;
      meta.queue_id  = f.inj.queue_id;
      e.logical_port = f.inj.bypass ? np : f.inj.src_port;
    end
    // Ingress aggregator.
    if (len < ita_pkg::FRAME_MIN_BYTES) begin
      ingress_drop(e, ita_pkg::DROP_RUNT);
      return e;
    end
    if (len > ita_pkg::FRAME_MAX_BYTES) begin
      ingress_drop(e, ita_pkg::DROP_OVERSIZE);
      return e;
    end
    // Parser and resolver.
    e.parsed      = 1'b1;
    e.pr          = ita_parse_model::parse(f.data, e.logical_port, meta);
    // The aggregator marks the frame's tuser error at its start (the parser carries it).
    e.pr.rx_error = f.err;
    res.resolve(e.pr, e);
    e.dec_deliver     = e.deliver;
    e.dec_drop_reason = e.drop_reason;
    e.dec_trap_reason = e.trap_reason;
    // A frame with a tuser error is dropped before the lookup and never learns.
    if (learning && res.learn_valid && !f.err) begin
      case (mac.learn(
          res.learn_vid, res.learn_mac, res.learn_port, res.port_cfg[res.learn_port].learn_limit
      ))
        1:       n_learn_new++;
        2:       n_learn_moves++;
        3:       n_learn_limit++;
        default: ;
      endcase
    end
    // Join: a tuser error aborts the stored packet; its reason comes first.
    if (f.err) begin
      e.deliver     = 1'b0;
      e.drop_reason = ita_pkg::DROP_RX_ERROR;
    end
    return e;
  endfunction

  function void ingress_drop(ita_expect e, ita_pkg::ita_drop_reason_e reason);
    e.ingress_drop = 1'b1;
    e.deliver      = 1'b0;
    e.drop_reason  = reason;
    e.has_qid      = 1'b0;
  endfunction

  // Counters implied by one verdict. missing: the frame was expected but not delivered; it
  // is counted as a join drop of unknown (timing-dependent) reason, reason DROP_NONE here.
  // Receive and pre-bus drops count on the physical port (the CPU port for every injected
  // frame, ingress aggregator chapter); join drops on the packet's ingress port as the core
  // knows it, the logical port of a pipeline injection (queue manager chapter).
  function void count(ita_counter_model cnt, ita_expect e, bit missing);
    int unsigned len;
    len = e.in.len();
    if (e.ingress_drop) begin
      cnt.idrop(e.ingress_port, e.drop_reason, len);
      return;
    end
    cnt.rx(e.ingress_port, len);
    if (e.flushed) begin
      cnt.enq(e.qid, len);
      cnt.drop(e.logical_port, ita_pkg::DROP_QUEUE_FLUSH, e.qid, len);
      return;
    end
    if (e.deliver && !missing) begin
      int unsigned qid;
      // A frame allowed on another port (a table entry rewritten in flight) counts on the
      // queue of the port that took it.
      qid = e.qid;
      if (e.matched && e.out_port != e.dst_port)
        qid = e.out_port * cfg.queues_per_port + e.queue_id;
      cnt.enq(qid, len);
      cnt.deq(qid, len);
    end else if (e.deliver && missing) begin
      cnt.drop(e.logical_port, ita_pkg::DROP_NONE, e.qid, len);
    end else begin
      cnt.drop(e.logical_port, e.drop_reason, e.has_qid ? int'(e.qid) : -1, len);
    end
  endfunction
endclass
