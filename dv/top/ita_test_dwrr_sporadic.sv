// ita_test_dwrr_sporadic: a sporadic high-weight DWRR queue at the top level (egress scheduler
// chapter, "Deficit round robin" and its empty-queue rule; Shreedhar and Varghese, "Efficient
// fair queuing using deficit round robin"). Port 0's scheduler is set up through the driver as
// in ita_test_sched, with three DWRR queues: weights 1 and 2, kept backlogged by paced long
// frames from ports 2 and up, and the sporadic queue of weight 127 (a quantum of 8,128 bytes),
// which gets BURSTS bursts of two to four frames from port 1, each after the previous one has
// left port 0. Each burst waits whole in its queue: port 0 is paused and the backlog ports hold
// their next frames (so that the buffer keeps room for the burst) from before the burst is sent
// until QUEUED_CYCLES after its last frame has entered the block; at port 1's line rate a
// burst arrives no faster than port 0 serves it, and unpaused the queue could empty between
// two of its frames. A burst of at most 6,088 bytes is served within one quantum, and DRR
// resets the counter of a queue left without packets after its turn: after each burst its deficit
// (ita_sched_queue_state) must be 0 exactly; a deficit left at minus the last frame's charge
// makes the queue wait for a replenish at its next burst. Shares, from the frames port 0's
// egress monitor saw: the sporadic queue's egress bytes equal the bytes offered to it, and in
// each burst's interval at the egress (its first to its last frame) every other DWRR queue
// sends at most two turns' worth, 2 * (Q_j + C_MAX) bytes: one turn while the sporadic queue
// waits for the replenish after its first frame, one after it.
class ita_test_dwrr_sporadic extends ita_test_sched;
  localparam int unsigned SPORADIC_PORT = 1;
  localparam int unsigned BURSTS = 8;
  localparam int unsigned BACKLOG_PENDING = 12;
  localparam longint unsigned BURST_CYCLES = 400000;
  // Core cycles from the burst's last ingress beat until port 0 resumes: far more than the
  // ingress-to-queue latency of a frame (the idle latency is about 40 cycles to the egress).
  localparam int unsigned QUEUED_CYCLES = 500;

  function new(ita_env env, string name, int unsigned level);
    super.new(env, name, 0, level, '{1, 2, 127}, 1'b0);
  endfunction

  // Keeps every backlog port's driver at least BACKLOG_PENDING frames ahead, to the two
  // low-weight queues in turn.
  function automatic void top_up();
    for (int unsigned p = SPORADIC_PORT + 1; p < env.np; p++) begin
      while (env.ports[p].drv.pending() < BACKLOG_PENDING) begin
        env.ports[p].send(
            make_frame(p, dwrr_q[$urandom_range(1)], $urandom_range(ita_pkg::FRAME_MAX_BYTES, 1000)
            ));
      end
    end
  endfunction

  // Port 0's pause and the backlog ports' hold (no new frame starts) around a burst's arrival.
  function automatic void hold_for_burst(bit on);
    env.ports[CONGESTED].sink.force_pause = on;
    for (int unsigned p = SPORADIC_PORT + 1; p < env.np; p++) env.ports[p].drv.hold = on;
  endfunction

  // Frames of the sporadic port the scoreboard matched at port 0.
  function automatic int unsigned sporadic_out();
    int unsigned n;
    n = 0;
    foreach (env.verdicts[i]) begin
      if (env.verdicts[i].ingress_port == SPORADIC_PORT && env.verdicts[i].matched) n++;
    end
    return n;
  endfunction

  // Egress checks of one burst: the bytes of the sporadic queue's frames, and each other DWRR
  // queue's bytes whose egress starts in the burst's interval, against the DRR bound.
  function automatic longint unsigned burst_egress(int unsigned b, int unsigned first);
    realtime         t0;
    realtime         t1;
    longint unsigned mine;
    longint unsigned other[int unsigned];
    int unsigned     sq;
    sq   = dwrr_q[2];
    t0   = 0;
    t1   = 0;
    mine = 0;
    for (int unsigned i = first; i < env.verdicts.size(); i++) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.ingress_port != SPORADIC_PORT || e.out == null) continue;
      if (mine == 0 || e.out.t_first < t0) t0 = e.out.t_first;
      if (e.out.t_first > t1) t1 = e.out.t_first;
      mine += e.out.len();
    end
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.ingress_port == SPORADIC_PORT || !e.matched || e.out == null) continue;
      if (e.dst_port != CONGESTED || e.queue_id == sq) continue;
      if (e.out.t_first <= t0 || e.out.t_first >= t1) continue;
      if (!other.exists(e.queue_id)) other[e.queue_id] = 0;
      other[e.queue_id] += e.out.len();
    end
    foreach (other[q]) begin
      longint unsigned bound;
      bound = 2 * (longint'(quantum[q]) + C_MAX);
      if (other[q] > bound) begin
        ita_log::error($sformatf(
                       "burst %0d: queue %0d sent %0d bytes inside the burst, DRR bound %0d",
                       b,
                       q,
                       other[q],
                       bound
                       ));
      end
    end
    return mine;
  endfunction

  virtual task body();
    ita_station      to_congested[$];
    longint unsigned offered;
    longint unsigned served;
    int unsigned     sq;
    int unsigned     sent;
    bit              ok;
    probed_setup(ok);
    if (!ok) return;
    if (dwrr_q.size() != 3) begin
      ita_log::error($sformatf("%0d DWRR queues, the test needs 3", dwrr_q.size()));
      return;
    end
    sq = dwrr_q[2];
    traffic_setup(to_congested);
    // Lab-min's 256 cells: the two backlogged queues get the dynamic threshold alpha = 1/2
    // (admission chapter), so that together they hold at most half of the buffer and a burst
    // (at most 96 cells) finds room while port 0 is paused; their refused frames are
    // timing-dependent drops, accounted by the counter check.
    if (env.np <= 4) begin
      for (int unsigned i = 0; i < 2; i++) begin
        env.regs.wr(ita_reg_addr_pkg::A_ADM_QUEUE + 16'(4 * dwrr_q[i]), 32'd5);
      end
    end
    // The backlog ports together offer LOAD times port 0's line rate.
    for (int unsigned p = SPORADIC_PORT + 1; p < env.np; p++) begin
      real duty;
      duty                           = LOAD / real'(env.np - SPORADIC_PORT - 1);
      env.ports[p].sink.pace_wire    = 1'b1;
      env.ports[p].drv.frame_gap_pct = (duty >= 1.0) ? 0 : 100;
      env.ports[p].drv.frame_gap_max = (duty >= 1.0) ? 0 : int'(2.0 * 160.0 * (1.0 - duty) / duty);
    end
    top_up();
    cycles(4000);
    offered = 0;
    served  = 0;
    sent    = 0;
    for (int unsigned b = 0; b < BURSTS; b++) begin
      int unsigned     n;
      int unsigned     first;
      int              rc;
      int              d;
      longint unsigned waited;
      top_up();
      n     = $urandom_range(4, 2);
      first = env.verdicts.size();
      hold_for_burst(1'b1);
      for (int unsigned i = 0; i < n; i++) begin
        ita_frame f;
        f = make_frame(SPORADIC_PORT, sq, $urandom_range(ita_pkg::FRAME_MAX_BYTES, 60));
        offered += f.data.size();
        env.ports[SPORADIC_PORT].send(f);
      end
      sent += n;
      while (env.ports[SPORADIC_PORT].drv.pending() > 0) cycles(100);
      cycles(QUEUED_CYCLES);
      hold_for_burst(1'b0);
      waited = 0;
      while (sporadic_out() < sent && waited < BURST_CYCLES) begin
        top_up();
        cycles(500);
        waited += 500;
      end
      if (sporadic_out() < sent) begin
        ita_log::error($sformatf(
                       "burst %0d: %0d of %0d frames left port 0 within %0d cycles",
                       b,
                       sporadic_out() - (sent - n),
                       n,
                       BURST_CYCLES
                       ));
      end
      served += burst_egress(b, first);
      drv(ita_sw_port::SW_SCHED_QUEUE_STATE, CONGESTED, int'(sq), .rc(rc));
      d = ita_sw_out(0);
      ita_log::info($sformatf("burst %0d: %0d frames, deficit %0d after the burst", b, n, d));
      if (rc != ita_sw_port::ITA_OK || d != 0) begin
        ita_log::error(
            $sformatf(
            "burst %0d: sporadic queue %0d deficit %0d (rc %0d), DRR definition 0", b, sq, d, rc));
      end
    end
    env.drain(20000, 20000000);
    env.check_counters(1'b0, 1'b1);
    ita_log::info($sformatf(
                  "sporadic queue %0d: %0d bursts, %0d frames, %0d of %0d bytes offered left port 0",
                  sq,
                  BURSTS,
                  sent,
                  served,
                  offered
                  ));
    if (served != offered) begin
      ita_log::error($sformatf(
                     "sporadic queue %0d: %0d egress bytes, %0d offered", sq, served, offered));
    end
  endtask
endclass
