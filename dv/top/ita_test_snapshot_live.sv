// ita_test_snapshot_live: counter snapshots taken while line-rate traffic runs (statistics
// chapter, "Snapshot algorithm"; control unit chapter, "Counter snapshot control").
// Every MAC port p sends 60-byte frames at 25G wire timing, 80 % to unknown destinations under
// the drop miss policy (the DROP_DMAC_MISS counter, one row for all ports' frames, is updated
// in cycles close together), the others to the stations of port p + 1. Each round waits a
// random number of cycles, takes a snapshot (SNAP_CTRL go) with the traffic running, writes go
// again at once (refused with SLVERR while the first
// snapshot is copied; accepted, it becomes the snapshot point) and reads TBL_SNAPSHOT at once
// (TBL_ERR_BUSY with SLVERR while the copy runs, else the snapshot value). When the copy is done,
// the miss-drop, port receive and transmit and port 0's queue enqueue counters are read from
// TBL_SNAPSHOT under traffic; each must equal the count of the statistics events that reached
// the counters before the cycle of the last accepted go (the snapshot point), as the
// observability probe records them. The round's figure is how many miss-drop updates fell in
// the four cycles before and the four cycles from the snapshot point; at least one round must
// have updates on both sides, and at least one go and one snapshot read must be refused. After
// the traffic, every counter (live and through a final snapshot) equals the reference model's
// count, which ties the recorded events to the model.
class ita_test_snapshot_live extends ita_test_base;
  // Cycles on each side of a snapshot point in which updates count as across it: an update
  // there is in the counter pipeline (five stages) when the epoch changes.
  localparam int unsigned WINDOW = 4;
  int unsigned rounds;
  int unsigned top_up;  // frames a port's driver is kept ahead by, at every round
  int unsigned idx[$];  // counters checked at every snapshot

  function new(ita_env env, int unsigned rounds, int unsigned top_up);
    super.new("snapshot_live", env);
    this.rounds     = rounds;
    this.top_up     = top_up;
    max_core_cycles = 20000000;
  endfunction

  // Count of the recorded events of the counters in idx with now before cut.
  function void counts_before(input longint cut, output longint unsigned n[int unsigned]);
    ita_counter_model c;
    c = new();
    foreach (ita_obs_probe::evts[i]) begin
      if (ita_obs_probe::evts[i].now >= cut) break;
      c.stat_event(ita_obs_probe::evts[i]);
    end
    n.delete();
    foreach (idx[i]) n[idx[i]] = c.get(idx[i]);
  endfunction

  // Miss-drop updates with now in [from, to).
  function int unsigned miss_updates(longint from, longint to);
    int unsigned n;
    n = 0;
    foreach (ita_obs_probe::evts[i]) begin
      ita_obs_probe::evt_rec_t r;
      r = ita_obs_probe::evts[i];
      if (r.now >= to) break;
      if (r.now < from || r.src != ita_obs_probe::EVT_DROP) continue;
      if (r.e.reason == ita_pkg::DROP_DMAC_MISS) n++;
    end
    return n;
  endfunction

  virtual task body();
    int unsigned go_refused;
    int unsigned read_refused;
    int unsigned straddled;
    int unsigned adjacent;
    int unsigned n_bad;
    ita_obs_probe::clear();
    ita_obs_probe::log_evts = 1'b1;
    idx.push_back(ita_counter_model::drop_idx(ita_pkg::DROP_DMAC_MISS, 0));
    idx.push_back(ita_counter_model::drop_idx(ita_pkg::DROP_DMAC_MISS, 1));
    for (int unsigned p = 0; p <= env.np; p++) begin
      idx.push_back(ita_counter_model::port_idx(p, 0));
      idx.push_back(ita_counter_model::port_idx(p, 2));
    end
    for (int unsigned q = 0; q < env.qpp; q++) idx.push_back(ita_counter_model::queue_idx(q, 0));
    env.install_stations(2, 1);
    env.set_miss_policy(ita_pkg::MISS_DROP);
    env.line_rate_unicast(60);
    env.next_port_destinations();
    foreach (env.seq[p]) begin
      env.seq[p].w_known   = 20;
      env.seq[p].w_unknown = 80;
    end
    foreach (env.ports[p]) env.send_random(p, top_up);
    cycles(2000);

    go_refused   = 0;
    read_refused = 0;
    straddled    = 0;
    adjacent     = 0;
    n_bad        = 0;
    for (int unsigned round = 0; round < rounds; round++) begin
      logic                     [  1:0] resp;
      logic                     [ 31:0] v;
      int unsigned                      n_go;
      longint                           cut;
      longint unsigned                  exp_n    [int unsigned];
      ita_pkg::ita_tbl_status_e         st;
      logic                     [ 23:0] ri;
      logic                     [127:0] rdata;
      int unsigned                      n_before;
      int unsigned                      n_after;
      foreach (env.ports[p]) begin
        if (env.ports[p].drv.pending() < top_up) env.send_random(p, top_up);
      end
      // The frames are paced in the port clock: a random wait takes the go to a random phase.
      cycles($urandom_range(60));
      n_go = ita_obs_probe::snap_now.size();
      env.regs.wr(ita_reg_addr_pkg::A_SNAP_CTRL, 32'h1);
      env.regs.m.write(ita_reg_addr_pkg::A_SNAP_CTRL, 32'h1, 4'hF, resp);
      // Through the AXI4-Lite agent the probe has seen the go of every answered write.
      if (resp == ita_reg_addr_pkg::SLVERR) begin
        go_refused++;
        if (ita_obs_probe::snap_now.size() != n_go + 1)
          ita_log::error($sformatf(
                         "round %0d: second go refused, but %0d snapshot starts",
                         round,
                         ita_obs_probe::snap_now.size() - n_go
                         ));
      end else if (ita_obs_probe::snap_now.size() != n_go + 2) begin
        ita_log::error($sformatf(
                       "round %0d: second go answered OKAY, but %0d snapshot starts",
                       round,
                       ita_obs_probe::snap_now.size() - n_go
                       ));
      end
      env.regs.tbl(ita_pkg::TBL_SNAPSHOT, ita_pkg::TBL_OP_READ, 24'(idx[0]), '0, 0, 2, 1'b0, resp,
                   st, ri, rdata);
      if (st == ita_pkg::TBL_ERR_BUSY) read_refused++;
      else if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("round %0d: snapshot read during the copy: %s", round, st.name()));
      do env.regs.rd(ita_reg_addr_pkg::A_SNAP_CTRL, v); while (v[8]);
      if (ita_obs_probe::snap_now.size() == n_go) begin
        ita_log::error($sformatf("round %0d: no snapshot start seen", round));
        continue;
      end
      cut = ita_obs_probe::snap_now[$];
      counts_before(cut, exp_n);
      foreach (idx[i]) begin
        logic [63:0] x;
        env.regs.counter(1'b1, idx[i], x);
        if (x != 64'(exp_n[idx[i]])) begin
          n_bad++;
          if (n_bad <= 10)
            ita_log::error($sformatf(
                           {
                             "round %0d: snapshot counter 0x%03x %0d, events before the ",
                             "snapshot point %0d"
                           },
                           round,
                           idx[i],
                           x,
                           exp_n[idx[i]]
                           ));
        end
      end
      n_before = miss_updates(cut - WINDOW, cut);
      n_after  = miss_updates(cut, cut + WINDOW);
      if (miss_updates(cut - 1, cut) > 0 && miss_updates(cut, cut + 1) > 0) adjacent++;
      if (n_before > 0 && n_after > 0) straddled++;
      ita_log::info($sformatf(
                    {
                      "round %0d: snapshot point %0d, miss-drop updates %0d before and %0d ",
                      "from it (four cycles each)"
                    },
                    round,
                    cut,
                    n_before,
                    n_after
                    ));
    end
    ita_log::info($sformatf(
                  {
                    "%0d rounds with updates on both sides of the snapshot point (%0d in the ",
                    "cycles just before and at it), %0d go and %0d snapshot reads refused while ",
                    "busy"
                  },
                  straddled,
                  adjacent,
                  go_refused,
                  read_refused
                  ));
    if (straddled == 0)
      ita_log::error("no snapshot point had miss-drop updates on both sides: check not exercised");
    if (go_refused == 0) ita_log::error("no go refused while busy: check not exercised");
    if (read_refused == 0)
      ita_log::error("no snapshot read answered TBL_ERR_BUSY: check not exercised");
    env.drain();
    env.check_counters(1'b1, 1'b0);
    env.check_counters(1'b1, 1'b1);
    ita_obs_probe::log_evts = 1'b0;
  endtask
endclass
