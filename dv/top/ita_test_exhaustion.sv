// ita_test_exhaustion: buffer exhaustion in the middle of a packet (Lab-min 256 cells,
// Edge-switch 16,384).
// Every egress port is paused and all ports flood long frames, so the buffer runs out: frames
// that find no free cell at their start are dropped as DROP_BUFFER_FULL, frames that run out in
// the middle as DROP_ABORT_EXHAUSTED (both must occur). When pause is released every frame the
// buffer took is delivered in order and the counters account for every drop. Each flood's
// drain ends with the exact leak check (every cell free, no admission usage, no copy
// descriptor in use: ita_drain_check), so no cell may be lost. The same flood is repeated, and
// unpaused traffic afterwards must pass with no drop. Both kinds of drop must have occurred
// over the two floods, each checked at its drop event against the buffer's state (no free cell
// or no free copy descriptor shortly before it, ita_obs_evt_probe).
class ita_test_exhaustion extends ita_test_base;
  function new(ita_env env);
    super.new("exhaustion", env);
  endfunction

  task automatic flood(output longint unsigned cells);
    longint unsigned m0;
    int unsigned     n;
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b1;
    cycles(200);
    m0 = env.sb.n_matched;
    n  = env.cfg.buffer_bytes / 1000 / env.np + 6;
    foreach (env.ports[p]) begin
      for (int unsigned i = 0; i < n; i++) begin
        ita_frame f;
        env.seq[p].fixed_len = $urandom_range(ita_pkg::FRAME_MAX_BYTES, 700);
        f                    = env.seq[p].next();
        env.ports[p].send(f);
      end
    end
    while (env.drivers_pending() > 0) cycles(100);
    cycles(3000);
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b0;
    env.drain(20000, 2000000, 1'b1);
    cells = 0;
    for (int unsigned i = 0; i < env.verdicts.size(); i++) begin
      if (env.verdicts[i].matched) cells += (env.verdicts[i].in.len() + 63) / 64;
    end
  endtask

  virtual task body();
    longint unsigned c1;
    longint unsigned c2;
    longint unsigned full;
    longint unsigned abort;
    env.install_stations(2, 0);
    foreach (env.seq[p]) begin
      env.seq[p].w_known       = 100;
      env.seq[p].w_unknown     = 0;
      env.seq[p].w_cpu         = 0;
      env.seq[p].w_same        = 0;
      env.seq[p].pct_malformed = 0;
    end
    flood(c1);
    env.check_counters(1'b0, 1'b1);
    full  = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_BUFFER_FULL, 0)];
    abort = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_ABORT_EXHAUSTED, 0)];
    ita_log::info($sformatf(
                  "first flood: %0d cells delivered, %0d buffer-full, %0d aborted", c1, full, abort
                  ));
    ita_log::info($sformatf(
                  "first flood: %0d ingress overflow, %0d admission drops",
                  env.last_dut[ita_counter_model::drop_idx(
                      ita_pkg::DROP_INGRESS_OVERFLOW, 0
                  )],
                  env.last_dut[ita_counter_model::drop_idx(
                      ita_pkg::DROP_ADMISSION, 0
                  )]
                  ));
    flood(c2);
    c2 = c2 - c1;
    // The cells each flood took depend on its random frame lengths: informative only; a lost
    // cell fails the leak check at the end of each flood's drain.
    ita_log::info($sformatf("second flood: %0d cells delivered (first %0d)", c2, c1));
    // Both corners over the two floods: a flood whose frames happen to fill the buffer exactly
    // with whole frames leaves only head drops, so one flood alone does not always reach an
    // abort in the middle of a frame.
    foreach (env.seq[p]) env.seq[p].fixed_len = 0;
    begin
      longint unsigned miss0;
      env.check_counters(1'b0, 1'b1);
      full  = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_BUFFER_FULL, 0)];
      abort = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_ABORT_EXHAUSTED, 0)];
      ita_log::info($sformatf("both floods: %0d buffer-full, %0d aborted", full, abort));
      if (abort == 0) ita_log::error("no frame hit exhaustion in its middle (corner not reached)");
      if (full == 0) ita_log::error("no frame found the buffer full at its start");
      // Every such drop was checked against the buffer's state (ita_obs_evt_probe).
      if (ita_queue_occ::n_exh_drops_checked < full + abort)
        ita_log::error($sformatf(
                       "check did not run: %0d of %0d exhaustion drops checked at their event",
                       ita_queue_occ::n_exh_drops_checked,
                       full + abort
                       ));
      // Unpaused traffic after recovery: no further drop.
      miss0 = env.sb.missing.size();
      foreach (env.ports[p]) env.send_random(p, 40);
      env.drain();
      if (env.sb.missing.size() != miss0) begin
        ita_log::error($sformatf("%0d frames lost after recovery", env.sb.missing.size() - miss0));
      end
      env.check_counters(1'b0, 1'b1);
    end
    // Every admission outcome was judged against the rule.
    require_adm_checks(1'b0, 1'b0);
  endtask
endclass
