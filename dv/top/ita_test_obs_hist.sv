// ita_test_obs_hist: the per-queue latency histogram against the observability model, whose
// delays come from the dequeue responses of the queue manager (enqueue timestamp and the cycle
// of the response) and whose binning, snapshot and clear are the model's. Port 0 is congested:
// every other port sends to it and its egress takes frames at 25G wire timing with
// back-pressure, so its queues' delays spread over the bins; the other ports carry light
// traffic. Phases, each ended quiet: the reset bin edges (base 64, shift 6), live bins and a
// snapshot; base 16 and shift 3 after a snapshot with clear (the bins restart with the
// counters); base 0 with shift 31 (acts as 23: every copy in bin 1). Each phase checks every
// live bin, the snapshot's bins, and that a queue's live bins add up to its dequeue counter.
// Refusals: a queue past the last, an index bit outside the layout (TBL_ERR_RANGE), an
// operation other than READ and WRITE (INSERT: TBL_ERR_OP). Every counter against the model
// after the first phase (later phases follow snapshots with clear).
class ita_test_obs_hist extends ita_test_obs_base;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("obs_hist", env);
    this.per_port = per_port;
  endfunction

  // Frames of every port: most of those of ports 1 .. NP - 1 to stations of port 0.
  task automatic congest(int unsigned n);
    ita_station to0[$];
    foreach (env.stations[s]) begin
      if (env.stations[s].port == 0 && env.stations[s].vid == 12'd1) to0.push_back(env.stations[s]);
    end
    for (int unsigned p = 0; p < env.np; p++) begin
      for (int unsigned i = 0; i < n; i++) begin
        ita_frame f;
        f = env.seq[p].next();
        if (p != 0 && $urandom_range(99) < 80 && to0.size() > 0) begin
          ita_station s;
          s = to0[$urandom_range(to0.size()-1)];
          for (int k = 0; k < 6; k++) f.data[k] = s.mac[8*(5-k)+:8];
        end
        env.ports[p].send(f);
      end
    end
  endtask

  // Sum of the live bins of every queue against the queue's live dequeue counters (read through
  // the fast path).
  task automatic bins_vs_counters(string when);
    longint unsigned        n  [];
    longint unsigned        b  [];
    int unsigned            nq;
    int unsigned            idx[$ ];
    logic            [63:0] dut[int unsigned];
    nq = ita_pkg::ita_num_queues(env.cfg);
    om.hist.live(n, b);
    for (int unsigned q = 0; q < nq; q++) begin
      idx.push_back(ita_counter_model::queue_idx(q, 2));
      idx.push_back(ita_counter_model::queue_idx(q, 3));
    end
    env.read_counters(1'b0, idx, dut);
    for (int unsigned q = 0; q < nq; q++) begin
      longint unsigned        s;
      longint unsigned        sb;
      logic            [63:0] v;
      logic            [63:0] vb;
      s  = 0;
      sb = 0;
      for (int unsigned k = 0; k < 8; k++) begin
        s += n[q*8+k];
        sb += b[q*8+k];
      end
      v  = dut[ita_counter_model::queue_idx(q, 2)];
      vb = dut[ita_counter_model::queue_idx(q, 3)];
      if (v != s || vb != sb) begin
        ita_log::error($sformatf(
                       "%s: queue %0d: dequeue counters %0d/%0d, model bins add up to %0d/%0d",
                       when,
                       q,
                       v,
                       vb,
                       s,
                       sb
                       ));
      end
    end
  endtask

  // One phase of traffic, then the checks. With check_cnt the snapshot is the one of the
  // counter check against the model (before any snapshot with clear).
  task automatic phase(string when, int unsigned n, bit check_cnt);
    congest(n);
    while (env.drivers_pending() > 0) cycles(200);
    env.drain(20000, 2000000, check_cnt);
    quiet();
    hist_check(1'b0, when);
    bins_vs_counters(when);
    if (check_cnt) begin
      env.check_counters(1'b0, 1'b1);
      om.hist.mark_snapshot(now(), 1'b0);
    end else begin
      snapshot_quiet(1'b0);
    end
    hist_check(1'b1, when);
  endtask

  virtual task body();
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] d;
    int unsigned                      nq;
    longint unsigned                  nz;
    nq = ita_pkg::ita_num_queues(env.cfg);
    env.install_stations(3, 1);
    foreach (env.seq[p]) begin
      env.seq[p].w_known   = 85;
      env.seq[p].w_cpu     = 5;
      env.seq[p].w_same    = 5;
      env.seq[p].w_unknown = 5;
      env.seq[p].pct_err   = 2;
    end
    env.ports[0].sink.pace_wire = 1'b1;
    env.ports[0].sink.ready_pct = 70;
    env.cpu.sink.ready_pct      = 60;
    // Before any traffic: every bin zero, the snapshot too.
    hist_check(1'b0, "after reset");
    hist_check(1'b1, "after reset");
    phase("bins 64/6", per_port, 1'b1);
    nz = n_bin_nonzero;
    set_hist_cfg(16, 3);
    snapshot_quiet(1'b1);
    hist_check(1'b1, "snapshot with clear");
    hist_check(1'b0, "after the clear");
    phase("bins 16/3", per_port, 1'b0);
    set_hist_cfg(0, 31);
    snapshot_quiet(1'b1);
    phase("bins 0/31", per_port / 2, 1'b0);
    // Bin coverage: the congested port's queues must have filled more than two bins.
    begin
      longint unsigned n    [];
      longint unsigned b    [];
      int unsigned     used;
      om.hist.count_bins(0, -1, n, b);
      used = 0;
      for (int unsigned k = 0; k < 8; k++) begin
        longint unsigned s;
        s = 0;
        for (int unsigned q = 0; q < env.qpp; q++) s += n[q*8+k];
        if (s != 0) used++;
      end
      ita_log::info(
          $sformatf(
          "port 0's queues used %0d of 8 bins over the run (%0d dequeues)", used, om.hist.n_deqs()
          ));
      if (used < 3) ita_log::error($sformatf("port 0's queues used only %0d bins", used));
    end
    // Refusals.
    orr.tbl_read(ita_obs_regs::TBL_HIST, nq * 8, st, d);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf(
                     "TBL_HIST queue %0d: status %s, expected TBL_ERR_RANGE", nq, st.name()));
    orr.tbl_read(ita_obs_regs::TBL_HIST, 32'h400, st, d);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf("TBL_HIST index 0x400: status %s, expected TBL_ERR_RANGE", st.name()
                     ));
    orr.tbl_read(ita_obs_regs::TBL_HIST, 32'h2000, st, d);
    if (st != ita_pkg::TBL_ERR_RANGE)
      ita_log::error($sformatf("TBL_HIST index 0x2000: status %s, expected TBL_ERR_RANGE", st.name()
                     ));
    orr.tbl_op(ita_obs_regs::TBL_HIST, ita_pkg::TBL_OP_INSERT, 0, st);
    if (st != ita_pkg::TBL_ERR_OP)
      ita_log::error($sformatf("TBL_HIST INSERT: status %s, expected TBL_ERR_OP", st.name()));
    if (nz == 0) ita_log::error("no histogram bin was above zero after the first phase");
    // Enqueue timestamps (ita_copy_ts_check): unicast packets against their enqueue events.
    ita_log::info($sformatf(
                  "enqueue timestamps: %0d unicast packets checked, %0d two cycles before %s",
                  ita_queue_occ::uc_ts_checked,
                  ita_queue_occ::uc_ts_exact,
                  "their enqueue event"
                  ));
    if (ita_queue_occ::uc_ts_exact == 0)
      ita_log::error("no unicast packet's timestamp was checked against its enqueue event");
  endtask
endclass
