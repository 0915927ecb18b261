// ita_test_counter_read: every counter of a snapshot read by the software driver through the
// fast path (register reference, "Table access, fast path" and "Snapshot window";
// ita_counter_read_fast with several reads in flight), against the counts that the
// environment's end-of-run check has just compared with the reference model and the egress
// monitors, and the figure counter_read_ctrl_cycles_per_counter: control cycles from the
// first read to the last answer, per 64-bit counter read (target at most 12). Random unicast traffic on every
// port first, drained, so that every counter is settled; the snapshot is taken by the driver.
// The live counters are read the same way (FAST_RDATA rows) and must equal the snapshot's.
class ita_test_counter_read extends ita_test_base;
  localparam real TARGET_CYCLES = 12.0;
  int unsigned frames_per_port;

  function new(ita_env env, int unsigned frames_per_port);
    super.new("counter_read", env);
    this.frames_per_port = frames_per_port;
  endfunction

  // One driver call of ita_counter_read_fast for counters first .. first + n - 1.
  task automatic read_fast(input bit snapshot, input int unsigned first, input int unsigned n,
                           ref logic [63:0] got[int unsigned]);
    int rc;
    for (int unsigned k = 0; k < n; k += 256) begin
      int unsigned m;
      m = (n - k < 256) ? n - k : 256;
      ita_sw_port::call(env, ita_sw_port::SW_COUNTER_FAST, int'(snapshot), int'(first + k), int'(m),
                        0, 0, rc);
      if (rc != ita_sw_port::ITA_OK)
        ita_log::error($sformatf(
                       "ita_counter_read_fast(0x%03x, %0d): %s", first + k, m, ita_sw_rc_name(rc)));
      for (int unsigned i = 0; i < m; i++) got[first+k+i] = 64'(ita_sw_value(int'(i)));
    end
  endtask

  virtual task body();
    logic        [63:0] snap  [int unsigned];
    logic        [63:0] live  [int unsigned];
    int unsigned        n_cnt;
    int unsigned        nq;
    int unsigned        n_bad;
    int                 rc;
    longint             c0;
    longint             c1;
    real                per;
    env.install_stations(2, 0);
    foreach (env.ports[p]) env.send_random(p, frames_per_port);
    env.drain();
    // The model's counts, compared with a snapshot read by the environment itself.
    env.check_counters(1'b1, 1'b1);
    ita_sw_port::call(env, ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_init: %s", ita_sw_rc_name(rc)));
    ita_sw_port::call(env, ita_sw_port::SW_SNAPSHOT, 0, 200, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK)
      ita_log::error($sformatf("ita_counter_snapshot: %s", ita_sw_rc_name(rc)));
    nq = (env.np + 1) * env.qpp;
    // Every counter of the snapshot: ports, queues, drop reasons.
    c0 = longint'(env.axil.vif.cyc);
    read_fast(1'b1, ita_counter_model::port_idx(0, 0), 8 * env.np + 6, snap);
    read_fast(1'b1, ita_counter_model::queue_idx(0, 0), 8 * nq - 2, snap);
    read_fast(1'b1, ita_counter_model::drop_idx(0, 0), 2 * ita_pkg::NUM_DROP_REASONS, snap);
    c1    = longint'(env.axil.vif.cyc);
    n_cnt = 6 * (env.np + 1) + 6 * nq + 2 * ita_pkg::NUM_DROP_REASONS;
    per   = real'(c1 - c0) / real'(n_cnt);
    ita_log::info($sformatf(
                  "%0d counters of the snapshot read in %0d control cycles", n_cnt, c1 - c0));
    // Against the counts that check_counters has just checked (every counter against the
    // model, transmitted frames and bytes against the egress monitors), and the live rows
    // against the snapshot (the switch is idle).
    read_fast(1'b0, ita_counter_model::port_idx(0, 0), 8 * env.np + 6, live);
    read_fast(1'b0, ita_counter_model::queue_idx(0, 0), 8 * nq - 2, live);
    read_fast(1'b0, ita_counter_model::drop_idx(0, 0), 2 * ita_pkg::NUM_DROP_REASONS, live);
    n_bad = 0;
    foreach (env.last_idx[i]) begin
      int unsigned ix;
      ix = env.last_idx[i];
      if (!snap.exists(ix) || snap[ix] !== env.last_dut[ix]) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error($sformatf(
                         "counter 0x%03x: driver read %0d, checked value %0d",
                         ix,
                         snap.exists(
                             ix
                         ) ? snap[ix] : 64'hx,
                         env.last_dut[ix]
                         ));
      end
      if (!live.exists(ix) || live[ix] !== snap[ix]) begin
        n_bad++;
        if (n_bad <= 10)
          ita_log::error($sformatf(
                         "live counter 0x%03x: %0d, snapshot %0d",
                         ix,
                         live.exists(
                             ix
                         ) ? live[ix] : 64'hx,
                         snap[ix]
                         ));
      end
    end
    if (env.last_idx.size() != n_cnt)
      ita_log::error($sformatf(
                     "the environment read %0d counters, the driver %0d", env.last_idx.size(), n_cnt
                     ));
    figure("counter_read_ctrl_cycles_per_counter", $sformatf("%.2f", per), "cycles", $sformatf(
           "<=%.0f", TARGET_CYCLES), per <= TARGET_CYCLES);
  endtask
endclass
