// ita_test_sched_corner: the requirements' corner case at the top level: enqueue and dequeue on
// a single-cell queue in one cycle while its shaper runs out of tokens. Port CP's top queue is
// the only one with traffic: single-cell frames (60 to 64 bytes, PCP of the queue) from one
// ingress port with random gaps, offered at about the shaped rate; the port may hold at most
// two cells (ADM_PORT_LIMIT, admission chapter), so the queue swings between empty, one and two
// packets. Its shaper (set through the driver) has rate RATE_BPS with a refill period of
// PERIOD cycles and a burst so small that every frame takes the bucket negative: the count stays
// below burst + one increment (egress scheduler chapter, "Burst"), and the shortest frame's
// wire length exceeds that. The probe ita_sched_probe counts the cycles in which the queue
// manager's lists hold one cell of the queue, an enqueue of the queue is issued (o_evt_enq)
// and its dequeue requested (i_deq_valid). The refill period is 9 cycles (+corner_period=<n>
// sets another): the core and port clocks (625 and 390.625 MHz) repeat their phase every 8 core
// cycles, so with one source port every enqueue falls on a few fixed phases of 8 cycles, and
// with a period of 8 every shaper-gated request falls on one fixed phase, the two sets set apart
// or not by the pipeline's latency; a period prime to 8 moves the request over every phase.
// Checks: the corner case reached at least CORNER_MIN times; after each dequeue the queue is
// not requested again before the refills that make its count non-negative (at least
// ceil((W - burst - r) / r) ticks, r the increment in bytes, W the frame's wire length); its wire
// bytes over the run stay within RATE_BPS * T + burst + r + 2 W_MAX (the frames at both ends,
// plus the rate field's resolution); every frame against the
// scoreboard and the counters (admission drops included).
class ita_test_sched_corner extends ita_test_sched;
  localparam int unsigned CP = 1;
  int unsigned C_PERIOD = 9;
  localparam longint unsigned RATE_BPS = 64'd10_000_000_000;
  localparam int unsigned C_BURST = 32;
  localparam int unsigned CORNER_MIN = 10;
  localparam int unsigned SRC = 0;

  function new(ita_env env, int unsigned frames);
    super.new(env, "sched_corner", frames, 1, '{1}, 1'b0);
  endfunction

  virtual task body();
    int              rc;
    int unsigned     qc;
    int unsigned     rate;
    real             r_b;
    ita_station      to_cp    [$];
    longint unsigned wire_sum;
    longint unsigned c_first;
    longint unsigned c_last;
    longint unsigned hits;
    longint unsigned early;
    longint unsigned n_deq;
    int unsigned     n;
    if (!$value$plusargs("sched_frames=%d", n)) n = frames_per_port;
    if (!$value$plusargs("corner_period=%d", C_PERIOD)) C_PERIOD = 9;
    if (!ita_sched_log::seen) begin
      cycles(10);
      if (!ita_sched_log::seen) begin
        ita_log::error("queue manager probe not bound: the corner case cannot be observed");
        return;
      end
    end
    qc = env.qpp - 1;
    drv(ita_sw_port::SW_INIT, .rc(rc));
    expect_eq("ita_init rc", rc, ita_sw_port::ITA_OK);
    drv(ita_sw_port::SW_SCHED_RATE, C_PERIOD, int'(CORE_KHZ), .a64(RATE_BPS), .rc(rc));
    rate = ita_sw_out(0);
    expect_eq("ita_sched_rate", rate, rate_field(RATE_BPS, C_PERIOD));
    r_b = real'(rate) / 8192.0;
    if (real'(C_BURST) + r_b + 1.0 >= real'(ita_pkg::FRAME_MIN_BYTES + SHAPER_OVH)) begin
      ita_log::error(
          $sformatf("burst %0d + increment %0.1f: a frame need not run the shaper out", C_BURST, r_b
          ));
      return;
    end
    drv(ita_sw_port::SW_SCHED_CONFIG, C_PERIOD, SHAPER_OVH, 0, QUANTUM_SHIFT, .rc(rc));
    expect_eq("ita_sched_config rc", rc, ita_sw_port::ITA_OK);
    drv(ita_sw_port::SW_SCHED_QUEUE, sched_arg(CP, qc, 1'b0, 1'b1, 1'b1, 0), 1, int'(rate), C_BURST,
        .rc(rc));
    expect_eq("ita_sched_queue rc", rc, ita_sw_port::ITA_OK);
    // At most two cells held for egress port CP (ADM_PORT_LIMIT[CP]).
    env.regs.wr(A_ADM_PORT_LIMIT + 16'(4 * CP), 32'd2);
    watch_port_stations(CP, 0, to_cp);
    env.line_rate_unicast(60);
    env.seq[SRC].stations            = to_cp;
    // A 60-byte frame is 8 beats and 3 of wire overhead; the shaped queue sends one every
    // (84 * 8 / RATE_BPS) / 2.56 ns = 26 port cycles: random gaps of 1 to 30 cycles offer
    // about that.
    env.ports[SRC].drv.frame_gap_pct = 100;
    env.ports[SRC].drv.frame_gap_max = 30;
    foreach (env.ports[p]) env.ports[p].sink.pace_wire = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      env.ports[SRC].send(make_frame(SRC, qc, $urandom_range(64, ita_pkg::FRAME_MIN_BYTES)));
    end
    while (env.drivers_pending() != 0) cycles(1000);
    env.drain(20000, 20000000);
    env.check_counters(1'b0, 1'b1);
    // Spacing of the queue's dequeue requests and its rate.
    wire_sum = 0;
    early    = 0;
    n_deq    = 0;
    c_first  = 0;
    c_last   = 0;
    foreach (ita_sched_log::rec_q[i]) begin
      int unsigned w;
      if (ita_sched_log::rec_q[i] != qc) continue;
      w = ita_sched_log::rec_len[i] + SHAPER_OVH;
      if (n_deq == 0) c_first = ita_sched_log::rec_cycle[i];
      c_last = ita_sched_log::rec_cycle[i];
      wire_sum += w;
      n_deq++;
      for (int k = i + 1; k < ita_sched_log::rec_q.size(); k++) begin
        if (ita_sched_log::rec_q[k] != qc) continue;
        begin
          real             ticks;
          longint unsigned gap_min;
          ticks   = $ceil((real'(w) - real'(C_BURST) - r_b) / r_b);
          gap_min = (ticks < 1.0) ? 0 : longint'(ticks - 1.0) * C_PERIOD;
          if (ita_sched_log::rec_cycle[k] - ita_sched_log::rec_cycle[i] < gap_min) begin
            early++;
            if (early <= 5) begin
              ita_log::error($sformatf(
                             "queue %0d requested again %0d cycles after a %0d-byte frame, at least %0d refill cycles needed",
                             qc,
                             ita_sched_log::rec_cycle[k] - ita_sched_log::rec_cycle[i],
                             w,
                             gap_min
                             ));
            end
          end
        end
        break;
      end
    end
    if (n_deq < 2) ita_log::error($sformatf("queue %0d dequeued %0d times", qc, n_deq));
    else begin
      real exp_b;
      real tol;
      exp_b = real'(RATE_BPS) / 8.0 * real'(c_last - c_first) * 1.6e-9;
      tol   = real'(C_BURST) + r_b + real'(W_MAX) + exp_b / real'(rate);
      ita_log::info($sformatf(
                    "queue %0d: %0d dequeues, %0d wire bytes in %0d cycles (at most %0.0f)",
                    qc,
                    n_deq,
                    wire_sum,
                    c_last - c_first,
                    exp_b + tol
                    ));
      if (real'(wire_sum) > exp_b + tol + real'(W_MAX)) begin
        ita_log::error($sformatf(
                       "queue %0d sent %0d wire bytes, the shaper allows %0.0f",
                       qc,
                       wire_sum,
                       exp_b + tol + real'(W_MAX)
                       ));
      end
    end
    hits = ita_sched_log::corner_q.exists(CP * env.qpp + qc) ?
        ita_sched_log::corner_q[CP*env.qpp+qc] : 0;
    ita_log::info($sformatf(
                  "corner case: %0d cycles with the single-cell queue %0d enqueued and dequeued while its shaper ran out (%0d in all queues)",
                  hits,
                  CP * env.qpp + qc,
                  ita_sched_log::n_corner
                  ));
    if (hits < CORNER_MIN) begin
      ita_log::error($sformatf(
                     "corner case reached %0d times, the test requires %0d", hits, CORNER_MIN));
    end
    ita_log::info(env.summary());
  endtask
endclass
