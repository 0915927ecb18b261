// ita_test_l3_base: the routing set-up of the top-level routing tests (routing, edit), through
// the AXI4-Lite agent and the indirect table access, each write taken into the model only when
// the block took it: the wait for the end of the route and next-hop tables' clear sweep
// (L3_STATUS), router MACs and addresses, L3_CTRL, next-hop entries, route inserts and
// deletes; the mixed traffic of routed frames (routed_frame, drawn by each test) and bridged
// frames of the ports' sequences; and traced injections whose load-balancing record fields are
// checked against the model (ecmp, lag).
virtual class ita_test_l3_base extends ita_test_base;

  function new(string name, ita_env env);
    super.new(name, env);
  endfunction

  // A routed frame of port p's sequence, or null when none could be drawn.
  pure virtual function ita_frame routed_frame(int unsigned p);

  task automatic wait_l3_ready();
    logic [31:0] v;
    for (int i = 0; i < 200; i++) begin
      env.regs.rd(A_L3_STATUS, v);
      if (v[2:0] == 3'b111) return;
      cycles(500);
    end
    ita_log::error($sformatf("L3_STATUS %0x: tables not ready", v));
  endtask

  task automatic set_router_mac(int unsigned p, logic [47:0] m);
    env.regs.wr(A_ROUTER_MAC + 16'(8 * p), m[31:0]);
    env.regs.wr(A_ROUTER_MAC + 16'(8 * p + 4), {16'h0, m[47:32]});
    env.model.l3.router_mac[p] = m;
  endtask

  task automatic set_router_addresses(logic [31:0] v4, logic [127:0] v6);
    env.regs.wr(A_ROUTER_IPV4, v4);
    for (int i = 0; i < 4; i++) env.regs.wr(A_ROUTER_IPV6 + 16'(4 * i), v6[32*i+:32]);
    env.model.l3.router_ipv4 = v4;
    env.model.l3.router_ipv6 = v6;
  endtask

  task automatic configure(logic [31:0] ctrl);
    env.regs.wr(A_L3_CTRL, ctrl);
    env.model.l3.set_ctrl(ctrl);
  endtask

  // A next-hop entry in the table's layout (register reference, TBL_NEXTHOP).
  task automatic nh_write(int unsigned i, logic [127:0] w);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    ita_l3_model::nexthop_t           n;
    env.regs.tbl(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, 24'(i), w, 4, 0, 1'b0, resp, st, idx,
                 rd);
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("next hop %0d write: %s", i, st.name()));
      return;
    end
    n.action                = w[1:0];
    n.port                  = w[7:4];
    n.dmac                  = w[111:64];
    n.group                 = int'(w[73:64]);
    env.model.l3.nh[i]      = n;
    env.model.edit.entry[i] = w;
  endtask

  static function logic [127:0] route_bits(bit [63:0] key, int unsigned len, int unsigned nh);
    logic [127:0] w;
    w        = '0;
    w[63:0]  = key;
    w[70:64] = 7'(len);
    w[91:80] = 12'(nh);
    return w;
  endfunction

  // Inserts a route (key already masked to len); ok when the block installed it, count the
  // family's number of routes the block reports.
  task automatic insert_route(bit v6, bit [63:0] key, int unsigned len, int unsigned nh,
                              output bit ok, output int unsigned count);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    ita_pkg::ita_table_e              t;
    t = v6 ? ita_pkg::TBL_ROUTE_V6 : ita_pkg::TBL_ROUTE_V4;
    env.regs.tbl(t, ita_pkg::TBL_OP_INSERT, 24'(0), route_bits(key, len, nh), 3, 0, 1'b1, resp, st,
                 idx, rd);
    // Every status but TBL_OK is an error, the control unit's timeout (TBL_ERR_TIMEOUT, SLVERR)
    // included: the route is not taken into the model.
    count = idx;
    ok    = (st == ita_pkg::TBL_OK);
    if (!ok) ita_log::error($sformatf("route insert /%0d: %s", len, st.name()));
    else env.model.l3.routes.add(v6, key, len, nh);
  endtask

  task automatic route_delete(bit v6, bit [63:0] prefix, int unsigned len);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    env.regs.tbl(v6 ? ita_pkg::TBL_ROUTE_V6 : ita_pkg::TBL_ROUTE_V4, ita_pkg::TBL_OP_DELETE, 24'(0),
                 route_bits(prefix, len, 0), 3, 0, 1'b1, resp, st, idx, rd);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("route delete /%0d: %s", len, st.name()));
    else env.model.l3.routes.remove(v6, prefix, len);
  endtask

  // repeats frames of every flow of the pool, interleaved, each from its flow's port, with a
  // frame of the port's sequence after one in one_in of them; in batches of batch frames, each
  // drained unless wait_batches is 0.
  task automatic send_pool(ref ita_frame pool[$], ref int unsigned pool_port[$],
                           input int unsigned repeats, input int unsigned batch,
                           input int unsigned one_in, input bit wait_batches);
    int unsigned sent;
    sent = 0;
    for (int unsigned r = 0; r < repeats; r++) begin
      foreach (pool[i]) begin
        env.ports[pool_port[i]].send(pool[i].copy());
        if ($urandom_range(one_in - 1) == 0) begin
          env.ports[pool_port[i]].send(env.seq[pool_port[i]].next());
        end
        sent++;
        if (wait_batches && sent % batch == 0) env.drain(20000, 2000000, 1'b0);
      end
    end
  endtask

  // A table write by the software driver (function fn of ita_sw_port, arguments a0 to a3),
  // answered ITA_OK and TBL_OK (ok), then read back through the table access: the entry read
  // must be w under mask.
  task automatic sw_tbl_write(int fn, int a0, int a1, int a2, int a3, ita_pkg::ita_table_e t,
                              int unsigned index, logic [127:0] w, logic [127:0] mask,
                              output bit ok);
    int                               rc;
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, 0, rc);
    ok = (rc == ita_sw_port::ITA_OK) && (ita_sw_out(1) == int'(ita_pkg::TBL_OK));
    if (!ok) begin
      ita_log::error($sformatf(
                     "table %s index %0d write by the driver: rc %0d status %0d",
                     t.name(),
                     index,
                     rc,
                     ita_sw_out(
                         1
                     )
                     ));
      return;
    end
    env.regs.tbl(t, ita_pkg::TBL_OP_READ, 24'(index), '0, 0, 1, 1'b0, resp, st, idx, rd);
    if (st != ita_pkg::TBL_OK || rd !== (w & mask))
      ita_log::error($sformatf("table %s index %0d reads %0h (%s)", t.name(), index, rd, st.name()
                     ));
  endtask

  task automatic sw_init();
    int rc;
    ita_sw_port::call(env, ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_init: rc %0d", rc));
  endtask

  // Port p's next stream frame as a new flow (a random IPv4 source address and UDP source
  // port) routed to 10.net.0.0/16, its TTL kept.
  function automatic ita_frame stream_flow(int unsigned p, logic [7:0] net);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    int unsigned                off;
    f   = env.seq[p].next();
    pr  = ita_parse_model::parse(f.data, p, '0);
    off = pr.hdr_offset[ita_pkg::PRES_IPV4];
    for (int i = 0; i < 4; i++) f.data[off+12+i] = 8'($urandom());
    f.data[pr.hdr_offset[ita_pkg::PRES_UDP]]   = 8'($urandom());
    f.data[pr.hdr_offset[ita_pkg::PRES_UDP]+1] = 8'($urandom());
    pr                                         = ita_parse_model::parse(f.data, p, '0);
    env.route_frame(f, pr, p, {96'h0, 8'd10, net, 16'($urandom())}, pr.ip_ttl);
    return f;
  endfunction

  // The bytes every MAC port sent (the block's counters of the last counter check) against an
  // equal share of their sum: the largest deviation in percent of the share.
  function automatic real port_share_error_pct(output longint unsigned sum);
    real worst;
    sum = 0;
    for (int unsigned p = 0; p < env.np; p++) begin
      sum += env.last_dut[ita_counter_model::port_idx(p, 3)];
    end
    worst = 0.0;
    for (int unsigned p = 0; p < env.np; p++) begin
      real e;
      e = 100.0 * (real'(env.last_dut[ita_counter_model::port_idx(p, 3)]) * env.np - real'(sum)) /
          real'(sum);
      if (e < 0.0) e = -e;
      if (e > worst) worst = e;
    end
    return worst;
  endfunction

  // n frames per port, a share of them routed.
  function automatic void traffic(int unsigned n, int unsigned pct_routed);
    foreach (env.ports[p]) begin
      for (int unsigned i = 0; i < n; i++) begin
        ita_frame f;
        f = null;
        if ($urandom_range(99) < pct_routed) f = routed_frame(p);
        if (f == null) f = env.seq[p].next();
        env.ports[p].send(f);
      end
    end
  endfunction
  // ---------------------------------------------------------------------------------------
  // Packet trace of the load-balancing choices (load-balancing chapter, "Trace")
  // ---------------------------------------------------------------------------------------

  int unsigned lb_traced           = 0;  // traced frames whose load-balancing fields were checked
  int unsigned lb_trace_mismatches = 0;  // records that differ from the model, or missing

  // The frame of kind `what` that a test traces (trace_lb), as a frame of MAC port src; null
  // when none could be drawn.
  virtual function ita_frame lb_trace_frame(int unsigned what, output int unsigned src);
    src = 0;
    return null;
  endfunction

  // Frames of kind `what` (lb_trace_frame) traced until the model's choice for one is of the
  // kind named (exp_ecmp, exp_lag, exp_chosen; a random frame may meet an earlier rule, for
  // example a trap past the parse depth), at most sixteen; every record is checked
  // (traced_lb).
  task automatic trace_lb(string kind, int unsigned what, bit exp_ecmp, bit exp_lag,
                          bit exp_chosen);
    bit kind_ok;
    kind_ok = 1'b0;
    for (int attempt = 0; attempt < 16 && !kind_ok; attempt++) begin
      ita_frame    f;
      int unsigned src;
      f = lb_trace_frame(what, src);
      if (f == null) continue;
      traced_lb(kind, f, src, exp_ecmp, exp_lag, exp_chosen, kind_ok);
    end
    if (!kind_ok) ita_log::error($sformatf("%s: set-up: no traced frame of the kind", kind));
  endtask

  // Frame f injected from the CPU port with the trace flag as a frame of MAC port src; once
  // the trace completes (TRACE_STATUS.done_count one past the model's count of traces), the
  // record's flow hash, ECMP and LAG fields (words 0 and 5) against the model's choices for
  // the frame (ita_obs_trace_model::lb_fields). kind_ok: the model took the kind named by
  // exp_ecmp and exp_lag (the ECMP group, or the LAG group, with a member chosen, exp_chosen, or
  // none).
  task automatic traced_lb(input string kind, input ita_frame f, input int unsigned src,
                           input bit exp_ecmp, input bit exp_lag, input bit exp_chosen,
                           output bit kind_ok);
    ita_obs_model                      om;
    ita_pkg::ita_inject_hdr_t          h;
    logic                      [ 31:0] v;
    logic                      [127:0] w      [8];
    logic                      [127:0] mask0;
    logic                      [127:0] mask5;
    ita_obs_trace_model::rec_t         r;
    ita_expect                         e;
    int unsigned                       n0;
    bit                                ok;
    bit                                chosen;
    om         = env.model.obs;
    n0         = om.traced.size();
    h          = '0;
    h.trace    = 1'b1;
    h.src_port = ita_pkg::ita_port_t'(src);
    env.cpu.inject(f, h);
    env.drain(20000, 2000000, 1'b0);
    ok      = 1'b0;
    kind_ok = 1'b0;
    for (int i = 0; i < 100 && !ok; i++) begin
      env.obs_regs.rd(ita_reg_addr_pkg::A_TRACE_STATUS, v);
      ok = (v[15:8] == 8'(om.trace.n_traces + 1));
      if (!ok) cycles(200);
    end
    if (!ok || om.traced.size() != n0 + 1) begin
      ita_log::error(
          $sformatf(
          "%s: no trace completed (TRACE_STATUS %08x, %0d traced)", kind, v, om.traced.size() - n0
          ));
      lb_trace_mismatches++;
      return;
    end
    e = om.traced[$];
    chosen = exp_ecmp ? (e.ecmp_member >= 0) : (e.lag_member >= 0);
    kind_ok = (e.ecmp == exp_ecmp) && (e.lag == exp_lag)
           && (!(exp_ecmp || exp_lag) || chosen == exp_chosen);
    if (!kind_ok)
      ita_log::info($sformatf(
                    "%s: another kind, drawn again: ECMP %0d member %0d, LAG %0d member %0d",
                    kind,
                    e.ecmp,
                    e.ecmp_member,
                    e.lag,
                    e.lag_member
                    ));
    for (int unsigned i = 0; i < 8; i++) begin
      ita_pkg::ita_tbl_status_e st;
      env.obs_regs.tbl_read(ita_obs_regs::TBL_TRACE,
                            (om.trace.n_traces % ita_obs_trace_model::RECORDS) * 8 + i, st, w[i]);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("%s: trace record word %0d: %s", kind, i, st.name()));
    end
    om.trace.n_traces++;
    foreach (r.w[i]) r.w[i] = '0;
    ita_obs_trace_model::lb_fields(r, e);
    mask0 = ita_obs_trace_model::ones(77, 51);
    mask5 = ita_obs_trace_model::ones(120, 8);
    if (((w[0] ^ r.w[0]) & mask0) != '0 || ((w[5] ^ r.w[5]) & mask5) != '0) begin
      ita_log::error({
                     $sformatf(
                         "%s: trace record of %s: word 0 bits 127:77 %013x, model %013x;",
                         kind,
                         f.sprint(),
                         w[0][127:77],
                         r.w[0][127:77]
                     ),
                     $sformatf(
                         " word 5 bits 127:120 %02x, model %02x", w[5][127:120], r.w[5][127:120]
                     )
                     });
      lb_trace_mismatches++;
    end else begin
      ita_log::info($sformatf(
                    "%s: hash %08x, ECMP %0d group %0d member %0d, LAG %0d group %0d member %0d",
                    kind,
                    e.flow_hash,
                    e.ecmp,
                    e.ecmp_group,
                    e.ecmp_member,
                    e.lag,
                    e.lag_group,
                    e.lag_member
                    ));
    end
    lb_traced++;
    env.obs_regs.irq_clear(32'h1 << ita_obs_regs::IRQ_TRACE_DONE);
  endtask

  // The figure of the traced frames checked by traced_lb (target: none differs, n_min checked).
  function automatic void lb_trace_figure(int unsigned n_min);
    figure("trace_lb_mismatches", $sformatf("%0d", lb_trace_mismatches), "records", "0",
           lb_trace_mismatches == 0 && lb_traced >= n_min);
    if (lb_traced < n_min)
      ita_log::error($sformatf("%0d load-balancing traces checked, not %0d", lb_traced, n_min));
  endfunction
endclass
