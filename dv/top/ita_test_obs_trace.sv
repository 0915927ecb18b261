// ita_test_obs_trace: the packet tracer against the reference model. Frames injected from the
// CPU port with the trace flag, one at a time: bridged to a known station, routed by an IPv4
// route, routed to a trapping next hop, trapped on a destination miss, dropped for an invalid
// source address, dropped by a dropping next hop, dropped as sent back to its own port, and a
// bypass injection. Each completes a trace: TRACE_STATUS (done count, records held, not busy)
// and interrupt bit 8, then the record (ring of four, number modulo four) against the model's
// expectation (ita_obs_trace_model: decisions, parse fields, verdict and stages from the switch
// model's verdict; tag, lane, head cell and the dequeue's times from the interfaces; other
// cycle fields at the probes' handshake cycles). Then: a traced frame held in a paused port's
// queue while a second one arrives (missed), TRACE_CTRL.enable clear (no record), and
// TRACE_CTRL.clear (records and counts zero). Routing set-up through the helpers of the routing
// test. At the end every counter against the model.
class ita_test_obs_trace extends ita_test_routing;
  ita_obs_model om;
  ita_obs_regs  orr;
  int unsigned  n_checked;
  int unsigned  n_mismatch;  // records that differ from the model, or missing
  int unsigned  n_kind[string];

  localparam logic [31:0] RT_FWD = 32'h0A010000;  // 10.1.0.0/16 -> next hop 0 (forward)
  localparam logic [31:0] RT_TRAP = 32'h0A020000;  // 10.2.0.0/16 -> next hop 1 (trap)
  localparam logic [31:0] RT_DROP = 32'h0A030000;  // 10.3.0.0/16 -> next hop 2 (drop)

  function new(ita_env env);
    super.new(env, 1);
    name       = "obs_trace";
    om         = env.model.obs;
    orr        = env.obs_regs;
    n_checked  = 0;
    n_mismatch = 0;
  endfunction

  // A valid IPv4/UDP frame of the port's sequence to a known station (not the ingress port).
  function automatic ita_frame plain_frame(int unsigned src);
    ita_frame f;
    env.seq[src].ipv4_udp  = 1'b1;
    env.seq[src].w_known   = 100;
    env.seq[src].w_unknown = 0;
    env.seq[src].w_cpu     = 0;
    env.seq[src].w_same    = 0;
    f                      = env.seq[src].next();
    env.seq[src].ipv4_udp  = 1'b0;
    f.err                  = 1'b0;
    f.err_mid              = 1'b0;
    return f;
  endfunction

  // The frame made a routed one: the router MAC of src and an IPv4 destination in base/16.
  function automatic ita_frame routed_to(int unsigned src, logic [31:0] base);
    ita_frame                          f;
    ita_pkg::ita_parse_result_t        pr;
    ita_pkg::ita_inject_meta_t         meta;
    int unsigned                       off;
    logic                       [31:0] dst;
    logic                       [15:0] ck;
    int unsigned                       ihl;
    f    = plain_frame(src);
    meta = '0;
    pr   = ita_parse_model::parse(f.data, src, meta);
    off  = pr.hdr_offset[ita_pkg::PRES_IPV4];
    dst  = base | 32'($urandom_range(16'hFFFF));
    for (int i = 0; i < 6; i++) f.data[i] = rmac[src][8*(5-i)+:8];
    f.data[off+8] = 8'd64;
    for (int i = 0; i < 4; i++) f.data[off+16+i] = dst[8*(3-i)+:8];
    ihl            = f.data[off] & 8'h0F;
    f.data[off+10] = 8'h00;
    f.data[off+11] = 8'h00;
    ck             = ita_hdr_stack::ipv4_checksum(f.data, off, ihl * 4);
    f.data[off+10] = ck[15:8];
    f.data[off+11] = ck[7:0];
    f.desc         = {f.desc, " routed-v4"};
    return f;
  endfunction

  function automatic ita_pkg::ita_inject_hdr_t hdr(int unsigned src, bit bypass, int unsigned dst,
                                                   int unsigned q);
    ita_pkg::ita_inject_hdr_t h;
    h          = '0;
    h.trace    = 1'b1;
    h.bypass   = bypass;
    h.src_port = ita_pkg::ita_port_t'(src);
    h.dst_port = ita_pkg::ita_port_t'(dst);
    h.queue_id = ita_pkg::ita_queue_t'(q);
    return h;
  endfunction

  task automatic trace_status(output logic [31:0] v);
    orr.rd(ita_obs_regs::A_TRACE_STATUS, v);
  endtask

  task automatic trace_read(input int unsigned rec, output logic [127:0] w[8]);
    for (int unsigned i = 0; i < 8; i++) begin
      ita_pkg::ita_tbl_status_e st;
      orr.tbl_read(ita_obs_regs::TBL_TRACE, rec * 8 + i, st, w[i]);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("trace record %0d word %0d: %s", rec, i, st.name()));
    end
  endtask

  // Waits for TRACE_STATUS.done_count to reach want (modulo 256); 0 on a time-out.
  task automatic wait_done(input int unsigned want, input int unsigned max_polls, output bit ok);
    logic [31:0] v;
    ok = 1'b0;
    for (int unsigned i = 0; i < max_polls; i++) begin
      trace_status(v);
      if (v[15:8] == 8'(want)) begin
        ok = 1'b1;
        return;
      end
      cycles(200);
    end
  endtask

  // Sends one traced injection and checks its record against the model.
  task automatic traced_one(string kind, ita_frame f, ita_pkg::ita_inject_hdr_t h);
    int unsigned                        n0;
    bit                                 ok;
    logic                       [ 31:0] v;
    logic                       [127:0] w       [8];
    ita_expect                          e;
    ita_bus_pkt                         pkt;
    int unsigned                        verdict;
    ita_obs_probe::deq_rec_t            dq;
    ita_obs_probe::stored_rec_t         st;
    bit                                 have_st;
    ita_obs_trace_model::rec_t          r;
    string                              s;
    n0 = om.traced.size();
    env.cpu.inject(f, h);
    env.drain(20000, 2000000, 1'b0);
    wait_done((om.trace.n_traces + 1) % 256, 100, ok);
    if (!ok) begin
      ita_log::error($sformatf("%s: no trace completed for %s", kind, f.sprint()));
      n_mismatch++;
      return;
    end
    if (om.traced.size() != n0 + 1) begin
      ita_log::error(
          $sformatf(
          "%s: the traced frame reached the decision %0d times", kind, om.traced.size() - n0));
      return;
    end
    e   = om.traced[$];
    pkt = om.traced_pkt[$];
    if (!e.dec_deliver) verdict = ita_obs_trace_model::V_DROPPED;
    else verdict = ita_obs_trace_model::V_DEQUEUED;
    have_st = ita_obs_probe::stored.exists(int'(pkt.tag));
    if (have_st) st = ita_obs_probe::stored[int'(pkt.tag)];
    dq.now = -1;
    dq.d   = '0;
    if (verdict == ita_obs_trace_model::V_DEQUEUED) begin
      bit found;
      found = 1'b0;
      foreach (ita_obs_probe::deqs[i]) begin
        if (ita_obs_probe::deqs[i].d.trace && have_st &&
            ita_obs_probe::deqs[i].d.head_cell == st.p.head_cell && ita_obs_probe::deqs[i].now > st.now) begin
          dq    = ita_obs_probe::deqs[i];
          found = 1'b1;
          break;
        end
      end
      if (!found)
        ita_log::error($sformatf("%s: the probe saw no dequeue of the traced frame", kind));
    end
    r = om.trace.expect_record(e, pkt, verdict, dq, have_st, st);
    trace_read(om.trace.n_traces % ita_obs_trace_model::RECORDS, w);
    s = ita_obs_trace_model::diff(r, w);
    if (s != "") begin
      ita_log::error($sformatf("%s: trace record of %s:%s", kind, r.what, s));
      n_mismatch++;
    end
    om.trace.n_traces++;
    trace_status(v);
    if (v[0] != 1'b0 || v[7:4] != 4'((om.trace.n_traces < 4) ? om.trace.n_traces : 4) ||
        v[31:16] != 16'(om.trace.n_missed)) begin
      ita_log::error($sformatf(
                     "%s: TRACE_STATUS %08x: expected idle, %0d held, %0d missed",
                     kind,
                     v,
                     (om.trace.n_traces < 4) ? om.trace.n_traces : 4,
                     om.trace.n_missed
                     ));
    end
    orr.irq_raw(v);
    if (!v[ita_obs_regs::IRQ_TRACE_DONE])
      ita_log::error($sformatf("%s: IRQ_RAW trace_done not set", kind));
    orr.irq_clear(32'h1 << ita_obs_regs::IRQ_TRACE_DONE);
    n_checked++;
    if (!n_kind.exists(kind)) n_kind[kind] = 0;
    n_kind[kind]++;
  endtask

  task automatic setup();
    int unsigned np;
    np = env.np;
    wait_l3_ready();
    env.install_stations(3, 1);
    for (int unsigned p = 0; p <= np; p++) begin
      logic [47:0] m;
      m = 48'h02_52_00_00_00_00 | 48'(p + 1) | (48'($urandom_range(255)) << 16);
      rmac.push_back(m);
      env.regs.wr(A_ROUTER_MAC + 16'(8 * p), m[31:0]);
      env.regs.wr(A_ROUTER_MAC + 16'(8 * p + 4), {16'h0, m[47:32]});
      env.model.l3.router_mac[p] = m;
    end
    nexthop_write(0, ita_l3_model::NH_FORWARD, 1, 48'h0a_00_00_00_00_01);
    nexthop_write(1, ita_l3_model::NH_TRAP, 0, 48'h0a_00_00_00_00_02);
    nexthop_write(2, ita_l3_model::NH_DROP, 0, 48'h0a_00_00_00_00_03);
    route_insert(1'b0, 64'(RT_FWD), 16, 0, 1'b0);
    route_insert(1'b0, 64'(RT_TRAP), 16, 1, 1'b0);
    route_insert(1'b0, 64'(RT_DROP), 16, 2, 1'b0);
    configure(32'h1F);
    env.set_miss_policy(ita_pkg::MISS_TRAP);
  endtask

  virtual task body();
    logic        [31:0] v;
    int unsigned        np;
    np = env.np;
    setup();
    orr.irq_clear(32'h1C0);
    for (int round = 0; round < 2; round++) begin
      int unsigned s;
      s = (round == 0) ? 0 : np - 1;
      traced_one("bridged", plain_frame(s), hdr(s, 1'b0, 0, 0));
      traced_one("routed", routed_to(s, RT_FWD), hdr(s, 1'b0, 0, 0));
      traced_one("routed to a trapping next hop", routed_to(s, RT_TRAP), hdr(s, 1'b0, 0, 0));
      begin
        ita_frame f;
        f = plain_frame(s);
        for (int k = 0; k < 6; k++) f.data[k] = 8'(k == 0 ? 8'h02 : 8'h77 + round);
        traced_one("trapped on a destination miss", f, hdr(s, 1'b0, 0, 0));
      end
      begin
        ita_frame f;
        f         = plain_frame(s);
        f.data[6] = 8'h01;  // multicast source address
        traced_one("dropped: invalid source", f, hdr(s, 1'b0, 0, 0));
      end
      traced_one("dropped by a next hop", routed_to(s, RT_DROP), hdr(s, 1'b0, 0, 0));
      begin
        ita_frame f;
        f = plain_frame(s);
        foreach (env.stations[k]) begin
          if (env.stations[k].port == s && env.stations[k].vid == 12'd1) begin
            for (int b = 0; b < 6; b++) f.data[b] = env.stations[k].mac[8*(5-b)+:8];
            break;
          end
        end
        traced_one("dropped: sent to its own port", f, hdr(s, 1'b0, 0, 0));
      end
      traced_one("bypass", plain_frame(s), hdr(s, 1'b1, (s + 1) % np, env.qpp - 1));
    end
    // Two traced frames: the first held in the queue of a paused port, so the second arrives
    // while the first is followed and is missed; the first completes after the pause.
    begin
      int unsigned n0;
      n0                            = om.trace.n_traces;
      env.ports[1].sink.force_pause = 1'b1;
      env.cpu.inject(plain_frame(0), hdr(0, 1'b1, 1, 0));
      cycles(1000);
      env.cpu.inject(plain_frame(2 % np), hdr(2 % np, 1'b1, 0, 0));
      cycles(2000);
      trace_status(v);
      if (v[0] != 1'b1 || v[15:8] != 8'(n0) || v[31:16] != 16'(om.trace.n_missed + 1))
        ita_log::error($sformatf(
                       "second traced frame while the first is held: TRACE_STATUS %08x, expected busy, %0d done, %0d missed",
                       v,
                       n0,
                       om.trace.n_missed + 1
                       ));
      env.ports[1].sink.force_pause = 1'b0;
      env.drain(20000, 2000000, 1'b0);
      cycles(2000);
      trace_status(v);
      if (v[0] != 1'b0 || v[15:8] != 8'(n0 + 1))
        ita_log::error(
            $sformatf("after the pause: TRACE_STATUS %08x, expected idle and %0d done", v, n0 + 1));
      om.trace.n_traces++;
      om.trace.n_missed++;
      orr.irq_clear(32'h1 << ita_obs_regs::IRQ_TRACE_DONE);
    end
    // Tracing disabled: no record.
    orr.wr(ita_obs_regs::A_TRACE_CTRL, 32'h0);
    env.cpu.inject(plain_frame(0), hdr(0, 1'b0, 0, 0));
    env.drain(20000, 2000000, 1'b0);
    cycles(2000);
    trace_status(v);
    if (v[15:8] != 8'(om.trace.n_traces))
      ita_log::error($sformatf(
                     "tracing disabled: done count %0d, expected %0d", v[15:8], om.trace.n_traces));
    // Clear: records and counts zero.
    orr.wr(ita_obs_regs::A_TRACE_CTRL, 32'h3);
    om.trace.reset();
    trace_status(v);
    if (v != 32'h0)
      ita_log::error($sformatf("after TRACE_CTRL.clear: TRACE_STATUS %08x, expected 0", v));
    traced_one("bridged after clear", plain_frame(2 % np), hdr(2 % np, 1'b0, 0, 0));
    orr.irq_clear(32'h1C0);
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    foreach (n_kind[k]) ita_log::info($sformatf("trace records checked: %0d %s", n_kind[k], k));
    if (n_checked < 10) ita_log::error($sformatf("only %0d trace records were checked", n_checked));
    figure("trace_record_mismatches", $sformatf("%0d", n_mismatch), "records", "0",
           n_mismatch == 0);
  endtask
endclass
