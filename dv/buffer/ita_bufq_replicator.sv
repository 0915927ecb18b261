// ita_bufq_replicator: plays the multicast replicator on the queue manager's replicator ports
// (interfaces chapter, "Multicast copies"), before the replicator unit exists. It takes each
// hand-off (o_rep, valid/ready; the model checks it) and answers with the packet's copies on
// i_cpy, one per transfer, valid held until taken: N copies (1 to max_copies, or none with
// empty_pct: a group with no member left; max_copies is eight, or the configuration's ports
// plus two where that is less), the first with first set and copies = N, each to a
// random queue with a random edit index and mirror flag. With desc_room it starts a packet's
// copies only when the copy descriptors in use leave room for max_copies more (so that a phase
// whose egress drains sees no descriptor exhaustion, whose timing against the dequeues the
// model does not predict); without it, it sends every packet's copies whatever the descriptors
// in use, as the replicator does (the queue manager refuses a copy that finds the pool empty
// with DROP_BUFFER_FULL and keeps taking copies). With queue_handoffs it keeps
// taking hand-offs (up to four waiting) while it sends copies; without, it takes the next
// hand-off only after the last copy of the current packet has been taken.
class ita_bufq_replicator;
  virtual ita_bufq_if vif;
  ita_pkg::ita_cfg_t  cfg;
  ita_bufq_model      model;
  int unsigned        nq;
  int unsigned        max_copies         = 8;
  int unsigned        empty_pct          = 5;
  int unsigned        ready_pct          = 80;
  bit                 queue_handoffs     = 1'b1;
  bit                 desc_room          = 1'b1;
  ita_bufq_pkt        handoffs      [$];
  ita_bufq_copy       pend          [$];
  bit                 rep_ready_r        = 1'b0;
  bit                 offered            = 1'b0;
  longint unsigned    n_handoffs         = 0;

  function new(virtual ita_bufq_if vif, ita_pkg::ita_cfg_t cfg, ita_bufq_model model);
    this.vif   = vif;
    this.cfg   = cfg;
    this.model = model;
    nq         = ita_pkg::ita_num_queues(cfg);
    // Eight copies, or as many as the configuration has references for (every port, the CPU
    // port and a mirror: six in Lab-min).
    if (cfg.num_ports + 2 < max_copies) max_copies = cfg.num_ports + 2;
  endfunction

  function void flush();
    handoffs.delete();
    pend.delete();
    rep_ready_r = 1'b0;
    offered     = 1'b0;
  endfunction

  function bit idle();
    return handoffs.size() == 0 && pend.size() == 0 && !offered;
  endfunction

  function void make_copies(ita_bufq_pkt p);
    int unsigned n;
    n = ($urandom_range(99) < empty_pct) ? 0 : $urandom_range(max_copies, 1);
    if (n == 0) begin
      ita_bufq_copy c;
      c        = new();
      c.p      = p;
      c.first  = 1'b1;
      c.copies = 0;
      c.qid    = 0;
      pend.push_back(c);
      return;
    end
    for (int unsigned i = 0; i < n; i++) begin
      ita_bufq_copy c;
      c          = new();
      c.p        = p;
      c.first    = (i == 0);
      c.copies   = (i == 0) ? n : 0;
      c.qid      = $urandom_range(nq - 1);
      c.edit_idx = ita_pkg::EDIT_IDX_W'($urandom);
      c.mirror   = 1'($urandom);
      pend.push_back(c);
    end
  endfunction

  task run();
    forever begin
      @(vif.cb);
      if (vif.cb.rst_n !== 1'b1) begin
        vif.cb.rep_ready <= 1'b0;
        vif.cb.cpy_valid <= 1'b0;
        flush();
        continue;
      end
      // Hand-off taken at this edge.
      if (rep_ready_r && vif.cb.rep_valid === 1'b1) begin
        ita_bufq_pkt p;
        p = model.on_rep(vif.cb.rep);
        n_handoffs++;
        if (p != null) handoffs.push_back(p);
      end
      // Copy taken at this edge.
      if (offered && vif.cb.cpy_ready === 1'b1) begin
        model.on_copy(pend.pop_front());
        offered = 1'b0;
      end
      if (pend.size() == 0 && handoffs.size() != 0 &&
          (!desc_room || model.copies_out + max_copies + 1 < model.ncd)) begin
        make_copies(handoffs.pop_front());
      end
      if (!offered && pend.size() != 0) offered = 1'b1;
      vif.cb.cpy_valid <= offered;
      if (offered) vif.cb.cpy <= pend[0].req();
      rep_ready_r = (queue_handoffs ? handoffs.size() < 4 : handoffs.size() == 0 &&
                     pend.size() == 0) && $urandom_range(99) < ready_pct;
      vif.cb.rep_ready <= rep_ready_r;
    end
  endtask
endclass
