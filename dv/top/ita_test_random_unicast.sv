// ita_test_random_unicast: random traffic on every MAC port and the CPU inject port against
// the scoreboard, with egress back-pressure and pause, tuser errors on the last beat and on
// earlier beats, runts, oversize frames, malformed stacks, unknown, CPU and same-port
// destinations, inject frames of a header alone (runts), and a reset of the whole block while
// traffic runs. After the reset the stations are installed again and a second phase of traffic
// runs; at the end every frame must be accounted for and every counter must equal the model's
// count (timing-dependent drops accounted, see ita_env::check_counters).
class ita_test_random_unicast extends ita_test_base;
  int unsigned frames_per_port;

  function new(ita_env env, int unsigned frames_per_port);
    super.new("random_unicast", env);
    this.frames_per_port = frames_per_port;
  endfunction

  function void setup_traffic();
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = 3;
      env.seq[p].pct_err_mid  = 3;
      env.seq[p].pct_runt     = 2;
      env.seq[p].pct_oversize = 1;
      env.seq[p].pct_smac_bad = 1;
      env.seq[p].use_solver   = (p == 0) ? 4 : 0;
    end
    foreach (env.ports[p]) begin
      env.ports[p].drv.gap_pct    = (p % 2 == 0) ? 5 : 0;
      env.ports[p].drv.pace_wire  = 1'b1;
      env.ports[p].sink.ready_pct = 60 + 10 * (p % 5);
      env.ports[p].sink.pause_en  = (p % 3 == 1);
    end
    env.cpu.sink.ready_pct = 80;
  endfunction

  function void inject_some(int unsigned n);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame                 f;
      ita_pkg::ita_inject_hdr_t h;
      int unsigned              src;
      src       = $urandom_range(env.np - 1);
      f         = env.seq[src].next();
      f.err     = 1'b0;
      f.err_mid = 1'b0;
      if (f.len() < ita_pkg::FRAME_MIN_BYTES || f.len() > ita_pkg::FRAME_MAX_BYTES) begin
        f = env.seq[src].next();
        while (f.len() < ita_pkg::FRAME_MIN_BYTES || f.len() > ita_pkg::FRAME_MAX_BYTES)
        f = env.seq[src].next();
      end
      // One frame in eight is the inject header alone: a runt of 0 bytes, and no data word
      // may reach the data FIFO for it (ita_ingress_words_check).
      if (i % 8 == 7) f.data.delete();
      h          = '0;
      h.bypass   = ($urandom_range(1) == 0);
      h.dst_port = ita_pkg::ita_port_t'($urandom_range(env.np - 1));
      h.queue_id = ita_pkg::ita_queue_t'($urandom_range(env.qpp - 1));
      h.src_port = ita_pkg::ita_port_t'(src);
      env.cpu.inject(f, h);
    end
  endfunction

  task automatic phase(int unsigned n);
    foreach (env.ports[p]) env.send_random(p, n);
    inject_some(n / 8 + 1);
  endtask

  virtual task body();
    setup_traffic();
    env.install_stations(4, 2);
    phase(frames_per_port / 2);
    // Reset under traffic once a third of the first phase has gone out.
    while (env.drivers_pending() > (env.np * frames_per_port / 2) * 2 / 3) begin
      cycles(100);
    end
    ita_log::info("reset under traffic");
    foreach (env.ports[p]) env.ports[p].drv.hold = 1'b1;
    env.cpu.drv.hold = 1'b1;
    env.apply_reset();
    repeat (50) @(posedge env.ctl.ctrl_clk);
    env.install_stations(4, 2);
    foreach (env.ports[p]) env.ports[p].drv.hold = 1'b0;
    env.cpu.drv.hold = 1'b0;
    phase(frames_per_port / 2);
    while (env.drivers_pending() > 0) cycles(200);
    foreach (env.ports[p]) begin
      env.ports[p].sink.pause_en  = 1'b0;
      env.ports[p].sink.ready_pct = 100;
    end
    env.drain();
    env.check_counters(1'b0, 1'b1);
    ita_log::info($sformatf(
                  "%0d frames in, %0d delivered, %0d missing, %0d flushed by reset",
                  env.n_in,
                  env.sb.n_matched,
                  env.sb.missing.size(),
                  env.sb.n_flushed
                  ));
    ita_log::info($sformatf(
                  "parser bus: %0d packets, %0d shared words, %0d same-stage collisions",
                  ita_probe::n_bus_sops,
                  ita_probe::n_shared_words,
                  ita_probe::n_collisions
                  ));
    if (env.sb.n_matched == 0) ita_log::error("no frame was delivered");
    if (ita_probe::n_hdr_only_frames == 0)
      ita_log::error("check did not run: no inject frame of a header alone was checked");
  endtask
endclass
