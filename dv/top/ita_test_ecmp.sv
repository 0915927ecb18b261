// ita_test_ecmp: routed IPv4 and IPv6 flows through ECMP groups on every MAC port, mixed with
// bridged traffic, every frame and counter against the reference model (load-balancing chapter,
// "Flow hash" and "ECMP"; the model computes the hash from the chapter's polynomial). Set-up
// through the AXI4-Lite agent: router MACs, L3_CTRL, the hash registers (a random seed, a field
// select with every field, the symmetric option in some seeds), member next hops forwarding to
// the MAC ports, the group tables through the software driver (ita_ecmp_member_write,
// ita_ecmp_bucket_write; each entry read back through the table access), the ECMP next hops (NH_GROUP with the ECMP bit) of a full group (one member
// per bucket class, members on every port) and of a group of two members, an ECMP next hop
// whose group has no enabled member (DROP_GROUP_EMPTY), and routes of both families to them.
// Flows: a pool of routed frames (random 5-tuples), each sent several times from one port, so
// that the scoreboard sees every flow's frames in order on its member's port with the member
// next hop's edits. Failover under traffic: one member of the full group is disabled (its
// enable bit) while frames run; a frame whose bucket chose that member may leave on the old
// or the new member (its frames in flight), every other frame on its member; nothing is lost.
// Then only members 0 and members / 2 stay enabled (each disabled member's buckets take the
// first enabled member after it, wrapping to member 0), then one member: every frame takes it.
// After phase 1 and with members 0 and members / 2, traced injections to each group: the trace
// record's flow hash, ECMP group and chosen member (or none) against the model's (figure
// trace_lb_mismatches, target 0).
class ita_test_ecmp extends ita_test_l3_base;
  localparam logic [15:0] A_HASH_SEED = 16'h1000;
  localparam logic [15:0] A_HASH_FIELDS = 16'h1004;
  localparam logic [15:0] A_HASH_CTRL = 16'h1008;
  localparam int unsigned G_FULL = 1;  // ECMP next hop and group of the full group
  localparam int unsigned G_TWO = 2;  // a group of two members
  localparam int unsigned G_EMPTY = 3;  // a group with no enabled member

  int unsigned       flows;
  int unsigned       repeats;
  int unsigned       batch;  // frames sent between two drains
  ita_frame          pool                                                             [ $];
  int unsigned       pool_port                                                        [ $];
  int unsigned       members;
  int unsigned       buckets;
  int unsigned       nh_base;  // first member next hop: past the ECMP groups' indices
  logic        [4:0] member_port                                                      [16];

  function new(ita_env env, int unsigned flows, int unsigned repeats);
    super.new("ecmp", env);
    this.flows   = flows;
    this.repeats = repeats;
    this.batch   = env.cfg.buffer_bytes / 2048;
  endfunction

  // Table writes, taken into the model when the block answers TBL_OK.
  // Table writes through the driver (ita_ecmp_member_write, ita_ecmp_bucket_write), taken
  // into the model when the block answers TBL_OK, each read back through the table access.
  task automatic ecmp_tbl(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] w);
    bit ok;
    if (t == ita_pkg::TBL_ECMP_BUCKET) begin
      sw_tbl_write(ita_sw_port::SW_ECMP_BUCKET, int'(index), int'(w[3:0]), 0, 0, t, index, w,
                   128'hF, ok);
    end else begin
      sw_tbl_write(ita_sw_port::SW_ECMP_MEMBER, int'(index), int'(w[11:0]), int'(w[15:12]),
                   int'(w[16]), t, index, w, 128'h1FFFF, ok);
    end
    if (!ok) return;
    if (t == ita_pkg::TBL_ECMP_BUCKET) env.model.l3.ecmp_bucket[index] = int'(w[3:0]);
    else env.model.l3.ecmp_member[index] = w[16:0];
  endtask

  task automatic member_write(int unsigned g, int unsigned m, bit en, int unsigned port,
                              int unsigned nh);
    ecmp_tbl(ita_pkg::TBL_ECMP_GROUP, g * members + m, 128'({en, 4'(port), 12'(nh)}));
  endtask

  // An ECMP next hop: NH_GROUP with the ECMP bit; its group is its own index.
  task automatic ecmp_nexthop(int unsigned g);
    logic [127:0] w;
    w                          = '0;
    w[1:0]                     = 2'(ita_l3_model::NH_GROUP);
    w[ita_lb_pkg::NH_ECMP_BIT] = 1'b1;
    nh_write(g, w);
  endtask

  // A routed frame of a flow: an IP frame of the port's sequence to an address of the group's
  // routes (IPv4 10.g.0.0/16, IPv6 2001:db8:g::/48).
  function automatic ita_frame flow_frame(int unsigned p, int unsigned g);
    ita_frame                           f;
    ita_pkg::ita_parse_result_t         pr;
    logic                       [127:0] dst;
    f = env.next_ip_frame(p, pr);
    if (f == null) return null;
    if (pr.presence[ita_pkg::PRES_IPV6]) begin
      dst = {16'h2001, 16'h0db8, 16'(g), 16'($urandom()), $urandom(), $urandom()};
    end else begin
      dst = {96'h0, 8'd10, 8'(g), 16'($urandom())};
    end
    env.route_frame(f, pr, p, dst, 8'($urandom_range(255, 2)));
    return f;
  endfunction

  virtual function ita_frame routed_frame(int unsigned p);
    return flow_frame(
        p, ($urandom_range(9) == 0) ? G_EMPTY : (($urandom_range(3) == 0) ? G_TWO : G_FULL));
  endfunction

  // repeats frames of every flow of the pool, interleaved, from the flow's port, with a share of
  // bridged frames; in batches that the buffer holds even when the hash sends a batch to one
  // port (admission refusals are not this test's subject), each batch drained unless wait is 0.
  task automatic send_flows(bit wait_batches = 1'b1);
    send_pool(pool, pool_port, repeats, batch, 5, wait_batches);
  endtask

  // A traced frame (trace_lb): a routed frame of a random MAC port to group `what`.
  virtual function ita_frame lb_trace_frame(int unsigned what, output int unsigned src);
    src = $urandom_range(env.np - 1);
    return flow_frame(src, what);
  endfunction

  // Traced routed frames (injected as frames of MAC ports) to the full group, the group of two
  // and the empty group: the record's flow hash, ECMP group and chosen member against the
  // model's (trace_lb).
  task automatic trace_groups(string phase);
    for (int unsigned k = 0; k < 3; k++) begin
      trace_lb($sformatf("%s: full group", phase), G_FULL, 1'b1, 1'b0, 1'b1);
      trace_lb($sformatf("%s: group of two", phase), G_TWO, 1'b1, 1'b0, 1'b1);
    end
    trace_lb($sformatf("%s: group without a member", phase), G_EMPTY, 1'b1, 1'b0, 1'b0);
  endtask

  virtual task body();
    int unsigned np;
    bit          ok;
    int unsigned count;
    int unsigned victim;
    np      = env.np;
    members = env.cfg.ecmp_members;
    buckets = ita_lb_pkg::lb_ecmp_buckets(env.cfg);
    nh_base = env.cfg.ecmp_groups;
    wait_l3_ready();
    sw_init();
    env.install_stations(2, 1);
    for (int unsigned p = 0; p <= np; p++) begin
      set_router_mac(p, 48'h02_52_00_00_00_00 | 48'(p + 1) | (48'($urandom_range(255)) << 16));
    end
    configure(32'h3);
    // Hash registers.
    begin
      ita_lb_pkg::ita_hash_cfg_t hc;
      hc.seed      = $urandom();
      hc.fields    = 8'hFF;
      hc.symmetric = $urandom_range(1);
      env.regs.wr(A_HASH_SEED, hc.seed);
      env.regs.wr(A_HASH_FIELDS, 32'(hc.fields));
      env.regs.wr(A_HASH_CTRL, 32'(hc.symmetric));
      env.model.l3.hash_cfg = hc;
    end
    // Member next hops: forwards to the MAC ports with their own destination MACs.
    for (int unsigned m = 0; m < members; m++) begin
      logic [127:0] w;
      member_port[m] = 5'(m % np);
      w              = '0;
      w[1:0]         = 2'(ita_l3_model::NH_FORWARD);
      w[7:4]         = 4'(member_port[m]);
      w[111:64]      = {8'h0a, 8'(m), $urandom()};
      nh_write(nh_base + m, w);
    end
    // Groups: buckets first, then the members.
    for (int unsigned b = 0; b < buckets; b++) begin
      ecmp_tbl(ita_pkg::TBL_ECMP_BUCKET, G_FULL * buckets + b, 128'(b % members));
      ecmp_tbl(ita_pkg::TBL_ECMP_BUCKET, G_TWO * buckets + b, 128'($urandom_range(1)));
      ecmp_tbl(ita_pkg::TBL_ECMP_BUCKET, G_EMPTY * buckets + b, 128'(b % members));
    end
    for (int unsigned m = 0; m < members; m++) begin
      member_write(G_FULL, m, 1'b1, member_port[m], nh_base + m);
      member_write(G_EMPTY, m, 1'b0, member_port[m], nh_base + m);
    end
    member_write(G_TWO, 0, 1'b1, member_port[1], nh_base + 1);
    member_write(G_TWO, 1, 1'b1, member_port[members-1], nh_base + members - 1);
    for (int unsigned g = G_FULL; g <= G_EMPTY; g++) begin
      ecmp_nexthop(g);
      insert_route(1'b0, {32'h0, 8'd10, 8'(g), 16'h0}, 16, g, ok, count);
      insert_route(1'b1, {16'h2001, 16'h0db8, 16'(g), 16'h0}, 48, g, ok, count);
    end
    // The flow pool.
    while (pool.size() < flows) begin
      int unsigned p;
      ita_frame    f;
      p = $urandom_range(np - 1);
      f = routed_frame(p);
      if (f == null) continue;
      pool.push_back(f);
      pool_port.push_back(p);
    end
    // Phase 1: every flow through its member.
    send_flows();
    env.drain(20000, 2000000, 1'b0);
    env.check_counters(1'b0, 1'b1);
    trace_groups("every member enabled");
    // Phase 2: a member of the full group disabled under traffic; its frames in flight may take
    // the old member.
    // A victim whose successor is not member 0, so that the failover order shows.
    victim = 1 + $urandom_range(members - 3);
    env.model.l3.ecmp_alt[G_FULL*members+victim] = {
      1'b0, 4'(member_port[victim]), 12'(nh_base + victim)
    };
    fork
      send_flows();
      begin
        cycles(2000);
        member_write(G_FULL, victim, 1'b0, member_port[victim], nh_base + victim);
      end
    join
    env.drain(20000, 2000000, 1'b0);
    env.model.l3.ecmp_alt.delete();
    // Phase 3: members 0 and members / 2 enabled only: a bucket of a member below members / 2
    // takes members / 2, one above it wraps to member 0.
    for (int unsigned m = 0; m < members; m++) begin
      member_write(G_FULL, m, (m == 0 || m == members / 2), member_port[m], nh_base + m);
    end
    send_flows();
    env.drain(20000, 2000000, 1'b0);
    trace_groups("members 0 and members / 2 enabled");
    // Phase 4: one member left; every frame of the full group takes it.
    for (int unsigned m = 0; m < members; m++) begin
      member_write(G_FULL, m, (m == victim + 1), member_port[m], nh_base + m);
    end
    send_flows();
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    begin
      int unsigned per_port[int unsigned];
      int unsigned n_ecmp;
      int unsigned n_empty;
      n_ecmp  = 0;
      n_empty = 0;
      foreach (env.verdicts[i]) begin
        if (env.verdicts[i].l3_forward && env.verdicts[i].nexthop >= nh_base) begin
          n_ecmp++;
          per_port[env.verdicts[i].dst_port]++;
        end
        if (env.verdicts[i].drop_reason == ita_pkg::DROP_GROUP_EMPTY) n_empty++;
      end
      ita_log::info($sformatf(
                    "%0d frames, %0d through ECMP members on %0d ports, %0d to an empty group; %s",
                    env.verdicts.size(),
                    n_ecmp,
                    per_port.num(),
                    n_empty,
                    env.summary()
                    ));
      if (per_port.num() < np) ita_log::error("ECMP traffic did not reach every member port");
      if (n_empty == 0) ita_log::error("no frame met the empty group");
    end
    lb_trace_figure(14);
  endtask
endclass
