// ita_test_burst_accept: the parser's and the exact-match engine's acceptance rate when
// packets are waiting. All eight ports send 60-byte frames at 25G wire timing; after a steady
// start the testbench stops the core clock for stop_port_cycles port-clock cycles, so the
// ingress FIFOs fill with complete frames (well below their depth), then restarts it.
// The backlog is counted by the testbench: the frames whose last byte the ingress monitors saw
// before the restart, less the packets the parser had taken by then. Measured over the whole
// backlog (bound probes at the parser's bus input, its result output and the exact-match
// request, core-cycle numbers): that many acceptances after the restart, divided by the cycles
// from the first of them to the last. The requirement is one packet per core cycle, so a
// stall anywhere in the backlog lowers the figure. Every frame must still be delivered with no
// drop (strict counters).
class ita_test_burst_accept extends ita_test_base;
  localparam int unsigned BACKLOG_CYCLES = 100;
  int unsigned per_port;
  int unsigned stop_port_cycles;

  function new(ita_env env);
    super.new("burst_accept", env);
    per_port         = 300;
    stop_port_cycles = 160;
  endfunction

  // Packets per cycle of the first n acceptances at or after cycle from: n divided by the
  // cycles from the first to the n-th (0 when fewer than n were seen).
  function real backlog_rate(ref longint cyc[$], input longint from, input int unsigned n);
    longint c[$];
    foreach (cyc[i]) if (cyc[i] >= from && c.size() < n) c.push_back(cyc[i]);
    if (n == 0 || c.size() < n) return 0.0;
    return real'(n) / real'(c[n-1] - c[0] + 1);
  endfunction

  virtual task body();
    longint      restart;
    realtime     restart_t;
    int unsigned backlog;
    int unsigned arrived;
    real         pr;
    real         rr;
    real         er;
    env.install_stations(4, 0);
    foreach (env.seq[p]) begin
      env.seq[p].ipv4_udp  = 1'b1;
      env.seq[p].fixed_len = 60;
      env.seq[p].w_known   = 100;
      env.seq[p].w_unknown = 0;
      env.seq[p].w_cpu     = 0;
      env.seq[p].w_same    = 0;
    end
    ita_probe::record_cycles = 1'b1;
    foreach (env.ports[p]) env.send_random(p, per_port);
    cycles(3000);
    env.ctl.core_run = 1'b0;
    repeat (stop_port_cycles) @(posedge env.ports[0].drv.vif.clk);
    env.ctl.core_run = 1'b1;
    restart          = env.ctl.core_cycle;
    restart_t        = $realtime;
    env.drain(20000, 3000000);
    env.check_counters(1'b1, 1'b0);
    arrived = 0;
    foreach (env.verdicts[i]) if (env.verdicts[i].in.t_last < restart_t) arrived++;
    backlog = arrived - ita_probe::count_in(ita_probe::accept_cycles, 0, restart);
    ita_log::info($sformatf("backlog at the restart: %0d frames (%0d arrived)", backlog, arrived));
    if (backlog < 2 * env.np) begin
      ita_log::error(
          $sformatf("backlog of %0d frames: the measurement needs at least %0d", backlog, 2 * env.np
          ));
    end
    if (!ita_probe::parser_seen) begin
      figure("parser_accept_per_cycle", "not-measured(no-parser-probe)", "packets/cycle", ">=1.0",
             1'b0);
    end else begin
      pr = backlog_rate(ita_probe::accept_cycles, restart, backlog);
      rr = backlog_rate(ita_probe::result_cycles, restart, backlog);
      figure("parser_accept_per_cycle", $sformatf("%0.3f", pr), "packets/cycle", ">=1.0",
             pr >= 1.0);
      figure("parser_cycles_per_packet", (pr > 0.0) ? $sformatf("%0.3f", 1.0 / pr) : "inf",
             "cycles/packet", "<=1.0", pr >= 1.0);
      ita_log::info($sformatf("parser results per cycle over the backlog: %0.3f", rr));
      // Where the missing acceptances went in the first cycles after the restart, while the
      // ingress FIFOs hold the backlog: input words offered but not taken (the parser's
      // ready low) or no word offered (the aggregator).
      ita_log::info($sformatf(
                    {
                      "first %0d cycles after the restart: %0d packets accepted, %0d ",
                      "cycles stalled by the parser, %0d cycles with no bus word"
                    },
                    BACKLOG_CYCLES,
                    ita_probe::count_in(
                        ita_probe::accept_cycles, restart, restart + BACKLOG_CYCLES
                    ),
                    ita_probe::count_in(
                        ita_probe::stall_cycles, restart, restart + BACKLOG_CYCLES
                    ),
                    ita_probe::count_in(
                        ita_probe::idle_cycles, restart, restart + BACKLOG_CYCLES
                    )
                    ));
      ita_log::info($sformatf(
                    "first %0d cycles after the restart: %0d cycles with a parse %s",
                    BACKLOG_CYCLES,
                    ita_probe::count_in(
                        ita_probe::result_stall_cycles, restart, restart + BACKLOG_CYCLES
                    ),
                    "result held back by the resolver (no credit)"
                    ));
    end
    if (!ita_probe::em_seen) begin
      figure("lookup_accept_per_cycle", "not-measured(no-lookup-probe)", "packets/cycle", ">=1.0",
             1'b0);
    end else begin
      er = backlog_rate(ita_probe::em_cycles, restart, backlog);
      figure("lookup_accept_per_cycle", $sformatf("%0.3f", er), "packets/cycle", ">=1.0",
             er >= 1.0);
    end
  endtask
endclass
