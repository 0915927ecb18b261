// ita_test_line_rate: the line-rate target of Edge-switch: 60-byte stream frames (64 bytes on
// the wire) back to back at 25G wire timing (84 byte-times each) on all eight ports, uniform
// unicast to stations on the other ports, 20,000 packets in all. Every frame must be delivered
// in order, byte for byte, and every counter must equal the model's (strict: no drop of any
// reason). Figures: line_rate_64b_drops (drop counters summed), line_rate_64b_packets
// (delivered), and, informative, the parser's packets per cycle over the whole run.
class ita_test_line_rate extends ita_test_base;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new("line_rate", env);
    this.total      = total;
    max_core_cycles = 4000000;
  endfunction

  virtual task body();
    longint unsigned drops;
    longint unsigned t0;
    longint unsigned t1;
    env.install_stations(4, 0);
    env.line_rate_unicast(60);
    ita_probe::record_cycles = 1'b1;
    t0                       = env.ctl.core_cycle;
    foreach (env.ports[p]) env.send_random(p, total / env.np);
    env.drain(20000, 3000000);
    t1 = env.ctl.core_cycle;
    env.check_counters(1'b1, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    figure("line_rate_64b_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    figure("line_rate_64b_packets", $sformatf("%0d", env.sb.n_matched), "packets", $sformatf(
           "%0d", total), env.sb.n_matched == total);
    ita_log::info($sformatf(
                  "line rate: %0d packets in %0d core cycles; parser accepted %0d",
                  env.sb.n_matched,
                  t1 - t0,
                  ita_probe::n_bus_sops
                  ));
    ita_log::info(env.sb.latency_summary());
  endtask
endclass
