// ita_test_incast_7to1: the 7-to-1 incast target of Edge-switch. Ports 1 to 7 send 1500-byte
// IPv4/UDP frames at exactly 25G wire timing, all to stations on port 0 (seven times what port
// 0 can send), while port 0 sends 1500-byte frames at line rate to stations on ports 1 to 7
// (uniform), so that every egress port carries traffic while port 0's queue builds up and the
// buffer's admission decides what is kept. Every egress MAC takes frames at 25G wire timing
// (tready held low between frames for the preamble, FCS and gap). Admission runs the dynamic
// threshold with alpha = 1 on every queue. Frames for port 0 may be dropped by admission; each
// such drop must be explained by the block's drop counters (the counter check accounts every
// frame not delivered against the timing-dependent reasons), and every admission outcome, kept
// or refused, is judged against the admission rule by ita_adm_check, which must have judged
// refusals.
// Figures:
//   incast_7to1_congested_port_idle_cycles_while_queued: port-clock cycles of port 0's egress,
//     from its first beat to the end of the run, in which the MAC was ready and no beat was
//     offered while port 0 had a backlog. The backlog comes from the scoreboard, after the
//     run: a frame delivered to port 0 counts as queued from IDLE_LIMIT core cycles after its
//     last ingress byte (the requirements' idle-switch latency bound: by then it must be ready
//     to send) until its first egress beat; a frame the block dropped is never queued. Target
//     0.
//   incast_7to1_other_port_drops: frames for ports 1 to 7 not delivered; target 0.
//   incast_7to1_congested_port_drops (informative): frames for port 0 not delivered.
class ita_test_incast_7to1 extends ita_test_base;
  localparam int unsigned IDLE_LIMIT = 40;
  int unsigned frames_per_port;
  realtime idle_t[$];  // port 0's egress cycles with tready high and no beat offered
  int unsigned congested = 0;
  longint unsigned idle_queued = 0;
  longint unsigned busy = 0;
  longint unsigned queued = 0;
  bit measuring = 1'b0;
  bit started = 1'b0;

  function new(ita_env env, int unsigned frames_per_port);
    super.new("incast_7to1", env);
    this.frames_per_port = frames_per_port;
    max_core_cycles      = 20000000;
  endfunction

  // Port 0's egress, one sample per port-clock cycle (the values before the edge).
  task automatic watch_congested();
    virtual ita_axis_if vif;
    vif = env.ports[congested].sink.vif;
    forever begin
      @(posedge vif.clk);
      if (!measuring) continue;
      if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        started = 1'b1;
        busy++;
      end else if (started && vif.tready === 1'b1 && vif.tvalid !== 1'b1) begin
        idle_t.push_back($realtime);
      end
    end
  endtask

  virtual task body();
    ita_station      to_congested[$];
    longint unsigned other_lost;
    longint unsigned other_sent;
    longint unsigned cong_lost;
    longint unsigned cong_sent;
    int unsigned     n;
    if (!$value$plusargs("incast_frames=%d", n)) n = frames_per_port;
    env.install_stations(4, 0);
    foreach (env.stations[i])
      if (env.stations[i].port == congested) to_congested.push_back(env.stations[i]);
    // Admission: the dynamic threshold with alpha = 1 (code 6) on every queue index; the reset
    // values switch it off and admit whatever the buffer can hold (admission chapter,
    // "Registers": ADM_QUEUE[k] at 0x0240 + 4 * k, alpha code in bits 3:0, minimum 0).
    for (int unsigned k = 0; k < env.qpp; k++) env.regs.wr(A_ADM_QUEUE + 16'(4 * k), 32'h6);
    env.line_rate_unicast(1500);
    foreach (env.seq[p]) if (p != congested) env.seq[p].stations = to_congested;
    foreach (env.ports[p]) env.ports[p].sink.pace_wire = 1'b1;
    fork
      watch_congested();
    join_none
    measuring = 1'b1;
    foreach (env.ports[p]) env.send_random(p, n);
    env.drain(10000, 15000000);
    measuring = 1'b0;
    env.check_counters(1'b0, 1'b1);
    other_lost = 0;
    other_sent = 0;
    cong_lost  = 0;
    cong_sent  = 0;
    foreach (env.verdicts[i]) begin
      if (!env.verdicts[i].deliver) continue;
      if (env.verdicts[i].dst_port == congested) begin
        cong_sent++;
        if (!env.verdicts[i].matched) cong_lost++;
      end else begin
        other_sent++;
        if (!env.verdicts[i].matched) other_lost++;
      end
    end
    // Idle egress cycles of port 0 while a frame delivered to it was queued.
    foreach (idle_t[k]) begin
      foreach (env.verdicts[i]) begin
        ita_expect e;
        e = env.verdicts[i];
        if (!e.deliver || !e.matched || e.dst_port != congested || e.out == null) continue;
        if (e.in.t_last + IDLE_LIMIT * env.sb.core_period <= idle_t[k] &&
            idle_t[k] < e.out.t_first) begin
          idle_queued++;
          break;
        end
      end
    end
    queued = idle_t.size();
    if (!started) ita_log::error("port 0 sent nothing: idle cycles not measured");
    figure("incast_7to1_congested_port_idle_cycles_while_queued", $sformatf("%0d", idle_queued),
           "port_cycles", "0", started && idle_queued == 0);
    figure("incast_7to1_other_port_drops", $sformatf("%0d", other_lost), "packets", "0",
           other_lost == 0 && other_sent != 0);
    figure("incast_7to1_congested_port_drops", $sformatf("%0d", cong_lost), "packets", "-", 1'b1);
    ita_log::info($sformatf(
                  {
                    "incast: port 0 %0d of %0d frames delivered, other ports %0d of %0d; port 0 egress ",
                    "%0d busy cycles, %0d idle cycles with tready high (%0d of them with a backlog)"
                  },
                  cong_sent - cong_lost,
                  cong_sent,
                  other_sent - other_lost,
                  other_sent,
                  busy,
                  queued,
                  idle_queued
                  ));
    for (int r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      longint unsigned           d;
      ita_pkg::ita_drop_reason_e reason;
      reason = ita_pkg::ita_drop_reason_e'(r);
      d      = env.last_dut[ita_counter_model::drop_idx(r, 0)];
      if (d != 0) begin
        ita_log::info($sformatf("  block's drop counter %s: %0d", reason.name(), d));
      end
    end
    // Every admission outcome was judged against the rule, the refusals included.
    require_adm_checks(1'b1, 1'b0);
    ita_log::info(env.summary());
  endtask
endclass
