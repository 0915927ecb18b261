// ita_test_line_rate: the line-rate targets of Edge-switch at 25G wire timing (L + 24
// byte-times per frame of L stream bytes) on all eight ports, uniform unicast to stations on
// the other ports, 20,000 packets in all. line_rate: 60-byte stream frames (64 bytes on the
// wire) back to back; line_rate_mixed: random lengths from 60 to 200 bytes, so that packets
// start at every lane of the core bus and share words with the previous packet's tail. Every
// frame must be delivered in order, byte for byte, and every counter must equal the model's
// (strict: no drop of any reason). Figures: line_rate_64b_drops (drop counters summed) and
// line_rate_64b_packets (delivered), or line_rate_mixed_small_drops; informative, the
// parser's packets per cycle over the whole run.
class ita_test_line_rate extends ita_test_base;
  localparam int unsigned MIXED_MIN = 60;
  localparam int unsigned MIXED_MAX = 200;
  int unsigned total;
  bit          mixed;

  function new(ita_env env, string name, int unsigned total, bit mixed);
    super.new(name, env);
    this.total      = total;
    this.mixed      = mixed;
    max_core_cycles = mixed ? 6000000 : 4000000;
  endfunction

  virtual task body();
    longint unsigned drops;
    longint unsigned t0;
    longint unsigned t1;
    env.install_stations(4, 0);
    env.line_rate_unicast(60);
    ita_probe::record_cycles = 1'b1;
    t0                       = env.ctl.core_cycle;
    if (mixed) begin
      // One frame at a time per port, each with its own random length.
      for (int unsigned k = 0; k < total / env.np; k++) begin
        foreach (env.ports[p]) begin
          env.seq[p].fixed_len = $urandom_range(MIXED_MAX, MIXED_MIN);
          env.send_random(p, 1);
        end
      end
    end else begin
      foreach (env.ports[p]) env.send_random(p, total / env.np);
    end
    env.drain(20000, mixed ? 5000000 : 3000000);
    t1 = env.ctl.core_cycle;
    env.check_counters(1'b1, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    if (mixed) begin
      figure("line_rate_mixed_small_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    end else begin
      figure("line_rate_64b_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    end
    figure(mixed ? "line_rate_mixed_packets" : "line_rate_64b_packets", $sformatf(
           "%0d", env.sb.n_matched), "packets", $sformatf("%0d", total), env.sb.n_matched == total);
    ita_log::info($sformatf(
                  "line rate: %0d packets in %0d core cycles; parser accepted %0d",
                  env.sb.n_matched,
                  t1 - t0,
                  ita_probe::n_bus_sops
                  ));
    ita_log::info(env.sb.latency_summary());
  endtask
endclass
