// ita_test_lag: link aggregation (load-balancing chapter, "Link aggregation"), every frame and
// counter against the reference model, which chooses members from the chapter's hash and
// rules. Set-up through the software driver (ita_hash_config, ita_lag_member_write,
// ita_lag_bucket_write, ita_lag_member_disable; each table entry read back through the table
// access) and the AXI4-Lite agent: a random hash seed; group 0 of the lower half of
// the MAC ports (every member entry in use, two shares per port at Lab-min), group 1 of the
// next quarter (half its entries enabled, random buckets that fail over from the disabled
// entries); the other ports stand alone; stations on every port, unknown destinations flooded;
// routes to a next hop on a member port of group 0 and to one on a lone port. Phases:
// 1. flows (routed and bridged frames sent several times each, so that the scoreboard sees
//    every flow in order on its member), with the ports' random frames: forwards to members,
//    same-group drops, floods with one copy per group and none back to the ingress group;
// 2. learning on a group: a station learned on one member is not moved by its frames on
//    another member of the group (learn counters and the MAC table against the model), a
//    station of a lone port that reappears on a member moves; frames to both leave on the
//    group's chosen members;
// 3. failover under traffic: one member of group 0 disabled by LAG_MEMBER_DISABLE while the
//    flows run (a frame of that member's buckets may take the old or the new member), then
//    the flows again: figure lag_failover_surviving_flows_moved (flows of group 0 that left on
//    another port than the disabled member's in phase 1 and on another port in phase 3;
//    target 0);
// 4. every member of group 1 disabled: its frames drop with DROP_GROUP_EMPTY and floods skip it.
// After phases 1 and 3 and in phase 4, traced injections (bridged and routed to group 0, routed
// to a lone port, bridged into the ingress port's own group, bridged to group 1): the trace
// record's flow hash and LAG group and chosen member (or none) against the model's (figure
// trace_lb_mismatches, target 0).
class ita_test_lag extends ita_test_l3_base;
  localparam logic [15:0] A_HASH_SEED = 16'h1000;
  localparam logic [15:0] A_LAG_DISABLE = 16'h1010;
  localparam int unsigned NH_LAG = 1;  // next hop to a member port of group 0
  localparam int unsigned NH_LONE = 2;  // next hop to a lone port

  int unsigned flows;
  int unsigned repeats;
  int unsigned batch;
  int unsigned np;
  int unsigned members;
  int unsigned buckets;
  int unsigned g0_ports;  // group 0: ports 0 .. g0_ports - 1
  int unsigned g1_ports;  // group 1: the next g1_ports ports
  ita_frame    pool                                          [$];
  int unsigned pool_port                                     [$];

  function new(ita_env env, int unsigned flows, int unsigned repeats);
    super.new("lag", env);
    this.flows   = flows;
    this.repeats = repeats;
    this.batch   = env.cfg.buffer_bytes / 2048;
  endfunction

  // A table write, taken into the model when the block answers TBL_OK, and read back.
  // A table write through the driver (ita_lag_member_write, ita_lag_bucket_write), taken into
  // the model when the block answers TBL_OK, then read back through the table access.
  task automatic lag_tbl(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] w);
    bit           ok;
    logic [127:0] mask;
    mask = (t == ita_pkg::TBL_LAG_BUCKET) ? 128'(members - 1) : 128'h1F;
    if (t == ita_pkg::TBL_LAG_BUCKET) begin
      sw_tbl_write(ita_sw_port::SW_LAG_BUCKET, int'(index), int'(w[2:0]), 0, 0, t, index, w, mask,
                   ok);
    end else begin
      sw_tbl_write(ita_sw_port::SW_LAG_MEMBER, int'(index), int'(w[3:0]), int'(w[4]), 0, t, index,
                   w, mask, ok);
    end
    if (!ok) return;
    if (t == ita_pkg::TBL_LAG_BUCKET) env.model.lag.bucket[index] = int'(w & mask);
    else env.model.lag.member[index] = 5'(w);
  endtask

  task automatic member_write(int unsigned g, int unsigned m, bit en, int unsigned port);
    lag_tbl(ita_pkg::TBL_LAG_GROUP, g * members + m, 128'({en, 4'(port)}));
  endtask

  // LAG_MEMBER_DISABLE[g], read back; the model takes the new value (a caller that writes it
  // under traffic sets the old one as the alternative first).
  task automatic set_disable(int unsigned g, logic [7:0] bits);
    logic [31:0] v;
    int          rc;
    env.model.lag.disable_bits[g] = bits & 8'((1 << members) - 1);
    ita_sw_port::call(env, ita_sw_port::SW_LAG_DISABLE, int'(g), int'(bits), 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_lag_member_disable: rc %0d", rc));
    env.regs.rd(A_LAG_DISABLE + 16'(4 * g), v);
    if (v != 32'(env.model.lag.disable_bits[g]))
      ita_log::error($sformatf("LAG_MEMBER_DISABLE[%0d] reads %0h after %0h", g, v, bits));
  endtask

  // A routed frame of port p to 10.n.0.0/16, the route of next hop n.
  function automatic ita_frame to_nexthop(int unsigned p, int unsigned n);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    f = env.next_ip_frame(p, pr);
    if (f == null) return null;
    env.route_frame(f, pr, p, {96'h0, 8'd10, 8'(n), 16'($urandom())}, 8'($urandom_range(255, 2)));
    return f;
  endfunction

  virtual function ita_frame routed_frame(int unsigned p);
    return to_nexthop(p, ($urandom_range(3) == 0) ? NH_LONE : NH_LAG);
  endfunction

  // A frame of port p with the given addresses, untagged in VLAN 1 and well formed.
  function automatic ita_frame l2_frame(int unsigned p, logic [47:0] dmac, logic [47:0] smac);
    ita_frame    f;
    int unsigned w_known;
    int unsigned w_unknown;
    int unsigned w_cpu;
    int unsigned w_same;
    w_known              = env.seq[p].w_known;
    w_unknown            = env.seq[p].w_unknown;
    w_cpu                = env.seq[p].w_cpu;
    w_same               = env.seq[p].w_same;
    // An unknown destination: the port's default VLAN, no tag of a station's VLAN.
    env.seq[p].w_known   = 0;
    env.seq[p].w_unknown = 1;
    env.seq[p].w_cpu     = 0;
    env.seq[p].w_same    = 0;
    env.seq[p].l2_only   = 1'b1;
    f                    = env.seq[p].next();
    env.seq[p].l2_only   = 1'b0;
    env.seq[p].w_known   = w_known;
    env.seq[p].w_unknown = w_unknown;
    env.seq[p].w_cpu     = w_cpu;
    env.seq[p].w_same    = w_same;
    f.err                = 1'b0;
    f.err_mid            = 1'b0;
    for (int i = 0; i < 6; i++) begin
      f.data[i]   = dmac[8*(5-i)+:8];
      f.data[6+i] = smac[8*(5-i)+:8];
    end
    return f;
  endfunction

  task automatic send_flows(bit wait_batches = 1'b1);
    send_pool(pool, pool_port, repeats, batch, 3, wait_batches);
  endtask

  // The flow of a verdict: ingress port and 5-tuple.
  static function string flow_key(ita_expect e);
    return $sformatf(
        "%0d %h %h %h %h %h",
        e.logical_port,
        e.pr.src_ip,
        e.pr.dst_ip,
        e.pr.ip_proto,
        e.pr.l4_src_port,
        e.pr.l4_dst_port
    );
  endfunction

  // The port every routed flow to group 0 left on, from the verdicts from index first on.
  function automatic void flow_ports(int unsigned first, ref int unsigned ports[string]);
    for (int unsigned i = first; i < env.verdicts.size(); i++) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.l3_forward && e.nexthop == NH_LAG && e.matched) ports[flow_key(e)] = e.out_port;
    end
  endfunction

  task automatic learning_phase();
    logic        [47:0] sta_group;
    logic        [47:0] sta_move;
    int unsigned        lone;
    lone      = g0_ports + g1_ports;
    sta_group = 48'h02_BB_00_00_00_01;
    sta_move  = 48'h02_BB_00_00_00_02;
    for (int unsigned p = 0; p < np; p++) env.set_port(p, 1'b1, 1'b1);
    // Learned on member 0 of group 0, then seen on member 1: no move.
    env.ports[0].send(l2_frame(0, 48'h06_00_00_00_00_01, sta_group));
    env.drain(20000, 2000000, 1'b0);
    env.ports[1].send(l2_frame(1, 48'h06_00_00_00_00_02, sta_group));
    // Learned on a lone port, then seen on a member of group 1: a move.
    env.ports[lone].send(l2_frame(lone, 48'h06_00_00_00_00_03, sta_move));
    env.drain(20000, 2000000, 1'b0);
    env.ports[g0_ports].send(l2_frame(g0_ports, 48'h06_00_00_00_00_04, sta_move));
    env.drain(20000, 2000000, 1'b0);
    // Frames to both stations from every port, over the groups' members.
    for (int unsigned k = 0; k < 8; k++) begin
      for (int unsigned p = 0; p < np; p++) begin
        ita_frame f;
        f = l2_frame(p, (k % 2 == 0) ? sta_group : sta_move, 48'h02_DD_00_00_00_00 | 48'(p));
        env.ports[p].send(f);
      end
      env.drain(20000, 2000000, 1'b0);
    end
    env.check_learning("learning on a group");
    env.check_mac_table("learning on a group");
    if (env.model.n_learn_new == 0 || env.model.n_learn_moves == 0)
      ita_log::error("learning phase: no new station or no station move learned");
    for (int unsigned p = 0; p < np; p++) env.set_port(p, 1'b1, 1'b0);
  endtask

  // Traced injections (as frames of MAC ports): bridged and routed to members of group 0, routed
  // to the lone port, bridged back into the ingress port's group, bridged to group 1 (empty:
  // want_empty): the record's flow hash, LAG group and chosen member (or none) against the
  // model's (trace_lb).
  localparam int unsigned TR_BRIDGED_G0 = 0;  // bridged to a station of group 0's port 0
  localparam int unsigned TR_ROUTED_G0 = 1;  // routed to NH_LAG (port 0, group 0)
  localparam int unsigned TR_ROUTED_LONE = 2;  // routed to NH_LONE
  localparam int unsigned TR_OWN_GROUP = 3;  // bridged from port 0 to port 1's station (group 0)
  localparam int unsigned TR_BRIDGED_G1 = 4;  // bridged to a station of group 1's first port

  // A routed frame of port p to next hop n that is IPv4 (the routes are IPv4 only), or null.
  function automatic ita_frame ipv4_to_nexthop(int unsigned p, int unsigned n);
    for (int attempt = 0; attempt < 100; attempt++) begin
      ita_frame                   f;
      ita_pkg::ita_parse_result_t pr;
      f = to_nexthop(p, n);
      if (f == null) continue;
      pr = ita_parse_model::parse(f.data, p, '0);
      if (pr.presence[ita_pkg::PRES_IPV4]) return f;
    end
    return null;
  endfunction

  // A traced frame (trace_lb) of kind `what` (TR_*), from the lone port above the groups or
  // from port 0.
  virtual function ita_frame lb_trace_frame(int unsigned what, output int unsigned src);
    int unsigned lone;
    lone = g0_ports + g1_ports;
    src  = (what == TR_ROUTED_LONE || what == TR_OWN_GROUP) ? 0 : lone;
    case (what)
      TR_BRIDGED_G0:  return l2_frame(src, env.station_on(0).mac, 48'h02_CC_00_00_00_01);
      TR_ROUTED_G0:   return ipv4_to_nexthop(src, NH_LAG);
      TR_ROUTED_LONE: return ipv4_to_nexthop(src, NH_LONE);
      TR_OWN_GROUP:   return l2_frame(src, env.station_on(1).mac, 48'h02_CC_00_00_00_02);
      default:        return l2_frame(src, env.station_on(g0_ports).mac, 48'h02_CC_00_00_00_03);
    endcase
  endfunction

  task automatic trace_groups(string phase, bit want_empty);
    if (!want_empty) begin
      trace_lb($sformatf("%s: bridged to group 0", phase), TR_BRIDGED_G0, 1'b0, 1'b1, 1'b1);
      trace_lb($sformatf("%s: routed to group 0", phase), TR_ROUTED_G0, 1'b0, 1'b1, 1'b1);
      trace_lb($sformatf("%s: routed to a lone port", phase), TR_ROUTED_LONE, 1'b0, 1'b0, 1'b0);
      trace_lb($sformatf("%s: bridged into its own group", phase), TR_OWN_GROUP, 1'b0, 1'b0, 1'b0);
    end
    trace_lb($sformatf("%s: bridged to group 1", phase), TR_BRIDGED_G1, 1'b0, 1'b1, !want_empty);
  endtask

  virtual task body();
    bit                    ok;
    int unsigned           count;
    int unsigned           victim;  // member of group 0 disabled under traffic
    int unsigned           victim_port;
    int unsigned           first_ports                                         [string];
    int unsigned           last_ports                                          [string];
    int unsigned           moved;
    int unsigned           first;
    ita_lb_pkg::ita_hash_t seed;
    int                    rc;
    np       = env.np;
    members  = env.cfg.lag_members;
    buckets  = ita_lb_pkg::lb_lag_buckets(env.cfg);
    g0_ports = np / 2;
    g1_ports = np / 4;
    wait_l3_ready();
    env.install_stations(2, 1);
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    for (int unsigned p = 0; p <= np; p++) begin
      set_router_mac(p, 48'h02_52_00_00_00_00 | 48'(p + 1) | (48'($urandom_range(255)) << 16));
    end
    configure(32'h1);
    // The hash registers and the groups through the driver.
    sw_init();
    seed = $urandom();
    ita_sw_port::call(env, ita_sw_port::SW_HASH_CONFIG, int'(seed), 32'hFF, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_hash_config: rc %0d", rc));
    env.model.l3.hash_cfg.seed = seed;
    // Next hops to port 0 (a member of group 0) and to the last port (alone), their routes.
    for (int unsigned n = NH_LAG; n <= NH_LONE; n++) begin
      logic [127:0] w;
      w         = '0;
      w[1:0]    = 2'(ita_l3_model::NH_FORWARD);
      w[7:4]    = 4'((n == NH_LAG) ? 0 : np - 1);
      w[111:64] = {8'h0a, 8'(n), $urandom()};
      nh_write(n, w);
      insert_route(1'b0, {32'h0, 8'd10, 8'(n), 16'h0}, 16, n, ok, count);
    end
    // Groups: buckets first, then the members.
    for (int unsigned b = 0; b < buckets; b++) begin
      lag_tbl(ita_pkg::TBL_LAG_BUCKET, b, 128'(b % members));
      lag_tbl(ita_pkg::TBL_LAG_BUCKET, buckets + b, 128'($urandom_range(members - 1)));
    end
    for (int unsigned m = 0; m < members; m++) begin
      member_write(0, m, 1'b1, m % g0_ports);
      member_write(1, m, (m % 2 == 1), g0_ports + ((m / 2) % g1_ports));
    end
    // The flow pool: routed flows and bridged flows to the stations.
    while (pool.size() < flows) begin
      int unsigned p;
      ita_frame    f;
      p = $urandom_range(np - 1);
      f = ($urandom_range(1) == 0) ? routed_frame(p) : env.seq[p].next();
      if (f == null) continue;
      pool.push_back(f);
      pool_port.push_back(p);
    end
    // Phase 1.
    send_flows();
    env.drain(20000, 2000000, 1'b0);
    env.check_counters(1'b0, 1'b1);
    flow_ports(0, first_ports);
    trace_groups("every member enabled", 1'b0);
    // Phase 2.
    learning_phase();
    // Phase 3: a member of group 0 disabled under traffic, then the flows once more.
    victim      = 1;
    victim_port = victim % g0_ports;
    // The model takes a frame at the ingress port, the block decides it later: until the
    // write has long reached the block, a frame may take the member of either value. A flood's
    // copies have no alternative in the model: unknown destinations are dropped meanwhile.
    env.set_miss_policy(ita_pkg::MISS_DROP);
    env.model.lag.disable_alt[0] = 8'(1 << victim);
    fork
      send_flows();
      begin
        logic [31:0] v;
        cycles(2000);
        env.regs.wr(A_LAG_DISABLE, 32'(1 << victim));
        cycles(1000);
        env.model.lag.disable_alt[0]  = '0;
        env.model.lag.disable_bits[0] = 8'(1 << victim);
        env.regs.rd(A_LAG_DISABLE, v);
        if (v != 32'(1 << victim)) ita_log::error($sformatf("LAG_MEMBER_DISABLE[0] reads %0h", v));
      end
    join
    env.drain(20000, 2000000, 1'b0);
    env.model.lag.disable_alt.delete();
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    first = env.verdicts.size();
    send_flows();
    env.drain(20000, 2000000, 1'b0);
    flow_ports(first, last_ports);
    trace_groups("a member of group 0 disabled", 1'b0);
    moved = 0;
    foreach (first_ports[k]) begin
      if (first_ports[k] != victim_port && last_ports.exists(k) && last_ports[k] != first_ports[k])
        moved++;
    end
    figure("lag_failover_surviving_flows_moved", $sformatf("%0d", moved), "flows", "0", moved == 0);
    if (first_ports.num() == 0 || last_ports.num() == 0)
      ita_log::error("no routed flow through group 0");
    // Phase 4: group 1 without an enabled member.
    set_disable(1, 8'hFF);
    send_flows();
    env.drain(20000, 2000000, 1'b0);
    trace_groups("group 1 without an enabled member", 1'b1);
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    begin
      int unsigned per_port[int unsigned];
      int unsigned n_empty;
      int unsigned n_same;
      int unsigned n_flood;
      n_empty = 0;
      n_same  = 0;
      n_flood = 0;
      foreach (env.verdicts[i]) begin
        ita_expect e;
        e = env.verdicts[i];
        if (e.deliver && !e.replicated && e.dst_port < g0_ports + g1_ports) per_port[e.dst_port]++;
        if (e.drop_reason == ita_pkg::DROP_GROUP_EMPTY) n_empty++;
        if (e.drop_reason == ita_pkg::DROP_SAME_PORT) n_same++;
        if (e.flood && e.replicated) n_flood++;
      end
      ita_log::info($sformatf(
                    "%0d frames: %0d member ports, %0d same-group drops, %0d floods, %0d empty; %s",
                    env.verdicts.size(),
                    per_port.num(),
                    n_same,
                    n_flood,
                    n_empty,
                    env.summary()
                    ));
      if (per_port.num() < g0_ports + g1_ports) ita_log::error("a member port carried no frame");
      if (n_empty == 0) ita_log::error("no frame met the empty group");
      if (n_same == 0) ita_log::error("no frame met its own group");
      if (n_flood == 0) ita_log::error("no flood");
    end
    lb_trace_figure(11);
  endtask
endclass
