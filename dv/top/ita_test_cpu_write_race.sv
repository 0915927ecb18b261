// ita_test_cpu_write_race: CPU writes to the MAC entry that the traffic is looking up.
// Every port but the target's two egress ports sends a continuous stream to one destination
// MAC (mixed with frames to other stations) while the test rewrites that MAC's port through
// TBL_MAC INSERT (update in place) several times, alternating between the two egress ports.
// The exact-match engine's read-after-write rule (exact-match chapter, "Idle-slot writes and
// read-after-write forwarding") is checked at the engine's ports for every destination lookup
// of the target key: a write deposited in cycle d is seen by every request presented in cycle
// d - 1 or later and by none before, so each lookup's port is the one of the last write with
// d - 1 <= its request cycle (the probes give the request cycles, the responses and the
// deposit cycle of each write; each rewrite must be exactly one deposit, learning is off).
// At the frame level, a frame whose ingress ended well before the write was issued must go to
// the old port, one whose ingress ended after the write's response (plus the pipeline depth)
// to the new port; frames in between may take either (the model cannot know the lookup
// cycle), but per ingress port the frames to that MAC must switch from old to new once, never
// back. Everything else is checked by the scoreboard and counters.
class ita_test_cpu_write_race extends ita_test_base;
  localparam int unsigned MARGIN_CYCLES = 400;
  int unsigned writes;

  function new(ita_env env);
    super.new("cpu_write_race", env);
    writes = 6;
  endfunction

  virtual task body();
    ita_pkg::ita_tbl_status_e        st;
    ita_station                      target;
    ita_expect                       window_frames[$];
    int unsigned                     win_of       [$];
    int unsigned                     win_old      [$];
    bit                       [59:0] k;
    int unsigned                     port_a;
    int unsigned                     port_b;
    int unsigned                     n_src;
    int unsigned                     cur;
    longint                          dep_cycle    [$];
    int unsigned                     dep_port     [$];
    env.install_stations(2, 0);
    foreach (env.ports[p]) env.set_port(p, 1'b1, 1'b0);
    // The senders are never one of the target's ports: a frame of the target's own port would
    // be dropped as same-port by one entry and forwarded by the other.
    port_a = env.np - 1;
    port_b = env.np - 2;
    n_src  = env.np - 2;
    target = new(12'd1, 48'h02_EE_00_00_00_01, port_a);
    env.mac_insert(target.vid, target.mac, target.port, 1'b1, st);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("target insert: %s", st.name()));
    k                       = ita_mac_table_model::key(target.vid, target.mac);
    ita_probe::race_key.vid = target.vid;
    ita_probe::race_key.mac = target.mac;
    ita_probe::race_watch   = 1'b1;
    for (int unsigned p = 0; p < n_src; p++) begin
      env.seq[p].stations.push_back(target);
      for (int i = 0; i < 6; i++) env.seq[p].stations.push_back(target);
      env.seq[p].w_known   = 100;
      env.seq[p].w_unknown = 0;
      env.seq[p].w_cpu     = 0;
      env.seq[p].w_same    = 0;
      env.seq[p].ipv4_udp  = 1'b1;
      env.seq[p].fixed_len = 0;
    end
    foreach (env.ports[p]) env.ports[p].sink.ready_pct = 90;
    for (int unsigned p = 0; p < n_src; p++) env.send_random(p, 150 * writes);
    cur = port_a;
    for (int unsigned w = 0; w < writes; w++) begin
      int unsigned nxt;
      int unsigned v0;
      nxt = (cur == port_a) ? port_b : port_a;
      cycles(1500);
      // Open the window: frames from here on may take either port.
      env.model.res.alt_port[k] = nxt;
      v0                        = env.verdicts.size();
      cycles(MARGIN_CYCLES);
      begin
        int unsigned n0;
        n0 = ita_probe::em_write_cycles.size();
        env.mac_insert(target.vid, target.mac, nxt, 1'b1, st);
        if (ita_probe::em_write_cycles.size() != n0 + 1) begin
          ita_log::error($sformatf(
                         "rewrite %0d: %0d table writes seen, expected one deposit",
                         w,
                         ita_probe::em_write_cycles.size() - n0
                         ));
        end else begin
          dep_cycle.push_back(ita_probe::em_write_cycles[n0]);
          dep_port.push_back(nxt);
        end
      end
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("rewrite %0d: %s", w, st.name()));
      env.model.res.alt_port[k] = cur;
      cycles(MARGIN_CYCLES);
      env.model.res.alt_port.delete(k);
      for (int unsigned i = v0; i < env.verdicts.size(); i++) begin
        if (env.verdicts[i].deliver && env.verdicts[i].alt_dst.size() > 0) begin
          window_frames.push_back(env.verdicts[i]);
          win_of.push_back(w);
        end
      end
      win_old.push_back(cur);
      cur = nxt;
    end
    env.drain();
    ita_probe::race_watch = 1'b0;
    env.check_counters(1'b1, 1'b0);
    // Every destination lookup of the target key against the read-after-write rule.
    begin
      int unsigned n_bad;
      int unsigned n_near;
      n_bad  = 0;
      n_near = 0;
      foreach (ita_probe::race_req_cycle[i]) begin
        longint      c;
        int unsigned exp_port;
        c        = ita_probe::race_req_cycle[i];
        exp_port = port_a;
        foreach (dep_cycle[j]) begin
          if (c >= dep_cycle[j] - 1) exp_port = dep_port[j];
          if (c >= dep_cycle[j] - 4 && c <= dep_cycle[j] + 4) n_near++;
        end
        if (!ita_probe::race_hit[i] || ita_probe::race_port[i] != exp_port) begin
          n_bad++;
          if (n_bad <= 10) begin
            ita_log::error($sformatf(
                           {
                             "lookup of the target presented in cycle %0d: hit %0d port %0d, ",
                             "the rule says port %0d"
                           },
                           c,
                           ita_probe::race_hit[i],
                           ita_probe::race_port[i],
                           exp_port
                           ));
          end
        end
      end
      ita_log::info($sformatf(
                    {
                      "read-after-write: %0d lookups of the target, %0d within 4 cycles of a ",
                      "deposit, %0d deposits, %0d wrong"
                    },
                    ita_probe::race_req_cycle.size(),
                    n_near,
                    dep_cycle.size(),
                    n_bad
                    ));
      if (ita_probe::race_req_cycle.size() == 0)
        ita_log::error("check did not run: no lookup of the target key seen");
      if (dep_cycle.size() != writes) ita_log::error("check did not run for every rewrite");
    end
    // Per write and ingress port, the frames of the window go old* new*.
    begin
      int unsigned n_old;
      int unsigned n_new;
      n_old = 0;
      n_new = 0;
      foreach (window_frames[i]) begin
        ita_expect e;
        e = window_frames[i];
        if (!e.matched) continue;
        if (e.out_port == win_old[win_of[i]]) n_old++;
        else n_new++;
      end
      for (int unsigned w = 0; w < writes; w++) begin
        for (int unsigned src = 0; src < n_src; src++) begin
          bit seen_new;
          seen_new = 1'b0;
          foreach (window_frames[i]) begin
            ita_expect e;
            e = window_frames[i];
            if (win_of[i] != w || e.ingress_port != src || !e.matched) continue;
            if (e.out_port != win_old[w]) seen_new = 1'b1;
            else if (seen_new) begin
              ita_log::error($sformatf(
                             {
                               "write %0d, port %0d: frame %0d went to the old port ",
                               "after an earlier frame took the new one"
                             },
                             w,
                             src,
                             e.in.id
                             ));
            end
          end
        end
      end
      ita_log::info($sformatf(
                    "race windows: %0d frames, %0d to the old port, %0d to the new",
                    window_frames.size(),
                    n_old,
                    n_new
                    ));
      if (window_frames.size() == 0) ita_log::error("no frame fell into a write window");
    end
  endtask
endclass
