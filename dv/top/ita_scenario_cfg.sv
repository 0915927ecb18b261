// ita_scenario_cfg: the set-up commands of a scenario (make sim SCENARIO=; the command file of
// dv/sim/ita_scenario.py), each applied through the software driver (sw/ita_driver.c) over
// DPI-C, as an integrator's software would do it, and taken into the reference model only when
// the driver call succeeded. What the driver chose (the list nodes of a multicast group) is
// read back through the table access and checked against the scenario before the model takes
// it. Commands (one a line, fields separated by spaces, numbers decimal unless named hex):
//   learning <port> <learn> <move trap> <limit>       aging <enable> <seconds>
//   edit_port <port> <untag_default>                   router_mac <port> <MAC, hex>
//   l3 <L3_CTRL> <router IPv4, hex> <router IPv6, hex>
//   nexthop <index> <action> <port> <VLAN op> <VID> <PCP> <DEI> <QinQ> <MPLS op> <two labels>
//           <label 0> <label 1> <MPLS TC> <MPLS TTL given> <MPLS TTL> <MAC or group, hex>
//   route <IPv6> <key, hex> <length> <next hop>
//   mac_action <vid> <MAC, hex> <port> <static> <mcast> <group> <mirror>
//   mcast_group <group> <prune>   mcast_member <group> <port> <queue> <edit>   mcast_load <group>
//   flood <mode> <broadcast>   flood_group <port> <enable> <group>
//   mirror <enable> <port> <queue> <ingress port mask>
//   sched_config <period> <shaper overhead> <DWRR overhead> <quantum shift>
//   sched_queue <port> <queue> <DWRR> <weight> <shaper: enable rate_bps burst>
//   sched_port <port> <shaper>   sched_group <port> <level> <shaper>
//   adm_limits <global cells or -1> <trap cells or -1>   adm_port <port> <cells>
//   adm_queue <queue> <alpha code> <guaranteed cells>
class ita_scenario_cfg;
  localparam int unsigned CORE_KHZ = 625000;

  ita_env env;
  ita_mcast_cfg mcfg;
  bit mcast_ready;
  int unsigned sched_period;
  // Members of the groups being built, as the scenario gives them.
  int unsigned m_ports[int unsigned][$];
  int unsigned m_queues[int unsigned][$];
  int unsigned m_edits[int unsigned][$];
  bit m_prune[int unsigned];
  // Installed routes, for routed traffic.
  bit r_v6[$];
  bit [63:0] r_key[$];
  int unsigned r_len[$];
  // Stations of group entries: the traffic sequences address them as known destinations.
  ita_station group_stations[$];
  string tok[$];  // the fields of the command line being applied

  function new(ita_env env);
    this.env     = env;
    mcfg         = new(env);
    mcast_ready  = 1'b0;
    sched_period = 128;
  endfunction

  // One driver call; a failing call is an error naming the scenario line.
  task automatic sw(input int fn, input int a0, input int a1, input int a2, input int a3,
                    input longint a64, input string what, output bit ok);
    int rc;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, a64, rc);
    ok = (rc == ita_sw_port::ITA_OK);
    if (!ok)
      ita_log::error($sformatf("driver call failed (%s, %0d): %s", ita_sw_rc_name(rc), rc, what));
  endtask

  // A driver call of a table access: it also fails on a table status other than TBL_OK.
  task automatic sw_table(input int fn, input int a0, input int a1, input int a2, input int a3,
                          input longint a64, input string what, output bit ok);
    sw(fn, a0, a1, a2, a3, a64, what, ok);
    if (ok && ita_sw_out(1) != int'(ita_pkg::TBL_OK)) begin
      ita_pkg::ita_tbl_status_e st;
      st = ita_pkg::ita_tbl_status_e'(ita_sw_out(1));
      ita_log::error($sformatf("%s: table status %s", what, st.name()));
      ok = 1'b0;
    end
  endtask

  // Applies one command line; returns 0 when the command is not one of this class.
  task automatic apply(input string line, output bit known);
    bit ok;
    split(line);
    known = 1'b1;
    case (tok[0])
      "learning": begin
        sw(ita_sw_port::SW_PORT_LEARNING, num(1), num(2), num(3), num(4), 0, line, ok);
        if (!ok) return;
        env.model.res.port_cfg[num(1)].learn_enable = num(2) != 0;
        env.model.res.port_cfg[num(1)].move_trap    = num(3) != 0;
        env.model.res.port_cfg[num(1)].learn_limit  = 16'(num(4));
      end
      // The age time is in seconds of the core clock: far longer than a simulated run, so no
      // entry ages during one and the model's table stays as it is.
      "aging": sw(ita_sw_port::SW_AGING_CONFIG, num(1), num(2), 0, 0, 0, line, ok);
      "edit_port": begin
        sw(ita_sw_port::SW_EDIT_PORT, num(1), num(2), 0, 0, 0, line, ok);
        if (ok) env.model.edit.untag_default[num(1)] = num(2) != 0;
      end
      "router_mac": begin
        sw(ita_sw_port::SW_ROUTER_MAC, num(1), 0, 0, 0, longint'(hex(2)), line, ok);
        if (ok) env.model.l3.router_mac[num(1)] = 48'(hex(2));
      end
      "l3": l3(line);
      "nexthop": nexthop(line);
      "route": route(line);
      "mac_action": mac_action(line);
      "mcast_group": begin
        mcast_init();
        sw(ita_sw_port::SW_MCAST_GROUP_CREATE, num(1), num(2), 0, 0, 0, line, ok);
        m_ports[num(1)].delete();
        m_queues[num(1)].delete();
        m_edits[num(1)].delete();
        m_prune[num(1)] = num(2) != 0;
      end
      "mcast_member": begin
        sw(ita_sw_port::SW_MCAST_MEMBER_ADD, num(1), num(2), num(3), num(4), 0, line, ok);
        if (!ok) return;
        m_ports[num(1)].push_back(num(2));
        m_queues[num(1)].push_back(num(3));
        m_edits[num(1)].push_back(num(4));
      end
      // The group as the driver built it, against the scenario's members, into the model.
      "mcast_load":
      mcfg.load_checked(num(1), m_ports[num(1)], m_queues[num(1)], m_edits[num(1)], m_prune[num(1
                        )]);
      "flood": begin
        sw(ita_sw_port::SW_FLOOD_CONFIG, num(1), num(2), 0, 0, 0, line, ok);
        if (!ok) return;
        env.model.mc.flood_mode  = ita_pkg::ita_flood_mode_e'(num(1));
        env.model.mc.bcast_flood = num(2) != 0;
      end
      "flood_group": begin
        sw(ita_sw_port::SW_FLOOD_GROUP, num(1), num(2), num(3), 0, 0, line, ok);
        if (!ok) return;
        env.model.mc.flood_grp_en[num(1)] = num(2) != 0;
        env.model.mc.flood_grp[num(1)]    = num(3);
      end
      "mirror": begin
        sw(ita_sw_port::SW_MIRROR_CONFIG, num(1), num(2), num(3), num(4), 0, line, ok);
        if (!ok) return;
        env.model.mc.mirror_enable = num(1) != 0;
        env.model.mc.mirror_port   = num(2);
        env.model.mc.mirror_queue  = num(3);
        foreach (env.model.mc.mirror_ingress[i]) env.model.mc.mirror_ingress[i] = num(4) >> i & 1;
      end
      "sched_config": begin
        sw(ita_sw_port::SW_SCHED_CONFIG, num(1), num(2), num(3), num(4), 0, line, ok);
        if (ok) sched_period = num(1);
      end
      "sched_queue":
      sched_node(ita_sw_port::SW_SCHED_QUEUE, num(1), num(2), num(3), num(4), 0, 5, line);
      "sched_port": sched_node(ita_sw_port::SW_SCHED_PORT, num(1), 0, 0, 0, 0, 2, line);
      "sched_group": sched_node(ita_sw_port::SW_SCHED_GROUP, num(1), 0, 0, 0, num(2), 3, line);
      "adm_limits": begin
        int g;
        int t;
        // -1 keeps a limit as it is: it is read through the driver first.
        g = num(1);
        t = num(2);
        if (g < 0) begin
          sw(ita_sw_port::SW_REG_READ, A_ADM_GLOBAL_LIMIT, 0, 0, 0, 0, line, ok);
          g = ita_sw_out(0);
        end
        if (t < 0) begin
          sw(ita_sw_port::SW_REG_READ, A_ADM_TRAP_LIMIT, 0, 0, 0, 0, line, ok);
          t = ita_sw_out(0);
        end
        sw(ita_sw_port::SW_ADM_LIMITS, g, t, 0, 0, 0, line, ok);
      end
      "adm_port": sw(ita_sw_port::SW_ADM_PORT, num(1), num(2), 0, 0, 0, line, ok);
      "adm_queue": sw(ita_sw_port::SW_ADM_QUEUE, num(1), num(2), num(3), 0, 0, line, ok);
      default: known = 1'b0;
    endcase
  endtask

  // The fields of a command line.
  function void split(string line);
    string t;
    tok.delete();
    t = "";
    for (int i = 0; i <= line.len(); i++) begin
      byte c;
      c = (i < line.len()) ? line.getc(i) : 8'h20;
      if (c == " " || c == "\t" || c == "\n" || c == "\r") begin
        if (t != "") tok.push_back(t);
        t = "";
      end else begin
        t = {t, string'(c)};
      end
    end
    if (tok.size() == 0) tok.push_back("");
  endfunction

  // Field i as a decimal number, or as hex digits (0 for a missing field).
  function longint num(int unsigned i);
    longint v;
    v = 0;
    if (i < tok.size()) void'($sscanf(tok[i], "%d", v));
    return v;
  endfunction

  function logic [127:0] hex(int unsigned i);
    logic [127:0] v;
    v = '0;
    if (i < tok.size()) void'($sscanf(tok[i], "%h", v));
    return v;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Routing: L3_CTRL and router addresses, next hops, routes
  // ---------------------------------------------------------------------------------------

  task automatic l3(string line);
    logic [127:0] v6;
    bit           ok;
    v6 = hex(3);
    sw(ita_sw_port::SW_L3_WAIT, 2000, 0, 0, 0, 0, "L3_STATUS ready", ok);
    if (!ok) return;
    sw(ita_sw_port::SW_L3_CONFIG, num(1), int'(hex(2)), int'(v6[63:32]), int'(v6[31:0]),
       longint'(v6[127:64]), line, ok);
    if (!ok) return;
    env.model.l3.set_ctrl(32'(num(1)));
    env.model.l3.router_ipv4 = 32'(hex(2));
    env.model.l3.router_ipv6 = v6;
  endtask

  // The model takes the entry in the layout of the next-hop table (register reference,
  // TBL_NEXTHOP), packed here from the scenario's fields; the driver packs its own copy. Fields:
  // 1 index, 2 action, 3 port, 4 VLAN op, 5 VID, 6 PCP, 7 DEI, 8 QinQ, 9 MPLS op, 10 two
  // labels, 11 label 0, 12 label 1, 13 TC, 14 TTL given, 15 TTL, 16 MAC or group.
  task automatic nexthop(string line);
    logic                   [127:0] w;
    logic                   [ 47:0] mac;
    int                             flags;
    ita_l3_model::nexthop_t         n;
    bit                             ok;
    mac = 48'(hex(16));
    flags = int'(num(2) | (num(3) << 2) | (num(4) << 6) | (num(9) << 8) | (num(10) << 10) |
                 (num(8) << 11) | (num(6) << 12) | (num(7) << 15) | (num(13) << 16) |
                 (num(14) << 19) | (num(15) << 20));
    sw_table(ita_sw_port::SW_NEXTHOP_WRITE, num(1), flags, int'(num(5) | (num(11) << 12)), num(12),
             longint'(mac), line, ok);
    if (!ok) return;
    w                                  = '0;
    w[1:0]                             = 2'(num(2));
    w[7:4]                             = 4'(num(3));
    w[ita_edit_model::NH_VLAN_OP+:2]   = 2'(num(4));
    w[ita_edit_model::NH_VID+:12]      = 12'(num(5));
    w[ita_edit_model::NH_PCP+:3]       = 3'(num(6));
    w[ita_edit_model::NH_DEI]          = num(7) != 0;
    w[ita_edit_model::NH_VLAN_TPID]    = num(8) != 0;
    w[ita_edit_model::NH_MPLS_OP+:2]   = 2'(num(9));
    w[ita_edit_model::NH_MPLS_TWO]     = num(10) != 0;
    w[ita_edit_model::NH_LABEL0+:20]   = 20'(num(11));
    w[ita_edit_model::NH_LABEL1+:20]   = 20'(num(12));
    w[ita_edit_model::NH_MPLS_TC+:3]   = 3'(num(13));
    w[ita_edit_model::NH_MPLS_TTL_SET] = num(14) != 0;
    w[ita_edit_model::NH_MPLS_TTL+:8]  = 8'(num(15));
    w[ita_edit_model::NH_DMAC+:48]     = mac;
    n.action                           = num(2);
    n.port                             = num(3);
    n.dmac                             = mac;
    n.group                            = int'(mac[9:0]);
    env.model.l3.nh[num(1)]            = n;
    env.model.edit.entry[num(1)]       = w;
  endtask

  task automatic route(string line);
    bit [63:0] key;
    bit        ok;
    key = 64'(hex(2));
    sw_table(ita_sw_port::SW_ROUTE_ADD, num(1), num(3), num(4), 0, longint'(key), line, ok);
    if (!ok) return;
    env.model.l3.routes.add(num(1) != 0, key, num(3), num(4));
    r_v6.push_back(num(1) != 0);
    r_key.push_back(key);
    r_len.push_back(num(3));
  endtask

  // ---------------------------------------------------------------------------------------
  // MAC entries with destination actions, multicast
  // ---------------------------------------------------------------------------------------

  // Fields: 1 VID, 2 MAC, 3 port, 4 static, 5 mcast, 6 group, 7 mirror.
  task automatic mac_action(string line);
    logic                    [47:0] mac;
    logic                    [59:0] k;
    bit                             ok;
    ita_pkg::ita_mac_entry_t        e;
    ita_station                     s;
    mac = 48'(hex(2));
    sw_table(ita_sw_port::SW_MAC_INSERT_ACTION, int'(2 | num(4)), num(1), num(3), int'(num(5
             ) | (num(7) << 1) | (num(6) << 16)), longint'(mac), line, ok);
    if (!ok) return;
    k = ita_mac_table_model::key(12'(num(1)), mac);
    env.model.mac.insert(12'(num(1)), mac, num(3), num(4) != 0);
    e = env.model.mac.entries[k];
    e.mcast = num(5) != 0;
    e.group = 10'(num(6));
    e.mirror = num(7) != 0;
    env.model.mac.entries[k] = e;
    // A group entry is a known destination on no single port (np + 1 keeps it off the
    // sequences' same-port and CPU choices).
    s = new(12'(num(1)), mac, (num(5) != 0) ? env.np + 1 : num(3), num(4) != 0);
    group_stations.push_back(s);
  endtask

  task automatic mcast_init();
    bit ok;
    if (mcast_ready) return;
    sw(ita_sw_port::SW_MCAST_INIT, 1000, 0, 0, 0, 0, "multicast init", ok);
    mcast_ready = ok;
  endtask

  // ---------------------------------------------------------------------------------------
  // Scheduler and admission: they shape timing and admission drops, which the model does not
  // predict frame by frame (the counter check accounts admission drops as timing-dependent)
  // ---------------------------------------------------------------------------------------

  // A queue's, port's or DWRR group's entry; its shaper (fields at: enable, rate in bit/s,
  // burst) gets the rate field from the driver's ita_sched_rate for the period set last.
  task automatic sched_node(int fn, int p, int q, int dwrr, int weight, int level, int at,
                            string line);
    int rate;
    int a0;
    bit ok;
    rate = 0;
    if (num(at) != 0) begin
      sw(ita_sw_port::SW_SCHED_RATE, sched_period, int'(CORE_KHZ), 0, 0, num(at + 1), line, ok);
      if (!ok) return;
      rate = ita_sw_out(0);
    end
    a0 = (p & 8'hFF) | ((q & 8'hFF) << 8) | (dwrr[0] << 16) | (int'(num(at) != 0) << 17) |
        (1 << 18) | ((level & 4'hF) << 24);
    sw(fn, a0, weight, rate, int'(num(at + 2)), 0, line, ok);
  endtask

  // ---------------------------------------------------------------------------------------
  // Routed traffic
  // ---------------------------------------------------------------------------------------

  // n IP frames of port p's sequence made routed (the port's router MAC; a destination inside
  // a route of the frame's family, or any address of it when the scenario has none; TTL 64).
  function void routed_frames(int unsigned p, int unsigned n, ref ita_frame frames[$]);
    for (int unsigned i = 0; i < n; i++) begin
      ita_frame                           f;
      ita_pkg::ita_parse_result_t         pr;
      bit                                 v6;
      logic                       [127:0] dst;
      int unsigned                        pick[$];
      f = env.next_ip_frame(p, pr);
      if (f == null) begin
        ita_log::error($sformatf("port %0d: no IP frame for routed traffic", p));
        return;
      end
      v6  = pr.presence[ita_pkg::PRES_IPV6];
      dst = {$urandom(), $urandom(), $urandom(), $urandom()};
      if (!v6) dst[127:32] = '0;
      foreach (r_v6[k]) if (r_v6[k] == v6) pick.push_back(k);
      if (pick.size() > 0) begin
        int unsigned        k;
        bit          [63:0] a;
        k = pick[$urandom_range(pick.size()-1)];
        a = ita_route_gen::target_addr(v6, r_key[k], r_len[k]);
        if (v6) dst[127:64] = a;
        else dst[31:0] = a[31:0];
      end
      env.route_frame(f, pr, p, dst, 8'd64);
      f.port = p;
      frames.push_back(f);
    end
  endfunction
endclass
