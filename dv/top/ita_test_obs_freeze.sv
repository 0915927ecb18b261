// ita_test_obs_freeze: the counter freeze (observability chapter, "Counter freeze") against the
// reference model. Software freeze while quiet: traffic sent while frozen changes no counter, no
// histogram bin and no watermark (every counter equals the model's count at the freeze, every
// bin the model's); after the release the counters count again from those values (every
// counter equals the model's count of the frames outside the frozen interval). Freeze by the
// capture trigger under traffic: FREEZE.frozen set with interrupt 6, two reads of every
// counter with traffic in between are equal, each frozen counter lies between the model's
// counts before and after the traffic that held the trigger, all counters and histogram bins
// stopped at one cycle (the one cycle, a few after the trigger's decision, at which every
// frozen counter equals the statistics events presented to the unit before it), and after the
// release every counter equals its frozen value plus the model's count of the later traffic. A release and
// a freeze in one write leave it frozen.
class ita_test_obs_freeze extends ita_test_obs_base;
  int unsigned per_port;
  int unsigned idx      [$];

  function new(ita_env env, int unsigned per_port);
    super.new("obs_freeze", env);
    this.per_port = per_port;
  endfunction

  // Every counter index but the transmitted ones (those follow the egress monitors).
  function void make_index_list();
    int unsigned nq;
    nq = ita_pkg::ita_num_queues(env.cfg);
    idx.delete();
    for (int unsigned p = 0; p <= env.np; p++) begin
      idx.push_back(ita_counter_model::port_idx(p, 0));
      idx.push_back(ita_counter_model::port_idx(p, 1));
      idx.push_back(ita_counter_model::port_idx(p, 4));
      idx.push_back(ita_counter_model::port_idx(p, 5));
    end
    for (int unsigned q = 0; q < nq; q++) begin
      for (int unsigned k = 0; k < 6; k++) idx.push_back(ita_counter_model::queue_idx(q, k));
    end
    for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      for (int unsigned k = 0; k < 2; k++) idx.push_back(ita_counter_model::drop_idx(r, k));
    end
  endfunction

  // The model's counts of verdicts [from, to) and [from2, end).
  function ita_counter_model model_counts(int unsigned from, int unsigned to, int unsigned from2);
    ita_counter_model c;
    c = new();
    foreach (env.verdicts[i]) begin
      if ((i >= from && i < to) || i >= from2) begin
        env.model.count(c, env.verdicts[i], env.verdicts[i].missing);
      end
    end
    return c;
  endfunction

  // Every counter through the indirect TBL_COUNTER access, as bulk reads (ita_env::bulk_begin:
  // the port clocks stop on an idle block, no AXI4-Lite delays).
  task automatic read_live(output logic [63:0] v[int unsigned]);
    v.delete();
    env.bulk_begin();
    foreach (idx[i]) begin
      logic [63:0] x;
      env.regs.counter(1'b0, idx[i], x);
      v[idx[i]] = x;
    end
    for (int unsigned p = 0; p <= env.np; p++) begin
      logic [63:0] x;
      env.regs.counter(1'b0, ita_counter_model::port_idx(p, 2), x);
      v[ita_counter_model::port_idx(p, 2)] = x;
      env.regs.counter(1'b0, ita_counter_model::port_idx(p, 3), x);
      v[ita_counter_model::port_idx(p, 3)] = x;
    end
    env.bulk_end();
  endtask

  function void tx_counts(output longint unsigned f[], output longint unsigned b[]);
    f = new[env.np + 1];
    b = new[env.np + 1];
    for (int unsigned p = 0; p <= env.np; p++) begin
      f[p] = (p < env.np) ? env.ports[p].tx_mon.frames : env.cpu.tx_mon.frames;
      b[p] = (p < env.np) ? env.ports[p].tx_mon.bytes : env.cpu.tx_mon.bytes;
    end
  endfunction

  // Block counters against exp (and the transmitted ones against tf/tb); returns the mismatches.
  function int unsigned compare(string when, logic [63:0] v[int unsigned], ita_counter_model exp,
                                longint unsigned tf[], longint unsigned tb[]);
    int unsigned n_bad;
    n_bad = 0;
    foreach (idx[i]) begin
      if (v[idx[i]] != 64'(exp.get(idx[i]))) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error(
              $sformatf(
              "%s: counter 0x%03x: block %0d, model %0d", when, idx[i], v[idx[i]], exp.get(idx[i])
              ));
      end
    end
    for (int unsigned p = 0; p <= env.np; p++) begin
      if (v[ita_counter_model::port_idx(
              p, 2
          )] != 64'(tf[p]) || v[ita_counter_model::port_idx(
              p, 3
          )] != 64'(tb[p])) begin
        n_bad++;
        ita_log::error($sformatf(
                       "%s: port %0d tx %0d frames %0d bytes, expected %0d %0d",
                       when,
                       p,
                       v[ita_counter_model::port_idx(
                           p, 2
                       )],
                       v[ita_counter_model::port_idx(
                           p, 3
                       )],
                       tf[p],
                       tb[p]
                       ));
      end
    end
    if (n_bad == 0)
      ita_log::info($sformatf("%s: %0d counters as expected", when, idx.size() + 2 * (env.np + 1)));
    return n_bad;
  endfunction

  // Counts of the statistics events at the unit's inputs with now before cut, leaving out
  // those in [excl_from, excl_to).
  function ita_counter_model evt_counts(longint cut, longint excl_from, longint excl_to);
    ita_counter_model c;
    c = new();
    foreach (ita_obs_probe::evts[i]) begin
      longint t;
      t = ita_obs_probe::evts[i].now;
      if (t >= cut) break;
      if (t >= excl_from && t < excl_to) continue;
      c.stat_event(ita_obs_probe::evts[i]);
    end
    return c;
  endfunction

  // Every frozen counter v equals the events before cycle f (the software interval excluded).
  function bit cut_fits(logic [63:0] v[int unsigned], longint f, longint excl_from,
                        longint excl_to);
    ita_counter_model c;
    c = evt_counts(f, excl_from, excl_to);
    foreach (v[k]) if (v[k] != 64'(c.get(k))) return 1'b0;
    return 1'b1;
  endfunction

  // The freeze point: the first cycle F in [lo, hi] at which cut_fits holds; -1 if none.
  function longint find_cut(logic [63:0] v[int unsigned], longint lo, longint hi, longint excl_from,
                            longint excl_to);
    for (longint f = lo; f <= hi; f++) if (cut_fits(v, f, excl_from, excl_to)) return f;
    return -1;
  endfunction

  task automatic batch(int unsigned n);
    foreach (env.ports[p]) env.send_random(p, n);
    while (env.drivers_pending() > 0) cycles(200);
    env.drain(20000, 2000000, 1'b0);
    quiet();
  endtask

  task automatic expect_frozen(string when, bit exp_v);
    bit f;
    orr.frozen(f);
    if (f != exp_v)
      ita_log::error($sformatf("%s: FREEZE.frozen %0d, expected %0d", when, f, exp_v));
  endtask

  task automatic do_release();
    orr.release_freeze();
    om.hist.mark_release(now());
    om.wm.frozen = 1'b0;
    om.frozen    = 1'b0;
  endtask

  virtual task body();
    logic             [63:0] v1  [int unsigned];
    logic             [63:0] v2  [int unsigned];
    longint unsigned         tf1 [];
    longint unsigned         tb1 [];
    longint unsigned         tf2 [];
    longint unsigned         tb2 [];
    longint unsigned         tf3 [];
    longint unsigned         tb3 [];
    longint unsigned         tfx [];
    longint unsigned         tbx [];
    int unsigned             n1;
    int unsigned             n2;
    int unsigned             n3;
    int unsigned             n4;
    ita_counter_model        exp;
    longint unsigned         c;
    longint                  f1;
    longint                  r1;
    make_index_list();
    ita_obs_probe::log_evts = 1'b1;
    om.watch_occupancy(1'b1);
    env.install_stations(3, 1);
    mixed_traffic(2, 100, 1'b0);
    // Software freeze while quiet.
    batch(per_port);
    n1 = env.verdicts.size();
    tx_counts(tf1, tb1);
    expect_frozen("before the freeze", 1'b0);
    orr.freeze();
    f1 = now();
    om.hist.mark_freeze(f1);
    om.wm.frozen = 1'b1;
    om.frozen    = 1'b1;
    expect_frozen("after FREEZE.freeze", 1'b1);
    batch(per_port);
    n2 = env.verdicts.size();
    tx_counts(tf2, tb2);
    read_live(v1);
    exp = model_counts(0, n1, n2);
    void'(compare("frozen by software", v1, exp, tf1, tb1));
    hist_check(1'b0, "frozen by software");
    begin
      longint unsigned bc;
      wm_read(32'h200, "frozen by software", bc, c);
    end
    // Release and freeze in one write: stays frozen.
    orr.wr(ita_reg_addr_pkg::A_FREEZE, 32'h6);
    expect_frozen("release and freeze together", 1'b1);
    r1 = now();
    do_release();
    expect_frozen("after FREEZE.release", 1'b0);
    batch(per_port);
    tx_counts(tf3, tb3);
    for (int unsigned p = 0; p <= env.np; p++) begin
      tf3[p] = tf3[p] - (tf2[p] - tf1[p]);
      tb3[p] = tb3[p] - (tb2[p] - tb1[p]);
    end
    read_live(v1);
    exp = model_counts(0, n1, n2);
    void'(compare("after the release", v1, exp, tf3, tb3));
    hist_check(1'b0, "after the release");
    // Freeze by the capture trigger under traffic: IPv6 frames from port 2.
    cap_set_key(ita_test_obs_capture::field(108, 16, 16'h86DD) | ita_test_obs_capture::field(
                124, 4, 2), ita_test_obs_capture::ones(108, 20));
    cap_arm(1'b0, 1'b1, 1'b0, 0);
    n3 = env.verdicts.size();
    read_live(v2);  // counts before the traffic: the lower bounds
    batch(per_port);
    n4 = env.verdicts.size();
    if (!om.cap.triggered) begin
      ita_log::error("the capture trigger frame was not sent (no IPv6 frame from port 2)");
    end else begin
      logic        [63:0] vf    [int unsigned];
      logic        [63:0] vg    [int unsigned];
      int unsigned        n_bad;
      expect_frozen("after the capture trigger", 1'b1);
      irq_expect("freeze by trigger", 1'b1, om.cap.done, 1'b0);
      read_live(vf);
      // One freeze cycle for every counter: the events at the unit's inputs before it.
      begin
        longint cut;
        cut = find_cut(vf, om.trigger_freeze_now - 2, om.trigger_freeze_now + 16, f1, r1);
        if (cut < 0) begin
          ita_log::error($sformatf(
                         "frozen by trigger: no cycle near the trigger decision (%0d) at which every counter equals the events before it",
                         om.trigger_freeze_now
                         ));
        end else begin
          longint last;
          longint want;
          // The cuts that fit are the cycles from the first to the next event; the chapter's
          // is t + 4 (events of t + 3 and before counted), t the trigger's decision.
          last = cut;
          while (last < om.trigger_freeze_now + 16 && cut_fits(vf, last + 1, f1, r1)) last++;
          want = om.trigger_freeze_now + 4;
          ita_log::info($sformatf(
                        "frozen by trigger: every counter fits a freeze at cycles %0d to %0d after the trigger's decision",
                        cut - om.trigger_freeze_now,
                        last - om.trigger_freeze_now
                        ));
          if (want < cut || want > last)
            ita_log::error($sformatf(
                           "frozen by trigger: the counters fit a freeze %0d to %0d cycles after the trigger's decision, not 4",
                           cut - om.trigger_freeze_now,
                           last - om.trigger_freeze_now
                           ));
          om.hist.mark_freeze((want >= cut && want <= last) ? want : cut);
          hist_check(1'b0, "frozen by the trigger");
        end
      end
      batch(per_port / 2);
      read_live(vg);
      n_bad = 0;
      foreach (vf[k]) begin
        if (vg[k] != vf[k]) begin
          n_bad++;
          if (n_bad <= 10)
            ita_log::error(
                $sformatf("frozen by trigger: counter 0x%03x moved from %0d to %0d", k, vf[k], vg[k]
                ));
        end
      end
      begin
        ita_counter_model e_hi;
        e_hi = new();
        foreach (env.verdicts[i]) begin
          if ((i < n1) || (i >= n2 && i < n4))
            env.model.count(e_hi, env.verdicts[i], env.verdicts[i].missing);
        end
        foreach (idx[i]) begin
          if (vf[idx[i]] < v2[idx[i]] || vf[idx[i]] > 64'(e_hi.get(idx[i]))) begin
            n_bad++;
            if (n_bad <= 10)
              ita_log::error($sformatf(
                             "frozen by trigger: counter 0x%03x %0d outside [%0d, %0d]",
                             idx[i],
                             vf[idx[i]],
                             v2[idx[i]],
                             e_hi.get(
                                 idx[i]
                             )
                             ));
          end
        end
      end
      // Release while quiet; the later traffic counts on top of the frozen values.
      begin
        int unsigned n5;
        tx_counts(tfx, tbx);
        do_release();
        om.cap.stop();
        orr.cap_stop(1'b0, 1'b1, 1'b0);
        n5 = env.verdicts.size();
        batch(per_port);
        read_live(vg);
        exp = model_counts(n5, n5, n5);
        foreach (idx[i]) begin
          if (vg[idx[i]] != vf[idx[i]] + 64'(exp.get(idx[i]))) begin
            n_bad++;
            if (n_bad <= 10)
              ita_log::error($sformatf(
                             "after the trigger freeze's release: counter 0x%03x %0d, frozen %0d + model %0d",
                             idx[i],
                             vg[idx[i]],
                             vf[idx[i]],
                             exp.get(
                                 idx[i]
                             )
                             ));
          end
        end
        for (int unsigned p = 0; p <= env.np; p++) begin
          longint unsigned f;
          f = (p < env.np) ? env.ports[p].tx_mon.frames : env.cpu.tx_mon.frames;
          if (vg[ita_counter_model::port_idx(
                  p, 2
              )] != vf[ita_counter_model::port_idx(
                  p, 2
              )] + 64'(f - tfx[p])) begin
            n_bad++;
            ita_log::error($sformatf(
                           "after the trigger freeze's release: port %0d tx %0d, frozen %0d + %0d",
                           p,
                           vg[ita_counter_model::port_idx(
                               p, 2
                           )],
                           vf[ita_counter_model::port_idx(
                               p, 2
                           )],
                           f - tfx[p]
                           ));
          end
        end
      end
      if (n_bad == 0)
        ita_log::info(
            "freeze by the capture trigger: frozen, within bounds, counting again after release");
    end
    ring_freeze();
    if (env.sb.missing.size() != 0)
      ita_log::error($sformatf(
                     "%0d frames missing: the exact counter checks need none", env.sb.missing.size()
                     ));
  endtask

  // Freeze by the trigger of a ring capture (N = 3 frames after an IPv4 trigger from port 1):
  // FREEZE.frozen and interrupt 6; the counters stop (a second read after more traffic is
  // equal), each between its value before the traffic and that value plus the model's count of
  // the traffic; the capture state against the model; then released.
  task automatic ring_freeze();
    logic             [63:0] v0    [int unsigned];
    logic             [63:0] vf    [int unsigned];
    logic             [63:0] vg    [int unsigned];
    int unsigned             n6;
    int unsigned             n7;
    int unsigned             n_bad;
    ita_counter_model        e_b;
    cap_set_key(ita_test_obs_capture::field(424 + ita_pkg::PRES_IPV4, 1, 1
                ) | ita_test_obs_capture::field(124, 4, 1), ita_test_obs_capture::ones(
                424 + ita_pkg::PRES_IPV4, 1) | ita_test_obs_capture::ones(124, 4));
    cap_arm(1'b1, 1'b1, 1'b0, 3);
    read_live(v0);
    n6 = env.verdicts.size();
    batch(per_port);
    n7 = env.verdicts.size();
    if (!om.cap.triggered) begin
      ita_log::error("ring freeze: the trigger frame was not sent (no IPv4 frame from port 1)");
      return;
    end
    expect_frozen("after the ring capture's trigger", 1'b1);
    irq_expect("ring freeze", 1'b1, om.cap.done, 1'b0);
    cap_check_status("ring freeze");
    read_live(vf);
    batch(per_port / 2);
    read_live(vg);
    e_b = new();
    for (int unsigned i = n6; i < n7; i++)
      env.model.count(e_b, env.verdicts[i], env.verdicts[i].missing);
    n_bad = 0;
    foreach (idx[i]) begin
      int unsigned k;
      k = idx[i];
      if (vg[k] != vf[k] || vf[k] < v0[k] || vf[k] > v0[k] + 64'(e_b.get(k))) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error($sformatf(
                         "ring freeze: counter 0x%03x %0d then %0d, expected one value in [%0d, %0d]",
                         k,
                         vf[k],
                         vg[k],
                         v0[k],
                         v0[k] + 64'(e_b.get(
                             k
                         ))
                         ));
      end
    end
    do_release();
    om.cap.stop();
    orr.cap_stop(1'b1, 1'b1, 1'b0);
    expect_frozen("after the ring freeze's release", 1'b0);
    if (n_bad == 0) ita_log::info("ring freeze: every counter stopped within its bounds");
  endtask
endclass
