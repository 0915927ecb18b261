// ita_test_line_rate_lag: the share of an eight-port link-aggregation group (Edge-switch;
// load-balancing chapter, "Link aggregation"): back-to-back 60-byte IPv4/UDP stream frames at
// 25G wire timing on all eight ports, total packets, each of its own flow (a random source
// address and UDP source port), routed to 10.1.0.0/16, whose next hop forwards to port 0: a
// member port of group 0, whose eight members are the eight MAC ports (member m on port m,
// the 32 buckets b to member b mod 8). Every frame against the model (the member from the
// chapter's hash), strict counters. Figure lag_share_max_error_pct: the bytes each member port
// sent, from the block's counters, against one eighth of the total, the largest deviation in
// percent of one eighth (target at most 5).
class ita_test_line_rate_lag extends ita_test_lag;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new(env, 0, 1);
    name            = "line_rate_lag";
    this.total      = total;
    max_core_cycles = 8000000;
  endfunction

  virtual task body();
    longint unsigned         sum;
    real                     worst;
    bit                      ok;
    int unsigned             count;
    logic            [127:0] w;
    np      = env.np;
    members = env.cfg.lag_members;
    buckets = ita_lb_pkg::lb_lag_buckets(env.cfg);
    wait_l3_ready();
    sw_init();
    env.install_stations(4, 0);
    env.line_rate_unicast(60);
    for (int unsigned p = 0; p <= np; p++) set_router_mac(p, 48'h02_52_00_00_00_10 + 48'(p));
    configure(32'h1);
    env.regs.wr(A_HASH_SEED, 32'h5EED_0002);
    env.model.l3.hash_cfg.seed = 32'h5EED_0002;
    w                          = '0;
    w[1:0]                     = 2'(ita_l3_model::NH_FORWARD);
    w[7:4]                     = 4'(0);
    w[111:64]                  = 48'h0a_00_00_00_00_01;
    nh_write(NH_LAG, w);
    insert_route(1'b0, {32'h0, 8'd10, 8'(NH_LAG), 16'h0}, 16, NH_LAG, ok, count);
    for (int unsigned b = 0; b < buckets; b++) lag_tbl(ita_pkg::TBL_LAG_BUCKET, b, 128'(b % np));
    for (int unsigned m = 0; m < np; m++) member_write(0, m, 1'b1, m);
    for (int unsigned k = 0; k < total / np; k++) begin
      foreach (env.ports[p]) env.ports[p].send(stream_flow(p, 8'(NH_LAG)));
    end
    env.drain(20000, 6000000);
    env.check_counters(1'b1, 1'b1);
    worst = port_share_error_pct(sum);
    figure("lag_share_max_error_pct", $sformatf("%0.2f", worst), "pct", "<=5", worst <= 5.0);
    ita_log::info(
        $sformatf(
        "line rate through a LAG group: %0d packets, %0d bytes sent", env.sb.n_matched, sum));
  endtask
endclass
