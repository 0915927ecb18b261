// ita_bufq_egress: plays the egress dispatcher. Dequeues: in a cycle chosen with deq_pct, a
// random queue that o_q_nonempty shows, at least DEQ_MIN_GAP cycles after that queue's last
// request (interfaces chapter, "Queues: dequeue"), while a reader slot is free for the copy.
// Each dequeued descriptor (DEQ_LATENCY after its request, else an error) is checked by the
// model and given to a reader slot; the slots read their copies' cells word by word, one
// request per cycle over all slots (round robin), following next_cell on each cell's last
// word; every response must come RD_LATENCY after its request with its tag and carry the
// packet's bytes. A copy whose last word has arrived sends a done (one per cycle, queued when
// several finish together). The cells of a packet are learned from its first copy's reads: a
// cell read for one live packet must not belong to another (no cell duplicated).
class ita_bufq_egress;
  localparam int unsigned DEQ_LATENCY = ita_pkg::DEQ_LATENCY;
  localparam int unsigned RD_LATENCY = 3;  // buffer manager chapter, "Cell reads"

  virtual ita_bufq_if vif;
  ita_pkg::ita_cfg_t cfg;
  ita_bufq_model model;
  int unsigned nq;
  int unsigned cb_bytes;
  int unsigned cell_words;
  int unsigned slots_max = 4;
  int unsigned deq_pct = 60;
  int unsigned rd_idle_pct = 0;
  bit hold = 1'b0;  // no new dequeue
  int only_qid = -1;  // dequeue only this queue (directed phases)
  bit chase = 1'b0;  // dequeue only_qid exactly when a packet for it joins
  longint unsigned cyc = 0;
  longint unsigned n_reads = 0;
  longint unsigned n_dones = 0;
  longint unsigned n_rd_held = 0;  // cycles a read waited for o_rd_ready
  longint unsigned n_same_cycle_single = 0;  // cover: see sample_single_cell()
  longint unsigned n_done_same_cycle_busy = 0;  // cycles with a done and more waiting

  typedef struct {
    bit                     busy;
    bit                     wait_next;
    ita_bufq_pkt            p;
    int unsigned            cell_idx;
    int unsigned            word;
    ita_pkg::ita_cell_ptr_t ptr;
  } slot_t;
  typedef struct {
    longint                 cyc;
    int unsigned            slot;
    int unsigned            cell_idx;
    int unsigned            word;
    ita_pkg::ita_cell_ptr_t ptr;
  } rd_t;

  slot_t                 slots                                                   [$];
  rd_t                   rd_q                                                    [$];
  longint                deq_req_cyc                                             [$];
  int unsigned           deq_req_q                                               [$];
  int unsigned           deq_pending                                                  = 0;
  longint                last_deq                                                [$];
  ita_pkg::ita_tx_done_t done_q                                                  [$];
  int unsigned           rr                                                           = 0;
  int                    owner[int unsigned];  // cell -> packet id, live packets

  function new(virtual ita_bufq_if vif, ita_pkg::ita_cfg_t cfg, ita_bufq_model model);
    slot_t s;
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
    nq         = ita_pkg::ita_num_queues(cfg);
    cb_bytes   = cfg.core_bytes;
    cell_words = ita_pkg::CELL_BYTES / cb_bytes;
    s          = '{default: 0, p: null};
    for (int i = 0; i < 16; i++) slots.push_back(s);
    for (int q = 0; q < nq; q++) last_deq.push_back(-100);
  endfunction

  function void flush();
    foreach (slots[i]) slots[i].busy = 1'b0;
    rd_q.delete();
    deq_req_cyc.delete();
    deq_req_q.delete();
    deq_pending = 0;
    done_q.delete();
    owner.delete();
    foreach (last_deq[q]) last_deq[q] = -100;
  endfunction

  function int unsigned busy_slots();
    int unsigned n;
    n = 0;
    for (int i = 0; i < slots_max; i++) if (slots[i].busy) n++;
    return n;
  endfunction

  function bit idle();
    return busy_slots() == 0 && rd_q.size() == 0 && deq_pending == 0 && done_q.size() == 0;
  endfunction

  function void error(string msg);
    model.error({"egress: ", msg});
  endfunction

  // A read response (sampled at this edge).
  function void on_rd_rsp(logic [511:0] data, ita_pkg::ita_cell_rd_rsp_t rsp);
    rd_t         r;
    ita_bufq_pkt p;
    int unsigned base;
    if (rd_q.size() == 0) begin
      error("read response without a request");
      return;
    end
    r = rd_q.pop_front();
    p = slots[r.slot].p;
    n_reads++;
    if (cyc != r.cyc + RD_LATENCY)
      error($sformatf("read response %0d cycles after its request", cyc - r.cyc));
    if (rsp.tag != ita_pkg::ita_port_t'(r.slot)) error("read response with another tag");
    base = r.cell_idx * ita_pkg::CELL_BYTES + r.word * cb_bytes;
    for (int unsigned i = 0; i < cb_bytes && base + i < p.len(); i++) begin
      if (data[8*i+:8] != p.data[base+i]) begin
        error($sformatf(
              "%s byte %0d (cell %0d): read %02x, sent %02x",
              p.sprint(),
              base + i,
              r.ptr,
              data[8*i+:8],
              p.data[base+i]
              ));
        break;
      end
    end
    if (r.word == 0 && !p.cells_known) begin
      // Copies of one packet read the same cells, possibly at once.
      if (!owner.exists(int'(r.ptr))) begin
        owner[int'(r.ptr)] = p.id;
        p.cells.push_back(r.ptr);
      end else if (owner[int'(r.ptr)] != p.id) begin
        error($sformatf(
              "cell %0d of %s also held by packet %0d", r.ptr, p.sprint(), owner[int'(r.ptr)]));
      end
    end
    if (r.word == cell_words - 1) begin
      if (r.cell_idx + 1 == p.rec.cell_count) begin
        p.cells_known = 1'b1;
        done_q.push_back('{head_cell: p.rec.head_cell, cell_count: p.rec.cell_count});
        model.on_copy_done(p);
        if (p.copies_left == 0) foreach (p.cells[i]) owner.delete(int'(p.cells[i]));
        slots[r.slot].busy = 1'b0;
      end else begin
        slots[r.slot].ptr = rsp.next_cell;
        slots[r.slot].cell_idx++;
        slots[r.slot].wait_next = 1'b0;
      end
    end
  endfunction

  // A dequeued descriptor (sampled at this edge).
  function void on_deq(ita_pkg::ita_deq_desc_t d);
    ita_bufq_pkt p;
    longint      c;
    if (deq_req_cyc.size() == 0) begin
      error("descriptor without a dequeue request");
      return;
    end
    c = deq_req_cyc.pop_front();
    void'(deq_req_q.pop_front());
    deq_pending--;
    if (cyc != c + DEQ_LATENCY)
      error($sformatf("descriptor %0d cycles after its request", cyc - c));
    p = model.on_deq(d);
    if (p == null) return;
    for (int i = 0; i < slots_max; i++) begin
      if (!slots[i].busy) begin
        slots[i] = '{
            busy: 1'b1,
            wait_next: 1'b0,
            p: p,
            cell_idx: 0,
            word: 0,
            ptr: p.rec.head_cell
        };
        return;
      end
    end
    error("no reader slot for a dequeued copy");
  endfunction

  // Dequeue requests of queue q not yet answered.
  function int unsigned pending_of(int unsigned q);
    int unsigned n;
    n = 0;
    foreach (deq_req_q[i]) if (deq_req_q[i] == q) n++;
    return n;
  endfunction

  // Chase mode (every packet sent to only_qid): a reference set of a kept packet taken at this
  // edge puts its enqueue into the queue manager's L stage in the next cycle, where the dequeue
  // requested now also is. When the queue then holds exactly one packet not yet requested, and
  // that packet has a single cell, this is the enqueue and dequeue of a single-cell queue in
  // one cycle (cover point n_same_cycle_single).
  function bit chase_now();
    int unsigned q;
    int unsigned n_pend;
    int unsigned n_old;
    if (!chase || only_qid < 0) return 1'b0;
    q = int'(only_qid);
    if (vif.cb.refset_valid !== 1'b1 || vif.cb.refset_ready !== 1'b1) return 1'b0;
    // Every packet of the directed phase goes to only_qid: a kept one is for this queue.
    if (vif.cb.refset.copies == '0) return 1'b0;
    if (vif.cb.q_nonempty[q] !== 1'b1 || cyc - last_deq[q] < ita_pkg::DEQ_MIN_GAP) return 1'b0;
    // The model may or may not hold the joining packet yet (its record and its reference set
    // can be taken at the same edge): count the packets not yet requested apart from it.
    n_pend = pending_of(q);
    n_old  = 0;
    for (int i = n_pend; i < model.uc_q[q].size(); i++) begin
      if (model.uc_q[q][i].rec.head_cell != vif.cb.refset.head_cell) n_old++;
    end
    if (n_old == 1 && model.uc_q[q][n_pend].need() == 1) n_same_cycle_single++;
    return 1'b1;
  endfunction

  task run();
    logic                      deq_now;
    ita_pkg::ita_qid_t         deq_qid;
    logic                      rd_now;
    ita_pkg::ita_cell_rd_req_t rd_req;
    bit                        rd_offered;
    rd_offered = 1'b0;
    forever begin
      @(vif.cb);
      cyc++;
      if (vif.cb.rst_n !== 1'b1) begin
        vif.cb.deq_req_valid <= 1'b0;
        vif.cb.rd_valid      <= 1'b0;
        vif.cb.done_valid    <= 1'b0;
        rd_offered = 1'b0;
        flush();
        continue;
      end
      // Responses of this edge.
      if (vif.cb.rd_rsp_valid === 1'b1) on_rd_rsp(vif.cb.rd_rsp_data, vif.cb.rd_rsp);
      if (vif.cb.deq_valid === 1'b1) on_deq(vif.cb.deq);
      // The read offered in the last cycle: taken, or held.
      if (rd_offered && vif.cb.rd_ready === 1'b1) begin
        rd_offered = 1'b0;
      end else if (rd_offered) begin
        // Held: it is taken one cycle later at the earliest.
        int unsigned last;
        last           = rd_q.size() - 1;
        rd_q[last].cyc = rd_q[last].cyc + 1;
        n_rd_held++;
      end
      // Dequeue.
      deq_now = 1'b0;
      deq_qid = '0;
      if (!hold && chase && busy_slots() + deq_pending < slots_max) begin
        if (chase_now()) begin
          deq_now = 1'b1;
          deq_qid = ita_pkg::ita_qid_t'(only_qid);
        end
      end else if (!hold && busy_slots() + deq_pending < slots_max && $urandom_range(
              99
          ) < deq_pct) begin
        int unsigned cand[$];
        for (int q = 0; q < nq; q++) begin
          if (vif.cb.q_nonempty[q] === 1'b1 && cyc - last_deq[q] >= ita_pkg::DEQ_MIN_GAP &&
              (only_qid < 0 || q == only_qid)) begin
            cand.push_back(q);
          end
        end
        if (cand.size() != 0) begin
          deq_now = 1'b1;
          deq_qid = ita_pkg::ita_qid_t'(cand[$urandom_range(cand.size()-1)]);
        end
      end
      if (deq_now) begin
        int unsigned dq;
        dq           = int'(deq_qid);
        last_deq[dq] = cyc;
        deq_req_cyc.push_back(cyc + 1);
        deq_req_q.push_back(dq);
        deq_pending++;
      end
      vif.cb.deq_req_valid <= deq_now;
      vif.cb.deq_req_qid   <= deq_qid;
      // Cell read: one per cycle over the slots.
      if (!rd_offered && $urandom_range(99) >= rd_idle_pct) begin
        for (int k = 0; k < slots_max; k++) begin
          int unsigned s;
          s = (rr + k) % slots_max;
          if (slots[s].busy && !slots[s].wait_next) begin
            rd_req.cell_ptr = slots[s].ptr;
            rd_req.word     = 2'(slots[s].word);
            rd_req.tag      = ita_pkg::ita_port_t'(s);
            rd_offered      = 1'b1;
            rd_q.push_back('{cyc: cyc + 1, slot: s, cell_idx: slots[s].cell_idx,
                           word: slots[s].word, ptr: slots[s].ptr});
            if (slots[s].word == cell_words - 1) begin
              slots[s].wait_next = 1'b1;
              slots[s].word      = 0;
            end else begin
              slots[s].word++;
            end
            rr = s + 1;
            break;
          end
        end
      end
      vif.cb.rd_valid <= rd_offered;
      if (rd_offered) vif.cb.rd_req <= rd_req;
      // Done: one per cycle.
      if (done_q.size() != 0) begin
        if (done_q.size() > 1) n_done_same_cycle_busy++;
        vif.cb.done_valid <= 1'b1;
        vif.cb.done       <= done_q.pop_front();
        n_dones++;
      end else begin
        vif.cb.done_valid <= 1'b0;
      end
    end
  endtask
endclass
