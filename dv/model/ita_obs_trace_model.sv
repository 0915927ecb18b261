// ita_obs_trace_model: the packet tracer of the observability chapter ("Packet tracer") as the
// reference model predicts its records: the trace numbering, the record ring of TRACE_RECORDS, the
// verdict and stages of a traced frame, and its expected record. Every decision field (action,
// reasons, ports, queue, group, mirror, routing and next hop), the parse fields, the ternary ACL's
// rule and action, the flow hash and the ECMP and LAG groups and members, the exact-match and
// prefix-match results, the admission outcome on a quiet switch, the number of copies, the
// dequeued copy's queue, its edits and edited length come from the switch model (its verdict on
// the frame, its MAC table, routing, multicast, ACL and editor models). Taken from the interfaces where the block assigns them: the packet tag and start lane
// (core bus), the head cell (stored-packet record), the MAC entry indices (the table access's
// answers to the inserts), and the enqueue timestamp and dequeue cycle (dequeue response); every
// other cycle field is checked against the cycle of the handshake the probes saw at its interface
// (start word, parse result, decision, stored packet, transmit event). What the switch model does
// not predict, the test states as settings of the quiet switch (refused_ports, held_cells,
// queue_cells, held): which egress ports refuse every packet at admission, how many cells other
// frames hold in the buffer and how many of them are in the traced frame's own queue, and whether
// the frame's copies are held past TRACE_TIMEOUT; the admission outcome of each copy, buffer
// exhaustion and the verdict follow from them.
class ita_obs_trace_model;
  localparam int unsigned RECORDS = 4;
  localparam int unsigned WORDS = 8;
  localparam int unsigned N_CYC = 5;
  localparam int CYCLE_TOL = 0;
  localparam longint unsigned TS_MASK = (64'd1 << ita_pkg::TIMESTAMP_W) - 1;
  localparam int unsigned OCC_MASK = (1 << ita_pkg::ADM_OCC_W) - 1;
  // Stage bits of word 0 (table "Stages").
  localparam int unsigned ST_AGG = 0;
  localparam int unsigned ST_PARSER = 1;
  localparam int unsigned ST_EM = 2;
  localparam int unsigned ST_LPM = 3;
  localparam int unsigned ST_RESOLVER = 4;
  localparam int unsigned ST_BUFFER = 5;
  localparam int unsigned ST_ADMISSION = 6;
  localparam int unsigned ST_DEQUEUE = 7;
  localparam int unsigned ST_REPLICATION = 8;
  localparam int unsigned ST_EDITOR = 9;
  localparam int unsigned ST_EGRESS = 10;
  // Verdicts.
  localparam int unsigned V_TRANSMITTED = 1;
  localparam int unsigned V_DROPPED = 2;
  localparam int unsigned V_ABORTED = 3;
  localparam int unsigned V_TIMEOUT = 4;
  localparam int unsigned V_ADMISSION = 5;
  localparam int unsigned V_NO_COPY = 6;

  typedef struct {
    logic [127:0] w[WORDS];
    logic [127:0] care[WORDS];
    // Cycle fields checked within CYCLE_TOL: word, low bit, expected now (-1: not checked).
    int unsigned  cyc_word[N_CYC];
    int unsigned  cyc_lsb[N_CYC];
    longint       cyc_exp[N_CYC];
    int unsigned  n_cyc;
    string        what;
  } rec_t;

  // What the probes saw of the traced frame at the interfaces (the test collects it).
  typedef struct {
    bit                         have_stored;
    ita_obs_probe::stored_rec_t st;
    bit                         have_deq;
    ita_obs_probe::deq_rec_t    deq;
    longint                     tx_now;       // now of the transmit event of the dequeued copy, -1
  } seen_t;

  // The dequeued copy as the model predicts it.
  typedef struct {
    int unsigned qid;
    bit          copy;
    bit          mirror;
    int unsigned edit_idx;
    ita_frame    out;       // the edited frame it leaves with
  } copy_t;

  int unsigned np;
  int unsigned qpp;
  int unsigned n_cells;  // cells of the packet buffer
  int unsigned n_traces;  // traces completed since reset or clear
  longint unsigned n_missed;
  // The switch model's parts the record is predicted from (set by the switch model).
  ita_resolver_model res;
  ita_edit_model edit;
  ita_acl_model acl;
  // ADM_QUEUE[k].alpha as the test programmed it (reset 15: off).
  int unsigned adm_alpha[ita_pkg::MAX_QUEUES_PER_PORT];
  // Settings of the quiet switch for the next traced frame (clear_conditions() resets them):
  // egress ports whose admission refuses every pair and copy (bit per port, for example a port
  // limit of zero), cells held in the buffer by frames of a paused port, those of them queued
  // ahead of the frame in its own queue (its admission's occupancy), and the frame's copies held
  // (a paused port or a stopped queue) past TRACE_TIMEOUT.
  int unsigned refused_ports;
  int unsigned held_cells;
  int unsigned queue_cells;
  bit held;

  function new(ita_pkg::ita_cfg_t cfg);
    np      = cfg.num_ports;
    qpp     = cfg.queues_per_port;
    n_cells = ita_pkg::ita_num_cells(cfg);
    reset();
  endfunction

  function void reset();
    n_traces = 0;
    n_missed = 0;
    clear_conditions();
  endfunction

  function void clear_conditions();
    refused_ports = 0;
    held_cells    = 0;
    queue_cells   = 0;
    held          = 1'b0;
  endfunction

  function void reset_config();
    foreach (adm_alpha[k]) adm_alpha[k] = 15;
  endfunction

  // w with the field [lsb +: width] set to value.
  static function logic [127:0] setf(logic [127:0] w, int unsigned lsb, int unsigned width,
                                     logic [127:0] value);
    logic [127:0] m;
    m = ((128'd1 << width) - 1) << lsb;
    return (w & ~m) | ((value << lsb) & m);
  endfunction

  static function logic [127:0] ones(int unsigned lsb, int unsigned width);
    return ((128'd1 << width) - 1) << lsb;
  endfunction

  function void add_cycle(ref rec_t r, input int unsigned word, input int unsigned lsb,
                          input longint exp);
    r.care[word] &= ~ones(lsb, ita_pkg::TIMESTAMP_W);
    r.cyc_word[r.n_cyc] = word;
    r.cyc_lsb[r.n_cyc]  = lsb;
    r.cyc_exp[r.n_cyc]  = exp;
    r.n_cyc++;
  endfunction

  // What the probes saw of the frame of bus packet pkt: its stored record (by tag), the first
  // dequeue response recognised as the chapter says (the stored head cell, ingress port and
  // length, after the stored record), and the first transmit event of the dequeued queue's
  // port after that dequeue (a quiet switch sends nothing else there).
  function seen_t seen_of(ita_bus_pkt pkt);
    seen_t sn;
    sn.have_stored = ita_obs_probe::stored.exists(int'(pkt.tag));
    sn.have_deq    = 1'b0;
    sn.deq.now     = -1;
    sn.deq.d       = '0;
    sn.tx_now      = -1;
    if (!sn.have_stored) return sn;
    sn.st = ita_obs_probe::stored[int'(pkt.tag)];
    foreach (ita_obs_probe::deqs[i]) begin
      if (ita_obs_probe::deqs[i].d.head_cell == sn.st.p.head_cell &&
          ita_obs_probe::deqs[i].d.src_port == sn.st.p.src_port &&
          ita_obs_probe::deqs[i].d.frame_len == sn.st.p.frame_len &&
          ita_obs_probe::deqs[i].now > sn.st.now) begin
        sn.deq      = ita_obs_probe::deqs[i];
        sn.have_deq = 1'b1;
        break;
      end
    end
    if (!sn.have_deq) return sn;
    foreach (ita_obs_probe::evts[i]) begin
      if (ita_obs_probe::evts[i].src == ita_obs_probe::EVT_TX &&
          ita_obs_probe::evts[i].now > sn.deq.now &&
          ita_obs_probe::evts[i].e.port == sn.deq.d.qid / qpp) begin
        sn.tx_now = ita_obs_probe::evts[i].now;
        break;
      end
    end
    return sn;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Verdict and stages from the model's verdict on the frame
  // ---------------------------------------------------------------------------------------

  // The frame reached rule 5 of the resolver, so it issued the exact-match lookup.
  static function bit looked_up(ita_expect e, ita_pkg::ita_decision_t md);
    if (e.pr.inject.injected && e.pr.inject.bypass) return 1'b0;
    if (md.action != ita_pkg::ACT_DROP) return 1'b1;
    return !(md.drop_reason inside {ita_pkg::DROP_PORT_DISABLED, ita_pkg::DROP_RX_ERROR,
                                    ita_pkg::DROP_MALFORMED, ita_pkg::DROP_SMAC_INVALID,
                                    ita_pkg::DROP_INJECT_INVALID});
  endfunction

  // A routed frame whose route was looked up (rule 5d reached).
  static function bit route_looked_up(ita_expect e, ita_pkg::ita_decision_t md);
    if (!e.routed || !looked_up(e, md)) return 1'b0;
    return !(md.action == ita_pkg::ACT_TRAP && md.trap_reason inside {ita_pkg::TRAP_ROUTER_IP,
                                                                      ita_pkg::TRAP_TTL_EXPIRED,
                                                                      ita_pkg::TRAP_IP_OPTIONS});
  endfunction

  // The non-optional copies of a replicated frame, in slot order.
  static function int unsigned n_copies(ita_expect e);
    int unsigned n;
    n = 0;
    foreach (e.copies[i]) if (!e.copies[i].optional) n++;
    return n;
  endfunction

  // The cells of frame e.
  static function int unsigned cells_of(ita_expect e);
    return (e.in.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
  endfunction

  // Free cells when frame e is stored: every cell but those held by other frames.
  function int unsigned free_before(ita_expect e);
    return (held_cells < n_cells) ? n_cells - held_cells : 0;
  endfunction

  // The buffer runs out of cells while frame e is written (buffer manager chapter, "Abort
  // path"): its head cell finds none (DROP_BUFFER_FULL) or a later cell does
  // (DROP_ABORT_EXHAUSTED).
  function bit exhausted(ita_expect e);
    return cells_of(e) > free_before(e);
  endfunction

  // The frame's stored record is aborted: a tuser error, or exhaustion.
  function bit aborted(ita_expect e);
    return e.in.err || exhausted(e);
  endfunction

  function bit port_refused(int unsigned qid);
    return refused_ports[qid/qpp];
  endfunction

  // The non-optional copies of a replicated frame that admission refuses.
  function int unsigned n_refused(ita_expect e);
    int unsigned n;
    n = 0;
    foreach (e.copies[i]) if (!e.copies[i].optional && port_refused(e.copies[i].qid)) n++;
    return n;
  endfunction

  // The verdict of frame e on a quiet switch under the settings above.
  function int unsigned verdict_of(ita_expect e, ita_pkg::ita_decision_t md);
    if (md.action == ita_pkg::ACT_DROP) return V_DROPPED;
    if (aborted(e)) return V_ABORTED;
    if (e.replicated && n_copies(e) == 0) return V_NO_COPY;
    if (!e.replicated && port_refused(e.qid)) return V_ADMISSION;
    if (e.replicated && n_refused(e) == n_copies(e)) return V_ADMISSION;
    if (held) return V_TIMEOUT;
    return V_TRANSMITTED;
  endfunction

  // The copy that is dequeued first: for a replicated frame the model's copy on the queue the
  // dequeue response names (copies leave on their own ports' schedules), else its first copy.
  function copy_t first_copy(ita_expect e, ita_pkg::ita_decision_t md, int deq_qid);
    copy_t c;
    c.qid      = e.qid;
    c.copy     = 1'b0;
    c.mirror   = 1'b0;
    c.edit_idx = md.edit.l3_routed ? int'(md.edit.nexthop) : 0;
    c.out      = e.out_for(md.dst_port);
    if (!e.replicated) return c;
    c.copy = 1'b1;
    foreach (e.copies[i]) begin
      if (e.copies[i].optional) continue;
      if (e.copies[i].qid == deq_qid || deq_qid < 0) begin
        c.qid      = e.copies[i].qid;
        c.mirror   = e.copies[i].mirror_copy;
        c.edit_idx = e.copies[i].nexthop;
        c.out      = e.copies[i].out_for(e.copies[i].dst_port);
        return c;
      end
    end
    // No copy on the dequeued queue: the model's first copy (a frame without copies keeps the
    // defaults above).
    if (deq_qid >= 0) return first_copy(e, md, -1);
    return c;
  endfunction

  // The editor's effective operations on a copy (observability chapter, editor fields, from
  // the packet editor chapter's rules): {mpls_push, mpls_op, untag, rewrite, pop, push, cksum,
  // ttl, mac} as in record word 7 bits 49:39.
  function logic [10:0] edit_flags(ita_expect e, int unsigned port, int unsigned edit_idx);
    logic        [127:0] nh;
    int unsigned         v;
    int unsigned         m;
    int unsigned         l3;
    bit                  routed;
    int unsigned         vlan_op;
    int unsigned         mpls_op;
    bit                  untag;
    logic        [ 11:0] outer_vid;
    bit                  has_outer;
    bit                  pushed;
    logic        [ 10:0] f;
    ita_edit_model::hdr_of(e.pr, v, m, l3);
    nh        = edit.entry_of(edit_idx);
    routed    = (edit_idx != 0);
    vlan_op   = routed ? int'(nh[ita_edit_model::NH_VLAN_OP+:2]) : ita_pkg::VLAN_OP_NONE;
    mpls_op   = routed ? int'(nh[ita_edit_model::NH_MPLS_OP+:2]) : ita_pkg::MPLS_OP_NONE;
    // The outer tag after rule 2.
    pushed    = (vlan_op == ita_pkg::VLAN_OP_PUSH);
    has_outer = pushed || (v > 0 && vlan_op != ita_pkg::VLAN_OP_POP) || (v > 1);
    if (pushed || vlan_op == ita_pkg::VLAN_OP_REWRITE && v > 0)
      outer_vid = nh[ita_edit_model::NH_VID+:12];
    else if (vlan_op == ita_pkg::VLAN_OP_POP && v > 1) outer_vid = e.pr.vlan[1].vid;
    else outer_vid = e.pr.vlan[0].vid;
    untag = edit.untag_default[port] && vlan_op != ita_pkg::VLAN_OP_POP && has_outer &&
        outer_vid == res.port_cfg[port].default_vid;
    f = '0;
    f[0] = routed;
    // The IP TTL (and the IPv4 checksum) are edited on a routed copy with an IP header, not
    // under a swap that takes place (packet editor chapter, rule 5), nor under the uniform
    // model's pop of one of two labels (rule 4).
    f[1] = routed && l3 != ita_pkg::L3_NONE && !(mpls_op == ita_pkg::MPLS_OP_SWAP && m > 0)
        && !(edit.mpls_ttl_uniform && mpls_op == ita_pkg::MPLS_OP_POP && m == 2);
    f[2] = f[1] && l3 == ita_pkg::L3_IPV4;
    f[3] = pushed && !untag;
    f[4] = (vlan_op == ita_pkg::VLAN_OP_POP && v > 0) || (untag && !pushed);
    f[5] = vlan_op == ita_pkg::VLAN_OP_REWRITE && v > 0 && !untag;
    f[6] = untag;
    case (mpls_op)
      ita_pkg::MPLS_OP_PUSH: begin
        f[8:7]  = 2'(ita_pkg::MPLS_OP_PUSH);
        f[10:9] = nh[ita_edit_model::NH_MPLS_TWO] ? 2'd2 : 2'd1;
      end
      ita_pkg::MPLS_OP_SWAP: if (m > 0) f[8:7] = 2'(ita_pkg::MPLS_OP_SWAP);
      ita_pkg::MPLS_OP_POP: begin
        if (m == 2 || (m == 1 && l3 != ita_pkg::L3_NONE)) f[8:7] = 2'(ita_pkg::MPLS_OP_POP);
      end
      default:               ;
    endcase
    return f;
  endfunction

  // alpha(ALPHA[k]) * F as the admission chapter computes it, in ADM_OCC_W bits.
  static function int unsigned threshold(int unsigned code, int unsigned free_cells);
    longint unsigned t;
    if (code >= 6) t = longint'(free_cells) << (code - 6);
    else t = longint'(free_cells) >> (6 - code);
    return int'(t & OCC_MASK);
  endfunction

  // Word 0 but the lane and by_trigger, and word 1's presence and parse flags.
  function void head_fields(ref rec_t r, input ita_expect e, input ita_pkg::ita_pkt_tag_t tag,
                            input logic [10:0] stages, input int unsigned verdict);
    r.w[0] = setf(r.w[0], 0, 12, 128'(tag));
    r.w[0] = setf(r.w[0], 12, 8, 128'(n_traces % 256));
    r.w[0] = setf(r.w[0], 20, 11, 128'(stages));
    r.w[0] = setf(r.w[0], 32, 3, 128'(verdict));
    r.w[0] = setf(r.w[0], 35, 4, 128'(e.logical_port));
    r.w[0] = setf(r.w[0], 66, 11, 128'(e.in.len()));
    r.w[1] = setf(r.w[1], 0, 11, 128'(e.pr.presence));
    r.w[1] = setf(r.w[1], 11, 1, 128'(e.pr.malformed));
    r.w[1] = setf(r.w[1], 12, 4, 128'(e.pr.malformed_cause));
    r.w[1] = setf(r.w[1], 16, 1, 128'(e.pr.fragmented));
    r.w[1] = setf(r.w[1], 121, 1, 128'(e.pr.depth_exceeded));
    r.w[1] = setf(r.w[1], 122, 1, 128'(e.pr.ipv4_cksum_bad));
  endfunction

  // The load-balancing fields of words 0 and 5 (load-balancing chapter, "Trace"): the frame's
  // flow hash, and the ECMP and LAG groups and chosen members the switch model's rules took.
  static function void lb_fields(ref rec_t r, input ita_expect e);
    r.w[0] = setf(r.w[0], 77, 32, 128'(e.flow_hash));
    r.w[0] = setf(r.w[0], 109, 1, 128'(1));
    r.w[0] = setf(r.w[0], 110, 1, 128'(e.ecmp));
    r.w[0] = setf(r.w[0], 111, 1, 128'(e.ecmp && e.ecmp_member >= 0));
    r.w[0] = setf(r.w[0], 112, 4, (e.ecmp && e.ecmp_member >= 0) ? 128'(e.ecmp_member) : 128'(0));
    r.w[0] = setf(r.w[0], 116, 12, e.ecmp ? 128'(e.ecmp_group) : 128'(0));
    r.w[5] = setf(r.w[5], 120, 1, 128'(e.lag));
    r.w[5] = setf(r.w[5], 121, 1, 128'(e.lag && e.lag_member >= 0));
    r.w[5] = setf(r.w[5], 122, 3, e.lag ? 128'(e.lag_group) : 128'(0));
    r.w[5] = setf(r.w[5], 125, 3, (e.lag && e.lag_member >= 0) ? 128'(e.lag_member) : 128'(0));
  endfunction

  // The decision fields of word 5 that the capture metadata also holds.
  static function void dec_fields(ref rec_t r, input ita_pkg::ita_decision_t md);
    r.w[5] = setf(r.w[5], 0, 2, 128'(md.action));
    r.w[5] = setf(r.w[5], 2, 4, 128'(md.dst_port));
    r.w[5] = setf(r.w[5], 6, 3, 128'(md.queue_id));
    r.w[5] = setf(r.w[5], 9, 1, 128'(md.mcast));
    r.w[5] = setf(r.w[5], 10, 10, 128'(md.mcast_group));
    r.w[5] = setf(r.w[5], 20, 1, 128'(md.mirror));
    r.w[5] = setf(r.w[5], 25, 5, 128'(md.drop_reason));
    r.w[5] = setf(r.w[5], 30, 4, 128'(md.trap_reason));
  endfunction

  // The dequeue, editor and (tx: transmitted) egress fields of the dequeued copy c.
  function void deq_fields(ref rec_t r, input ita_expect e, input copy_t c, input seen_t sn,
                           input bit tx);
    longint unsigned lat;
    int unsigned     port;
    lat    = (longint'(sn.deq.now) - longint'(sn.deq.d.timestamp)) & TS_MASK;
    port   = c.qid / qpp;
    r.w[6] = setf(r.w[6], 0, 7, 128'(c.qid));
    r.w[6] = setf(r.w[6], 7, 24, 128'(sn.deq.d.timestamp));
    r.w[6] = setf(r.w[6], 64, 24, 128'(longint'(sn.deq.now) & TS_MASK));
    r.w[6] = setf(r.w[6], 88, 24, 128'(lat));
    r.w[6] = setf(r.w[6], 112, 1, 128'(c.copy));
    r.w[6] = setf(r.w[6], 113, 1, 128'(c.mirror));
    r.w[7] = setf(r.w[7], 0, 4, 128'(port));
    r.w[7] = setf(r.w[7], 39, 11, 128'(edit_flags(e, port, c.edit_idx)));
    r.w[7] = setf(r.w[7], 50, 11, 128'(c.out.len()));
    if (tx) begin
      r.w[7] = setf(r.w[7], 28, 11, 128'(c.out.len()));
      add_cycle(r, 7, 4, sn.tx_now);
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // The record of a traced injection
  // ---------------------------------------------------------------------------------------

  // The record of the next trace of frame e (bus packet pkt), md the model's decision on it
  // (ita_obs_model::model_decision), verdict from verdict_of, sn what the probes saw. The
  // frame ran on a quiet switch: admission sees its queue empty and every cell but the
  // packet's free.
  function rec_t expect_record(ita_expect e, ita_bus_pkt pkt, ita_pkg::ita_decision_t md,
                               int unsigned verdict, seen_t sn);
    rec_t                              r;
    logic                       [10:0] stages;
    ita_pkg::ita_parse_result_t        pr;
    int unsigned                       cells;
    bit                                em;
    bit                                lpm;
    bit                                adm;
    bit                                deq;
    copy_t                             c;
    pr = e.pr;
    for (int i = 0; i < WORDS; i++) begin
      r.w[i]    = '0;
      r.care[i] = '1;
    end
    r.n_cyc = 0;
    r.what = e.in.sprint();
    cells = cells_of(e);
    em = looked_up(e, md);
    lpm = route_looked_up(e, md);
    deq = (verdict == V_TRANSMITTED) || (verdict == V_TIMEOUT && sn.have_deq);
    adm = (md.action != ita_pkg::ACT_DROP) && !aborted(e) && !(e.replicated && n_copies(e) == 0);
    c = first_copy(e, md, sn.have_deq ? int'(sn.deq.d.qid) : -1);
    stages = '0;
    stages[ST_AGG] = 1'b1;
    stages[ST_PARSER] = 1'b1;
    stages[ST_EM] = em;
    stages[ST_LPM] = lpm;
    stages[ST_RESOLVER] = 1'b1;
    stages[ST_BUFFER] = 1'b1;
    stages[ST_ADMISSION] = adm;
    stages[ST_DEQUEUE] = deq;
    stages[ST_REPLICATION] = e.replicated && md.action != ita_pkg::ACT_DROP;
    stages[ST_EDITOR] = deq;
    stages[ST_EGRESS] = (verdict == V_TRANSMITTED);
    // Word 0: identity, stages, verdict, aggregator.
    head_fields(r, e, pkt.tag, stages, verdict);
    r.w[0] = setf(r.w[0], 39, 3, 128'(pkt.lane));
    add_cycle(r, 0, 42, ita_obs_probe::sop_now.exists(int'(pkt.tag)
              ) ? ita_obs_probe::sop_now[int'(pkt.tag)] : -1);
    // Words 1 to 4: parse result, exact match, prefix match.
    r.w[1] = setf(r.w[1], 17, 8, 128'(pr.payload_offset));
    for (int unsigned i = 0; i < ita_pkg::PRES_W; i++) begin
      r.w[1] = setf(r.w[1], 25 + 8 * i, 8, 128'(pr.hdr_offset[i]));
    end
    r.w[1] = setf(r.w[1], 113, 8, 128'(pr.ip_proto));
    r.w[2] = pr.src_ip;
    r.w[3] = pr.dst_ip;
    r.w[4] = setf(r.w[4], 0, 16, 128'(pr.l4_src_port));
    r.w[4] = setf(r.w[4], 16, 16, 128'(pr.l4_dst_port));
    add_cycle(r, 4, 32, ita_obs_probe::to_now(pkt.result_cycle));
    if (em) begin
      logic                    [11:0] vid;
      ita_pkg::ita_mac_entry_t        d;
      ita_pkg::ita_mac_entry_t        s;
      bit                             dh;
      bit                             sh;
      vid    = res.lookup_vid(pr, e.logical_port);
      dh     = res.mac.lookup(vid, pr.dmac, d);
      sh     = res.mac.lookup(vid, pr.smac, s);
      r.w[4] = setf(r.w[4], 56, 1, 128'(dh));
      r.w[4] = setf(r.w[4], 57, 4, dh ? 128'(d.port) : 128'(0));
      r.w[4] = setf(r.w[4], 61, 1, 128'(sh));
      r.w[4] = setf(r.w[4], 62, 4, sh ? 128'(s.port) : 128'(0));
      if (sh && res.mac.index.exists(ita_mac_table_model::key(vid, pr.smac)))
        r.w[4] = setf(r.w[4], 66, 15, 128'(res.mac.index[ita_mac_table_model::key(vid, pr.smac)]));
      else if (sh) r.care[4] &= ~ones(66, 15);
      if (dh && res.mac.index.exists(ita_mac_table_model::key(vid, pr.dmac)))
        r.w[4] = setf(r.w[4], 94, 15, 128'(res.mac.index[ita_mac_table_model::key(vid, pr.dmac)]));
      else if (dh) r.care[4] &= ~ones(94, 15);
      r.w[4] = setf(r.w[4], 109, 1, 128'(dh && d.mcast));
      r.w[4] = setf(r.w[4], 110, 10, (dh && d.mcast) ? 128'(d.group) : 128'(0));
    end
    if (lpm) begin
      ita_l3_model::nexthop_t n;
      bit                     hit;
      hit = !((md.action == ita_pkg::ACT_DROP && md.drop_reason == ita_pkg::DROP_NO_ROUTE) ||
              (md.action == ita_pkg::ACT_TRAP && md.trap_reason == ita_pkg::TRAP_NO_ROUTE));
      r.w[4] = setf(r.w[4], 81, 1, 128'(hit));
      if (hit) begin
        n      = res.l3.entry(e.nexthop);
        r.w[4] = setf(r.w[4], 82, 12, 128'(e.nexthop));
        r.w[4] = setf(r.w[4], 120, 2, 128'(n.action));
        r.w[4] = setf(r.w[4], 122, 4, 128'(n.port));
      end
    end
    // Words 0 and 5: the resolver's load-balancing tap.
    lb_fields(r, e);
    // Word 5: decision and stored packet.
    dec_fields(r, md);
    r.w[5] = setf(r.w[5], 21, 4, 128'(md.mirror_port));
    r.w[5] = setf(r.w[5], 34, 1, 128'(md.edit.l3_routed));
    r.w[5] = setf(r.w[5], 35, 12, 128'(md.edit.nexthop));
    add_cycle(r, 5, 47, ita_obs_probe::dec_now.exists(int'(pkt.tag)
              ) ? ita_obs_probe::dec_now[int'(pkt.tag)] : -1);
    r.w[5] = setf(r.w[5], 71, 14, sn.have_stored ? 128'(sn.st.p.head_cell) : 128'(0));
    // An exhausted frame's record holds the cells written before the buffer ran out (none for
    // a head cell that found none); an error is known only after every cell was written.
    if (exhausted(e)) begin
      r.w[5] = setf(r.w[5], 85, 5, 128'(free_before(e)));
      r.w[5] = setf(r.w[5], 90, 1, 128'(1));
      r.w[5] = setf(
          r.w[5],
          91,
          5,
          (free_before(
              e) == 0) ? 128'(ita_pkg::DROP_BUFFER_FULL) : 128'(ita_pkg::DROP_ABORT_EXHAUSTED)
      );
    end else begin
      r.w[5] = setf(r.w[5], 85, 5, 128'(cells));
      r.w[5] = setf(r.w[5], 90, 1, 128'(e.in.err));
      r.w[5] = setf(r.w[5], 91, 5, 128'(e.in.err ? ita_pkg::DROP_RX_ERROR : ita_pkg::DROP_NONE));
    end
    add_cycle(r, 5, 96, sn.have_stored ? sn.st.now : -1);
    // Word 6: the ternary ACL result of every parse result (the matched rule and its profile).
    r.w[6] = setf(r.w[6], 31, 1, 128'(1));
    if (e.acl_rule >= 0) begin
      r.w[6] = setf(r.w[6], 32, 1, 128'(1));
      r.w[6] = setf(r.w[6], 33, 9, 128'(e.acl_rule));
      r.w[6] = setf(r.w[6], 42, 14, 128'(acl.profile[acl.prof_idx[e.acl_rule]]));
    end
    // Words 6 and 7: replication, dequeue, editor, egress, admission.
    if (stages[ST_REPLICATION]) begin
      r.w[6] = setf(r.w[6], 114, 6, 128'(n_copies(e)));
      r.w[6] = setf(r.w[6], 120, 6, 128'(n_refused(e)));
    end
    if (deq) deq_fields(r, e, c, sn, stages[ST_EGRESS]);
    // Admission of the pair, or of the first copy: the queue holds queue_cells (none on a quiet
    // switch: the held cells are in other queues) and F is every cell not held, less the
    // packet's.
    if (adm) begin
      int unsigned aq;
      bit          kept;
      aq = e.replicated ? first_copy(e, md, -1).qid : e.qid;
      kept = !port_refused(aq);
      r.w[7] = setf(r.w[7], 61, 7, 128'(aq));
      r.w[7] = setf(r.w[7], 68, 18, 128'(queue_cells));
      r.w[7] = setf(r.w[7], 86, 18, 128'(threshold(adm_alpha[aq%qpp], free_before(e) - cells)));
      r.w[7] = setf(r.w[7], 104, 1, 128'(adm_alpha[aq%qpp] >= 10));
      r.w[7] = setf(r.w[7], 105, 1, 128'(kept));
      r.w[7] = setf(
          r.w[7],
          106,
          5,
          kept ? 128'(ita_pkg::DROP_NONE) : (aq / qpp == np) ? 128'(ita_pkg::DROP_TRAP_OVERFLOW) :
                    128'(ita_pkg::DROP_ADMISSION)
      );
    end
    return r;
  endfunction

  // The record of a trace of the capture trigger frame e (chapter: its aggregator, parser and
  // resolver stages from the capture's metadata, their other fields zero; exact match and
  // prefix match zero). A trigger frame dropped by the resolver ends at once (verdict 2); a
  // forwarded one is followed from its dequeue, recognised by queue, ingress port and length.
  // The buffer and admission stages may have passed before the trigger: their fields are not
  // compared (the chapter leaves open whether they are recorded).
  function rec_t expect_trigger_record(ita_expect e, ita_pkg::ita_pkt_tag_t tag,
                                       ita_pkg::ita_decision_t md, int unsigned verdict, seen_t sn);
    rec_t         r;
    copy_t        c;
    bit           deq;
    logic  [10:0] stages;
    for (int i = 0; i < WORDS; i++) begin
      r.w[i]    = '0;
      r.care[i] = '1;
    end
    r.n_cyc             = 0;
    r.what              = {e.in.sprint(), " (capture trigger)"};
    deq                 = (verdict == V_TRANSMITTED);
    c                   = first_copy(e, md, sn.have_deq ? int'(sn.deq.d.qid) : -1);
    stages              = '0;
    stages[ST_AGG]      = 1'b1;
    stages[ST_PARSER]   = 1'b1;
    stages[ST_RESOLVER] = 1'b1;
    stages[ST_DEQUEUE]  = deq;
    stages[ST_EDITOR]   = deq;
    stages[ST_EGRESS]   = deq;
    head_fields(r, e, tag, stages, verdict);
    r.w[0] = setf(r.w[0], 31, 1, 128'(1));
    // Buffer, admission and replication bits: not compared.
    r.care[0] &= ~ones(20 + ST_BUFFER, 2);
    r.care[0] &= ~ones(20 + ST_REPLICATION, 1);
    // Resolver: the capture metadata's decision fields.
    dec_fields(r, md);
    // The decision cycle is in the metadata; the stored packet's fields may be of a stored
    // record seen before the trigger: neither is compared.
    r.care[5] &= ~ones(47, 24);
    r.care[5] &= ~ones(71, 49);
    r.care[6] &= ~ones(114, 12);
    r.care[7] &= ~ones(61, 50);
    if (deq) deq_fields(r, e, c, sn, 1'b1);
    return r;
  endfunction

  // Differences of a record read from the block against the expectation ("" if none).
  static function string diff(rec_t r, logic [127:0] got[WORDS]);
    string s;
    s = "";
    for (int i = 0; i < WORDS; i++) begin
      if (((got[i] ^ r.w[i]) & r.care[i]) != '0) begin
        s = {
          s,
          $sformatf(
              " w%0d got %032x exp %032x diff %032x;",
              i,
              got[i],
              r.w[i],
              (got[i] ^ r.w[i]) & r.care[i]
          )
        };
      end
    end
    for (int i = 0; i < r.n_cyc; i++) begin
      longint g;
      longint d;
      g = longint'((got[r.cyc_word[i]] >> r.cyc_lsb[i]) & 128'(TS_MASK));
      if (r.cyc_exp[i] < 0) begin
        s = {
          s,
          $sformatf(
              " cycle field w%0d[%0d]: the probe saw no event to compare with;",
              r.cyc_word[i],
              r.cyc_lsb[i]
          )
        };
        continue;
      end
      d = (g - r.cyc_exp[i]) & longint'(TS_MASK);
      if (d >= (longint'(1) << (ita_pkg::TIMESTAMP_W - 1)))
        d -= longint'(1) << ita_pkg::TIMESTAMP_W;
      if (d < -CYCLE_TOL || d > CYCLE_TOL) begin
        s = {
          s,
          $sformatf(
              " cycle field w%0d[%0d]: %0d, probe %0d;",
              r.cyc_word[i],
              r.cyc_lsb[i],
              g,
              r.cyc_exp[i] & longint'(TS_MASK)
          )
        };
      end
    end
    return s;
  endfunction
endclass
