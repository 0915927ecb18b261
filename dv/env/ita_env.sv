// ita_env: the verification environment of the top level: the port agents, the CPU agent,
// the AXI4-Lite master with its register helpers, the reference model, the scoreboard and the
// coverage. run() starts every agent and the two data paths: ingress monitors -> model ->
// scoreboard expectations, egress monitors -> scoreboard. The tasks give the tests the
// operations they need: reset under traffic, table writes that keep the model in step,
// draining with a progress watchdog, and the final counter check against the model (its
// methods in ita_env_counters.sv).
class ita_env;
  ita_pkg::ita_cfg_t cfg;
  int unsigned np;
  int unsigned qpp;
  virtual ita_tb_ctl_if ctl;
  ita_port_agent ports[$];
  ita_cpu_agent cpu;
  ita_axil_master axil;
  ita_regs regs;
  ita_obs_regs obs_regs;
  ita_switch_model model;
  ita_scoreboard sb;
  ita_coverage cov;
  ita_rep_check rep;  // the replicator's hand-offs and copy counts against the model
  ita_traffic_seq seq[$];
  ita_station stations[$];
  ita_expect verdicts[$];  // every ingress frame since the last reset
  // Parsed frames of each physical ingress port not yet bound to a packet the parser took.
  ita_expect awaiting_bus[int unsigned][$];
  longint unsigned n_bus_checked = 0;  // packets whose result and decision were checked
  longint unsigned n_bus_mismatch = 0;
  longint unsigned n_acl_checked = 0;  // packets whose ACL rule was compared with the model's
  longint unsigned n_acl_mismatch = 0;
  longint unsigned n_in = 0;
  bit collect = 1'b1;  // process monitored frames
  int unsigned reset_hold_ctrl_cycles = 16;
  longint unsigned ingress_frames[int unsigned];
  longint unsigned egress_frames[int unsigned];
  logic [63:0] last_dut[int unsigned];  // counters read by the last check_counters
  ita_counter_model last_exp;  // the model's counts at the last check_counters
  int unsigned last_idx[$];  // the counter indices it read
  longint unsigned last_bp[int unsigned];  // a sink's back-pressure count at its last frame
  longint unsigned last_pause[int unsigned];  // and its pause count
  longint unsigned last_drops[int unsigned];  // drop counters at the last counter check
  // Empty: every closing drain ends with the leak check (ita_drain_check); else the reason why
  // the test's drains leave cells held, checked by the test itself.
  string leak_check_reason = "";

  // The MAC port agents are added with add_port(), port 0 first.
  function new(ita_pkg::ita_cfg_t cfg, virtual ita_tb_ctl_if ctl, virtual ita_axis_if inj_vif,
               virtual ita_axis_if trap_vif, virtual ita_axil_if axil_vif);
    this.cfg              = cfg;
    this.ctl              = ctl;
    np                    = cfg.num_ports;
    qpp                   = cfg.queues_per_port;
    cpu                   = new(inj_vif, trap_vif, np);
    axil                  = new(axil_vif);
    regs                  = new(axil);
    obs_regs              = new(regs);
    model                 = new(cfg);
    sb                    = new(np);
    cov                   = new(np);
    rep                   = new();
    ita_probe::core_bytes = cfg.core_bytes;
  endfunction

  function void add_port(virtual ita_axis_if rx_vif, virtual ita_axis_if tx_vif);
    ita_port_agent  a;
    ita_traffic_seq s;
    a = new(rx_vif, tx_vif, ports.size());
    s = new(ports.size(), np);
    ports.push_back(a);
    seq.push_back(s);
  endfunction

  // One service loop for the whole environment (a wait per cycle in a class is costly in
  // this simulator): every POLL_PS it copies the knobs into the interfaces and moves the
  // complete frames from the monitors to the model and the scoreboard, port by port in order.
  localparam realtime POLL_PS = 12800ps;

  task automatic run();
    axil.idle();
    fork
      forever begin
        #(POLL_PS);
        service();
      end
    join_none
  endtask

  function void service();
    foreach (ports[p]) service_agent(ports[p]);
    service_agent(cpu);
    service_probes();
  endfunction

  // Bus and collision events of the bound parser probe into the coverage.
  function void service_probes();
    while (ita_probe::bus_lane_q.size() > 0) begin
      cov.cg_bus.sample(ita_probe::bus_lane_q.pop_front(), ita_probe::bus_shared_q.pop_front(),
                        ita_probe::bus_port_q.pop_front());
    end
    while (ita_probe::collision_stage_q.size() > 0) begin
      cov.cg_collision.sample(ita_probe::collision_stage_q.pop_front(),
                              ita_probe::collision_bp_q.pop_front());
    end
    forever begin
      ita_bus_pkt pkt;
      pkt = ita_probe::next_done();
      if (pkt == null) break;
      check_bus_pkt(pkt);
    end
    rep.service();
  endfunction

  // Binds a packet the parser took to the frame it came from (the oldest parsed frame of its
  // physical ingress port with the same bytes, or for a packet cut by a port reset the same
  // length and the same bytes in its first bus word; older unbound frames of that port never
  // reached the bus, which only an ingress overflow explains, and the scoreboard accounts for
  // those),
  // then compares the block's parse result and decision with the model's.
  function void check_bus_pkt(ita_bus_pkt pkt);
    ita_expect   e;
    string       diff;
    int          at;
    int unsigned src;
    // The physical ingress port: the CPU port for an injected frame, whose bus port is its
    // logical port.
    src = pkt.injected ? np : pkt.port;
    at  = -1;
    if (awaiting_bus.exists(src)) begin
      foreach (awaiting_bus[src][i]) begin
        if (pkt.cut() ? pkt.same_head(
                awaiting_bus[src][i].in.data
            ) : pkt.same_bytes(
                awaiting_bus[src][i].in.data
            )) begin
          at = i;
          break;
        end
      end
    end
    if (at < 0) begin
      string waiting;
      waiting = "";
      if (awaiting_bus.exists(src)) begin
        foreach (awaiting_bus[src][i]) begin
          if (i < 6) waiting = {waiting, $sformatf(" %0d", awaiting_bus[src][i].in.len())};
        end
      end
      ita_log::info($sformatf(
                    "  frames of the port waiting (lengths):%s; packet lane %0d err %0d",
                    waiting,
                    pkt.lane,
                    pkt.err
                    ));
      ita_log::error($sformatf(
                     "bus packet (port %0d, %0d bytes, tag %0d) matches no frame received on its port",
                     pkt.port,
                     pkt.data.size(),
                     pkt.tag
                     ));
      n_bus_mismatch++;
      return;
    end
    e = awaiting_bus[src][at];
    for (int i = 0; i <= at; i++) void'(awaiting_bus[src].pop_front());
    e.blk_seen = 1'b1;
    e.blk_tag  = pkt.tag;
    e.blk_pr   = pkt.result;
    e.blk_dec  = pkt.dec;
    cov.sample_decision(pkt.dec);
    rep.bound(e);
    model.obs.decision(e, pkt);
    n_bus_checked++;
    diff       = ita_parse_check::parse_diff(e.pr, pkt.result);
    diff       = {diff, ita_parse_check::field("tag (against the bus)", pkt.tag, pkt.result.tag)};
    e.blk_diff = diff;
    if (diff != "") begin
      n_bus_mismatch++;
      ita_log::error($sformatf("parse result of %s differs from the model:%s", e.in.sprint(), diff
                     ));
    end
    // The ACL result of the packet (its tag is at most DEC_FIFO_DEPTH packets old here).
    if (ita_probe::acl_rule_of_tag.exists(pkt.tag)) begin
      n_acl_checked++;
      if (ita_probe::acl_rule_of_tag[pkt.tag] != e.acl_rule) begin
        n_acl_mismatch++;
        ita_log::error($sformatf(
                       "ACL rule of %s: block %0d, model %0d",
                       e.in.sprint(),
                       ita_probe::acl_rule_of_tag[pkt.tag],
                       e.acl_rule
                       ));
      end
    end
    diff       = ita_parse_check::decision_diff(e, pkt.dec, np);
    diff       = {diff, ita_parse_check::field("tag (against the bus)", pkt.tag, pkt.dec.tag)};
    e.blk_diff = {e.blk_diff, diff};
    if (diff != "") begin
      n_bus_mismatch++;
      ita_log::error($sformatf("decision on %s differs from the model:%s", e.in.sprint(), diff));
    end
  endfunction

  function void service_agent(ita_port_agent a);
    a.poll();
    while (a.rx_mon.out.size() > 0) ingress(a.rx_mon.out.pop_front());
    while (a.tx_mon.out.size() > 0) egress(a.tx_mon.out.pop_front(), a.sink);
  endfunction

  function void ingress(ita_frame f);
    ita_expect e;
    if (!collect) return;
    e = model.process(f);
    verdicts.push_back(e);
    // Kept per physical ingress port, whose frames reach the bus in the order they arrived.
    if (e.parsed) begin
      if (!awaiting_bus.exists(e.ingress_port)) begin
        ita_expect none[$];
        awaiting_bus[e.ingress_port] = none;
      end
      awaiting_bus[e.ingress_port].push_back(e);
    end
    n_in++;
    cov.sample_expect(e);
    if (e.deliver) sb.expect_frame(e);
  endfunction

  function void egress(ita_frame f, ita_port_sink sink);
    longint unsigned n_unexp;
    if (!collect) return;
    // Back-pressure and pause cycles during this frame: the sink's counts since the last one.
    if (!last_bp.exists(f.port)) begin
      last_bp[f.port]    = 0;
      last_pause[f.port] = 0;
    end
    cov.cg_egress.sample(f.port, sink.bp_cycles() != last_bp[f.port],
                         sink.pause_cycles() != last_pause[f.port]);
    last_bp[f.port]    = sink.bp_cycles();
    last_pause[f.port] = sink.pause_cycles();
    n_unexp            = sb.n_unexpected;
    sb.observe(f);
    if (sb.n_unexpected != n_unexp) explain(f);
  endfunction

  // For an unexpected frame: the model's verdict on the ingress frame with the same bytes.
  function void explain(ita_frame f);
    for (int i = verdicts.size() - 1; i >= 0; i--) begin
      if (verdicts[i].in.same_bytes(f)) begin
        ita_log::info($sformatf(
                      "  model's verdict on it: %s%s",
                      verdicts[i].sprint(),
                      verdicts[i].parsed ? $sformatf(
                          " (malformed %0d cause %0d, presence %b)",
                          verdicts[i].pr.malformed,
                          verdicts[i].pr.malformed_cause,
                          verdicts[i].pr.presence
                      ) : ""
                      ));
        return;
      end
    end
    ita_log::info("  no ingress frame with these bytes since the last reset");
  endfunction

  // ---------------------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------------------

  // Asserts every reset of the block together, holds it, and releases it; the model and the
  // scoreboard start over (frames in flight are lost with the reset).
  // Both edges of the reset inputs are placed RESET_EDGE_OFFSET after a control-clock edge:
  // the resets are asynchronous to every clock, and a change on any clock's edge would race
  // that domain's synchronizer (and its assertions) in simulation. With the testbench's clock
  // phases (ita_tb_top) every clock edge falls at a time whose residue modulo 20 ps is one of
  // 0, 2, 3, 8, 9, 10, 11, 15, 16 or 17 ps; a control edge plus this offset is at 12 ps.
  localparam realtime RESET_EDGE_OFFSET = 1001ps;

  task automatic apply_reset();
    @(posedge ctl.ctrl_clk);
    #(RESET_EDGE_OFFSET);
    ctl.core_rst_n = 1'b0;
    ctl.ctrl_rst_n = 1'b0;
    ctl.port_rst_n = 1'b0;
    ctl.cpu_rst_n  = 1'b0;
    repeat (reset_hold_ctrl_cycles) @(posedge ctl.ctrl_clk);
    // Every frame completed before the reset is taken; the monitors' counts then start again
    // with the block's counters (a frame cut by the reset is discarded by the interfaces).
    service();
    foreach (ports[p]) ports[p].clear_counts();
    cpu.clear_counts();
    collect = 1'b0;
    sb.flush();
    verdicts.delete();
    awaiting_bus.delete();
    model.reset();
    last_drops.delete();
    ita_probe::clear();
    rep.clear();
    #(RESET_EDGE_OFFSET);
    ctl.core_rst_n = 1'b1;
    ctl.ctrl_rst_n = 1'b1;
    ctl.port_rst_n = 1'b1;
    ctl.cpu_rst_n  = 1'b1;
    repeat (4) @(posedge ctl.ctrl_clk);
    collect = 1'b1;
  endtask

  // ---------------------------------------------------------------------------------------
  // Configuration that keeps the model in step
  // ---------------------------------------------------------------------------------------

  task automatic mac_insert(input logic [11:0] vid, input logic [47:0] mac, input int unsigned port,
                            input bit is_static, output ita_pkg::ita_tbl_status_e status);
    logic [23:0] index;
    regs.mac_insert(vid, mac, port, is_static, status, index);
    if (status == ita_pkg::TBL_OK) begin
      model.mac.insert(vid, mac, port, is_static);
      model.mac.index[ita_mac_table_model::key(vid, mac)] = int'(index);
    end
  endtask

  task automatic set_port(int unsigned p, bit enable, bit learn, bit move_trap = 1'b0);
    regs.port_ctrl(p, enable, learn, move_trap);
    model.res.port_cfg[p].enable       = enable;
    model.res.port_cfg[p].learn_enable = learn;
    model.res.port_cfg[p].move_trap    = move_trap;
  endtask

  task automatic set_learn_limit(int unsigned p, logic [15:0] limit);
    regs.learn_limit(p, limit);
    model.res.port_cfg[p].learn_limit = limit;
  endtask

  // Learned entries of every port and the learn counters against the model.
  task automatic check_learning(string when);
    int unsigned n;
    for (int unsigned p = 0; p <= np; p++) begin
      regs.learned(p, n);
      if (n != model.mac.learned(p))
        ita_log::error(
            $sformatf(
            "%s: port %0d holds %0d learned entries, model %0d", when, p, n, model.mac.learned(p)));
    end
    regs.learn_event(ita_pkg::LEARN_EVT_NEW, n);
    if (n != model.n_learn_new)
      ita_log::error($sformatf("%s: LEARN_NEW %0d, model %0d", when, n, model.n_learn_new));
    regs.learn_event(ita_pkg::LEARN_EVT_MOVE, n);
    if (n != model.n_learn_moves)
      ita_log::error($sformatf("%s: LEARN_MOVES %0d, model %0d", when, n, model.n_learn_moves));
    regs.learn_event(ita_pkg::LEARN_EVT_LOST_LIMIT, n);
    if (n != model.n_learn_limit)
      ita_log::error($sformatf("%s: LEARN_LOST_LIMIT %0d, model %0d", when, n, model.n_learn_limit
                     ));
  endtask

  // Every entry of the model's table found by SEARCH with its port and static bit.
  task automatic check_mac_table(string when);
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] index;
    ita_pkg::ita_mac_entry_t         e;
    foreach (model.mac.entries[k]) begin
      ita_pkg::ita_mac_entry_t m;
      m = model.mac.entries[k];
      regs.mac_search(m.key.vid, m.key.mac, st, index, e);
      if (st != ita_pkg::TBL_OK || e.port != m.port || e.is_static != m.is_static)
        ita_log::error($sformatf(
                       "%s: entry %h: %s port %0d static %0d, model port %0d static %0d",
                       when,
                       k,
                       st.name(),
                       e.port,
                       e.is_static,
                       m.port,
                       m.is_static
                       ));
    end
  endtask

  task automatic set_port_vid(int unsigned p, logic [11:0] vid);
    regs.port_vlan(p, vid);
    model.res.port_cfg[p].default_vid = vid;
    if (p < np) seq[p].default_vid = vid;
  endtask

  // EDIT_PORT[p] (packet editor chapter, "Per-port settings"): untag_default.
  task automatic set_edit_port(int unsigned p, bit untag_default);
    regs.wr(A_EDIT_PORT + 16'(4 * p), {31'h0, untag_default});
    model.edit.untag_default[p] = untag_default;
  endtask

  // EDIT_CTRL (packet editor chapter, "Per-port settings"): the MPLS TTL model of a pop.
  task automatic set_edit_ctrl(bit uniform);
    regs.wr(A_EDIT_CTRL, {31'h0, uniform});
    model.edit.mpls_ttl_uniform = uniform;
  endtask

  task automatic set_miss_policy(ita_pkg::ita_miss_policy_e pol);
    regs.miss_policy(pol);
    model.res.miss_policy = pol;
  endtask

  // Installs per_port stations on every MAC port in VLAN 1 and VLAN 100 (the VLAN 100 entry of
  // a MAC points at the next port, so that the VID is part of the key), plus cpu_stations on
  // the CPU port; hands the list to every sequence.
  task automatic install_stations(int unsigned per_port, int unsigned cpu_stations);
    ita_pkg::ita_tbl_status_e st;
    stations.delete();
    for (int unsigned p = 0; p < np; p++) begin
      for (int unsigned i = 0; i < per_port; i++) begin
        logic       [47:0] m;
        ita_station        s;
        m = 48'h02_AA_00_00_00_00 | (48'(p) << 16) | 48'(i);
        s = new(12'd1, m, p);
        stations.push_back(s);
        s = new(12'd100, m, (p + 1) % np);
        stations.push_back(s);
      end
    end
    for (int unsigned i = 0; i < cpu_stations; i++) begin
      ita_station s;
      s = new(12'd1, 48'h02_CC_00_00_00_00 | 48'(i), np);
      stations.push_back(s);
    end
    bulk_begin();
    foreach (stations[i]) begin
      mac_insert(stations[i].vid, stations[i].mac, stations[i].port, stations[i].is_static, st);
      if (st != ita_pkg::TBL_OK) begin
        ita_log::error($sformatf("MAC insert of station %0d failed with status %s", i, st.name()));
      end
    end
    bulk_end();
    foreach (seq[p]) seq[p].stations = stations;
  endtask

  // The installed station of port p in VLAN vid, null when there is none.
  function ita_station station_on(int unsigned port, logic [11:0] vid = 12'd1);
    foreach (stations[i])
    if (stations[i].port == port && stations[i].vid == vid) return stations[i];
    return null;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------------------

  // Line-rate unicast set-up: IPv4/UDP frames of len stream bytes to known stations on the
  // other ports, every driver paced at 25G wire timing without idle cycles, every sink ready.
  function void line_rate_unicast(int unsigned len);
    foreach (seq[p]) begin
      seq[p].ipv4_udp  = 1'b1;
      seq[p].fixed_len = len;
      seq[p].w_known   = 100;
      seq[p].w_unknown = 0;
      seq[p].w_cpu     = 0;
      seq[p].w_same    = 0;
    end
    foreach (ports[p]) begin
      ports[p].drv.pace_wire  = 1'b1;
      ports[p].drv.gap_pct    = 0;
      ports[p].sink.ready_pct = 100;
    end
  endfunction

  // Known destinations of port p: the stations of port p + 1 only, so that no egress port is
  // oversubscribed at line rate.
  function void next_port_destinations();
    foreach (seq[p]) begin
      seq[p].stations.delete();
      foreach (stations[i]) begin
        if (stations[i].port == (p + 1) % np) seq[p].stations.push_back(stations[i]);
      end
    end
  endfunction

  function void send_random(int unsigned port, int unsigned n);
    for (int unsigned i = 0; i < n; i++) ports[port].send(seq[port].next());
  endfunction

  // Routed traffic to every MAC port, kept in step with the model: router MAC
  // 02:52:00:00:00:10 + p on every port, IPv4 routing on, next hop d + 1 forwarding to port d
  // with no VLAN or MPLS operation (MAC rewrite, TTL decrement and checksum update only) and the
  // route 10.0.d.0/24 to it.
  task automatic route_to_ports();
    logic                     [ 31:0] v;
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ridx;
    logic                     [127:0] rd;
    for (int i = 0; i < 200; i++) begin
      regs.rd(A_L3_STATUS, v);
      if (v[2:0] == 3'b111) break;
      #(500 * 1600ps);
    end
    for (int unsigned p = 0; p <= np; p++) begin
      logic [47:0] m;
      m = 48'h02_52_00_00_00_10 + 48'(p);
      regs.wr(A_ROUTER_MAC + 16'(8 * p), m[31:0]);
      regs.wr(A_ROUTER_MAC + 16'(8 * p + 4), {16'h0, m[47:32]});
      model.l3.router_mac[p] = m;
    end
    regs.wr(A_L3_CTRL, 32'h1);
    model.l3.set_ctrl(32'h1);
    for (int unsigned d = 0; d < np; d++) begin
      logic                   [127:0] w;
      ita_l3_model::nexthop_t         n;
      w         = '0;
      w[1:0]    = 2'(ita_l3_model::NH_FORWARD);
      w[7:4]    = 4'(d);
      w[111:64] = 48'h0a_00_00_00_00_00 | 48'(d);
      regs.tbl(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, 24'(d + 1), w, 4, 0, 1'b0, resp, st,
               ridx, rd);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("next hop %0d write: %s", d + 1, st.name()));
      n.action              = ita_l3_model::NH_FORWARD;
      n.port                = d;
      n.dmac                = w[111:64];
      model.l3.nh[d+1]      = n;
      model.edit.entry[d+1] = w;
      w                     = '0;
      w[31:0]               = {8'd10, 8'd0, 8'(d), 8'd0};
      w[70:64]              = 7'd24;
      w[91:80]              = 12'(d + 1);
      regs.tbl(ita_pkg::TBL_ROUTE_V4, ita_pkg::TBL_OP_INSERT, 24'(0), w, 3, 0, 1'b0, resp, st, ridx,
               rd);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("route insert: %s", st.name()));
      else model.l3.routes.add(1'b0, {32'h0, w[31:0]}, 24, d + 1);
    end
  endtask

  // Routed traffic: a frame of port p's sequence with a well-formed IPv4 or IPv6 header and a
  // valid source (pr: its parse), or null when 200 draws found none.
  function ita_frame next_ip_frame(int unsigned p, output ita_pkg::ita_parse_result_t pr);
    for (int t = 0; t < 200; t++) begin
      ita_frame f;
      f = seq[p].next();
      if (f.err || f.len() < ita_pkg::FRAME_MIN_BYTES || f.len() > ita_pkg::FRAME_MAX_BYTES)
        continue;
      pr = ita_parse_model::parse(f.data, p, '0);
      if (pr.malformed || pr.smac[40] || pr.smac == 48'h0) continue;
      if (pr.presence[ita_pkg::PRES_IPV4] || pr.presence[ita_pkg::PRES_IPV6]) return f;
    end
    return null;
  endfunction

  // Makes an IP frame of ingress port p routed: the port's router MAC (the model's) as its
  // destination MAC, destination address dst (IPv4: bits 31:0), TTL or hop limit ttl, and the
  // IPv4 header checksum rewritten.
  function void route_frame(ita_frame f, ita_pkg::ita_parse_result_t pr, int unsigned p,
                            logic [127:0] dst, byte unsigned ttl);
    int unsigned        off;
    logic        [47:0] rm;
    rm = model.l3.router_mac[p];
    for (int i = 0; i < 6; i++) f.data[i] = rm[8*(5-i)+:8];
    if (pr.presence[ita_pkg::PRES_IPV6]) begin
      off           = pr.hdr_offset[ita_pkg::PRES_IPV6];
      f.data[off+7] = ttl;
      for (int i = 0; i < 16; i++) f.data[off+24+i] = dst[8*(15-i)+:8];
      f.desc = {f.desc, " routed-v6"};
    end else begin
      logic        [15:0] ck;
      int unsigned        ihl;
      off           = pr.hdr_offset[ita_pkg::PRES_IPV4];
      f.data[off+8] = ttl;
      for (int i = 0; i < 4; i++) f.data[off+16+i] = dst[8*(3-i)+:8];
      ihl            = f.data[off] & 8'h0F;
      f.data[off+10] = 8'h00;
      f.data[off+11] = 8'h00;
      ck             = ita_hdr_stack::ipv4_checksum(f.data, off, ihl * 4);
      f.data[off+10] = ck[15:8];
      f.data[off+11] = ck[7:0];
      f.desc         = {f.desc, " routed-v4"};
    end
  endfunction

  function int unsigned drivers_pending();
    int unsigned n;
    n = cpu.drv.pending();
    foreach (ports[p]) n += ports[p].drv.pending();
    return n;
  endfunction

  // Ingress frames sent but not yet given to the model: a frame leaves its driver's count at
  // its last beat, but enters the scoreboard's expected frames only at the next service()
  // (every POLL_PS), so between the two neither count shows it.
  function int unsigned monitors_pending();
    int unsigned n;
    n = cpu.rx_mon.vif.mq_len.size() + cpu.rx_mon.out.size();
    foreach (ports[p]) n += ports[p].rx_mon.vif.mq_len.size() + ports[p].rx_mon.out.size();
    return n;
  endfunction

  // Where the block may still hold a frame that can leave it, "" when nowhere (the drain's end
  // condition), from the statistics events (interfaces chapter, "Statistics events"), the
  // buffer manager's free-cell count and the testbench's monitors:
  // - before the core bus: frames the ingress monitors completed, less those the ingress
  //   aggregator put on the bus (o_evt_rx) or dropped before it (o_evt_idrop);
  // - on the bus until its decision: a packet the parser took (ita_probe); from its first word
  //   on it holds cells, unless the buffer refused it, and then it cannot leave;
  // - in the buffer: a cell held (o_free_cells below every cell), a copy descriptor in use;
  // - after the dequeue: copies dequeued (o_evt_deq) less the frames the egress monitors
  //   completed (the editor and the egress ports drop nothing).
  // Each stage is seen by one of these until the next one sees it. A count that does not
  // balance (a reset of the core or of a port alone loses frames in flight) is not empty.
  function string holding();
    longint n_in;
    longint n_out;
    longint n_bus;
    string  where;
    if (!ita_queue_occ::cells_seen || !ita_queue_occ::evt_seen) return " (no occupancy probe)";
    n_in  = cpu.rx_mon.frames + cpu.rx_mon.vif.mq_len.size();
    n_out = cpu.tx_mon.frames + cpu.tx_mon.vif.mq_len.size();
    foreach (ports[p]) begin
      n_in += ports[p].rx_mon.frames + ports[p].rx_mon.vif.mq_len.size();
      n_out += ports[p].tx_mon.frames + ports[p].tx_mon.vif.mq_len.size();
    end
    n_bus = ita_queue_occ::n_evt_rx + ita_queue_occ::n_evt_idrop;
    where = "";
    if (n_in != n_bus) where = {where, $sformatf(" %0d frames before the bus", n_in - n_bus)};
    if (ita_probe::bus_pkts.size() != 0)
      where = {where, $sformatf(" %0d packets before their decision", ita_probe::bus_pkts.size())};
    if (ita_queue_occ::free_cells != cfg.buffer_bytes / ita_pkg::CELL_BYTES)
      where = {where, $sformatf(" %0d free cells", ita_queue_occ::free_cells)};
    if (ita_queue_occ::copy_desc_in_use != 0)
      where = {where, $sformatf(" %0d copy descriptors", ita_queue_occ::copy_desc_in_use)};
    if (ita_queue_occ::n_evt_deq != n_out) begin
      where = {where, $sformatf(" %0d copies after the dequeue", ita_queue_occ::n_evt_deq - n_out)};
    end
    return where;
  endfunction

  // Waits until every driver has sent its frames, the model has taken them (monitors_pending)
  // and every expected frame has been seen, or until the block holds no frame that can still
  // leave it (holding: the frames still expected are missing, and must be explained by the
  // counters), or until nothing has been delivered for idle_limit core cycles (the watchdog:
  // a frame held that long is missing just the same), or max_cycles pass.
  // Without close_at_end the frames still expected stay expected (a pause between phases).
  task automatic drain(input longint unsigned idle_limit = 20000,
                       input longint unsigned max_cycles = 2000000, input bit close_at_end = 1'b1);
    longint unsigned cyc;
    longint unsigned idle;
    longint unsigned last_matched;
    string           where;
    cyc          = 0;
    idle         = 0;
    last_matched = sb.n_matched;
    while (cyc < max_cycles) begin
      #(100 * 1600ps);
      cyc += 100;
      if (drivers_pending() == 0 && monitors_pending() == 0 && sb.pending() == 0) break;
      if (sb.n_matched != last_matched || drivers_pending() != 0 || monitors_pending() != 0) begin
        idle         = 0;
        last_matched = sb.n_matched;
      end else begin
        idle += 100;
        where = holding();
        if (where == "") begin
          ita_log::info($sformatf(
                        "drain: the block holds no frame, %0d frames pending", sb.pending()));
          break;
        end
        if (idle >= idle_limit) begin
          ita_log::info($sformatf(
                        "drain: no progress for %0d core cycles, %0d frames pending; held:%s",
                        idle,
                        sb.pending(),
                        where
                        ));
          break;
        end
      end
    end
    if (cyc >= max_cycles) ita_log::error($sformatf("drain: not done after %0d cycles", cyc));
    // Let the last frames' counter events settle.
    #(200 * 1600ps);
    service();
    if (close_at_end) begin
      sb.close();
      if (leak_check_reason == "") ita_drain_check::check(regs, cfg, "drain");
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------

  // Reads every counter of the block (after a snapshot when use_snapshot) and compares it with
  // the model's counts for the verdicts since the last reset (ita_env_counters.sv).
  extern task check_counters(input bit strict, input bit use_snapshot);
  extern function int unsigned cmp(ref logic [63:0] dut[int unsigned], input int unsigned k,
                                   input longint unsigned exp_v, input string what);
  extern function longint unsigned drop_count(ita_pkg::ita_drop_reason_e r);
  extern function string summary();

  // Bulk reads through the control unit (counters, histogram bins, watermarks) between
  // bulk_begin and bulk_end. On an idle block (every driver done, no frame expected) the MAC
  // and CPU stream clocks stop meanwhile: the reads need only the control and core clocks, and
  // the port clocks' edges are most of a cycle's simulation time (Edge-switch). The AXI4-Lite
  // master runs without its random delays for these reads (its protocol checks stay on; the
  // delays are exercised by every other access).
  // Nested pairs are one: the outermost pair decides, and bulk_end restores the clocks' and
  // the master's state of its bulk_begin.
  int unsigned bulk_depth     = 0;
  int unsigned bulk_delay;
  int unsigned bulk_ready;
  logic        bulk_port_run;

  task automatic bulk_begin();
    if (bulk_depth++ != 0) return;
    bulk_port_run = ctl.port_run;
    port_clocks_stop();
    bulk_delay     = axil.max_delay;
    bulk_ready     = axil.ready_pct;
    axil.max_delay = 0;
    axil.ready_pct = 100;
  endtask

  task automatic bulk_end();
    if (bulk_depth == 0 || --bulk_depth != 0) return;
    axil.max_delay = bulk_delay;
    axil.ready_pct = bulk_ready;
    ctl.port_run   = bulk_port_run;
  endtask

  // Stops the MAC and CPU stream clocks while the block is idle (no frame to send, none
  // expected), for register-only phases; port_clocks_run starts them again.
  function void port_clocks_stop();
    if (drivers_pending() == 0 && sb.pending() == 0) ctl.port_run = 1'b0;
  endfunction

  function void port_clocks_run();
    ctl.port_run = 1'b1;
  endfunction

  // Reads the counters idx (after a snapshot when use_snapshot) into dut: the one place that
  // reads counters in bulk (between bulk_begin and bulk_end).
  task automatic read_counters(input bit use_snapshot, ref int unsigned idx[$],
                               ref logic [63:0] dut[int unsigned]);
    longint t_read;
    bulk_begin();
    if (use_snapshot) regs.snapshot(1'b0);
    // The fast path (row reads, the snapshot window) unless +indirect_counters keeps the
    // indirect TBL_CMD path of one counter per access.
    t_read = longint'(axil.vif.cyc);
    if ($test$plusargs("indirect_counters")) begin
      foreach (idx[i]) begin
        logic [63:0] v;
        regs.counter(use_snapshot, idx[i], v);
        dut[idx[i]] = v;
      end
    end else begin
      logic [63:0] vals[int unsigned];
      regs.counters_fast(use_snapshot, idx, vals);
      foreach (idx[i]) dut[idx[i]] = vals[idx[i]];
    end
    ita_log::info($sformatf(
                  "counters: %0d read in %0d control cycles (%s path), core cycle %0d",
                  idx.size(),
                  longint'(axil.vif.cyc) - t_read,
                  $test$plusargs(
                      "indirect_counters"
                  ) ? "indirect" : "fast",
                  ctl.core_cycle
                  ));
    bulk_end();
  endtask
endclass
