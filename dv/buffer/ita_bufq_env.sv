// ita_bufq_env: the environment of the chained buffer and queue test: the model, the bus and
// decision drivers with their mailboxes, the egress agent, and a monitor of the records,
// reference sets and events between and out of the two units, which it hands to the model.
// Tests use send() to create a packet (bytes, tuser error, decision) and wait_quiet() to wait
// until everything sent has been stored, joined, dequeued and read, and then check that the
// buffer's free count is back to every cell and no queue is flagged non-empty.
class ita_bufq_env;
  virtual ita_bufq_if     vif;
  ita_pkg::ita_cfg_t      cfg;
  ita_bufq_model          model;
  mailbox #(ita_bufq_pkt) bus_mb;
  mailbox #(ita_bufq_pkt) dec_mb;
  ita_bufq_bus_driver     bus;
  ita_bufq_dec_driver     decs;
  ita_bufq_egress         egress;
  ita_bufq_replicator     rep;
  int unsigned            next_id       = 0;
  int unsigned            num_cells;
  // Decision mix, in percent: dropped by the decision, trapped; the rest is forwarded.
  int unsigned            drop_pct      = 10;
  int unsigned            trap_pct      = 5;
  int unsigned            mcast_pct     = 0;
  longint unsigned        n_refsets     = 0;
  longint unsigned        n_refset_wait = 0;  // cycles a reference set was not taken
  longint unsigned        n_rel_wait    = 0;  // cycles a release was not taken

  function new(virtual ita_bufq_if vif, ita_pkg::ita_cfg_t cfg);
    this.vif  = vif;
    this.cfg  = cfg;
    model     = new(cfg);
    bus_mb    = new();
    dec_mb    = new();
    bus       = new(vif, cfg, bus_mb, model);
    decs      = new(vif, dec_mb);
    egress    = new(vif, cfg, model);
    rep       = new(vif, cfg, model);
    num_cells = ita_pkg::ita_num_cells(cfg);
  endfunction

  // A decision for a packet from the mix (the queue is any of the configuration's).
  function ita_pkg::ita_decision_t random_decision(ita_bufq_pkt p, int qid_fixed = -1);
    ita_pkg::ita_decision_t d;
    int unsigned            pick;
    d           = '0;
    d.src_port  = p.port;
    d.frame_len = ita_pkg::ita_len_t'(p.len());
    // A mirror or flood decision is handed to the replicator like a group (queue manager
    // chapter); this mix names replication by mcast only.
    d.mirror    = 1'b0;
    d.trace     = 1'($urandom);
    d.edit      = ita_pkg::ita_edit_t'({$urandom, $urandom, $urandom});
    pick        = $urandom_range(99);
    if (qid_fixed >= 0) begin
      d.action   = ita_pkg::ACT_FORWARD;
      d.dst_port = ita_pkg::ita_port_t'(qid_fixed / cfg.queues_per_port);
      d.queue_id = ita_pkg::ita_queue_t'(qid_fixed % cfg.queues_per_port);
      if (d.dst_port == ita_pkg::ita_port_t'(cfg.num_ports)) begin
        d.action      = ita_pkg::ACT_TRAP;
        d.trap_reason = ita_pkg::TRAP_DMAC_CPU;
      end
    end else if (pick < drop_pct) begin
      d.action      = ita_pkg::ACT_DROP;
      d.drop_reason = ($urandom_range(1) == 0) ? ita_pkg::DROP_DMAC_MISS : ita_pkg::DROP_SAME_PORT;
      d.dst_port    = ita_pkg::ita_port_t'($urandom_range(cfg.num_ports - 1));
    end else if (pick < drop_pct + mcast_pct) begin
      d.action      = ita_pkg::ACT_FORWARD;
      d.mcast       = 1'b1;
      d.mcast_group = ita_pkg::MCAST_GROUP_W'($urandom);
    end else if (pick < drop_pct + mcast_pct + trap_pct) begin
      d.action      = ita_pkg::ACT_TRAP;
      d.dst_port    = ita_pkg::ita_port_t'(cfg.num_ports);
      d.queue_id    = ita_pkg::ita_queue_t'($urandom_range(cfg.queues_per_port - 1));
      d.trap_reason = ita_pkg::ita_trap_reason_e'($urandom_range(2, 1));
    end else begin
      d.action   = ita_pkg::ACT_FORWARD;
      d.dst_port = ita_pkg::ita_port_t'($urandom_range(cfg.num_ports - 1));
      d.queue_id = ita_pkg::ita_queue_t'($urandom_range(cfg.queues_per_port - 1));
    end
    return d;
  endfunction

  // Creates a packet of len bytes from a random ingress port and sends it with its decision.
  function ita_bufq_pkt send(int unsigned len, bit err, int qid_fixed = -1);
    ita_bufq_pkt p;
    p      = new();
    p.id   = next_id++;
    p.data = new[len];
    foreach (p.data[i]) p.data[i] = 8'($urandom);
    p.port = ita_pkg::ita_port_t'($urandom_range(cfg.num_ports));
    p.err  = err;
    p.dec  = random_decision(p, qid_fixed);
    void'(bus_mb.try_put(p));
    void'(dec_mb.try_put(p));
    return p;
  endfunction

  // A random length: a quarter minimum-size to two cells, the rest up to the largest frame.
  static function int unsigned random_len();
    int unsigned r;
    r = $urandom_range(3);
    if (r == 0) return $urandom_range(ita_pkg::FRAME_MIN_BYTES, 2 * ita_pkg::CELL_BYTES + 1);
    if (r == 1) return $urandom_range(ita_pkg::FRAME_MIN_BYTES, 256);
    return $urandom_range(ita_pkg::FRAME_MIN_BYTES, ita_pkg::FRAME_MAX_BYTES);
  endfunction

  task run();
    fork
      bus.run();
      decs.run();
      egress.run();
      rep.run();
      monitor();
    join_none
  endtask

  // Records, reference sets and events at each edge, to the model.
  task monitor();
    forever begin
      @(vif.cb);
      if (vif.cb.rst_n !== 1'b1) continue;
      if (vif.cb.pkt_valid === 1'b1 && vif.cb.pkt_ready === 1'b1) model.on_stored(vif.cb.pkt);
      if (vif.cb.refset_valid === 1'b1) begin
        if (vif.cb.refset_ready === 1'b1) begin
          model.on_refset(vif.cb.refset);
          n_refsets++;
        end else begin
          n_refset_wait++;
        end
      end
      if (vif.cb.rel_valid === 1'b1) begin
        if (vif.cb.rel_ready === 1'b1) model.on_rel(vif.cb.rel);
        else n_rel_wait++;
      end
      if (vif.cb.evt_drop.valid === 1'b1) model.on_drop(vif.cb.evt_drop);
      if (vif.cb.evt_enq.valid === 1'b1) model.on_enq(vif.cb.evt_enq);
    end
  endtask

  function bit quiet();
    return bus.idle() && decs.idle() && egress.idle() && rep.idle() && model.quiet();
  endfunction

  // Waits until everything is through, then checks the free count and the non-empty flags.
  task wait_quiet(string label, int unsigned limit);
    int unsigned n;
    n = 0;
    while (!(quiet() && vif.free_cells == (ita_pkg::CELL_PTR_W + 1)'(num_cells)) && n < limit) begin
      @(vif.cb);
      n++;
    end
    if (n >= limit) begin
      model.error($sformatf(
                  "%s: not quiet after %0d cycles: %s; free cells %0d of %0d",
                  label,
                  limit,
                  model.pending(),
                  vif.free_cells,
                  num_cells
                  ));
    end else begin
      repeat (8) @(vif.cb);
      if (vif.q_nonempty != '0)
        model.error($sformatf("%s: queues flagged non-empty: %h", label, vif.q_nonempty));
      if (vif.free_cells != (ita_pkg::CELL_PTR_W + 1)'(num_cells)) begin
        model.error($sformatf("%s: free cells %0d of %0d", label, vif.free_cells, num_cells));
      end
      $display("%s: quiet after %0d cycles, every cell free (%0d)", label, n, vif.free_cells);
    end
  endtask

  // Drives the admission registers from the model's admission parameters.
  function void drive_adm();
    ita_pkg::ita_adm_cfg_t c;
    c              = '0;
    c.global_limit = (ita_pkg::CELL_PTR_W + 1)'(model.adm.global_limit);
    c.trap_limit   = (ita_pkg::CELL_PTR_W + 1)'(model.adm.trap_limit);
    foreach (model.adm.port_limit[p]) begin
      c.port_limit[p] = (ita_pkg::CELL_PTR_W + 1)'(model.adm.port_limit[p]);
    end
    foreach (model.adm.alpha_code[k]) begin
      c.alpha[k]     = ita_pkg::ALPHA_W'(model.adm.alpha_code[k]);
      c.min_cells[k] = (ita_pkg::CELL_PTR_W + 1)'(model.adm.min_cells[k]);
    end
    foreach (model.adm.desc_alpha[k]) begin
      c.desc_alpha[k] = ita_pkg::ALPHA_W'(model.adm.desc_alpha[k]);
      c.desc_min[k]   = ita_pkg::ADM_DESC_W'(model.adm.desc_min[k]);
    end
    foreach (model.adm.desc_port_limit[p]) begin
      c.desc_port_limit[p] = ita_pkg::ADM_DESC_W'(model.adm.desc_port_limit[p]);
    end
    vif.adm_cfg = c;
  endfunction

  // After a reset of the block: nothing in flight survives.
  function void flush();
    bus.flush();
    decs.flush();
    egress.flush();
    rep.flush();
    model.reset();
  endfunction
endclass
