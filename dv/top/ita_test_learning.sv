// ita_test_learning: hardware learning at the top level, against the model, which learns from
// the same frames by the exact-match chapter's rules ("Hardware learning"). Phases, each
// drained before the next so that the model's frame-order learning and the block's queued
// learning agree:
// 1. one MAC under several VLANs in every table position: CPU inserts of one MAC in six VLANs
//    (bucket places) and writes by index of the same MAC in two more VLANs into CAM entries,
//    each to another port; frames to every {VLAN, MAC} go to its own port;
// 2. learning from traffic: learning on, stations on every MAC port send to unknown
//    addresses (trapped); then frames between the stations are forwarded to the learned
//    ports. As learn_rx_error (phases 1 and 2 only, then strict counters), every station is
//    followed by a frame with a tuser error from another address, which must not be learned;
// 3. station moves: stations send from another port, the station-move trap on half of the
//    ports: trapped there with TRAP_STATION_MOVE, forwarded elsewhere, learned in both cases;
// 4. static entries: a static station sending from another port is never moved (trapped
//    where the trap is on);
// 5. the learn limit of one port: two of four new stations learned, two refused and counted;
// 6. a learn to the entry being looked up in the same cycle: a continuous stream to one
//    station while it moves between two ports; frames in the window may take either port.
// After every phase: learned entries per port, LEARN_NEW, LEARN_MOVES, LEARN_LOST_LIMIT, no
// learn lost (IRQ_RAW) and a SEARCH of every model entry; the scoreboard checks every frame;
// strict counters at the end.
class ita_test_learning extends ita_test_base;
  int unsigned per_port;
  bit          rx_error_only;  // learn_rx_error: phases 1 and 2 with errored frames only

  function new(ita_env env, int unsigned per_port, bit rx_error_only = 1'b0);
    super.new("learning", env);
    if (rx_error_only) name = "learn_rx_error";
    this.per_port      = per_port;
    this.rx_error_only = rx_error_only;
  endfunction

  function logic [47:0] unknown_dst();
    return {8'h06, 8'($urandom()), $urandom()};
  endfunction

  task automatic settle(string phase);
    logic [31:0] raw;
    env.drain(20000, 2000000, 1'b0);
    cycles(500);
    env.check_learning(phase);
    env.check_mac_table(phase);
    // No phase offers more new stations than the learn queue holds, so no learn is lost.
    env.regs.rd(ita_reg_addr_pkg::A_IRQ_RAW, raw);
    if (raw[ita_ctrl_pkg::IRQ_LEARN_LOST])
      ita_log::error($sformatf("%s: IRQ_RAW.learn_lost set, a learn was lost", phase));
  endtask

  // Phase 1: one MAC in eight VLANs, six in buckets, two in the CAM.
  task automatic vlans_everywhere();
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 47:0] m;
    logic                     [ 11:0] vids   [8];
    logic                     [ 23:0] index;
    logic                     [  1:0] resp;
    logic                     [127:0] rdata;
    int unsigned                      port_of[8];
    m = 48'h02_77_00_00_00_01;
    for (int i = 0; i < 8; i++) begin
      vids[i]    = 12'(10 + 7 * i);
      port_of[i] = (i + 1) % env.np;
    end
    for (int i = 0; i < 6; i++) begin
      env.mac_insert(vids[i], m, port_of[i], 1'b0, st);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("VLAN %0d insert: %s", vids[i], st.name()));
    end
    for (int i = 6; i < 8; i++) begin
      env.regs.tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_WRITE,
                   24'(env.cfg.mac_entries + env.cfg.mac_cam_entries - 1 - (i - 6)),
                   ita_regs::mac_entry_bits(vids[i], m, port_of[i], 1'b0), 3, 0, 1'b0, resp, st,
                   index, rdata);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("CAM write: %s", st.name()));
      else env.model.mac.insert(vids[i], m, port_of[i], 1'b0);
    end
    // From a port that is none of the eight, in every VLAN, and in a VLAN without an entry.
    for (int r = 0; r < 3; r++) begin
      for (int i = 0; i < 8; i++) begin
        int unsigned src;
        src = (port_of[i] + 1) % env.np;
        env.ports[src].send(ita_learn_frames::make(
                            src, ita_learn_frames::station_mac(9, src), m, vids[i]));
      end
      env.ports[0].send(ita_learn_frames::make(0, ita_learn_frames::station_mac(9, 0), m, 12'd9));
    end
    settle("one MAC in eight VLANs");
  endtask

  virtual task body();
    ita_station               st_list    [$];
    int unsigned              trap_ports;
    ita_pkg::ita_tbl_status_e st;
    env.set_miss_policy(ita_pkg::MISS_TRAP);
    vlans_everywhere();
    // Phase 2: learning from traffic.
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1, 1'b0);
    // One new station per port at a time, then a pause: a burst of more new stations than the
    // learn queue holds loses learns, which learn_rate measures and this test must not see.
    for (int unsigned i = 0; i < per_port; i++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        ita_station        s;
        logic       [11:0] vid;
        vid = (i % 2 == 0) ? 12'd1 : 12'd100;
        s   = new(vid, ita_learn_frames::station_mac(p, i), p, 1'b0);
        st_list.push_back(s);
        env.ports[p].send(ita_learn_frames::make(p, s.mac, unknown_dst(), vid));
        // An errored frame from a station that must stay unknown.
        if (rx_error_only) begin
          env.ports[p].send(ita_learn_frames::make(
                            p, ita_learn_frames::station_mac(p + 16, i), unknown_dst(), vid, 1'b1));
        end
      end
      cycles(400);
    end
    settle("learning from traffic");
    for (int unsigned p = 0; p < env.np && rx_error_only; p++) begin
      for (int unsigned i = 0; i < per_port; i++) begin
        ita_pkg::ita_mac_entry_t        e;
        logic                    [23:0] index;
        env.regs.mac_search((i % 2 == 0) ? 12'd1 : 12'd100, ita_learn_frames::station_mac(p + 16, i
                            ), st, index, e);
        if (st != ita_pkg::TBL_ERR_MISS)
          ita_log::error($sformatf("station of an errored frame on port %0d learned", p));
      end
    end
    if (rx_error_only) begin
      env.drain();
      env.check_counters(1'b1, 1'b0);
      return;
    end
    // Frames between the stations.
    for (int r = 0; r < 2; r++) begin
      foreach (st_list[i]) begin
        ita_station d;
        d = st_list[$urandom_range(st_list.size()-1)];
        if (d.vid != st_list[i].vid) continue;
        env.ports[st_list[i].port].send(ita_learn_frames::make(
                                        st_list[i].port, st_list[i].mac, d.mac, d.vid));
      end
    end
    settle("forwarding to learned stations");
    // Phase 3: station moves, the trap on the lower half of the ports.
    trap_ports = env.np / 2;
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1, p < trap_ports);
    foreach (st_list[i]) begin
      int unsigned q;
      if (i % 3 != 0) continue;
      q = (st_list[i].port + 1 + $urandom_range(env.np - 2)) % env.np;
      env.ports[q].send(ita_learn_frames::make(q, st_list[i].mac, unknown_dst(), st_list[i].vid));
      st_list[i].port = q;
      cycles(100);
    end
    settle("station moves");
    // Phase 4: a static station is never moved.
    begin
      ita_station s;
      s = new(12'd1, 48'h02_55_00_00_00_01, env.np - 1, 1'b1);
      env.mac_insert(s.vid, s.mac, s.port, 1'b1, st);
      for (int unsigned p = 0; p + 1 < env.np; p++) begin
        env.ports[p].send(ita_learn_frames::make(p, s.mac, unknown_dst(), s.vid));
      end
      settle("static entry");
    end
    // Phase 5: learn limit of port 1: two more entries.
    begin
      int unsigned have;
      env.regs.learned(1, have);
      env.set_learn_limit(1, 16'(have + 2));
      for (int unsigned i = 0; i < 4; i++) begin
        env.ports[1].send(ita_learn_frames::make(
                          1, ita_learn_frames::station_mac(40, i), unknown_dst(), 12'd1));
      end
      settle("learn limit");
      if (env.model.n_learn_limit == 0) ita_log::error("learn limit: no learn was refused");
      env.set_learn_limit(1, 16'hFFFF);
    end
    race();
    env.drain();
    env.check_learning("end");
    env.check_counters(1'b1, 1'b0);
  endtask

  // Phase 6: the target station moves between ports a and b while ports other than a and b
  // send to it continuously. Frames in each window may take either port.
  task automatic race();
    bit          [59:0] k;
    logic        [47:0] tm;
    int unsigned        port_a;
    int unsigned        port_b;
    int unsigned        cur;
    int unsigned        n_src;
    tm     = 48'h02_EE_00_00_00_07;
    port_a = env.np - 1;
    port_b = env.np - 2;
    n_src  = env.np - 2;
    k      = ita_mac_table_model::key(12'd1, tm);
    env.ports[port_a].send(ita_learn_frames::make(port_a, tm, unknown_dst(), 12'd1));
    settle("race target learned");
    cur = port_a;
    for (int unsigned w = 0; w < 4; w++) begin
      int unsigned nxt;
      nxt = (cur == port_a) ? port_b : port_a;
      for (int unsigned p = 0; p < n_src; p++) begin
        for (int j = 0; j < 40; j++) begin
          env.ports[p].send(ita_learn_frames::make(
                            p, ita_learn_frames::station_mac(50 + p, 0), tm, 12'd1, 1'b0, 60));
        end
      end
      cycles(300);
      env.model.res.alt_ports[k] = (16'd1 << port_a) | (16'd1 << port_b);
      cycles(200);
      env.ports[nxt].send(ita_learn_frames::make(nxt, tm, unknown_dst(), 12'd1));
      cycles(1200);
      env.model.res.alt_ports.delete(k);
      env.drain(20000, 2000000, 1'b0);
      cur = nxt;
    end
    settle("race");
  endtask
endclass
