// ita_test_line_rate_edited: the line-rate target with the packet editor at work (Edge-switch):
// back-to-back 60-byte IPv4/UDP stream frames (64 bytes on the wire) at 25G wire timing on all
// eight ports, 20,000 packets, every one routed: the ingress port's router MAC, a destination in
// 10.0.d.0/24 whose route gives next hop d + 1, forwarding to port d (uniform over the other
// ports) with no VLAN or MPLS operation (ita_env::route_to_ports), so that each frame gets a MAC
// rewrite, a TTL decrement and an incremental checksum update and keeps its length. Every frame
// against the model, byte for byte, strict counters. Figures: line_rate_64b_edited_drops (drop
// counters summed, target 0) and line_rate_64b_edited_packets (delivered).
class ita_test_line_rate_edited extends ita_test_base;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new("line_rate_edited", env);
    this.total      = total;
    max_core_cycles = 4000000;
  endfunction

  // The port's next frame, routed to port d (another port), its TTL kept.
  function automatic ita_frame routed(int unsigned p, int unsigned d);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    f  = env.seq[p].next();
    pr = ita_parse_model::parse(f.data, p, '0);
    env.route_frame(f, pr, p, {96'h0, 8'd10, 8'd0, 8'(d), pr.dst_ip[7:0]}, pr.ip_ttl);
    return f;
  endfunction

  virtual task body();
    longint unsigned drops;
    longint unsigned t0;
    longint unsigned t1;
    int unsigned     n_fwd;
    env.route_to_ports();
    env.install_stations(4, 0);
    env.line_rate_unicast(60);
    t0 = env.ctl.core_cycle;
    for (int unsigned k = 0; k < total / env.np; k++) begin
      foreach (env.ports[p]) env.ports[p].send(routed(p, (p + 1 + k % (env.np - 1)) % env.np));
    end
    env.drain(20000, 3000000);
    t1 = env.ctl.core_cycle;
    env.check_counters(1'b1, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    n_fwd = 0;
    foreach (env.verdicts[i]) if (env.verdicts[i].l3_forward && env.verdicts[i].matched) n_fwd++;
    figure("line_rate_64b_edited_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    figure("line_rate_64b_edited_packets", $sformatf("%0d", n_fwd), "packets", $sformatf(
           "%0d", total), n_fwd == total);
    ita_log::info(
        $sformatf(
        "line rate (routed, edited): %0d packets in %0d core cycles", env.sb.n_matched, t1 - t0));
  endtask
endclass
