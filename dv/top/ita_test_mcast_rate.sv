// ita_test_mcast_rate: the line-rate multicast target of Edge-switch: 256-byte frames from
// port 0 at exact 25G wire pacing (L + 24 byte-times per frame, no idle cycles) to a group of
// eight list nodes, one on every MAC port (port 0 named explicitly, no pruning), every egress
// MAC ready; total frames in all. Every copy must be delivered in order, byte for byte, and
// every counter must equal the model's (strict: no drop of any reason). Figures:
// multicast_1to8_256b_ingress_drops (drop counters summed, target 0) and
// multicast_1to8_256b_copies_per_packet (copies delivered per frame sent, target 8);
// informative, the replicator's copy count per packet as its probe saw it.
class ita_test_mcast_rate extends ita_test_base;
  localparam int unsigned LEN = 256;
  localparam int unsigned GROUP = 5;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_7F_00_05;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new("mcast_rate", env);
    this.total      = total;
    max_core_cycles = 4000000;
  endfunction

  virtual task body();
    ita_mcast_cfg    mcfg;
    longint unsigned drops;
    longint unsigned t0;
    longint unsigned t1;
    longint unsigned copies;
    real             per_packet;
    mcfg = new(env);
    mcfg.wait_ready();
    mcfg.group_every_port(GROUP, GROUP_MAC, 8);
    env.line_rate_unicast(LEN);
    t0 = env.ctl.core_cycle;
    mcfg.send_to_group(0, GROUP_MAC, total);
    env.drain(20000, 3000000);
    t1 = env.ctl.core_cycle;
    env.check_counters(1'b1, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    copies = 0;
    foreach (env.ports[p]) copies += env.ports[p].tx_mon.frames;
    per_packet = real'(copies) / real'(total);
    figure("multicast_1to8_256b_ingress_drops", $sformatf("%0d", drops), "packets", "0",
           drops == 0);
    figure("multicast_1to8_256b_copies_per_packet", $sformatf("%0.3f", per_packet), "copies", "8",
           copies == 8 * total && env.sb.n_matched == 8 * total);
    ita_log::info($sformatf(
                  "multicast rate: %0d frames, %0d copies in %0d core cycles; %0d copy counts seen",
                  total,
                  copies,
                  t1 - t0,
                  env.rep.n_counted
                  ));
    if (env.rep.n_counted != total) begin
      ita_log::error(
          $sformatf(
          "%0d copy counts seen at the replicator for %0d frames", env.rep.n_counted, total));
    end
    ita_log::info(env.sb.latency_summary());
  endtask
endclass
