// ita_test_obs_watermark: queue, port and buffer watermarks (cells and bytes) against the
// observability model, which takes the queue manager's occupancy outputs every cycle.
// Phase 1: random traffic on every port with egress back-pressure and pause; watermarks read
// while it runs (each value within the model's range for the read's window), then every one
// after the drain (exact: the occupancy is constant around the reads) and again (exact: zero,
// the read restarted it from the empty queues). Phase 2: port 1's egress paused while the
// other ports send to it; once quiet, its queues', its port's and the buffer's watermarks are
// read (the peak), then again (the read restarted them from the occupancy of the read, which
// is still held), and twice more under a software freeze (the restart value is kept while
// frozen); then the pause ends and after the drain the next read is that held value. The
// first reads while port 1 is held are also predicted without the queue manager's outputs:
// after the drain, the frames the scoreboard saw delivered to port 1 from that phase are the
// ones the buffer held at the quiet point (nothing left port 1 before), so each queue's
// watermark equals the cells (64 bytes each, rounded up) and the bytes of its delivered
// frames, and port 1's the sum, exactly.
// Refusals: indices outside the table (TBL_ERR_RANGE), an operation other than READ
// and WRITE (INSERT: TBL_ERR_OP). At the end every counter against the model.
class ita_test_obs_watermark extends ita_test_obs_base;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("obs_watermark", env);
    this.per_port = per_port;
  endfunction

  task automatic reads_under_traffic(int unsigned n);
    int unsigned nq;
    nq = ita_pkg::ita_num_queues(env.cfg);
    for (int unsigned i = 0; i < n; i++) begin
      longint unsigned c;
      longint unsigned b;
      int unsigned     k;
      k = $urandom_range(2);
      if (k == 0) wm_read($urandom_range(nq - 1), "under traffic", c, b);
      else if (k == 1) wm_read(32'h100 + $urandom_range(env.np), "under traffic", c, b);
      else wm_read(32'h200, "under traffic", c, b);
      cycles($urandom_range(300));
    end
  endtask

  virtual task body();
    longint unsigned                  top;
    longint unsigned                  c;
    longint unsigned                  b;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] d;
    int unsigned                      nq;
    int unsigned                      held;
    realtime                          t_phase2;
    realtime                          t_held;
    longint unsigned                  held_c   [int unsigned];
    longint unsigned                  held_b   [int unsigned];
    nq = ita_pkg::ita_num_queues(env.cfg);
    om.watch_occupancy(1'b1);
    env.install_stations(3, 1);
    mixed_traffic(1, 50, 1'b1);
    // Phase 1.
    foreach (env.ports[p]) env.send_random(p, per_port);
    reads_under_traffic(20);
    while (env.drivers_pending() > 0) cycles(200);
    egress_free();
    env.drain(20000, 2000000, 1'b0);
    quiet();
    // The reads under traffic may have restarted a watermark after the last frame left.
    wm_read_all("after phase 1", top);
    wm_read_all("after phase 1, second read", c);
    if (c != 0) ita_log::error($sformatf("second read of the idle buffer's watermark: %0d", c));
    // Phase 2: port 1 held.
    env.ports[1].sink.force_pause = 1'b1;
    t_phase2                      = $realtime;
    foreach (env.seq[p]) begin
      env.seq[p].w_known   = 100;
      env.seq[p].w_cpu     = 0;
      env.seq[p].w_same    = 0;
      env.seq[p].w_unknown = 0;
      env.seq[p].pct_err   = 0;
    end
    for (int unsigned p = 0; p < env.np; p++) begin
      if (p == 1) continue;
      for (int unsigned i = 0; i < 6; i++) begin
        ita_frame f;
        f = env.seq[p].next();
        // Addressed to a station of port 1 in VLAN 1.
        foreach (env.stations[s]) begin
          if (env.stations[s].port == 1 && env.stations[s].vid == 12'd1) begin
            for (int k = 0; k < 6; k++) f.data[k] = env.stations[s].mac[8*(5-k)+:8];
            break;
          end
        end
        env.ports[p].send(f);
      end
    end
    while (env.drivers_pending() > 0) cycles(200);
    cycles(3000);
    held   = 0;
    t_held = $realtime;
    for (int unsigned q = 1 * env.qpp; q < 2 * env.qpp; q++) begin
      wm_read(q, "port 1 held", c, b);
      held += c;
      held_c[q] = c;
      held_b[q] = b;
    end
    wm_read(32'h101, "port 1 held", c, b);
    held_c[32'h101] = c;
    held_b[32'h101] = b;
    if (c == 0) ita_log::error("port 1 held: its watermark is zero");
    wm_read(32'h200, "port 1 held", c, b);
    for (int unsigned q = 1 * env.qpp; q < 2 * env.qpp; q++)
      wm_read(q, "port 1 held, second read", c, b);
    wm_read(32'h101, "port 1 held, second read", c, b);
    if (c == 0) ita_log::error("port 1 held, second read: zero, the queues still hold frames");
    wm_read(32'h200, "port 1 held, second read", c, b);
    // Frozen while held: a read restarts the watermark at the occupancy of the read, which it
    // then keeps (no compare while frozen), so the next read gives the held occupancy again.
    orr.freeze();
    om.wm.frozen = 1'b1;
    wm_read(32'h101, "port 1 held, frozen", c, b);
    wm_read(32'h101, "port 1 held, frozen, second read", c, b);
    if (c == 0) ita_log::error("port 1 held, frozen, second read: zero");
    orr.release_freeze();
    om.wm.frozen                  = 1'b0;
    env.ports[1].sink.force_pause = 1'b0;
    env.drain(20000, 2000000, 1'b1);
    quiet();
    // The held reads against the scoreboard's delivered frames of phase 2.
    begin
      longint unsigned exp_c[int unsigned];
      longint unsigned exp_b[int unsigned];
      exp_c[32'h101] = 0;
      exp_b[32'h101] = 0;
      for (int unsigned q = 1 * env.qpp; q < 2 * env.qpp; q++) begin
        exp_c[q] = 0;
        exp_b[q] = 0;
      end
      foreach (env.verdicts[i]) begin
        ita_expect   e;
        int unsigned q;
        e = env.verdicts[i];
        if (!e.deliver || !e.matched || e.dst_port != 1 || e.in.t_last < t_phase2) continue;
        if (e.in.t_last > t_held) continue;
        q = 1 * env.qpp + e.queue_id;
        exp_c[q] += (e.in.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
        exp_b[q] += e.in.len();
        exp_c[32'h101] += (e.in.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
        exp_b[32'h101] += e.in.len();
      end
      foreach (held_c[w]) begin
        if (held_c[w] != exp_c[w] || held_b[w] != exp_b[w]) begin
          ita_log::error($sformatf(
                         {
                           "watermark 0x%03x read while port 1 was held: %0d cells %0d ",
                           "bytes, its delivered frames %0d cells %0d bytes"
                         },
                         w,
                         held_c[w],
                         held_b[w],
                         exp_c[w],
                         exp_b[w]
                         ));
        end
      end
      ita_log::info($sformatf(
                    "port 1 held: %0d cells, %0d bytes, as its delivered frames",
                    exp_c[32'h101],
                    exp_b[32'h101]
                    ));
      if (exp_c[32'h101] == 0) ita_log::error("port 1 held: no frame of phase 2 delivered");
    end
    wm_read_all("after phase 2", c);
    wm_read_all("after phase 2, second read", c);
    // Refusals.
    begin
      int unsigned bad[6];
      bad = '{nq, 32'h100 + env.np + 1, 32'h1FF, 32'h201, 32'h300, 32'h10000};
      foreach (bad[i]) begin
        orr.tbl_read(ita_obs_regs::TBL_WATERMARK, bad[i], st, d);
        if (st != ita_pkg::TBL_ERR_RANGE)
          ita_log::error(
              $sformatf(
              "watermark index 0x%0x: status %s, expected TBL_ERR_RANGE", bad[i], st.name()));
      end
    end
    orr.tbl_op(ita_obs_regs::TBL_WATERMARK, ita_pkg::TBL_OP_INSERT, 0, st);
    if (st != ita_pkg::TBL_ERR_OP)
      ita_log::error($sformatf("watermark INSERT: status %s, expected TBL_ERR_OP", st.name()));
    env.check_counters(1'b0, 1'b1);
    ita_log::info($sformatf("%0d watermark reads, %0d non-zero", n_wm_reads, n_wm_nonzero));
    if (n_wm_nonzero == 0) ita_log::error("no watermark read was above zero");
  endtask
endclass
