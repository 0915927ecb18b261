// ita_test_l3_base: the routing set-up of the top-level routing tests (routing, edit), through
// the AXI4-Lite agent and the indirect table access, each write taken into the model only when
// the block took it: the wait for the end of the route and next-hop tables' clear sweep
// (L3_STATUS), router MACs and addresses, L3_CTRL, next-hop entries, route inserts and
// deletes; and the mixed traffic of routed frames (routed_frame, drawn by each test) and
// bridged frames of the ports' sequences.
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
endclass
