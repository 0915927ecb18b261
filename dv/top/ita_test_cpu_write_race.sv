// ita_test_cpu_write_race: a CPU write and a learn to the MAC entry that the traffic looks up,
// in the cycles its lookups read the table. Every port but the target's two egress ports sends
// frames of 60 to 124 bytes to one destination MAC. For each race the test stops the core clock
// while the ingress FIFOs fill with those frames (a backlog of about 20 frames a port), then runs
// it again: the backlog reaches the lookups at the bus rate, all of them of the target. A CPU
// race issues TBL_CMD (INSERT, update in place to the other port; index and data written
// before) as the core restarts, so that its deposit falls inside the backlog; a learn race sends
// one frame from the other port with the target as its source (a station move) during the stop.
// The exact-match engine's read-after-write rule (exact-match chapter, "Idle-slot writes and
// read-after-write forwarding") is checked at the engine's ports for every destination lookup
// of the target key: a write deposited in cycle d is seen by every request presented in cycle
// d - 1 or later and by none before, so each lookup's port is the one of the last write with
// d - 1 <= its request cycle (the probes give the request cycles, the responses and the deposit
// cycle of each write; each race must be exactly one deposit). Counted per deposit from the
// probes: same-cycle reads (request in d - 1, read in d) and pending reads (request from d until
// the first cycle with no request, so read before the first idle slot after d, which the drain
// needs). Races of each kind repeat until MIN_SAME_CYCLE same-cycle reads are counted (at least
// MIN_RACES, at most MAX_RACES); fewer fails the test. At the frame level, frames of a race's
// window may take either port, but per ingress port the frames to that MAC switch from old to
// new once, never back. Everything else is checked by the scoreboard, the counters and the
// learn counters.
class ita_test_cpu_write_race extends ita_test_base;
  localparam int unsigned MARGIN_CYCLES = 400;
  localparam int unsigned STOP_PORT_CYCLES = 200;
  localparam int unsigned FRAMES_PER_RACE = 20;
  localparam int unsigned MIN_RACES = 4;
  localparam int unsigned MIN_SAME_CYCLE = 3;
  localparam int unsigned MAX_RACES = 40;
  localparam int unsigned DEPOSIT_WAIT_CYCLES = 4000;
  ita_station         target;
  bit          [59:0] k;
  int unsigned        port_a;
  int unsigned        port_b;
  int unsigned        n_src;
  // Every deposit of a write to the target, in order: its cycle and the port it writes.
  longint             dep_cycle    [$];
  int unsigned        dep_port     [$];
  // Frames of the races' windows, the race of each and its old port.
  ita_expect          window_frames[$];
  int unsigned        win_of       [$];
  int unsigned        win_old      [$];
  // Same-cycle and pending reads counted per kind (0: CPU write, 1: learn).
  int unsigned        n_same       [2];
  int unsigned        n_pending    [2];
  int unsigned        n_races      [2];

  function new(ita_env env);
    super.new("cpu_write_race", env);
  endfunction

  // The target's lookups read in the deposit cycle d and from the pending register after it:
  // requests in d - 1, and from d up to the first cycle without a request (read before the
  // first idle slot, which the drain needs; a probe in that slot only delays the drain).
  function void count_reads(longint d, output int unsigned same, output int unsigned pending);
    bit     req_at[longint];
    longint t;
    same    = 0;
    pending = 0;
    foreach (ita_probe::em_cycles[i]) begin
      if (ita_probe::em_cycles[i] >= d) req_at[ita_probe::em_cycles[i]] = 1'b1;
    end
    t = d;
    while (req_at.exists(t)) t++;
    foreach (ita_probe::race_req_cycle[i]) begin
      if (ita_probe::race_req_cycle[i] == d - 1) same++;
      else if (ita_probe::race_req_cycle[i] >= d && ita_probe::race_req_cycle[i] < t) pending++;
    end
  endfunction

  // One race of the given kind (0: CPU write, 1: learn) moving the target to port nxt from
  // port cur.
  task automatic race(int unsigned kind, int unsigned cur, int unsigned nxt);
    ita_pkg::ita_tbl_status_e st;
    int unsigned              v0;
    int unsigned              n0;
    int unsigned              w;
    w                          = dep_cycle.size();
    // Open the window: frames from here on may take either port.
    env.model.res.alt_ports[k] = (16'd1 << port_a) | (16'd1 << port_b);
    v0                         = env.verdicts.size();
    if (kind == 0)
      env.regs.tbl_load(24'h0, ita_regs::mac_entry_bits(target.vid, target.mac, nxt, 1'b1), 3);
    // The backlog: the frames enter the ingress FIFOs while the core clock is stopped.
    for (int unsigned p = 0; p < n_src; p++) begin
      for (int unsigned j = 0; j < FRAMES_PER_RACE; j++) begin
        env.ports[p].send(ita_learn_frames::make(
                          p,
                          ita_learn_frames::station_mac(
                              50 + p, 0
                          ),
                          target.mac,
                          target.vid,
                          1'b0,
                          $urandom_range(
                              124, 60)
                          ));
      end
    end
    n0               = ita_probe::em_write_cycles.size();
    env.ctl.core_run = 1'b0;
    if (kind == 1) begin
      env.ports[nxt].send(ita_learn_frames::make(
                          nxt, target.mac, env.stations[0].mac, target.vid, 1'b0, 60));
    end
    repeat (STOP_PORT_CYCLES) @(posedge env.ports[0].drv.vif.clk);
    env.ctl.core_run = 1'b1;
    // The TBL_CMD write crosses into the core while the backlog is looked up.
    if (kind == 0) begin
      logic [  1:0] resp;
      logic [ 23:0] idx;
      logic [127:0] rd;
      env.regs.tbl_issue(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_INSERT, 24'h0, 0, resp, st, idx, rd);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("rewrite %0d: %s", w, st.name()));
      else env.model.mac.insert(target.vid, target.mac, nxt, 1'b1);
    end
    for (int unsigned c = 0; c < DEPOSIT_WAIT_CYCLES; c += 100) begin
      if (ita_probe::em_write_cycles.size() != n0) break;
      cycles(100);
    end
    cycles(MARGIN_CYCLES);
    if (ita_probe::em_write_cycles.size() != n0 + 1) begin
      ita_log::error($sformatf(
                     "race %0d (%s): %0d table writes seen, expected one deposit",
                     w,
                     kind == 0 ? "CPU write" : "learn",
                     ita_probe::em_write_cycles.size() - n0
                     ));
    end else begin
      int unsigned same;
      int unsigned pending;
      dep_cycle.push_back(ita_probe::em_write_cycles[n0]);
      dep_port.push_back(nxt);
      count_reads(ita_probe::em_write_cycles[n0], same, pending);
      n_same[kind] += same;
      n_pending[kind] += pending;
      ita_log::info($sformatf(
                    "race %0d (%s): deposit in cycle %0d, %0d same-cycle and %0d pending reads",
                    w,
                    kind == 0 ? "CPU write" : "learn",
                    ita_probe::em_write_cycles[n0],
                    same,
                    pending
                    ));
    end
    n_races[kind]++;
    cycles(MARGIN_CYCLES);
    env.model.res.alt_ports.delete(k);
    for (int unsigned i = v0; i < env.verdicts.size(); i++) begin
      if (env.verdicts[i].deliver && env.verdicts[i].alt_dst.size() > 0) begin
        window_frames.push_back(env.verdicts[i]);
        win_of.push_back(win_old.size());
      end
    end
    win_old.push_back(cur);
  endtask

  // Races of one kind until MIN_SAME_CYCLE same-cycle reads (and MIN_RACES races), at most
  // MAX_RACES; returns the port the target is on.
  task automatic races(int unsigned kind, int unsigned from);
    int unsigned cur;
    cur = from;
    while (n_races[kind] < MAX_RACES
           && (n_races[kind] < MIN_RACES || n_same[kind] < MIN_SAME_CYCLE)) begin
      int unsigned nxt;
      nxt = (cur == port_a) ? port_b : port_a;
      race(kind, cur, nxt);
      cur = nxt;
    end
  endtask

  virtual task body();
    ita_pkg::ita_tbl_status_e st;
    int unsigned              n0;
    env.install_stations(2, 0);
    foreach (env.ports[p]) env.set_port(p, 1'b1, 1'b0);
    // The senders are never one of the target's ports: a frame of the target's own port would
    // be dropped as same-port by one entry and forwarded by the other.
    port_a = env.np - 1;
    port_b = env.np - 2;
    n_src  = env.np - 2;
    target = new(12'd1, 48'h02_EE_00_00_00_01, port_a);
    k      = ita_mac_table_model::key(target.vid, target.mac);
    foreach (env.ports[p]) begin
      env.ports[p].drv.pace_wire  = 1'b1;
      env.ports[p].drv.gap_pct    = 0;
      env.ports[p].sink.ready_pct = 100;
    end
    ita_probe::race_key.vid  = target.vid;
    ita_probe::race_key.mac  = target.mac;
    ita_probe::race_watch    = 1'b1;
    ita_probe::record_cycles = 1'b1;
    env.mac_insert(target.vid, target.mac, port_a, 1'b1, st);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("target insert: %s", st.name()));
    if (ita_probe::em_write_cycles.size() != 1) begin
      ita_log::error("target insert: not one deposit");
    end else begin
      dep_cycle.push_back(ita_probe::em_write_cycles[0]);
      dep_port.push_back(port_a);
    end
    // CPU writes, static entry, learning off everywhere.
    races(0, port_a);
    // Learns: the target made a dynamic entry on its current port (one more deposit), learning
    // on for the target's two ports, which send only the learn frames.
    begin
      int unsigned cur;
      cur = dep_port[dep_port.size()-1];
      n0  = ita_probe::em_write_cycles.size();
      env.mac_insert(target.vid, target.mac, cur, 1'b0, st);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("dynamic insert: %s", st.name()));
      if (ita_probe::em_write_cycles.size() != n0 + 1) begin
        ita_log::error("dynamic insert: not one deposit");
      end else begin
        dep_cycle.push_back(ita_probe::em_write_cycles[n0]);
        dep_port.push_back(cur);
      end
      env.set_port(port_a, 1'b1, 1'b1);
      env.set_port(port_b, 1'b1, 1'b1);
      races(1, cur);
    end
    env.drain();
    ita_probe::race_watch    = 1'b0;
    ita_probe::record_cycles = 1'b0;
    env.check_counters(1'b1, 1'b0);
    env.check_learning("end");
    // Every destination lookup of the target key against the read-after-write rule.
    begin
      int unsigned n_bad;
      n_bad = 0;
      foreach (ita_probe::race_req_cycle[i]) begin
        longint      c;
        int unsigned exp_port;
        c        = ita_probe::race_req_cycle[i];
        exp_port = port_a;
        foreach (dep_cycle[j]) if (c >= dep_cycle[j] - 1) exp_port = dep_port[j];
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
                      "read-after-write: %0d lookups of the target, %0d deposits, %0d wrong; ",
                      "CPU writes: %0d races, %0d same-cycle and %0d pending reads; ",
                      "learns: %0d races, %0d same-cycle and %0d pending reads"
                    },
                    ita_probe::race_req_cycle.size(),
                    dep_cycle.size(),
                    n_bad,
                    n_races[0],
                    n_same[0],
                    n_pending[0],
                    n_races[1],
                    n_same[1],
                    n_pending[1]
                    ));
      if (ita_probe::race_req_cycle.size() == 0)
        ita_log::error("check did not run: no lookup of the target key seen");
      if (dep_cycle.size() != n_races[0] + n_races[1] + 2)
        ita_log::error("check did not run for every race");
      for (int unsigned kind = 0; kind < 2; kind++) begin
        if (n_same[kind] < MIN_SAME_CYCLE) begin
          ita_log::error($sformatf(
                         "%s: %0d same-cycle reads in %0d races, the check needs %0d",
                         kind == 0 ? "CPU writes" : "learns",
                         n_same[kind],
                         n_races[kind],
                         MIN_SAME_CYCLE
                         ));
        end
      end
    end
    // Per race and ingress port, the frames of the window go old* new*.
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
      foreach (win_old[w]) begin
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
                               "race %0d, port %0d: frame %0d went to the old port ",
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
