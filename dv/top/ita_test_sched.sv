// ita_test_sched: the egress scheduler at the top level (egress scheduler chapter). Mixed-size
// IPv4/UDP frames (60 to 1522 bytes, VLAN-tagged, the queue chosen by the PCP as the action
// resolver chapter's rule 7 says) from every other MAC port to stations on port 0, offered at
// LOAD times port 0's line rate so that its queues stay backlogged. The scheduler is set up
// through the software driver (ita_sched_config, ita_sched_rate, ita_sched_queue,
// ita_sched_group, ita_sched_port over DPI-C): the top queue QPP-1 is strict priority above the
// DWRR group and shaped (TOP_BPS); queues level to QPP-2 form the DWRR group (weights of
// the configuration's list); queues below level are strict priority below it. Phase 1 runs
// with the port unshaped, phase 2 with a port shaper of PORT_BPS (enabled through the driver
// while traffic runs). Before traffic, every driver call's result is checked against the
// chapter: the rate field from the chapter's formula, the registers and the TBL_SCHED entries
// read back, argument errors, the live state of idle queues.
// Checks (the bounds are the chapter's, the dequeues are seen at the queue manager's interface
// by ita_sched_probe; each frame is also checked by the scoreboard and the counters):
//   fairness: in every interval in which all DWRR queues are backlogged, every pair obeys
//     |sent_i / Q_i - sent_j / Q_j| < 2 + 2 C_MAX / Q_i + 2 C_MAX / Q_j (the chapter's bound, one
//     more frame per queue for the dequeues in flight at the interval's ends);
//   strict priority below the group: a queue below level is granted only in a replenish cycle,
//     so in such an interval it gets at most min_i (sent_i + Q_i + C_MAX) / Q_i + 1 frames;
//   strict priority above the group and the queue shaper: over the intervals in which the top
//     queue is backlogged, its wire bytes equal TOP_BPS * T within, per interval, burst + W_MAX
//     + two refill increments, plus the rate field's resolution (1 / rate of the rate);
//   the port shaper (phase 2): wire bytes of port 0 over the all-DWRR-backlogged intervals equal
//     PORT_BPS * T within the same bounds;
//   work conservation (phase 1): no port-clock cycle with port 0's MAC ready, no beat offered and
//     an unshaped queue of port 0 non-empty for at least IDLE_SETTLE port cycles.
// Figures: dwrr_share_max_error_pct_top (largest |share_i - Q_i / sum Q| relative to
// Q_i / sum Q, share_i from the bytes of queue i's frames that port 0's egress monitor saw
// start inside the all-DWRR-backlogged intervals; the dequeue records give the same figure
// for comparison only; Edge-switch, target 2, at least 20,000 frames),
// shaper_rate_max_error_pct_top (top queue and port shaper, informative); in Lab-min the same
// two as dwrr_share_error_pct_lab_min and shaper_rate_error_pct_lab_min, informative.
class ita_test_sched extends ita_test_base;
  localparam int unsigned CONGESTED = 0;
  localparam longint unsigned CORE_KHZ = 625000;
  localparam int unsigned PERIOD = 128;
  localparam int unsigned SHAPER_OVH = 24;
  localparam int unsigned QUANTUM_SHIFT = 6;
  localparam longint unsigned TOP_BPS = 64'd2_000_000_000;
  localparam longint unsigned PORT_BPS = 64'd20_000_000_000;
  localparam int unsigned BURST = 4000;
  localparam int unsigned C_MAX = ita_pkg::FRAME_MAX_BYTES;
  localparam int unsigned W_MAX = ita_pkg::FRAME_MAX_BYTES + 255;
  localparam int unsigned IDLE_SETTLE = 100;
  localparam int ITA_ERR_ARG = -5;
  localparam real LOAD = 1.6;

  int unsigned     frames_per_port;
  int unsigned     level;
  int unsigned     weights               [$];
  bit              figure_2pct;
  int unsigned     q_top;
  int unsigned     dwrr_q                [$];
  int unsigned     quantum[int unsigned];
  int unsigned     top_rate;
  int unsigned     port_rate;
  longint unsigned phase2_cycle               = 0;
  longint unsigned end_cycle                  = 0;
  bit              watch_idle                 = 1'b0;
  longint unsigned idle_violations            = 0;
  longint unsigned busy_beats                 = 0;
  int unsigned     n_calls                    = 0;
  int unsigned     n_checked                  = 0;
  // Intervals in which the top queue is backlogged, in probe cycles.
  longint unsigned top_start             [$];
  longint unsigned top_end               [$];

  function new(ita_env env, string name, int unsigned frames_per_port, int unsigned level,
               int unsigned weights[$], bit figure_2pct);
    super.new(name, env);
    this.frames_per_port = frames_per_port;
    this.level           = level;
    this.weights         = weights;
    this.figure_2pct     = figure_2pct;
    max_core_cycles      = 30000000;
  endfunction

  // One driver call (ita_sw_port) and the count of driver calls the test made.
  task automatic drv(input int fn, input int a0 = 0, input int a1 = 0, input int a2 = 0,
                     input int a3 = 0, input longint a64 = 0, output int rc);
    n_calls++;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, a64, rc);
  endtask

  // A driver result against the chapter's value; counts the checks made.
  function void expect_eq(string what, longint got, longint exp_v);
    n_checked++;
    if (got != exp_v) ita_log::error($sformatf("%s: got %0d, expected %0d", what, got, exp_v));
  endfunction

  // The chapter's rate field: round(rate_bps * P * 2^13 / (8 * f_core)).
  function automatic longint unsigned rate_field(longint unsigned bps, int unsigned p);
    longint unsigned den;
    den = 8 * CORE_KHZ * 1000;
    return (bps * p * 8192 + den / 2) / den;
  endfunction

  // Bytes a rate field adds per core cycle.
  function automatic real bytes_per_cycle(longint unsigned rate);
    return real'(rate) / 8192.0 / real'(PERIOD);
  endfunction

  // The argument word of the queue, port and group calls (ita_sw_dpi.c).
  function automatic int sched_arg(int unsigned p, int unsigned q, bit dwrr, bit shaper, bit enable,
                                   int unsigned lvl);
    return int'(p | (q << 8) | (32'(dwrr) << 16) | (32'(enable) << 17) | (32'(shaper) << 18)
                | (lvl << 24));
  endfunction

  // Reads TBL_SCHED[index] through the driver's table read; returns the four data words.
  task automatic tbl_read(input int unsigned index, output logic [31:0] w[4]);
    int rc;
    drv(ita_sw_port::SW_TBL_READ, 16, int'(index), .rc(rc));
    expect_eq($sformatf("TBL_SCHED read of 0x%03h rc", index), rc, ita_sw_port::ITA_OK);
    for (int k = 0; k < 4; k++) w[k] = ita_sw_out(2 + k);
  endtask

  // Writes and reads back every driver call; sets up the scheduler of port CONGESTED.
  task automatic driver_setup();
    int                 rc;
    logic        [31:0] w   [4];
    int unsigned        qpp;
    qpp = env.qpp;
    drv(ita_sw_port::SW_INIT, .rc(rc));
    expect_eq("ita_init rc", rc, ita_sw_port::ITA_OK);
    // ita_sched_rate: the chapter's examples and formula.
    drv(ita_sw_port::SW_SCHED_RATE, PERIOD, int'(CORE_KHZ), .a64(64'd25_000_000_000), .rc(rc));
    expect_eq("ita_sched_rate 25 Gb/s", ita_sw_out(0), 5242880);
    drv(ita_sw_port::SW_SCHED_RATE, PERIOD, int'(CORE_KHZ), .a64(64'd1_000_000), .rc(rc));
    expect_eq("ita_sched_rate 1 Mb/s", ita_sw_out(0), 210);
    drv(ita_sw_port::SW_SCHED_RATE, 0, int'(CORE_KHZ), .a64(64'd1_000_000), .rc(rc));
    expect_eq("ita_sched_rate period 0", ita_sw_out(0), 0);
    drv(ita_sw_port::SW_SCHED_RATE, 1023, int'(CORE_KHZ), .a64(TOP_BPS), .rc(rc));
    expect_eq("ita_sched_rate period 1023", ita_sw_out(0), rate_field(TOP_BPS, 1023));
    drv(ita_sw_port::SW_SCHED_RATE, 4, int'(CORE_KHZ), .a64(TOP_BPS), .rc(rc));
    expect_eq("ita_sched_rate period 4 (acts as 8)", ita_sw_out(0), rate_field(TOP_BPS, 8));
    drv(ita_sw_port::SW_SCHED_RATE, PERIOD, int'(CORE_KHZ), .a64(64'd400_000_000_000), .rc(rc));
    expect_eq("ita_sched_rate above the field", ita_sw_out(0), 32'h3FFFFFF);
    drv(ita_sw_port::SW_SCHED_RATE, PERIOD, int'(CORE_KHZ), .a64(TOP_BPS), .rc(rc));
    top_rate = ita_sw_out(0);
    expect_eq("ita_sched_rate top queue", top_rate, rate_field(TOP_BPS, PERIOD));
    drv(ita_sw_port::SW_SCHED_RATE, PERIOD, int'(CORE_KHZ), .a64(PORT_BPS), .rc(rc));
    port_rate = ita_sw_out(0);
    expect_eq("ita_sched_rate port", port_rate, rate_field(PORT_BPS, PERIOD));
    // ita_sched_config: the three registers.
    drv(ita_sw_port::SW_SCHED_CONFIG, PERIOD, SHAPER_OVH, 0, QUANTUM_SHIFT, .rc(rc));
    expect_eq("ita_sched_config rc", rc, ita_sw_port::ITA_OK);
    drv(ita_sw_port::SW_REG_READ, 16'h0600, .rc(rc));
    expect_eq("SCHED_TIMEBASE", ita_sw_out(0), PERIOD);
    drv(ita_sw_port::SW_REG_READ, 16'h0604, .rc(rc));
    expect_eq("SCHED_OVERHEAD", ita_sw_out(0), SHAPER_OVH);
    drv(ita_sw_port::SW_REG_READ, 16'h0608, .rc(rc));
    expect_eq("SCHED_QUANTUM", ita_sw_out(0), QUANTUM_SHIFT);
    // Argument errors.
    drv(ita_sw_port::SW_SCHED_QUEUE, sched_arg(CONGESTED, qpp, 1'b0, 1'b0, 1'b0, 0), 1, .rc(rc));
    expect_eq("ita_sched_queue queue out of range", rc, ITA_ERR_ARG);
    drv(ita_sw_port::SW_SCHED_GROUP, sched_arg(CONGESTED, 0, 1'b0, 1'b0, 1'b0, qpp + 1), .rc(rc));
    expect_eq("ita_sched_group level out of range", rc, ITA_ERR_ARG);
    drv(ita_sw_port::SW_SCHED_PORT, sched_arg(env.np + 1, 0, 1'b0, 1'b0, 1'b0, 0), .rc(rc));
    expect_eq("ita_sched_port port out of range", rc, ITA_ERR_ARG);
    // Queues of port CONGESTED.
    q_top = qpp - 1;
    dwrr_q.delete();
    for (int unsigned q = level; q + 1 < qpp; q++) dwrr_q.push_back(q);
    if (dwrr_q.size() == 0 || dwrr_q.size() > weights.size()) begin
      ita_log::error(
          $sformatf(
          "level %0d leaves %0d DWRR queues for %0d weights", level, dwrr_q.size(), weights.size()
          ));
      return;
    end
    for (int unsigned q = 0; q < qpp; q++) begin
      int unsigned wt;
      bit          is_dwrr;
      bit          shaped;
      is_dwrr = 1'b0;
      wt      = 1;
      foreach (dwrr_q[i]) begin
        if (dwrr_q[i] == q) begin
          is_dwrr = 1'b1;
          wt      = weights[i];
        end
      end
      shaped     = (q == q_top);
      quantum[q] = ((wt == 0) ? 1 : wt) << QUANTUM_SHIFT;
      drv(ita_sw_port::SW_SCHED_QUEUE, sched_arg(CONGESTED, q, is_dwrr, shaped, shaped, 0),
          int'(wt), shaped ? int'(top_rate) : 0, shaped ? BURST : 0, .rc(rc));
      expect_eq($sformatf("ita_sched_queue %0d rc", q), rc, ita_sw_port::ITA_OK);
      tbl_read(CONGESTED * qpp + q, w);
      expect_eq($sformatf("queue %0d enable", q), w[0][0], shaped);
      expect_eq($sformatf("queue %0d weight", q), w[0][14:8], wt);
      expect_eq($sformatf("queue %0d dwrr", q), w[0][15], is_dwrr);
      expect_eq($sformatf("queue %0d rate", q), w[1][25:0], shaped ? top_rate : 0);
      expect_eq($sformatf("queue %0d burst", q), w[2][15:0], shaped ? BURST : 0);
      expect_eq($sformatf("queue %0d idle deficit", q), w[2][31:16], 0);
    end
    drv(ita_sw_port::SW_SCHED_GROUP, sched_arg(CONGESTED, 0, 1'b0, 1'b0, 1'b0, level), .rc(rc));
    expect_eq("ita_sched_group rc", rc, ita_sw_port::ITA_OK);
    tbl_read(16'h200 + CONGESTED, w);
    expect_eq("group level", w[0][19:16], level);
    expect_eq("group enable", w[0][0], 0);
    // The port shaper written disabled with its settings, enabled in phase 2.
    drv(ita_sw_port::SW_SCHED_PORT, sched_arg(CONGESTED, 0, 1'b0, 1'b1, 1'b0, 0), 0,
        int'(port_rate), BURST, .rc(rc));
    expect_eq("ita_sched_port rc", rc, ita_sw_port::ITA_OK);
    tbl_read(16'h100 + CONGESTED, w);
    expect_eq("port enable", w[0][0], 0);
    expect_eq("port rate", w[1][25:0], port_rate);
    expect_eq("port burst", w[2][15:0], BURST);
    expect_eq("port tokens (disabled)", w[3], 0);
    // Live state of idle queues: deficit 0; a disabled bucket holds 0; the enabled top bucket
    // refills to its burst and stops below burst + one increment (whole bytes).
    cycles(128 * PERIOD);
    foreach (quantum[q]) begin
      int d;
      int t;
      drv(ita_sw_port::SW_SCHED_QUEUE_STATE, CONGESTED, int'(q), .rc(rc));
      expect_eq($sformatf("ita_sched_queue_state %0d rc", q), rc, ita_sw_port::ITA_OK);
      d = ita_sw_out(0);
      t = ita_sw_out(1);
      expect_eq($sformatf("queue %0d idle deficit", q), d, 0);
      if (q == q_top) begin
        if (t < int'(BURST) || t > int'(BURST) + int'(top_rate / 8192) + 1) begin
          ita_log::error($sformatf(
                         "top queue idle tokens %0d, expected %0d to %0d",
                         t,
                         BURST,
                         BURST + top_rate / 8192 + 1
                         ));
        end
      end else begin
        expect_eq($sformatf("queue %0d idle tokens (disabled)", q), t, 0);
      end
    end
  endtask

  // Points the probe's log at egress port p (DWRR queues in mask), installs the stations and
  // returns those of port p in VLAN 100 (reached with a tagged frame, whose PCP picks the queue).
  task automatic watch_port_stations(input int unsigned p, input longint unsigned mask,
                                     output ita_station to_p[$]);
    ita_sched_log::port      = p;
    ita_sched_log::qpp       = env.qpp;
    ita_sched_log::dwrr_mask = mask;
    ita_sched_log::clear();
    env.install_stations(4, 0);
    to_p.delete();
    foreach (env.stations[i]) begin
      if (env.stations[i].port == p && env.stations[i].vid == 12'd100)
        to_p.push_back(env.stations[i]);
    end
  endtask

  // One frame from port p to a station of its sequence (VLAN 100, tagged), len bytes, queue q.
  function automatic ita_frame make_frame(int unsigned p, int unsigned q, int unsigned len);
    ita_frame    f;
    int unsigned shift;
    shift                = 3 - $clog2(env.qpp);
    env.seq[p].fixed_len = len;
    f                    = env.seq[p].next();
    // TCI of the outer tag (bytes 14 and 15): PCP in bits 7:5 of byte 14.
    f.data[14]           = {3'(q << shift), f.data[14][4:0]};
    return f;
  endfunction

  function automatic int unsigned pick_queue();
    int unsigned r;
    int unsigned wsum;
    r = $urandom_range(999);
    if (r < 100) return q_top;
    if (r < 200 && level > 0) return $urandom_range(level - 1);
    wsum = 0;
    foreach (dwrr_q[i]) wsum += quantum[dwrr_q[i]];
    r = $urandom_range(wsum - 1);
    foreach (dwrr_q[i]) begin
      if (r < quantum[dwrr_q[i]]) return dwrr_q[i];
      r -= quantum[dwrr_q[i]];
    end
    return dwrr_q[0];
  endfunction

  // Port CONGESTED's egress, one sample per port-clock cycle (values before the edge).
  task automatic watch_port();
    virtual ita_axis_if vif;
    int unsigned        held;
    vif  = env.ports[CONGESTED].sink.vif;
    held = 0;
    forever begin
      bit queued;
      @(posedge vif.clk);
      queued = 1'b0;
      for (int unsigned q = 0; q < env.qpp; q++) begin
        if (q != q_top && ita_queue_occ::nonempty.size() > CONGESTED * env.qpp + q
            && ita_queue_occ::nonempty[CONGESTED*env.qpp+q]) begin
          queued = 1'b1;
        end
      end
      held = queued ? held + 1 : 0;
      if (!watch_idle) continue;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) busy_beats++;
      else if (vif.tready === 1'b1 && vif.tvalid !== 1'b1 && held >= IDLE_SETTLE) idle_violations++;
    end
  endtask

  // Backlog intervals of the top queue, in probe cycles.
  task automatic watch_top();
    bit was;
    was = 1'b0;
    forever begin
      bit now;
      cycles(1);
      now = ita_sched_log::nonempty[q_top];
      if (now && !was) top_start.push_back(ita_sched_log::cycle);
      if (!now && was) top_end.push_back(ita_sched_log::cycle);
      was = now;
    end
  endtask

  // The wire bytes of one queue (or of every queue, q < 0) requested in [c0, c1).
  function automatic longint unsigned wire_bytes(int q, longint unsigned c0, longint unsigned c1);
    longint unsigned b;
    b = 0;
    foreach (ita_sched_log::rec_q[i]) begin
      if (ita_sched_log::rec_cycle[i] < c0 || ita_sched_log::rec_cycle[i] >= c1) continue;
      if (q >= 0 && ita_sched_log::rec_q[i] != q) continue;
      b += ita_sched_log::rec_len[i] + SHAPER_OVH;
    end
    return b;
  endfunction

  // A rate check over intervals: the sent wire bytes against bps * T, with the chapter's bound
  // per interval. Returns the relative error in percent of the expected bytes (-1: none).
  function automatic real rate_check(
      string what, int q, longint unsigned bps, longint unsigned rate, longint unsigned s[$],
      longint unsigned e[$], longint unsigned c0, longint unsigned c1);
    real             exp_b;
    real             tol;
    longint unsigned got;
    longint unsigned span;
    int unsigned     n;
    exp_b = 0.0;
    tol   = 0.0;
    got   = 0;
    span  = 0;
    n     = 0;
    foreach (s[i]) begin
      longint unsigned a;
      longint unsigned b;
      a = (s[i] < c0) ? c0 : s[i];
      b = (i < e.size()) ? e[i] : c1;
      if (b > c1) b = c1;
      if (b <= a + 8 * PERIOD) continue;
      n++;
      span += b - a;
      got += wire_bytes(q, a, b);
      exp_b += real'(bps) / 8.0 * real'(b - a) * 1.6e-9;
      tol += real'(BURST + W_MAX) + 2.0 * bytes_per_cycle(rate) * PERIOD;
    end
    if (n == 0) begin
      ita_log::error($sformatf("%s: no backlogged interval to measure", what));
      return -1.0;
    end
    tol += exp_b / real'(rate);
    ita_log::info($sformatf(
                  "%s: %0d wire bytes in %0d intervals of %0d cycles, expected %0.0f +- %0.0f",
                  what,
                  got,
                  n,
                  span,
                  exp_b,
                  tol
                  ));
    if (real'(got) > exp_b + tol || real'(got) < exp_b - tol) begin
      ita_log::error($sformatf(
                     "%s: %0d wire bytes, expected %0.0f within %0.0f", what, got, exp_b, tol));
    end
    return ((real'(got) > exp_b) ? real'(got) - exp_b : exp_b - real'(got)) / exp_b * 100.0;
  endfunction

  // Fairness and strict-priority-below checks over the all-DWRR-backlogged intervals whose
  // dequeues lie in [c0, c1); adds the DWRR bytes to total[].
  function automatic void dwrr_checks(string what, longint unsigned c0, longint unsigned c1,
                                      ref longint unsigned total[int unsigned],
                                      ref longint unsigned n_pkts);
    longint unsigned sent        [longint unsigned] [int unsigned];
    longint unsigned below       [longint unsigned];
    int unsigned     n_runs;
    longint unsigned worst_below;
    foreach (ita_sched_log::rec_q[i]) begin
      longint unsigned r;
      int unsigned     q;
      if (!ita_sched_log::rec_busy[i]) continue;
      if (ita_sched_log::rec_cycle[i] < c0 || ita_sched_log::rec_cycle[i] >= c1) continue;
      r = ita_sched_log::rec_run[i];
      q = ita_sched_log::rec_q[i];
      if (!sent.exists(r)) begin
        foreach (dwrr_q[k]) sent[r][dwrr_q[k]] = 0;
        below[r] = 0;
      end
      if (q < level) below[r]++;
      if (sent[r].exists(q)) begin
        sent[r][q] += ita_sched_log::rec_len[i];
        total[q] += ita_sched_log::rec_len[i];
        n_pkts++;
      end
    end
    n_runs      = 0;
    worst_below = 0;
    foreach (sent[r]) begin
      real m_max;
      n_runs++;
      m_max = 1.0e30;
      foreach (dwrr_q[a]) begin
        real         ra;
        int unsigned qa;
        qa = dwrr_q[a];
        ra = real'(sent[r][qa] + quantum[qa] + C_MAX) / real'(quantum[qa]);
        if (ra < m_max) m_max = ra;
        foreach (dwrr_q[b]) begin
          int unsigned qb;
          real         d;
          real         bound;
          qb = dwrr_q[b];
          if (qb <= qa) continue;
          d = real'(sent[r][qa]) / real'(quantum[qa]) - real'(sent[r][qb]) / real'(quantum[qb]);
          if (d < 0.0) d = -d;
          bound = 2.0 + 2.0 * real'(C_MAX) / real'(quantum[qa]) + 2.0 * real'(C_MAX) / real'(quantum[qb]);
          if (d >= bound) begin
            ita_log::error($sformatf(
                           "%s: backlogged interval %0d: queues %0d and %0d sent %0d and %0d bytes, %0.2f rounds apart (bound %0.2f)",
                           what,
                           r,
                           qa,
                           qb,
                           sent[r][qa],
                           sent[r][qb],
                           d,
                           bound
                           ));
          end
        end
      end
      if (real'(below[r]) > $floor(m_max) + 1.0) begin
        ita_log::error($sformatf(
                       "%s: backlogged interval %0d: %0d frames of queues below the DWRR group, at most %0.0f replenish rounds",
                       what,
                       r,
                       below[r],
                       $floor(
                           m_max
                       ) + 1.0
                       ));
      end
      if (below[r] > worst_below) worst_below = below[r];
    end
    ita_log::info($sformatf(
                  "%s: %0d backlogged intervals, at most %0d frames below the group in one",
                  what,
                  n_runs,
                  worst_below
                  ));
    if (n_runs == 0)
      ita_log::error($sformatf("%s: no interval with every DWRR queue backlogged", what));
  endfunction

  // The queue manager probes bound, then the driver set-up; returns whether both succeeded.
  task automatic probed_setup(output bit ok);
    ok = 1'b0;
    if (!ita_sched_log::seen || !ita_queue_occ::seen) begin
      cycles(10);
      if (!ita_sched_log::seen || !ita_queue_occ::seen) begin
        ita_log::error("queue manager probes not bound: the scheduler cannot be observed");
        return;
      end
    end
    driver_setup();
    ita_log::info($sformatf("driver set-up: %0d calls, %0d results checked", n_calls, n_checked));
    ok = (ita_log::n_errors == 0);
  endtask

  // The probe's log on port CONGESTED's DWRR queues, its stations as every sequence's
  // destinations, line-rate unicast frames, alpha = 1 on every queue index (admission chapter,
  // "Registers").
  task automatic traffic_setup(output ita_station to_congested[$]);
    longint unsigned mask;
    mask = 0;
    foreach (dwrr_q[i]) mask |= longint'(1) << dwrr_q[i];
    watch_port_stations(CONGESTED, mask, to_congested);
    for (int unsigned k = 0; k < env.qpp; k++) env.regs.wr(A_ADM_QUEUE + 16'(4 * k), 32'h6);
    env.line_rate_unicast(60);
    foreach (env.seq[p]) env.seq[p].stations = to_congested;
  endtask

  virtual task body();
    ita_station      to_congested[$];
    longint unsigned total       [int unsigned];
    longint unsigned n_pkts;
    longint unsigned eg_total    [int unsigned];
    longint unsigned eg_pkts;
    realtime         t_ref;
    realtime         win_s       [$];
    realtime         win_e       [$];
    longint unsigned wsum;
    real             max_rel;
    real             e_top;
    real             e_port;
    longint unsigned run_s       [$];
    longint unsigned run_e       [$];
    longint unsigned send_start;
    longint unsigned c1_start;
    int unsigned     n;
    bit              ok;
    if (!$value$plusargs("sched_frames=%d", n)) n = frames_per_port;
    void'($value$plusargs("sched_level=%d", level));
    probed_setup(ok);
    if (!ok) return;
    traffic_setup(to_congested);
    foreach (env.ports[p]) begin
      // Mean wire length about 815 bytes (102 port cycles); the gap brings each port to
      // LOAD * 25G / (ports - 1).
      real duty;
      duty                           = LOAD / real'(env.np - 1);
      env.ports[p].sink.pace_wire    = 1'b1;
      env.ports[p].drv.frame_gap_pct = 100;
      env.ports[p].drv.frame_gap_max = int'(2.0 * 102.0 * (1.0 - duty) / duty);
    end
    fork
      watch_port();
      watch_top();
    join_none
    for (int unsigned p = 0; p < env.np; p++) begin
      if (p == CONGESTED) continue;
      for (int unsigned i = 0; i < n; i++) begin
        env.ports[p].send(
            make_frame(
            p, pick_queue(), $urandom_range(ita_pkg::FRAME_MAX_BYTES, ita_pkg::FRAME_MIN_BYTES)));
      end
    end
    send_start = ita_sched_log::cycle;
    t_ref      = $realtime;
    // Phase 1 from the first backlog (a few frames in) to half the frames sent.
    cycles(4000);
    c1_start   = ita_sched_log::cycle;
    watch_idle = 1'b1;
    while (env.ports[(CONGESTED+1)%env.np].drv.pending() > n / 2) cycles(1000);
    watch_idle = 1'b0;
    begin
      int rc;
      phase2_cycle = ita_sched_log::cycle;
      drv(ita_sw_port::SW_SCHED_PORT, sched_arg(CONGESTED, 0, 1'b0, 1'b1, 1'b1, 0), 0,
          int'(port_rate), BURST, .rc(rc));
      expect_eq("ita_sched_port enable rc", rc, ita_sw_port::ITA_OK);
      phase2_cycle = ita_sched_log::cycle + 100;
    end
    while (env.drivers_pending() != 0) cycles(1000);
    end_cycle = ita_sched_log::cycle;
    env.drain(20000, 20000000);
    env.check_counters(1'b0, 1'b1);
    // Live state after the run: a DWRR queue left empty keeps only a debt (chapter, "Empty
    // queues"): -C_MAX <= deficit <= 0.
    foreach (dwrr_q[i]) begin
      int rc;
      int d;
      drv(ita_sw_port::SW_SCHED_QUEUE_STATE, CONGESTED, int'(dwrr_q[i]), .rc(rc));
      d = ita_sw_out(0);
      if (rc != ita_sw_port::ITA_OK || d > 0 || d < -int'(C_MAX)) begin
        ita_log::error($sformatf(
                       "queue %0d after the run: rc %0d deficit %0d, expected -%0d to 0",
                       dwrr_q[i],
                       rc,
                       d,
                       C_MAX
                       ));
      end
    end
    // Runs of the all-DWRR-backlogged state, rebuilt from the records' run numbers.
    foreach (ita_sched_log::rec_q[i]) begin
      if (!ita_sched_log::rec_busy[i]) continue;
      if (run_s.size() == 0 || ita_sched_log::rec_run[i] != ita_sched_log::rec_run[i-1]
          || !ita_sched_log::rec_busy[i-1]) begin
        run_s.push_back(ita_sched_log::rec_cycle[i]);
        run_e.push_back(ita_sched_log::rec_cycle[i]);
      end else begin
        run_e[$] = ita_sched_log::rec_cycle[i];
      end
    end
    foreach (quantum[q]) total[q] = 0;
    n_pkts = 0;
    dwrr_checks("phase 1", c1_start, phase2_cycle, total, n_pkts);
    dwrr_checks("phase 2", phase2_cycle + 4000, end_cycle, total, n_pkts);
    // The backlogged intervals of both phases in simulation time (the core clock runs
    // throughout: cycle c of the probe is at t_ref + (c - send_start) core periods).
    foreach (run_s[i]) begin
      longint unsigned a;
      longint unsigned b;
      for (int ph = 0; ph < 2; ph++) begin
        a = (ph == 0) ? c1_start : phase2_cycle + 4000;
        b = (ph == 0) ? phase2_cycle : end_cycle;
        if (run_s[i] > a) a = run_s[i];
        if (run_e[i] + 1 < b) b = run_e[i] + 1;
        if (a >= b) continue;
        win_s.push_back(t_ref + real'(longint'(a) - longint'(send_start)) * 1600ps);
        win_e.push_back(t_ref + real'(longint'(b) - longint'(send_start)) * 1600ps);
      end
    end
    // The bytes port 0's egress monitor saw, per DWRR queue, of the frames starting in them.
    foreach (dwrr_q[i]) eg_total[dwrr_q[i]] = 0;
    eg_pkts = 0;
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (!e.deliver || !e.matched || e.out == null || e.dst_port != CONGESTED) continue;
      if (!eg_total.exists(e.queue_id)) continue;
      foreach (win_s[w]) begin
        if (e.out.t_first >= win_s[w] && e.out.t_first < win_e[w]) begin
          eg_total[e.queue_id] += e.out.len();
          eg_pkts++;
          break;
        end
      end
    end
    wsum = 0;
    foreach (dwrr_q[i]) wsum += quantum[dwrr_q[i]];
    max_rel = 0.0;
    foreach (dwrr_q[i]) begin
      real sum_b;
      real sum_d;
      real share;
      real dshare;
      real wshare;
      real e;
      sum_b = 0.0;
      sum_d = 0.0;
      foreach (dwrr_q[k]) begin
        sum_b += real'(eg_total[dwrr_q[k]]);
        sum_d += real'(total[dwrr_q[k]]);
      end
      share  = (sum_b > 0.0) ? real'(eg_total[dwrr_q[i]]) / sum_b : 0.0;
      dshare = (sum_d > 0.0) ? real'(total[dwrr_q[i]]) / sum_d : 0.0;
      wshare = real'(quantum[dwrr_q[i]]) / real'(wsum);
      e      = (share > wshare ? share - wshare : wshare - share) / wshare * 100.0;
      ita_log::info($sformatf(
                    {
                      "queue %0d weight %0d: %0d egress bytes, share %0.4f, weight share %0.4f, ",
                      "error %0.3f %% (dequeue records: %0d bytes, share %0.4f)"
                    },
                    dwrr_q[i],
                    quantum[dwrr_q[i]] >> QUANTUM_SHIFT,
                    eg_total[dwrr_q[i]],
                    share,
                    wshare,
                    e,
                    total[dwrr_q[i]],
                    dshare
                    ));
      if (e > max_rel) max_rel = e;
    end
    ita_log::info(
        $sformatf(
        "egress frames in the backlogged intervals: %0d in %0d intervals", eg_pkts, win_s.size()));
    if (eg_pkts == 0) ita_log::error("no egress frame fell into a backlogged interval");
    n_pkts = eg_pkts;
    e_top = rate_check("top queue shaper", int'(q_top), TOP_BPS, top_rate, top_start, top_end,
                       c1_start, end_cycle);
    e_port = rate_check("port shaper", -1, PORT_BPS, port_rate, run_s, run_e, phase2_cycle + 4000,
                        end_cycle);
    ita_log::info($sformatf(
                  "%0d DWRR frames measured; port 0 egress %0d beats, %0d idle cycles with an unshaped queue backlogged; corner case (single-cell queue enqueued and dequeued in one cycle) %0d times",
                  n_pkts,
                  busy_beats,
                  idle_violations,
                  ita_sched_log::n_corner
                  ));
    if (busy_beats == 0)
      ita_log::error("port 0 sent nothing in phase 1: work conservation not measured");
    if (idle_violations != 0) begin
      ita_log::error(
          $sformatf(
          "port 0 idle for %0d port cycles while an unshaped queue held data", idle_violations));
    end
    if (figure_2pct) begin
      figure("dwrr_share_max_error_pct_top", $sformatf("%0.3f", max_rel), "percent", "2",
             max_rel <= 2.0 && n_pkts >= 20000);
      if (n_pkts < 20000)
        ita_log::error($sformatf("%0d DWRR frames measured, the requirement asks for 20000", n_pkts
                       ));
    end else begin
      figure("dwrr_share_error_pct_lab_min", $sformatf("%0.3f", max_rel), "percent", "-", 1'b1);
    end
    figure(figure_2pct ? "shaper_rate_max_error_pct_top" : "shaper_rate_error_pct_lab_min",
           $sformatf("%0.3f", (e_top > e_port) ? e_top : e_port), "percent", "-", 1'b1);
    ita_log::info(env.summary());
  endtask
endclass
