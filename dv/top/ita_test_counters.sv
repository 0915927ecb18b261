// ita_test_counters: after random runs, every counter (each port's received, transmitted and
// dropped frames and bytes, each queue's enqueued, dequeued and dropped, each drop reason's
// frames and bytes) must equal the model's count. Phases, each drained before the
// configuration changes: random traffic with every kind of destination and fault under the
// trap miss policy; the drop miss policy; one port disabled (its ingress frames and the frames
// sent to it are dropped); CPU injections with an absent port or queue. Checked through the
// snapshot (atomic) and the live counters; a snapshot with clear leaves the live counters at
// zero.
class ita_test_counters extends ita_test_base;
  int unsigned per_phase;

  function new(ita_env env, int unsigned per_phase);
    super.new("counters", env);
    this.per_phase = per_phase;
  endfunction

  task automatic traffic(int unsigned n);
    foreach (env.ports[p]) env.send_random(p, n);
    env.drain(20000, 2000000, 1'b0);
  endtask

  virtual task body();
    logic [63:0] v;
    env.install_stations(3, 1);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = 4;
      env.seq[p].pct_runt     = 3;
      env.seq[p].pct_oversize = 2;
      env.seq[p].pct_smac_bad = 2;
      env.seq[p].w_known      = 70;
      env.seq[p].w_unknown    = 10;
      env.seq[p].w_cpu        = 10;
      env.seq[p].w_same       = 10;
    end
    traffic(per_phase);
    env.set_miss_policy(ita_pkg::MISS_DROP);
    traffic(per_phase);
    env.set_port(1, 1'b0, 1'b0);
    traffic(per_phase);
    env.set_port(1, 1'b1, 1'b0);
    env.set_miss_policy(ita_pkg::MISS_TRAP);
    // Injections: valid bypass, absent port, absent queue (where queues_per_port < 8), and
    // through the pipeline.
    for (int unsigned i = 0; i < 24; i++) begin
      ita_frame                 f;
      ita_pkg::ita_inject_hdr_t h;
      f = env.seq[0].next();
      while (f.len() < ita_pkg::FRAME_MIN_BYTES || f.len() > ita_pkg::FRAME_MAX_BYTES || f.err)
      f = env.seq[0].next();
      h          = '0;
      h.bypass   = (i % 4 != 3);
      h.src_port = ita_pkg::ita_port_t'(i % env.np);
      h.dst_port = ita_pkg::ita_port_t'((i % 4 == 1) ? env.np + 1 + i % 3 : i % env.np);
      h.queue_id = ita_pkg::ita_queue_t'((i % 4 == 2 && env.qpp < 8) ? env.qpp : i % env.qpp);
      env.cpu.inject(f, h);
    end
    env.drain();
    env.check_counters(1'b1, 1'b1);
    env.check_counters(1'b1, 1'b0);
    // Snapshot with clear: the live counters start again from zero.
    env.regs.snapshot(1'b1);
    for (int unsigned p = 0; p < env.np; p++) begin
      env.regs.counter(1'b0, ita_counter_model::port_idx(p, 0), v);
      if (v != 0) ita_log::error($sformatf("port %0d rx counter %0d after clear", p, v));
    end
    env.regs.counter(1'b1, ita_counter_model::port_idx(0, 0), v);
    if (v != env.last_dut[ita_counter_model::port_idx(0, 0)]) begin
      ita_log::error(
          $sformatf(
          "snapshot rx[0] %0d, expected %0d", v, env.last_dut[ita_counter_model::port_idx(0, 0)]));
    end
    foreach (env.verdicts[i]) begin
      if (!env.verdicts[i].deliver) begin
        env.cov.cg_fate.sample(env.verdicts[i].drop_reason, 0, 0);
      end
    end
  endtask
endclass
