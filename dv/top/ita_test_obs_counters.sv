// ita_test_obs_counters: after a random run with every kind of traffic (known, unknown, CPU and
// same-port destinations, tuser errors, runts, oversize frames, invalid sources, CPU injections
// through the pipeline and bypassing it, egress back-pressure and pause), every counter of the
// block (each port's, each queue's, each drop reason's) equals the model's count, and so does
// every histogram bin and every watermark, read through the software driver over DPI-C
// (ita_init, ita_hist_config, ita_counter_snapshot, ita_counter_read, ita_hist_read,
// ita_watermark_read, ita_capture_status) and compared with the model (ita_counter_model,
// ita_obs_hist_model, ita_obs_wm_model); the environment's own counter check runs too. A ring
// capture with a key no frame matches records every frame during the run; its state and entries
// (the last frames) are checked at the end. Figure counter_mismatches_after_random_run (make
// perf, Edge-switch).
class ita_test_obs_counters extends ita_test_obs_base;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("obs_counters", env);
    this.per_port   = per_port;
    max_core_cycles = 20000000;
  endfunction

  task automatic drv(input int fn, input int a0 = 0, input int a1 = 0, input int a2 = 0,
                     output int rc);
    ita_sw_port::call(env, fn, a0, a1, a2, 0, 0, rc);
  endtask

  function void inject_some(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame                 f;
      ita_pkg::ita_inject_hdr_t h;
      int unsigned              src;
      src = $urandom_range(env.np - 1);
      f   = env.seq[src].next();
      while (f.len() < ita_pkg::FRAME_MIN_BYTES || f.len() > ita_pkg::FRAME_MAX_BYTES || f.err)
      f = env.seq[src].next();
      h          = '0;
      h.bypass   = ($urandom_range(1) == 0);
      h.dst_port = ita_pkg::ita_port_t'($urandom_range(env.np - 1));
      h.queue_id = ita_pkg::ita_queue_t'($urandom_range(env.qpp - 1));
      h.src_port = ita_pkg::ita_port_t'(src);
      env.cpu.inject(f, h);
    end
  endfunction

  virtual task body();
    int               rc;
    int unsigned      nq;
    int unsigned      n_bad;
    int unsigned      err0;
    ita_counter_model exp;
    longint unsigned  hn    [];
    longint unsigned  hb    [];
    nq = ita_pkg::ita_num_queues(env.cfg);
    om.watch_occupancy(1'b1);
    drv(ita_sw_port::SW_INIT, .rc(rc));
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_init: rc %0d", rc));
    env.install_stations(3, 1);
    mixed_traffic(2, 65, 1'b1);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err_mid  = 2;
      env.seq[p].pct_oversize = 1;
    end
    drv(ita_sw_port::SW_HIST_CONFIG, 24, 4, .rc(rc));
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_hist_config: rc %0d", rc));
    om.hist.mark_cfg(now(), 24, 4);
    // A key no frame matches (a reserved bit of 1): the ring records every frame and wraps.
    begin
      logic [511:0] k;
      k      = '0;
      k[500] = 1'b1;
      cap_set_key(k, k);
    end
    cap_arm(1'b1, 1'b0, 1'b0, 0);
    foreach (env.ports[p]) env.send_random(p, per_port);
    inject_some(per_port / 4 + 1);
    while (env.drivers_pending() > 0) cycles(200);
    egress_free();
    env.drain();
    quiet();
    // The environment's check (snapshot and live), then the driver's reads of the snapshot.
    // Every error from here on is a counter, bin or watermark that differs from the model.
    err0 = ita_log::n_errors;
    env.check_counters(1'b0, 1'b1);
    om.hist.mark_snapshot(now(), 1'b0);
    drv(ita_sw_port::SW_SNAPSHOT, 0, 1000, .rc(rc));
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_counter_snapshot: rc %0d", rc));
    om.hist.mark_snapshot(now(), 1'b0);
    exp   = env.last_exp;
    n_bad = 0;
    foreach (env.last_idx[i]) begin
      int unsigned     k;
      longint unsigned want;
      k = env.last_idx[i];
      drv(ita_sw_port::SW_COUNTER_READ, 1, int'(k), .rc(rc));
      // The environment's check has compared these with the model (timing-dependent drops
      // accounted); the driver must read the same values from the new snapshot.
      want = env.last_dut[k];
      if (rc != ita_sw_port::ITA_OK || ita_sw_out64() != want) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error($sformatf(
                         "ita_counter_read(snapshot, 0x%03x): rc %0d value %0d, expected %0d",
                         k,
                         rc,
                         ita_sw_out64(),
                         want
                         ));
      end
    end
    ita_log::info($sformatf(
                  "driver: %0d snapshot counters read, %0d differ", env.last_idx.size(), n_bad));
    // Histogram bins (live and snapshot) through the driver's table access.
    for (int snap = 0; snap < 2; snap++) begin
      int unsigned bad;
      bad = 0;
      if (snap) om.hist.snapshot(hn, hb);
      else om.hist.live(hn, hb);
      for (int unsigned i = 0; i < nq * 8; i++) begin
        longint unsigned n;
        longint unsigned b;
        drv(ita_sw_port::SW_HIST_READ, snap, int'(i / 8), int'(i % 8), .rc(rc));
        n = {32'(ita_sw_out(1)), 32'(ita_sw_out(0))};
        b = {32'(ita_sw_out(3)), 32'(ita_sw_out(2))};
        n_bin_reads++;
        if (n != 0) n_bin_nonzero++;
        if (rc != ita_sw_port::ITA_OK || n != hn[i] || b != hb[i]) begin
          bad++;
          if (bad <= 10)
            ita_log::error($sformatf(
                           "driver: %s bin %0d of queue %0d: rc %0d, %0d copies %0d bytes, model %0d %0d",
                           snap ? "snapshot" : "live",
                           i % 8,
                           i / 8,
                           rc,
                           n,
                           b,
                           hn[i],
                           hb[i]
                           ));
        end
      end
      ita_log::info($sformatf(
                    "driver: %0d %s bins read, %0d differ", nq * 8, snap ? "snapshot" : "live", bad
                    ));
    end
    // Watermarks through the driver's table access (quiet: the model's range is one value).
    begin
      int unsigned bad;
      int unsigned ids [$];
      bad = 0;
      for (int unsigned q = 0; q < nq; q++) ids.push_back(q);
      for (int unsigned p = 0; p <= env.np; p++) ids.push_back(32'h100 + p);
      ids.push_back(32'h200);
      foreach (ids[i]) begin
        int    w;
        string s;
        w = om.wm.widx(ids[i]);
        om.wm.read_begin(w);
        drv(ita_sw_port::SW_WM_READ, int'(ids[i]), .rc(rc));
        s = om.wm.read_end(w, 32'(ita_sw_out(0)), 32'(ita_sw_out(1)));
        n_wm_reads++;
        if (ita_sw_out(0) != 0) n_wm_nonzero++;
        if (rc != ita_sw_port::ITA_OK || s != "") begin
          bad++;
          if (bad <= 10)
            ita_log::error($sformatf("driver: watermark 0x%0x: rc %0d%s", ids[i], rc, s));
        end
      end
      ita_log::info(
          $sformatf(
          "driver: %0d watermarks read, %0d differ, %0d non-zero", ids.size(), bad, n_wm_nonzero));
    end
    figure("counter_mismatches_after_random_run", $sformatf("%0d", ita_log::n_errors - err0),
           "counters", "0", ita_log::n_errors == err0);
    // The ring capture of every frame: its state through the driver, then the registers and
    // entries.
    drv(ita_sw_port::SW_CAP_STATUS, .rc(rc));
    if (rc != ita_sw_port::ITA_OK || ita_sw_out(
            0
        ) != int'(om.cap.status_word() & 32'hF) || ita_sw_out(
            1
        ) != int'(om.cap.count) || ita_sw_out(
            2
        ) != int'(om.cap.wr_index) || ita_sw_out(
            4
        ) != int'(om.cap.n_matches))
      ita_log::error($sformatf(
                     "ita_capture_status: rc %0d flags %0x count %0d index %0d matches %0d, model %0x %0d %0d %0d",
                     rc,
                     ita_sw_out(
                         0
                     ),
                     ita_sw_out(
                         1
                     ),
                     ita_sw_out(
                         2
                     ),
                     ita_sw_out(
                         4
                     ),
                     om.cap.status_word() & 32'hF,
                     om.cap.count,
                     om.cap.wr_index,
                     om.cap.n_matches
                     ));
    cap_check_status("ring capture of the run");
    cap_check_entries("ring capture of the run");
    if (n_bin_nonzero == 0) ita_log::error("no histogram bin was above zero");
    if (n_wm_nonzero == 0) ita_log::error("no watermark was above zero");
  endtask
endclass
