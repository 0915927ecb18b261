// ita_test_line_rate_ecmp: the line-rate target with every frame routed through an ECMP group
// (Edge-switch; load-balancing chapter): back-to-back 60-byte IPv4/UDP stream frames (64 bytes
// on the wire) at 25G wire timing on all eight ports, total packets, each of its own flow (a
// random source address and UDP source port), to 10.1.0.0/16, whose ECMP next hop has eight
// enabled members, one per MAC port (member m on port m, the 64 buckets b to member b mod 8).
// Every frame against the model (the member from the chapter's hash), byte for byte, strict
// counters. Figures: line_rate_64b_ecmp_drops (drop counters summed, target 0) and
// ecmp_share_max_error_pct (the bytes each member port sent, from the block's counters, against
// one eighth of the total: the largest deviation in percent of one eighth, target at most 5).
class ita_test_line_rate_ecmp extends ita_test_ecmp;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new(env, 0, 1);
    name            = "line_rate_ecmp";
    this.total      = total;
    max_core_cycles = 8000000;
  endfunction

  virtual task body();
    longint unsigned drops;
    longint unsigned sum;
    real             worst;
    bit              ok;
    int unsigned     count;
    int unsigned     np;
    np      = env.np;
    members = env.cfg.ecmp_members;
    buckets = ita_lb_pkg::lb_ecmp_buckets(env.cfg);
    nh_base = env.cfg.ecmp_groups;
    wait_l3_ready();
    sw_init();
    env.install_stations(4, 0);
    env.line_rate_unicast(60);
    for (int unsigned p = 0; p <= np; p++) begin
      set_router_mac(p, 48'h02_52_00_00_00_10 + 48'(p));
    end
    configure(32'h1);
    env.regs.wr(A_HASH_SEED, 32'h5EED_0001);
    env.model.l3.hash_cfg.seed = 32'h5EED_0001;
    for (int unsigned m = 0; m < np; m++) begin
      logic [127:0] w;
      member_port[m] = 5'(m);
      w              = '0;
      w[1:0]         = 2'(ita_l3_model::NH_FORWARD);
      w[7:4]         = 4'(m);
      w[111:64]      = 48'h0a_00_00_00_00_00 | 48'(m);
      nh_write(nh_base + m, w);
    end
    for (int unsigned b = 0; b < buckets; b++) begin
      ecmp_tbl(ita_pkg::TBL_ECMP_BUCKET, G_FULL * buckets + b, 128'(b % np));
    end
    for (int unsigned m = 0; m < np; m++) member_write(G_FULL, m, 1'b1, m, nh_base + m);
    ecmp_nexthop(G_FULL);
    insert_route(1'b0, {32'h0, 8'd10, 8'(G_FULL), 16'h0}, 16, G_FULL, ok, count);
    for (int unsigned k = 0; k < total / np; k++) begin
      foreach (env.ports[p]) env.ports[p].send(stream_flow(p, 8'(G_FULL)));
    end
    env.drain(20000, 6000000);
    env.check_counters(1'b1, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    worst = port_share_error_pct(sum);
    figure("line_rate_64b_ecmp_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    figure("ecmp_share_max_error_pct", $sformatf("%0.2f", worst), "pct", "<=5", worst <= 5.0);
    ita_log::info($sformatf(
                  "line rate through ECMP: %0d packets, %0d bytes sent", env.sb.n_matched, sum));
  endtask
endclass
