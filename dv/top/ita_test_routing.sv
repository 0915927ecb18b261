// ita_test_routing: routed IPv4 and IPv6 traffic on every MAC port mixed with bridged traffic,
// every frame and counter against the reference model (routing in ita_l3_model, rule 5 of the
// action resolver chapter). Set-up through the AXI4-Lite agent: a router MAC per port,
// L3_CTRL (both families, router-address traps, IPv4 options trap, the miss action), router
// addresses, next hops of every action (forward to MAC ports, to the ingress port, to the CPU
// port, to a disabled port; trap; drop) and IPv4 and IPv6 routes with a default route in one
// phase. Routed frames: the ingress port's router MAC with a destination inside a route, outside
// every route or equal to a router address, a TTL or hop limit of 0 and 1 in some (traps),
// IPv4 options in some; bridged frames from the usual sequence. Route updates under traffic:
// while frames run, routes of an address range the traffic does not use are inserted and
// deleted, and one route that the traffic uses moves between two forwarding next hops (its
// frames may take either port). A frame forwarded by a route leaves with its MAC rewrite and TTL
// or hop-limit decrement (next hops with no VLAN or MPLS operation), as the model's editor
// predicts; one forwarded through next hop 0 leaves unedited.
class ita_test_routing extends ita_test_l3_base;
  int unsigned        per_port;
  logic        [47:0] rmac       [$];
  int unsigned        n_nh;
  // Installed routes by family, for targeted destinations.
  bit          [63:0] r_prefix   [2] [$];
  int unsigned        r_len      [2] [$];
  // The route whose next hop moves under traffic, and its two next hops.
  bit                 hot_v6;
  bit          [63:0] hot_prefix;
  int unsigned        hot_len;
  int unsigned        hot_nh     [2];


  function new(ita_env env, int unsigned per_port);
    super.new("routing", env);
    this.per_port = per_port;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Configuration through the table access, kept in step with the model
  // ------------------------------------------------------------------------------------------

  // edits: further fields of the entry (VLAN and MPLS operations), or zero.
  task automatic nexthop_write(int unsigned i, int unsigned action, int unsigned port,
                               logic [47:0] dmac, logic [127:0] edits = '0);
    logic [127:0] w;
    w         = edits;
    w[1:0]    = 2'(action);
    w[7:4]    = 4'(port);
    w[111:64] = dmac;
    nh_write(i, w);
  endtask

  // An insert is applied to the model only when the block answers TBL_OK (the engine decides
  // what fits); frames that can meet the update in flight must not use the route.
  task automatic route_insert(bit v6, bit [63:0] prefix, int unsigned len, int unsigned nh,
                              bit track);
    bit          ok;
    bit          known;
    int unsigned count;
    prefix = ita_route_model::mask(v6, prefix, len);
    known  = env.model.l3.routes.exists(v6, prefix, len);
    insert_route(v6, prefix, len, nh, ok, count);
    if (!ok) return;
    if (track && !known) begin
      r_prefix[v6].push_back(prefix);
      r_len[v6].push_back(len);
    end
    if (count != env.model.l3.routes.size(v6))
      ita_log::error(
          $sformatf(
          "route insert: %0d routes reported, model %0d", count, env.model.l3.routes.size(v6)));
  endtask

  // The same through the C driver (ita_route_add over DPI-C), and a lookup by prefix.
  task automatic sw_route_add(bit v6, bit [63:0] prefix, int unsigned len, int unsigned nh);
    int rc;
    prefix = ita_route_model::mask(v6, prefix, len);
    ita_sw_port::call(env, ita_sw_port::SW_ROUTE_ADD, int'(v6), int'(len), int'(nh), 0,
                      longint'(prefix), rc);
    if (rc != 0 || ita_sw_out(1) != int'(ita_pkg::TBL_OK)) begin
      ita_log::error($sformatf("driver route add /%0d: rc %0d status %0d", len, rc, ita_sw_out(1)));
      return;
    end
    env.model.l3.routes.add(v6, prefix, len, nh);
    if (ita_sw_out(0) != int'(env.model.l3.routes.size(v6)))
      ita_log::error($sformatf(
                     "driver route add: %0d routes reported, model %0d",
                     ita_sw_out(
                         0
                     ),
                     env.model.l3.routes.size(
                         v6
                     )
                     ));
  endtask

  task automatic sw_route_check(bit v6, bit [63:0] prefix, int unsigned len);
    int rc;
    bit present;
    present = env.model.l3.routes.exists(v6, prefix, len);
    ita_sw_port::call(env, ita_sw_port::SW_ROUTE_LOOKUP, int'(v6), int'(len), 0, 0,
                      longint'(prefix), rc);
    if (present && (rc != 0 || ita_sw_out(
            1
        ) != int'(ita_pkg::TBL_OK) || ita_sw_out(
            0
        ) != int'(env.model.l3.routes.routes[v6][len][prefix])))
      ita_log::error($sformatf(
                     "driver route lookup /%0d: rc %0d status %0d next hop %0d",
                     len,
                     rc,
                     ita_sw_out(
                         1
                     ),
                     ita_sw_out(
                         0
                     )
                     ));
    if (!present && ita_sw_out(1) != int'(ita_pkg::TBL_ERR_MISS))
      ita_log::error($sformatf("driver lookup of an absent route: status %0d", ita_sw_out(1)));
  endtask

  // ------------------------------------------------------------------------------------------
  // Routed frames
  // ------------------------------------------------------------------------------------------

  // The address ranges of the routes updated under traffic: 198.18.0.0/15 and 3fff::/16.
  static function bit in_update_range(bit v6, logic [127:0] a);
    return v6 ? (a[127:112] == 16'h3fff) : (a[31:17] == 15'h6309);
  endfunction

  // A destination of a family: inside a tracked route (most), the router's address, or random;
  // never in the ranges updated under traffic.
  function automatic logic [127:0] pick_dst(bit v6);
    logic [127:0] a;
    do a = pick_dst_any(v6); while (in_update_range(v6, a));
    return a;
  endfunction

  function automatic logic [127:0] pick_dst_any(bit v6);
    int unsigned         r;
    logic        [127:0] a;
    r = $urandom_range(99);
    a = {$urandom(), $urandom(), $urandom(), $urandom()};
    if (r < 75 && r_prefix[v6].size() > 0) begin
      int unsigned        i;
      bit          [63:0] k;
      i = $urandom_range(r_prefix[v6].size() - 1);
      k = ita_route_gen::target_addr(v6, r_prefix[v6][i], r_len[v6][i]);
      if (v6) a[127:64] = k;
      else a = {96'h0, k[31:0]};
    end else if (r < 82) begin
      a = v6 ? env.model.l3.router_ipv6 : {96'h0, env.model.l3.router_ipv4};
    end else if (!v6) begin
      a = {96'h0, a[31:0]};
    end
    return a;
  endfunction

  // A frame of the port's sequence with an IPv4 or IPv6 header, turned into a routed frame:
  // the ingress port's router MAC, a chosen destination address and TTL (IPv4 checksum
  // rewritten). Frames the model finds malformed or of another stack are drawn again.
  virtual function ita_frame routed_frame(int unsigned p);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    bit                         v6;
    f = env.next_ip_frame(p, pr);
    if (f == null) return null;
    v6 = pr.presence[ita_pkg::PRES_IPV6];
    env.route_frame(f, pr, p, pick_dst(v6), byte'(($urandom_range(99) < 12) ? $urandom_range(1
                    ) : $urandom_range(255, 2)));
    return f;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Body
  // ------------------------------------------------------------------------------------------

  virtual task body();
    logic        [ 31:0] ctrl;
    logic        [127:0] rip6;
    logic        [ 31:0] rip4;
    int unsigned         np;
    np = env.np;
    wait_l3_ready();
    env.install_stations(3, 1);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = 2;
      env.seq[p].pct_runt     = 1;
      env.seq[p].pct_smac_bad = 1;
    end
    // Router MACs (the CPU port's too) and addresses.
    for (int unsigned p = 0; p <= np; p++) begin
      logic [47:0] m;
      m = 48'h02_52_00_00_00_00 | 48'(p + 1) | (48'($urandom_range(255)) << 16);
      rmac.push_back(m);
      set_router_mac(p, m);
    end
    rip4 = {8'd10, 8'($urandom()), 16'($urandom())};
    rip6 = {16'h2001, 16'h0db8, $urandom(), $urandom(), $urandom()};
    set_router_addresses(rip4, rip6);
    // Next hops: forwards to every MAC port and to the ingress port's kind of loop, then one
    // each of forward to the CPU port, forward to a disabled port (past the CPU port), trap,
    // drop.
    n_nh = (ita_pkg::NEXTHOP_W > 0 && env.cfg.next_hops < 16) ? env.cfg.next_hops : 16;
    for (int unsigned i = 0; i < n_nh; i++) begin
      int unsigned action;
      int unsigned port;
      action = ita_l3_model::NH_FORWARD;
      port   = i % np;
      if (i == n_nh - 4) port = np;
      if (i == n_nh - 3) port = np + 1 + $urandom_range(14 - np);
      if (i == n_nh - 2) action = ita_l3_model::NH_TRAP;
      if (i == n_nh - 1) action = ita_l3_model::NH_DROP;
      nexthop_write(i, action, port, {8'h0a, 8'(i), $urandom()});
    end
    // Routes: nested IPv4 and IPv6 routes to random next hops, within the capacity.
    begin
      ita_route_gen g;
      int unsigned  n4;
      int unsigned  n6;
      g  = new(ita_route_gen::MIX_EVERY_LEN, n_nh);
      n4 = (env.cfg.ipv4_prefixes < 24) ? env.cfg.ipv4_prefixes - 4 : 20;
      n6 = (env.cfg.ipv6_prefixes < 12) ? env.cfg.ipv6_prefixes - 3 : 10;
      for (int f = 0; f < 2; f++) begin
        for (int unsigned i = 0; i < (f ? n6 : n4); i++) begin
          ita_route_gen::route_t r;
          if (!g.next(f, r)) break;
          if (r.len == 0) continue;  // the default route comes in its own phase
          route_insert(f, r.prefix, r.len, r.nexthop, 1'b1);
        end
      end
    end
    // Phase 1: both families routed with every trap enabled, a route miss drops.
    ctrl = 32'h1F;
    configure(ctrl);
    traffic(per_port, 60);
    env.drain(20000, 2000000, 1'b0);
    // Phase 2: a route miss traps, no option or router-address traps, and a default route of
    // each family to a forwarding next hop.
    // The default routes and a few more go in through the C driver.
    configure(32'h23);
    begin
      int rc;
      ita_sw_port::call(env, ita_sw_port::SW_INIT, .rc(rc));
      if (rc != 0) ita_log::error($sformatf("driver init: rc %0d", rc));
    end
    sw_route_add(1'b0, '0, 0, 0);
    sw_route_add(1'b1, '0, 0, 1);
    for (int f = 0; f < 2; f++) begin
      bit          [63:0] k;
      int unsigned        l;
      k = ita_route_gen::random_unicast(f);
      l = f ? 48 : 24;
      if (!(f ? env.model.l3.routes.size(
              1
          ) + 1 < env.cfg.ipv6_prefixes : env.model.l3.routes.size(
              0
          ) + 1 < env.cfg.ipv4_prefixes))
        continue;
      sw_route_add(f, k, l, 2 + f);
      sw_route_check(f, ita_route_model::mask(f, k, l), l);
      sw_route_check(f, '0, 0);
      sw_route_check(f, ita_route_model::mask(f, ~k, l), l);
    end
    traffic(per_port, 60);
    env.drain(20000, 2000000, 1'b0);
    // Phase 3: route updates under traffic. Routes of 198.18.0.0/15 (IPv4) and 3fff::/16
    // (IPv6), which no tracked route covers, are inserted and deleted while frames run; one
    // tracked route moves between two forwarding next hops, and its frames may take either.
    configure(32'h1F);
    hot_v6     = 1'b0;
    hot_prefix = r_prefix[0][0];
    hot_len    = r_len[0][0];
    hot_nh[0]  = 0;
    hot_nh[1]  = 1;
    route_insert(hot_v6, hot_prefix, hot_len, hot_nh[0], 1'b0);
    env.model.l3.alt_route(hot_v6, hot_prefix, hot_len, hot_nh[0], hot_nh[1]);
    traffic(per_port, 70);
    for (int i = 0; i < 8; i++) begin
      bit          [63:0] k4;
      bit          [63:0] k6;
      int unsigned        l4;
      int unsigned        l6;
      k4 = {32'h0, 16'hC612 | 16'($urandom_range(1)), 16'($urandom())};
      k6 = {16'h3fff, 16'($urandom()), $urandom()};
      l4 = 24 + $urandom_range(8);
      l6 = 40 + $urandom_range(24);
      route_insert(1'b0, k4, l4, 2, 1'b0);
      route_insert(1'b1, k6, l6, 3, 1'b0);
      route_insert(hot_v6, hot_prefix, hot_len, hot_nh[(i+1)%2], 1'b0);
      route_delete(1'b0, ita_route_model::mask(1'b0, k4, l4), l4);
      if (i % 2 == 0) route_delete(1'b1, ita_route_model::mask(1'b1, k6, l6), l6);
    end
    env.drain(20000, 2000000, 1'b1);
    env.model.l3.alt_clear();
    env.check_counters(1'b0, 1'b1);
    begin
      int unsigned n_routed;
      int unsigned n_fwd;
      n_routed = 0;
      n_fwd    = 0;
      foreach (env.verdicts[i]) begin
        if (env.verdicts[i].routed) n_routed++;
        if (env.verdicts[i].l3_forward) n_fwd++;
      end
      ita_log::info($sformatf(
                    "%0d frames, %0d routed, %0d forwarded by a route; %s",
                    env.verdicts.size(),
                    n_routed,
                    n_fwd,
                    env.summary()
                    ));
      if (n_routed == 0 || n_fwd == 0) ita_log::error("no routed frame was forwarded");
    end
  endtask
endclass
