// ita_test_rx_error: tuser errors on the last beat of multi-cell frames, after their cells
// were allocated. Frames of 129 to 1522 bytes, a third of them with the error on the last
// beat and some with tuser on an earlier beat only (which must be ignored), to stations on
// other ports. Errored frames are dropped with DROP_RX_ERROR (strict counters). The buffer
// must get every cell back: the number of cells the block accepts while every egress port is
// paused is measured before and after the errored traffic and must not shrink.
class ita_test_rx_error extends ita_test_base;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("rx_error", env);
    this.per_port = per_port;
  endfunction

  // Pauses every egress port, floods, releases and returns the cells of the frames that were
  // delivered (those the buffer held).
  task automatic capacity(output longint unsigned cells);
    longint unsigned m0;
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b1;
    cycles(200);
    m0 = env.sb.n_matched;
    foreach (env.seq[p]) begin
      env.seq[p].pct_err     = 0;
      env.seq[p].pct_err_mid = 0;
      env.seq[p].fixed_len   = 1024;
    end
    foreach (env.ports[p]) env.send_random(p, env.cfg.buffer_bytes / 1024 / env.np + 4);
    while (env.drivers_pending() > 0) cycles(100);
    cycles(2000);
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b0;
    env.drain(20000, 2000000, 1'b1);
    cells = (env.sb.n_matched - m0) * 16;
  endtask

  virtual task body();
    longint unsigned cap_before;
    longint unsigned cap_after;
    bit              small_buf;
    small_buf = env.cfg.buffer_bytes <= 65536;
    env.install_stations(2, 0);
    foreach (env.seq[p]) begin
      env.seq[p].w_known   = 100;
      env.seq[p].w_unknown = 0;
      env.seq[p].w_cpu     = 0;
      env.seq[p].w_same    = 0;
    end
    if (small_buf) capacity(cap_before);
    foreach (env.seq[p]) begin
      env.seq[p].fixed_len     = 0;
      env.seq[p].pct_err       = 35;
      env.seq[p].pct_err_mid   = 10;
      env.seq[p].pct_malformed = 0;
    end
    for (int unsigned i = 0; i < per_port; i++) begin
      foreach (env.ports[p]) begin
        ita_frame f;
        f = env.seq[p].next();
        while (f.len() <= 128 || f.len() > ita_pkg::FRAME_MAX_BYTES) f = env.seq[p].next();
        env.ports[p].send(f);
      end
    end
    env.drain(20000, 2000000, 1'b1);
    if (small_buf) begin
      capacity(cap_after);
      ita_log::info(
          $sformatf(
          "buffer capacity while paused: %0d cells before, %0d after", cap_before, cap_after));
      if (cap_before == 0) ita_log::error("capacity measurement delivered nothing");
      if (cap_after < cap_before) ita_log::error("cells were lost to the errored frames");
      env.check_counters(1'b0, 1'b1);
    end else begin
      env.check_counters(1'b1, 1'b1);
    end
    if (env.drop_count(ita_pkg::DROP_RX_ERROR) == 0) ita_log::error("no errored frame was sent");
  endtask
endclass
