// ita_test_collision_bp: same-type header collisions in one core word (header parser chapter;
// test plan, corner cases), each with and without egress back-pressure, Edge-switch only.
// A case is a pair of frames A then B of two ports that the aggregator packs back to back: B's
// stack before the stage is shorter than A's, and A starts at the lane that puts that stage's
// header of both in one word (the lane is chosen from the reference model's header offsets).
// Cases: the first MPLS label (stage 3), the second (4, which also collides at the IP header,
// stage 5) and the TCP/UDP header (8); the Ethernet, VLAN and extension-header stages cannot
// collide (B starts at least 64 bytes after A). A backlog makes the packing deterministic: the
// core clock stops, ports 0, 1 and 2 receive a leading frame P (that ends one lane before A's
// lane), A and B, and the core restarts (the round robin serves them in port order after a
// frame of port 7). With back-pressure the destination port is paused from before the restart
// until the three were parsed (ita_probe's egress state at B's start word), without it every
// sink is ready. Each case must add its collision at its stage with that back-pressure flag
// (ita_probe counters). Then one 1522-byte IPv4 frame with no TCP or UDP header (ICMP).
// Every frame is checked against the reference model by the environment; strict counters.
class ita_test_collision_bp extends ita_test_base;
  localparam int unsigned DST = 3;  // destination port of every frame
  int unsigned n_smac;

  function new(ita_env env);
    super.new("collision_bp", env);
    n_smac = 0;
  endfunction

  // An IPv4 frame of port p to the station of DST with nv tags, nm labels, UDP or ICMP.
  function automatic ita_frame make(int unsigned p, int unsigned nv, int unsigned nm, bit udp,
                                    int unsigned len);
    ita_frame     f;
    ita_hdr_stack h;
    byte unsigned b [$];
    f           = new();
    h           = new();
    h.n_vlan    = nv;
    h.n_mpls    = nm;
    h.l4        = udp ? ita_hdr_stack::L4_UDP : ita_hdr_stack::L4_OTHER;
    h.dmac      = env.station_on(DST).mac;
    h.smac      = env.station_on(p).mac;
    h.sip       = 128'(32'h0A00_0000 | n_smac++);
    h.dip       = 128'(32'h0A80_0001);
    h.frame_len = len;
    h.build(b);
    f.data = b;
    f.desc = h.sprint();
    f.port = p;
    return f;
  endfunction

  // The bus word (relative to A's start word) of a header at offset off of a packet at byte s.
  static function int unsigned word_of(int unsigned s, int unsigned off);
    return (s + off) / 64;
  endfunction

  // The lane of A (1 to 7) that puts the header of stage st of A and B in one word, B starting
  // at the first free lane after A; 0 when none does. From the model's parse of both frames.
  function automatic int unsigned pick_lane(ita_frame a, ita_frame b, int unsigned st);
    ita_pkg::ita_parse_result_t ra;
    ita_pkg::ita_parse_result_t rb;
    byte unsigned               d  [$];
    int                         oa;
    int                         ob;
    int unsigned                sb;
    d  = a.data;
    ra = ita_parse_model::parse(d, a.port, '0);
    d  = b.data;
    rb = ita_parse_model::parse(d, b.port, '0);
    oa = -1;
    ob = -1;
    for (int unsigned i = 0; i < ita_pkg::PRES_W; i++) begin
      if (ita_probe::stage_of(i) != st) continue;
      if (ra.presence[i]) oa = int'(ra.hdr_offset[i]);
      if (rb.presence[i]) ob = int'(rb.hdr_offset[i]);
    end
    if (oa < 0 || ob < 0) return 0;
    for (int unsigned l = 1; l < 8; l++) begin
      sb = 8 * l + 8 * ((a.data.size() + 7) / 8);
      if (word_of(8 * l, oa) == word_of(sb, ob)) return l;
    end
    return 0;
  endfunction

  // One case: A (nva tags, nma labels) and B (nvb, nmb) colliding at stage st, with or without
  // back-pressure; the extra stage xst (or 9) must collide too.
  task automatic one_case(string what, int unsigned st, int unsigned xst, int unsigned nva,
                          int unsigned nma, int unsigned nvb, int unsigned nmb, bit udp, bit bp);
    ita_frame        fa;
    ita_frame        fb;
    ita_frame        fp;
    int unsigned     lane;
    longint unsigned base  [9];
    longint unsigned base_o[9];
    fa   = make(1, nva, nma, udp, 60);
    fb   = make(2, nvb, nmb, udp, 60);
    lane = pick_lane(fa, fb, st);
    if (lane == 0) begin
      ita_log::error($sformatf("%s: no lane of A puts stage %0d of A and B in one word", what, st));
      return;
    end
    // P covers 16 + lane lanes from lane 0: it ends at lane lane - 1 of its third word. (A
    // candidate is planned two cycles after the grant at the earliest, and P, started by the
    // idle planner in its grant cycle, must still be in progress then: a two-word P ends with
    // no candidate, and A starts fresh.)
    fp = make(0, 0, 0, 1'b1, 8 * (16 + lane) - 4);
    // The round robin's last grant on port 7: ports 0, 1, 2 are served in that order.
    env.ports[7].send(make(7, 0, 0, 1'b1, 60));
    env.drain(20000, 2000000, 1'b0);
    foreach (base[s]) begin
      base[s]   = ita_probe::n_collision_at[s][bp];
      base_o[s] = ita_probe::n_collision_at[s][!bp];
    end
    if (bp) begin
      env.ports[DST].sink.force_pause = 1'b1;
      cycles(100);
    end
    ita_probe::sop_log_word.delete();
    ita_probe::sop_log_lane.delete();
    ita_probe::sop_log_port.delete();
    env.ctl.core_run = 1'b0;
    env.ports[0].send(fp);
    env.ports[1].send(fa);
    env.ports[2].send(fb);
    repeat (600) @(posedge env.ports[0].drv.vif.clk);
    env.ctl.core_run = 1'b1;
    cycles(400);
    if (bp) env.ports[DST].sink.force_pause = 1'b0;
    env.drain(20000, 2000000, 1'b0);
    ita_log::info(
        $sformatf(
        "%s (back-pressure %0d): A at lane %0d, P %0d bytes", what, bp, lane, fp.data.size()));
    foreach (ita_probe::sop_log_word[i]) begin
      ita_log::info($sformatf(
                    "  start word %0d lane %0d port %0d",
                    ita_probe::sop_log_word[i],
                    ita_probe::sop_log_lane[i],
                    ita_probe::sop_log_port[i]
                    ));
    end
    foreach (base[s]) begin
      longint unsigned d;
      longint unsigned d_o;
      d   = ita_probe::n_collision_at[s][bp] - base[s];
      d_o = ita_probe::n_collision_at[s][!bp] - base_o[s];
      if (d + d_o > 0)
        ita_log::info(
            $sformatf(
            "  stage %0d: %0d collisions with back-pressure %0d, %0d with %0d", s, d, bp, d_o, !bp
            ));
      if ((s == st || s == xst) && d == 0)
        ita_log::error($sformatf("%s: no collision at stage %0d with back-pressure %0d", what, s, bp
                       ));
      if (d_o != 0)
        ita_log::error(
            $sformatf("%s: %0d collisions at stage %0d with back-pressure %0d", what, d_o, s, !bp));
    end
  endtask

  virtual task body();
    ita_frame f;
    int       n_max;
    env.install_stations(1, 0);
    ita_probe::keep_sops = 1'b1;
    for (int b = 0; b < 2; b++) begin
      one_case("first MPLS label", 3, 9, 2, 1, 0, 1, 1'b0, 1'(b));
      one_case("second MPLS label", 4, 5, 2, 2, 0, 2, 1'b0, 1'(b));
      one_case("TCP/UDP header", 8, 9, 2, 2, 0, 0, 1'b1, 1'(b));
    end
    // A maximum-size IPv4 frame with no TCP or UDP header.
    f = make(4, 0, 0, 1'b0, ita_pkg::FRAME_MAX_BYTES);
    env.ports[4].send(f);
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b1, 1'b0);
    n_max = 0;
    foreach (env.verdicts[i]) begin
      if (env.verdicts[i].in.len() == ita_pkg::FRAME_MAX_BYTES) n_max++;
    end
    if (n_max != 1)
      ita_log::error($sformatf(
                     "%0d frames of %0d bytes checked, 1 sent", n_max, ita_pkg::FRAME_MAX_BYTES));
  endtask
endclass
