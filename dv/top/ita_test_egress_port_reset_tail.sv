// ita_test_egress_port_reset_tail: the reset of one egress port while the packet editor writes
// frames with a tail entry to it (egress dispatcher chapter, "Function", reset of a port
// domain; packet editor chapter, "Slots", stage T). 802.1Q on, VLAN 1 sent untagged by every
// port; every MAC port but RST_PORT sends VLAN 1 tagged IPv4/UDP frames at 25G wire rate to the
// station of the next port, so each copy loses its tag in the editor, and most lengths (a frame
// of two or more words whose last word holds more than 4 bytes) give a tail entry. Port
// SRC_PORT is the only source of RST_PORT's frames (one queue, so they leave in their order).
// NUM_RESETS rounds: RST_PORT's sink holds tready low for a while (a backlog in its queue and
// FIFO, so the reader drops frames back to back in the reset and one is in progress when the
// FIFO leaves it), then RST_PORT alone is reset, then tready is high again. Checks:
// - every frame of RST_PORT dequeued after its FIFO's reset ended and early enough to leave
//   before the next round's hold leaves whole, equal to the model's (the drop ends at the end of
//   the frame that met the reset, its tail entry included); only frames dequeued in the hold
//   or before the FIFO's reset ended may be lost;
// - the other ports lose no frame and send only the model's frames;
// - the drop as the chapter gives it: a lost frame is still reported done and counted, so the
//   port's transmitted frames and bytes are the monitor's plus the lost frames' (the edited
//   length), and no drop counter of any port or reason moves; cells and copy descriptors come
//   back (the leak check at the end);
// - tail entries of RST_PORT were dropped with its FIFO in reset and after it (a drop interval
//   ended by a tail entry), and no other port's tail entry was dropped.
class ita_test_egress_port_reset_tail extends ita_test_base;
  localparam int unsigned RST_PORT = 3;
  localparam int unsigned SRC_PORT = 2;
  localparam int unsigned NUM_RESETS = 16;
  localparam int unsigned FRAMES_PER_PORT = 420;
  localparam int unsigned HOLD_MIN = 150;  // core cycles of tready low before a reset
  localparam int unsigned HOLD_MAX = 450;
  localparam int unsigned GAP_MIN = 700;  // core cycles of tready high after a reset
  localparam int unsigned GAP_MAX = 1200;
  localparam int unsigned RESET_CTRL_MIN = 4;  // control cycles of the reset
  localparam int unsigned RESET_CTRL_MAX = 6;
  // A frame dequeued this long before tready falls has left: its FIFO backlog (8 entries of
  // 12.8 core cycles), its own 1,518 bytes at most (304 core cycles) and the crossing.
  localparam int unsigned LEAVE_CYCLES = 500;
  localparam realtime CORE_PERIOD = 1600ps;
  localparam int unsigned MIN_SOURCE_LEFT = 10;  // frames still to send at every reset

  realtime hold_t[$];  // when tready fell, per round
  realtime rst_t[$];  // when the port's reset input fell
  realtime rel_t[$];  // when it rose
  int unsigned frames_qid;  // the queue of RST_PORT's frames

  function new(ita_env env);
    super.new("egress_port_reset_tail", env);
  endfunction

  // Lengths: mostly of two or three words with a tail entry, then longer frames, and a few
  // that keep one word, fold or end a word earlier (60, 64, 65, 68, 129, 132).
  function int unsigned pick_len();
    int unsigned c;
    int unsigned few[6];
    few = '{60, 64, 65, 68, 129, 132};
    c   = $urandom_range(99);
    if (c < 60) return $urandom_range(192, 69);
    if (c < 85) return $urandom_range(700, 193);
    if (c < 92) return $urandom_range(1518, 1000);
    return few[$urandom_range(5)];
  endfunction

  // The chapter's tail rule for a copy untagged in the editor (D = -4): two or more words,
  // the same word count after the edit.
  function bit has_tail(int unsigned len);
    int unsigned cb;
    cb = ita_pkg::ita_core_bits(env.cfg) / 8;
    return len > cb && (len - 1) % cb >= ita_pkg::VLAN_TAG_BYTES;
  endfunction

  function void set_ready(int unsigned pct);
    env.ports[RST_PORT].sink.ready_pct = pct;
    env.ports[RST_PORT].sink.sync();
  endfunction

  task automatic setup();
    ita_vlan_cfg        vcfg;
    logic        [15:0] all;
    env.install_stations(1, 0);
    vcfg = new(env);
    all  = 16'((1 << (env.np + 1)) - 1);
    vcfg.write_vlan(1, all, all, 1'b0);
    vcfg.set_enable(1'b1);
    for (int unsigned p = 0; p < env.np; p++) begin
      ita_station st;
      if (p == RST_PORT) continue;
      st = env.station_on((p + 1) % env.np);
      if (st == null) begin
        ita_log::error($sformatf("no VLAN 1 station on port %0d", (p + 1) % env.np));
        return;
      end
      env.seq[p].ipv4_udp        = 1'b1;
      env.seq[p].default_vid     = 12'd2;  // the stations' VLAN 1 is then sent tagged
      env.seq[p].stations        = '{st};
      env.seq[p].w_known         = 100;
      env.seq[p].w_unknown       = 0;
      env.seq[p].w_cpu           = 0;
      env.seq[p].w_same          = 0;
      env.ports[p].drv.pace_wire = 1'b1;
      env.ports[p].drv.gap_pct   = 0;
    end
    foreach (env.ports[p]) env.ports[p].sink.ready_pct = 100;
  endtask

  task automatic send_all();
    for (int unsigned n = 0; n < FRAMES_PER_PORT; n++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        ita_frame f;
        if (p == RST_PORT) continue;
        env.seq[p].fixed_len = pick_len();
        f                    = env.seq[p].next();
        env.ports[p].send(f);
      end
    end
  endtask

  // One round: tready low, the port's reset, tready high.
  task automatic round(int unsigned k);
    int unsigned hold;
    int unsigned n_ctrl;
    if (env.ports[SRC_PORT].drv.pending() < MIN_SOURCE_LEFT) begin
      ita_log::error(
          $sformatf(
          "round %0d: the source has only %0d frames left", k, env.ports[SRC_PORT].drv.pending()));
    end
    set_ready(0);
    hold_t.push_back($realtime);
    hold = $urandom_range(HOLD_MAX, HOLD_MIN);
    cycles(hold);
    // Both reset edges a fixed offset after a control-clock edge, as in ita_env's resets.
    @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    env.ctl.port_rst_one_n[RST_PORT] = 1'b0;
    rst_t.push_back($realtime);
    n_ctrl = $urandom_range(RESET_CTRL_MAX, RESET_CTRL_MIN);
    repeat (n_ctrl) @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    env.ctl.port_rst_one_n[RST_PORT] = 1'b1;
    rel_t.push_back($realtime);
    set_ready(100);
    cycles($urandom_range(GAP_MAX, GAP_MIN));
  endtask

  // The frames of RST_PORT in their order (one source, one queue).
  function void frames_to_port(ref ita_expect xs[$]);
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.deliver && !e.replicated && e.dst_port == RST_PORT) xs.push_back(e);
    end
  endfunction

  // Which frames may be lost: dequeued from the round's hold on (less LEAVE_CYCLES) up to the
  // end of the round's FIFO reset; every other one must leave whole. Returns the lost frames.
  function void judge(ref ita_expect xs[$], ref ita_expect lost[$]);
    realtime     deq_t       [         $];
    realtime     fall_t      [         $];
    int unsigned n_req;
    int unsigned n_tail_lost;
    int unsigned per_round   [NUM_RESETS];
    deq_t       = ita_probe::watch_deq_t;
    fall_t      = ita_probe::watch_fifo_rst_fall_t;
    n_req       = 0;
    n_tail_lost = 0;
    per_round   = '{default: 0};
    if (deq_t.size() != xs.size()) begin
      ita_log::error($sformatf(
                     "port %0d: %0d descriptors at the egress for %0d frames",
                     RST_PORT,
                     deq_t.size(),
                     xs.size()
                     ));
      return;
    end
    if (fall_t.size() != NUM_RESETS || ita_probe::watch_fifo_rst_rise_t.size() != NUM_RESETS) begin
      ita_log::error($sformatf(
                     "port %0d: FIFO reset seen %0d / %0d times, %0d resets",
                     RST_PORT,
                     ita_probe::watch_fifo_rst_rise_t.size(),
                     fall_t.size(),
                     NUM_RESETS
                     ));
      return;
    end
    foreach (xs[j]) begin
      int k;  // the round whose window holds the dequeue, -1: none
      k = -1;
      for (int r = 0; r < NUM_RESETS; r++) begin
        if (deq_t[j] >= hold_t[r] - LEAVE_CYCLES * CORE_PERIOD && deq_t[j] <= fall_t[r]) k = r;
      end
      if (xs[j].qid != xs[0].qid) begin
        ita_log::error($sformatf(
                       "port %0d: frames in queues %0d and %0d", RST_PORT, xs[0].qid, xs[j].qid));
      end
      if (k < 0) begin
        n_req++;
        if (!xs[j].matched) begin
          ita_log::error($sformatf(
                         {
                           "port %0d: frame %0d, dequeued at core cycle %0.0f outside ",
                           "every reset's window, did not leave whole (%s)"
                         },
                         RST_PORT,
                         j,
                         deq_t[j] / CORE_PERIOD,
                         xs[j].in.desc
                         ));
        end
      end else if (!xs[j].matched) begin
        per_round[k]++;
        lost.push_back(xs[j]);
        if (has_tail(xs[j].in.len())) n_tail_lost++;
      end
    end
    ita_log::info($sformatf(
                  {
                    "port %0d: %0d frames, %0d outside the reset windows (all whole), ",
                    "%0d lost in the windows (%0d with a tail entry)"
                  },
                  RST_PORT,
                  xs.size(),
                  n_req,
                  lost.size(),
                  n_tail_lost
                  ));
    for (int r = 0; r < NUM_RESETS; r++) begin
      ita_log::info($sformatf(
                    {
                      "  round %0d: hold at core cycle %0.0f, reset %0.0f to %0.0f, ",
                      "FIFO out of reset at %0.0f, %0d frames lost"
                    },
                    r,
                    hold_t[r] / CORE_PERIOD,
                    rst_t[r] / CORE_PERIOD,
                    rel_t[r] / CORE_PERIOD,
                    fall_t[r] / CORE_PERIOD,
                    per_round[r]
                    ));
    end
    if (n_req < xs.size() / 2) begin
      ita_log::error(
          $sformatf("check did not run: only %0d of %0d frames had to leave whole", n_req, xs.size()
          ));
    end
    if (lost.size() == 0) ita_log::error("check did not run: the resets dropped no frame");
  endfunction

  // Transmit counters against the monitors (plus RST_PORT's lost frames), drop counters zero.
  task automatic check_counters(ref ita_expect lost[$], input int unsigned n_frames);
    logic            [63:0] dut        [int unsigned];
    int unsigned            idx        [$];
    longint unsigned        lost_bytes;
    longint unsigned        qdeq;
    lost_bytes = 0;
    foreach (lost[i]) lost_bytes += lost[i].out_for(RST_PORT).len();
    for (int unsigned p = 0; p <= env.np; p++) begin
      for (int unsigned k = 2; k < 6; k++) idx.push_back(ita_counter_model::port_idx(p, k));
    end
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      idx.push_back(ita_counter_model::drop_idx(r, 0));
    end
    qdeq = (n_frames > 0) ? ita_counter_model::queue_idx(frames_qid, 2) : 0;
    idx.push_back(int'(qdeq));
    env.read_counters(1'b0, idx, dut);
    for (int unsigned p = 0; p < env.np; p++) begin
      longint unsigned f;
      longint unsigned b;
      f = env.ports[p].tx_mon.frames + ((p == RST_PORT) ? lost.size() : 0);
      b = env.ports[p].tx_mon.bytes + ((p == RST_PORT) ? lost_bytes : 0);
      void'(env.cmp(dut, ita_counter_model::port_idx(p, 2), f, "tx frames"));
      void'(env.cmp(dut, ita_counter_model::port_idx(p, 3), b, "tx bytes"));
    end
    for (int unsigned p = 0; p <= env.np; p++) begin
      void'(env.cmp(dut, ita_counter_model::port_idx(p, 4), 0, "drop frames"));
      void'(env.cmp(dut, ita_counter_model::port_idx(p, 5), 0, "drop bytes"));
    end
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      void'(env.cmp(dut, ita_counter_model::drop_idx(r, 0), 0, "drop reason frames"));
    end
    if (n_frames > 0) void'(env.cmp(dut, int'(qdeq), n_frames, "dequeued frames"));
    ita_log::info($sformatf(
                  {
                    "port %0d: %0d frames sent by the monitor's count, %0d ",
                    "lost and counted as sent (%0d bytes)"
                  },
                  RST_PORT,
                  env.ports[RST_PORT].tx_mon.frames,
                  lost.size(),
                  lost_bytes
                  ));
  endtask

  virtual task body();
    ita_expect xs  [$];
    ita_expect lost[$];
    ita_expect keep[$];
    setup();
    ita_probe::watch_port = RST_PORT;
    ita_probe::watch_deq_t.delete();
    ita_probe::watch_fifo_rst_rise_t.delete();
    ita_probe::watch_fifo_rst_fall_t.delete();
    send_all();
    cycles(2000);
    for (int unsigned k = 0; k < NUM_RESETS; k++) round(k);
    while (env.drivers_pending() > 0) cycles(500);
    env.drain(3000, 1000000, 1'b0);
    frames_to_port(xs);
    frames_qid = (xs.size() > 0) ? xs[0].qid : 0;
    judge(xs, lost);
    // The lost frames are accounted here; every other frame must have been delivered.
    foreach (lost[i]) lost[i].optional = 1'b1;
    foreach (env.sb.missing[i]) if (!env.sb.missing[i].optional) keep.push_back(env.sb.missing[i]);
    env.sb.missing = keep;
    env.sb.close();
    if (env.sb.missing.size() != 0) begin
      ita_log::error($sformatf(
                     "%0d frames not delivered outside the reset windows", env.sb.missing.size()));
      foreach (env.sb.missing[i]) begin
        if (i < 8) ita_log::info($sformatf("  missing: %s", env.sb.missing[i].sprint()));
      end
    end
    check_counters(lost, xs.size());
    // Tail entries: dropped in and after the reset on RST_PORT, none elsewhere.
    ita_log::info($sformatf(
                  {
                    "port %0d tail entries: %0d written, %0d dropped (%0d with the FIFO ",
                    "in reset, %0d after it, ending a drop interval)"
                  },
                  RST_PORT,
                  ita_probe::n_tail_written[RST_PORT],
                  ita_probe::n_tail_dropped[RST_PORT],
                  ita_probe::n_tail_in_reset[RST_PORT],
                  ita_probe::n_tail_drop_end[RST_PORT]
                  ));
    if (ita_probe::n_tail_in_reset[RST_PORT] == 0)
      missing_checks.push_back("a tail entry dropped with its FIFO in reset");
    if (ita_probe::n_tail_drop_end[RST_PORT] == 0)
      missing_checks.push_back("a drop interval past the port reset ended by a tail entry");
    for (int unsigned p = 0; p < env.np; p++) begin
      if (p != RST_PORT && ita_probe::n_tail_dropped[p] != 0) begin
        ita_log::error($sformatf(
                       "port %0d: %0d tail entries dropped, its FIFO never reset",
                       p,
                       ita_probe::n_tail_dropped[p]
                       ));
      end
    end
    ita_log::info($sformatf("%0d frames in, %0d delivered", env.n_in, env.sb.n_matched));
    ita_probe::watch_port = -1;
  endtask
endclass
