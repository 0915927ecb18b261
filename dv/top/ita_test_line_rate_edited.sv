// ita_test_line_rate_edited: the line-rate target with the packet editor at work (Edge-switch):
// back-to-back 60-byte IPv4/UDP stream frames (64 bytes on the wire) at 25G wire timing on all
// eight ports, 20,000 packets, every one routed: the ingress port's router MAC, a destination in
// 10.0.d.0/24 whose route gives next hop d + 1, forwarding to port d (uniform over the other
// ports) with no VLAN or MPLS operation, so that each frame gets a MAC rewrite, a TTL decrement
// and an incremental checksum update and keeps its length. Every frame against the model, byte
// for byte, strict counters. Figures: line_rate_64b_edited_drops (drop counters summed, target
// 0) and line_rate_64b_edited_packets (delivered).
class ita_test_line_rate_edited extends ita_test_base;
  localparam logic [47:0] ROUTER_MAC_BASE = 48'h02_52_00_00_00_10;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new("line_rate_edited", env);
    this.total      = total;
    max_core_cycles = 4000000;
  endfunction

  task automatic tbl_write(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned idx,
                           logic [127:0] w);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ridx;
    logic                     [127:0] rd;
    env.regs.tbl(t, op, 24'(idx), w, 4, 0, 1'b0, resp, st, ridx, rd);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("table %0d write: %s", t, st.name()));
  endtask

  task automatic setup();
    logic [31:0] v;
    for (int i = 0; i < 200; i++) begin
      env.regs.rd(16'h05A0, v);
      if (v[2:0] == 3'b111) break;
      cycles(500);
    end
    for (int unsigned p = 0; p <= env.np; p++) begin
      logic [47:0] m;
      m = ROUTER_MAC_BASE + 48'(p);
      env.regs.wr(16'h0500 + 16'(8 * p), m[31:0]);
      env.regs.wr(16'h0500 + 16'(8 * p + 4), {16'h0, m[47:32]});
      env.model.l3.router_mac[p] = m;
    end
    env.regs.wr(16'h0580, 32'h1);
    env.model.l3.set_ctrl(32'h1);
    for (int unsigned d = 0; d < env.np; d++) begin
      logic                   [127:0] w;
      ita_l3_model::nexthop_t         n;
      w         = '0;
      w[1:0]    = 2'(ita_l3_model::NH_FORWARD);
      w[7:4]    = 4'(d);
      w[111:64] = 48'h0a_00_00_00_00_00 | 48'(d);
      tbl_write(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, d + 1, w);
      n.action                  = ita_l3_model::NH_FORWARD;
      n.port                    = d;
      n.dmac                    = w[111:64];
      env.model.l3.nh[d+1]      = n;
      env.model.edit.entry[d+1] = w;
      w                         = '0;
      w[31:0]                   = {8'd10, 8'd0, 8'(d), 8'd0};
      w[70:64]                  = 7'd24;
      w[91:80]                  = 12'(d + 1);
      tbl_write(ita_pkg::TBL_ROUTE_V4, ita_pkg::TBL_OP_INSERT, 0, w);
      env.model.l3.routes.add(1'b0, {32'h0, w[31:0]}, 24, d + 1);
    end
  endtask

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
    setup();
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
