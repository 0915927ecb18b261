// ita_bufq_model: transaction-level reference model of the chained buffer and queue managers,
// written from the interfaces chapter ("Stored packets", "Join and enqueue", "Multicast
// copies", "Reference counts", "Queues: dequeue") and the buffer manager, queue manager and
// admission chapters. It follows every packet in bus order: its stored record (tag, length,
// port, cell count = ceil(length / 64), the abort of a tuser error, exhaustion aborts only
// while the buffer can be full); the join's first-reason drop order (abort, the decision's
// drop, admission); for a kept unicast packet its reference set (one copy), its enqueue and
// its place in its queue; for a multicast packet the hand-off to the replicator and, per copy
// the replicator sends, the reference set with the first copy (N copies; none and a
// DROP_MCAST_EMPTY drop for N = 0), the copy's admission, its enqueue as a copy entry (or its
// drop and release); for a dropped one a reference set of no copies and one drop event with
// its reason. Dequeued descriptors are checked field by field against the head of the queue's
// unicast entries or of its copy entries (each kept in its own order; how the two interleave
// depends on the join's arbitration, which the specification leaves to timing). Admission
// follows ita_bufq_admission; its prediction is exact where the test gives a packet the free
// count its admission sees (adm_free), and the reset configuration refuses nothing.
class ita_bufq_model;
  typedef struct {
    int unsigned               port;
    ita_pkg::ita_drop_reason_e reason;
    int unsigned               bytes;
  } drop_t;
  typedef struct {
    int unsigned qid;
    int unsigned bytes;
  } enq_t;

  ita_pkg::ita_cfg_t cfg;
  int unsigned nq;
  int unsigned qpp;
  int unsigned num_cells;
  int unsigned ncd;
  int unsigned n_errors = 0;
  bit exhaustion_ok = 1'b0;  // a phase that fills the buffer on purpose
  ita_bufq_admission adm;

  ita_bufq_pkt sent[$];  // bus order, waiting for the stored record
  int unsigned exp_refset[int unsigned];  // head cell -> copies
  ita_bufq_pkt exp_rep[$];  // multicast pairs, join order
  drop_t exp_drop[$];
  enq_t exp_enq[$];
  int unsigned exp_rel[int unsigned];  // head cell -> releases due
  longint unsigned n_rel = 0;  // releases taken by the buffer manager
  ita_bufq_pkt live[int unsigned];  // referenced packets by head cell
  ita_bufq_pkt uc_q[$][$];  // per queue: unicast entries
  ita_bufq_copy cp_q[$][$];  // per queue: copy entries
  longint last_ts[$];
  int unsigned held_cells = 0;
  int unsigned copies_out = 0;  // copy entries enqueued and not dequeued

  // Counts for the report and the cover points.
  longint unsigned n_stored = 0;
  longint unsigned n_kept = 0;
  longint unsigned n_abort_err = 0;
  longint unsigned n_abort_err_cells = 0;  // tuser aborts after cells were allocated
  longint unsigned n_abort_full = 0;
  longint unsigned n_abort_exhausted = 0;
  longint unsigned n_dec_drop = 0;
  longint unsigned n_adm_drop = 0;
  longint unsigned n_mcast = 0;
  longint unsigned n_copies = 0;
  longint unsigned n_max_copies = 0;  // packets of the most copies the replicator sends
  longint unsigned n_mcast_empty = 0;
  longint unsigned n_deq = 0;
  longint unsigned n_copies_done = 0;

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg  = cfg;
    nq        = ita_pkg::ita_num_queues(cfg);
    qpp       = cfg.queues_per_port;
    num_cells = ita_pkg::ita_num_cells(cfg);
    ncd       = ita_pkg::ita_num_copy_descs(cfg);
    adm       = new(cfg);
    for (int q = 0; q < nq; q++) begin
      ita_bufq_pkt  u[$];
      ita_bufq_copy c[$];
      uc_q.push_back(u);
      cp_q.push_back(c);
      last_ts.push_back(-1);
    end
  endfunction

  function void error(string msg);
    n_errors++;
    if (n_errors <= 25) $display("ERROR %0t model: %s", $time, msg);
  endfunction

  // The queue a kept unicast packet goes to.
  function int unsigned qid_of(ita_pkg::ita_decision_t d);
    int unsigned port;
    port = (d.action == ita_pkg::ACT_TRAP) ? cfg.num_ports : int'(d.dst_port);
    return port * qpp + int'(d.queue_id);
  endfunction

  // Margin for an exhaustion abort: cells of the packets being written after the held ones and
  // cells on their way back to the free lists.
  function bit exhaustion_plausible(int unsigned need);
    return exhaustion_ok || held_cells + need + 3 * 24 >= num_cells;
  endfunction

  function void expect_drop(ita_bufq_pkt p, ita_pkg::ita_drop_reason_e r);
    exp_drop.push_back('{port: int'(p.port), reason: r, bytes: p.len()});
  endfunction

  // Admission of one copy (or unicast packet) of p for queue q; charges the queue if admitted.
  function bit admit(ita_bufq_pkt p, int unsigned q);
    bit ok;
    ok = adm.admit(q, p.need(), (p.adm_free >= 0) ? p.adm_free : num_cells);
    if (ok) adm.charge(q, p.need());
    return ok;
  endfunction

  function void on_bus_packet(ita_bufq_pkt p);
    sent.push_back(p);
  endfunction

  function void on_stored(ita_pkg::ita_pkt_stored_t rec);
    ita_bufq_pkt p;
    if (sent.size() == 0) begin
      error("stored record without a bus packet");
      return;
    end
    p     = sent.pop_front();
    p.rec = rec;
    n_stored++;
    if (rec.tag != p.tag || rec.frame_len != ita_pkg::ita_len_t'(p.len()) || rec.src_port != p.port)
    begin
      error($sformatf(
            "record tag %0d length %0d port %0d for %s",
            rec.tag,
            rec.frame_len,
            rec.src_port,
            p.sprint()
            ));
    end
    if (rec.aborted) begin
      if (rec.cell_count > p.need())
        error($sformatf("aborted %s holds %0d cells", p.sprint(), rec.cell_count));
      case (rec.abort_reason)
        ita_pkg::DROP_RX_ERROR: begin
          if (!p.err) error($sformatf("%s aborted RX_ERROR without an error", p.sprint()));
          n_abort_err++;
          if (rec.cell_count != 0) n_abort_err_cells++;
        end
        ita_pkg::DROP_BUFFER_FULL: begin
          if (!exhaustion_plausible(p.need())) begin
            error($sformatf(
                  "%s BUFFER_FULL with %0d of %0d cells held", p.sprint(), held_cells, num_cells));
          end
          if (rec.cell_count != 0) error("BUFFER_FULL record with cells");
          n_abort_full++;
        end
        ita_pkg::DROP_ABORT_EXHAUSTED: begin
          if (!exhaustion_plausible(p.need())) begin
            error($sformatf(
                  "%s ABORT_EXHAUSTED with %0d of %0d cells held", p.sprint(), held_cells, num_cells
                  ));
          end
          n_abort_exhausted++;
        end
        default: error($sformatf("%s abort reason %s", p.sprint(), rec.abort_reason.name()));
      endcase
      expect_drop(p, rec.abort_reason);
      return;
    end
    if (p.err) error($sformatf("%s with a tuser error not aborted", p.sprint()));
    if (rec.cell_count != ita_pkg::CELL_CNT_W'(p.need())) begin
      error($sformatf("%s stored in %0d cells", p.sprint(), rec.cell_count));
    end
    if (p.dec.action == ita_pkg::ACT_DROP) begin
      n_dec_drop++;
      expect_drop(p, p.dec.drop_reason);
      exp_refset[int'(rec.head_cell)] = 0;
      return;
    end
    if (p.dec.mcast) begin
      // Its cells are held from here until its last copy ends.
      n_mcast++;
      held_cells += p.need();
      exp_rep.push_back(p);
      return;
    end
    p.qid = qid_of(p.dec);
    if (!admit(p, p.qid)) begin
      n_adm_drop++;
      expect_drop(p, adm.reason(p.qid));
      exp_refset[int'(rec.head_cell)] = 0;
      return;
    end
    p.kept        = 1'b1;
    p.copies_left = 1;
    held_cells += p.need();
    n_kept++;
    live[int'(rec.head_cell)]       = p;
    exp_refset[int'(rec.head_cell)] = 1;
    exp_enq.push_back('{qid: p.qid, bytes: p.len()});
    uc_q[p.qid].push_back(p);
  endfunction

  // A multicast pair handed to the replicator: the head of the expected hand-offs.
  function ita_bufq_pkt on_rep(ita_pkg::ita_rep_req_t r);
    ita_bufq_pkt p;
    if (exp_rep.size() == 0) begin
      error($sformatf("replicator hand-off of head cell %0d not expected", r.head_cell));
      return null;
    end
    p = exp_rep.pop_front();
    if (r.tag != p.tag || r.head_cell != p.rec.head_cell || r.cell_count != p.rec.cell_count ||
        r.frame_len != ita_pkg::ita_len_t'(p.len()) || r.src_port != p.port ||
        r.mcast_group != p.dec.mcast_group || r.trace != p.dec.trace) begin
      error($sformatf(
            "replicator hand-off tag %0d head %0d cells %0d group %0d for %s",
            r.tag,
            r.head_cell,
            r.cell_count,
            r.mcast_group,
            p.sprint()
            ));
    end
    return p;
  endfunction

  // A copy taken by the copy port.
  function void on_copy(ita_bufq_copy c);
    ita_bufq_pkt p;
    int unsigned h;
    p = c.p;
    h = int'(p.rec.head_cell);
    if (c.first) begin
      if (c.copies == 0) begin
        n_mcast_empty++;
        held_cells -= p.need();
        exp_refset[h] = 0;
        expect_drop(p, ita_pkg::DROP_MCAST_EMPTY);
        return;
      end
      exp_refset[h] = c.copies;
      p.copies_left = c.copies;
      live[h]       = p;
      if (c.copies == ((cfg.num_ports + 2 < 8) ? cfg.num_ports + 2 : 8)) n_max_copies++;
    end
    n_copies++;
    if (!admit(p, c.qid)) begin
      n_adm_drop++;
      expect_drop(p, adm.reason(c.qid));
      exp_rel[h] = exp_rel.exists(h) ? exp_rel[h] + 1 : 1;
      return;
    end
    if (copies_out >= ncd) begin
      adm.discharge(c.qid, p.need());
      expect_drop(p, ita_pkg::DROP_BUFFER_FULL);
      exp_rel[h] = exp_rel.exists(h) ? exp_rel[h] + 1 : 1;
      return;
    end
    if (!adm.admit_desc(c.qid)) begin
      n_adm_drop++;
      adm.discharge(c.qid, p.need());
      expect_drop(p, ita_pkg::DROP_COPY_ADMISSION);
      exp_rel[h] = exp_rel.exists(h) ? exp_rel[h] + 1 : 1;
      return;
    end
    adm.charge_desc(c.qid, 1);
    copies_out++;
    exp_enq.push_back('{qid: c.qid, bytes: p.len()});
    cp_q[c.qid].push_back(c);
  endfunction

  function void on_refset(ita_pkg::ita_refset_t rs);
    int unsigned h;
    h = int'(rs.head_cell);
    if (!exp_refset.exists(h)) begin
      error($sformatf("reference set for head cell %0d (%0d copies) not expected", h, rs.copies));
      return;
    end
    if (int'(rs.copies) != exp_refset[h] || (live.exists(
            h
        ) && rs.cell_count != live[h].rec.cell_count)) begin
      error($sformatf(
            "reference set head %0d cells %0d copies %0d, expected %0d copies",
            h,
            rs.cell_count,
            rs.copies,
            exp_refset[h]
            ));
    end
    exp_refset.delete(h);
  endfunction

  function void on_rel(ita_pkg::ita_tx_done_t r);
    int unsigned h;
    h = int'(r.head_cell);
    n_rel++;
    if (!exp_rel.exists(h)) begin
      error($sformatf("release of head cell %0d not expected", h));
      return;
    end
    if (--exp_rel[h] == 0) exp_rel.delete(h);
    if (live.exists(h)) on_copy_done(live[h]);
  endfunction

  function void on_drop(ita_pkg::ita_stat_evt_t e);
    foreach (exp_drop[i]) begin
      if (exp_drop[i].port == int'(e.port) && exp_drop[i].reason == e.reason &&
          exp_drop[i].bytes == int'(e.bytes)) begin
        exp_drop.delete(i);
        return;
      end
    end
    error($sformatf(
          "drop event %s port %0d bytes %0d not expected", e.reason.name(), e.port, e.bytes));
  endfunction

  function void on_enq(ita_pkg::ita_stat_evt_t e);
    foreach (exp_enq[i]) begin
      if (exp_enq[i].qid == int'(e.qid) && exp_enq[i].bytes == int'(e.bytes)) begin
        exp_enq.delete(i);
        return;
      end
    end
    error($sformatf("enqueue event on queue %0d with %0d bytes not expected", e.qid, e.bytes));
  endfunction

  // The header summary the queue manager derives from the decision's presence vector.
  static function ita_pkg::ita_hdr_sum_t hdr_of(ita_pkg::ita_decision_t d);
    ita_pkg::ita_hdr_sum_t h;
    h.vlan_tags   = 2'(d.edit.presence[ita_pkg::PRES_VLAN0]) +
        2'(d.edit.presence[ita_pkg::PRES_VLAN1]);
    h.mpls_labels = 2'(d.edit.presence[ita_pkg::PRES_MPLS0]) +
        2'(d.edit.presence[ita_pkg::PRES_MPLS1]);
    h.l3          = d.edit.presence[ita_pkg::PRES_IPV4] ? ita_pkg::L3_IPV4 :
        d.edit.presence[ita_pkg::PRES_IPV6] ? ita_pkg::L3_IPV6 : ita_pkg::L3_NONE;
    return h;
  endfunction

  // A dequeued descriptor: the head of its queue's unicast or copy entries, field by field.
  function ita_bufq_pkt on_deq(ita_pkg::ita_deq_desc_t d);
    ita_bufq_pkt                            p;
    ita_bufq_copy                           c;
    int unsigned                            q;
    logic         [ita_pkg::EDIT_IDX_W-1:0] edit_idx;
    bit                                     mirror;
    q = int'(d.qid);
    if (q >= nq) begin
      error($sformatf("descriptor of queue %0d", q));
      return null;
    end
    if (d.copy) begin
      if (cp_q[q].size() == 0) begin
        error($sformatf("copy dequeued from queue %0d, which the model holds without copies", q));
        return null;
      end
      c        = cp_q[q].pop_front();
      p        = c.p;
      edit_idx = c.edit_idx;
      mirror   = c.mirror;
      copies_out--;
      adm.charge_desc(q, -1);
    end else begin
      if (uc_q[q].size() == 0) begin
        error($sformatf("packet dequeued from queue %0d, which the model holds without packets", q
              ));
        return null;
      end
      p        = uc_q[q].pop_front();
      // Queue manager chapter, "Queue entries": the next hop of a routed packet, else 0 (a
      // bridged packet's VLAN is in vid).
      edit_idx = p.dec.edit.l3_routed ? ita_pkg::EDIT_IDX_W'(p.dec.edit.nexthop) : '0;
      mirror   = 1'b0;
    end
    n_deq++;
    adm.discharge(q, p.need());
    if (d.head_cell != p.rec.head_cell || d.cell_count != p.rec.cell_count ||
        d.frame_len != ita_pkg::ita_len_t'(p.len()) || d.src_port != p.port ||
        d.action != ((p.dec.action == ita_pkg::ACT_TRAP) ? ita_pkg::ACT_TRAP : ita_pkg::ACT_FORWARD)
        || d.trap_reason != p.dec.trap_reason || d.trace != p.dec.trace || d.mirror != mirror ||
        d.edit_idx != edit_idx || d.hdr != hdr_of(
            p.dec
        ) || d.bridged != (p.dec.edit.bridged && !p.dec.edit.l3_routed) ||
            (p.dec.edit.bridged && !p.dec.edit.l3_routed && d.vid != p.dec.edit.vlan_vid)) begin
      error($sformatf(
            "queue %0d: %s head %0d cells %0d length %0d port %0d action %0d edit %0d hdr %0h, expected %s at head %0d edit %0d hdr %0h",
            q,
            d.copy ? "copy" : "packet",
            d.head_cell,
            d.cell_count,
            d.frame_len,
            d.src_port,
            d.action,
            d.edit_idx,
            d.hdr,
            p.sprint(),
            p.rec.head_cell,
            edit_idx,
            hdr_of(
                p.dec
            )
            ));
    end
    // Unicast enqueue timestamps never decrease within a queue (modulo the counter's wrap).
    if (!d.copy) begin
      longint ts;
      ts = longint'(d.timestamp);
      if (last_ts[q] >= 0) begin
        longint diff;
        diff = (ts - last_ts[q]) & ((longint'(1) << ita_pkg::TIMESTAMP_W) - 1);
        if (diff >= (longint'(1) << (ita_pkg::TIMESTAMP_W - 1))) begin
          error($sformatf("queue %0d: timestamp %0d before the previous %0d", q, ts, last_ts[q]));
        end
      end
      last_ts[q] = ts;
    end
    return p;
  endfunction

  // One reference of p ended (a copy read, or a copy released).
  function void on_copy_done(ita_bufq_pkt p);
    n_copies_done++;
    if (p.copies_left == 0) begin
      error($sformatf("%s: more copies ended than it has", p.sprint()));
      return;
    end
    p.copies_left--;
    if (p.copies_left == 0) begin
      held_cells -= p.need();
      live.delete(int'(p.rec.head_cell));
    end
  endfunction

  function int unsigned queued();
    int unsigned n;
    n = 0;
    foreach (uc_q[q]) n += uc_q[q].size() + cp_q[q].size();
    return n;
  endfunction

  function bit quiet();
    return sent.size() == 0 && exp_refset.size() == 0 && exp_rep.size() == 0 &&
        exp_drop.size() == 0 && exp_enq.size() == 0 && exp_rel.size() == 0 && queued() == 0;
  endfunction

  function string pending();
    return $sformatf(
        "%0d records, %0d reference sets, %0d hand-offs, %0d drop events, %0d enqueues, %0d releases, %0d queued",
        sent.size(),
        exp_refset.size(),
        exp_rep.size(),
        exp_drop.size(),
        exp_enq.size(),
        exp_rel.size(),
        queued()
    );
  endfunction

  // A reset of the block: everything in flight is gone.
  function void reset();
    sent.delete();
    exp_refset.delete();
    exp_rep.delete();
    exp_drop.delete();
    exp_enq.delete();
    exp_rel.delete();
    live.delete();
    foreach (uc_q[q]) begin
      uc_q[q].delete();
      cp_q[q].delete();
      last_ts[q] = -1;
    end
    held_cells = 0;
    copies_out = 0;
    adm.clear();
  endfunction
endclass
