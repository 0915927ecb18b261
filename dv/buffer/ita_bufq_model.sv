// ita_bufq_model: transaction-level reference model of the chained buffer and queue managers,
// written from the interfaces chapter ("Stored packets", "Join and enqueue", "Reference
// counts", "Queues: dequeue") and the two units' chapters. It follows every packet in bus
// order: its stored record (length, port, tag, cell count = ceil(length / 64), the abort of a
// tuser error, exhaustion aborts only while the buffer can be full), the join's first-reason
// drop order (abort, then the decision's drop), the reference set of each packet not aborted
// (copies 0 when dropped, 1 when kept), one drop event per drop with its reason, one enqueue
// per kept packet in join order into queue dst_port * queues_per_port + queue_id (the CPU
// port for a trap), and per queue the order and content of the dequeued descriptors. The
// cells the model counts as held (kept packets whose last copy is not done) bound where an
// exhaustion abort is plausible.
class ita_bufq_model;
  ita_pkg::ita_cfg_t cfg;
  int unsigned nq;
  int unsigned qpp;
  int unsigned num_cells;
  int unsigned n_errors = 0;
  bit exhaustion_ok = 1'b0;  // a phase that fills the buffer on purpose

  ita_bufq_pkt sent[$];  // bus order, waiting for the stored record
  ita_bufq_pkt exp_refset[$];  // join order: packets whose refset is due
  int unsigned exp_copies[$];
  ita_bufq_pkt exp_drop[$];  // join order: dropped packets
  ita_pkg::ita_drop_reason_e exp_reason[$];
  ita_bufq_pkt exp_enq[$];  // join order: kept packets
  ita_bufq_pkt queue[$][$];
  longint last_ts[$];
  int unsigned held_cells = 0;
  int unsigned qid_of_head[int unsigned];  // kept packets by head cell

  // Counts for the report and the cover points.
  longint unsigned n_stored = 0;
  longint unsigned n_kept = 0;
  longint unsigned n_abort_err = 0;
  longint unsigned n_abort_err_cells = 0;  // tuser aborts after cells were allocated
  longint unsigned n_abort_full = 0;
  longint unsigned n_abort_exhausted = 0;
  longint unsigned n_dec_drop = 0;
  longint unsigned n_deq = 0;
  longint unsigned n_copies_done = 0;

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg  = cfg;
    nq        = ita_pkg::ita_num_queues(cfg);
    qpp       = cfg.queues_per_port;
    num_cells = ita_pkg::ita_num_cells(cfg);
    for (int q = 0; q < nq; q++) begin
      ita_bufq_pkt e[$];
      queue.push_back(e);
      last_ts.push_back(-1);
    end
  endfunction

  function void error(string msg);
    n_errors++;
    if (n_errors <= 25) $display("ERROR %0t model: %s", $time, msg);
  endfunction

  // The queue a kept packet goes to.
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
          if (p.err) error($sformatf("%s with a tuser error aborted BUFFER_FULL", p.sprint()));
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
      exp_drop.push_back(p);
      exp_reason.push_back(rec.abort_reason);
      return;
    end
    if (p.err) error($sformatf("%s with a tuser error not aborted", p.sprint()));
    if (rec.cell_count != ita_pkg::CELL_CNT_W'(p.need())) begin
      error($sformatf("%s stored in %0d cells", p.sprint(), rec.cell_count));
    end
    if (p.dec.action == ita_pkg::ACT_DROP) begin
      n_dec_drop++;
      exp_drop.push_back(p);
      exp_reason.push_back(p.dec.drop_reason);
      exp_refset.push_back(p);
      exp_copies.push_back(0);
      return;
    end
    p.kept        = 1'b1;
    p.qid         = qid_of(p.dec);
    p.copies_left = 1;
    held_cells += p.need();
    n_kept++;
    exp_refset.push_back(p);
    exp_copies.push_back(1);
    exp_enq.push_back(p);
    queue[p.qid].push_back(p);
  endfunction

  function void on_refset(ita_pkg::ita_refset_t rs);
    ita_bufq_pkt p;
    int unsigned c;
    if (exp_refset.size() == 0) begin
      error($sformatf("reference set for head cell %0d not expected", rs.head_cell));
      return;
    end
    p = exp_refset.pop_front();
    c = exp_copies.pop_front();
    if (rs.head_cell != p.rec.head_cell || rs.cell_count != p.rec.cell_count ||
        int'(rs.copies) != c) begin
      error($sformatf(
            "reference set head %0d cells %0d copies %0d, expected %0d %0d %0d for %s",
            rs.head_cell,
            rs.cell_count,
            rs.copies,
            p.rec.head_cell,
            p.rec.cell_count,
            c,
            p.sprint()
            ));
    end
  endfunction

  function void on_drop(ita_pkg::ita_stat_evt_t e);
    ita_bufq_pkt               p;
    ita_pkg::ita_drop_reason_e r;
    if (exp_drop.size() == 0) begin
      error($sformatf("drop event %s not expected", e.reason.name()));
      return;
    end
    p = exp_drop.pop_front();
    r = exp_reason.pop_front();
    if (e.reason != r || e.port != p.port || e.bytes != ita_pkg::STAT_BYTES_W'(p.len())) begin
      error($sformatf(
            "drop event %s port %0d bytes %0d, expected %s for %s",
            e.reason.name(),
            e.port,
            e.bytes,
            r.name(),
            p.sprint()
            ));
    end
  endfunction

  function void on_enq(ita_pkg::ita_stat_evt_t e);
    ita_bufq_pkt p;
    if (exp_enq.size() == 0) begin
      error($sformatf("enqueue event on queue %0d not expected", e.qid));
      return;
    end
    p = exp_enq.pop_front();
    if (int'(e.qid) != p.qid || e.bytes != ita_pkg::STAT_BYTES_W'(p.len())) begin
      error($sformatf(
            "enqueue event queue %0d bytes %0d, expected queue %0d for %s",
            e.qid,
            e.bytes,
            p.qid,
            p.sprint()
            ));
    end
  endfunction

  // A dequeued descriptor: the head of its queue in the model, field by field.
  function ita_bufq_pkt on_deq(ita_pkg::ita_deq_desc_t d);
    ita_bufq_pkt p;
    int unsigned q;
    longint      ts;
    q = int'(d.qid);
    if (q >= nq || queue[q].size() == 0) begin
      error($sformatf("descriptor dequeued from queue %0d, which the model holds empty", q));
      return null;
    end
    p = queue[q].pop_front();
    n_deq++;
    if (d.head_cell != p.rec.head_cell || d.cell_count != p.rec.cell_count ||
        d.frame_len != ita_pkg::ita_len_t'(p.len()) || d.src_port != p.port ||
        d.action != p.dec.action || d.trap_reason != p.dec.trap_reason ||
        d.mirror != p.dec.mirror || d.trace != p.dec.trace || d.edit != p.dec.edit) begin
      error($sformatf(
            "queue %0d: descriptor head %0d cells %0d length %0d port %0d, expected %s at head %0d",
            q,
            d.head_cell,
            d.cell_count,
            d.frame_len,
            d.src_port,
            p.sprint(),
            p.rec.head_cell
            ));
    end
    // Enqueue timestamps never decrease within a queue (modulo the counter's wrap).
    ts = longint'(d.timestamp);
    if (last_ts[q] >= 0) begin
      longint diff;
      diff = (ts - last_ts[q]) & ((longint'(1) << ita_pkg::TIMESTAMP_W) - 1);
      if (diff >= (longint'(1) << (ita_pkg::TIMESTAMP_W - 1))) begin
        error($sformatf("queue %0d: timestamp %0d before the previous %0d", q, ts, last_ts[q]));
      end
    end
    last_ts[q] = ts;
    return p;
  endfunction

  function void on_copy_done(ita_bufq_pkt p);
    n_copies_done++;
    if (p.copies_left == 0) begin
      error($sformatf("%s: more copies read than it has", p.sprint()));
      return;
    end
    p.copies_left--;
    if (p.copies_left == 0) held_cells -= p.need();
  endfunction

  function int unsigned queued();
    int unsigned n;
    n = 0;
    foreach (queue[q]) n += queue[q].size();
    return n;
  endfunction

  function bit quiet();
    return sent.size() == 0 && exp_refset.size() == 0 && exp_drop.size() == 0 &&
        exp_enq.size() == 0 && queued() == 0;
  endfunction

  function string pending();
    return $sformatf(
        "%0d records, %0d reference sets, %0d drop events, %0d enqueues, %0d queued",
        sent.size(),
        exp_refset.size(),
        exp_drop.size(),
        exp_enq.size(),
        queued()
    );
  endfunction

  // A reset of the block: everything in flight is gone.
  function void reset();
    sent.delete();
    exp_refset.delete();
    exp_copies.delete();
    exp_drop.delete();
    exp_reason.delete();
    exp_enq.delete();
    foreach (queue[q]) begin
      queue[q].delete();
      last_ts[q] = -1;
    end
    held_cells = 0;
  endfunction
endclass
