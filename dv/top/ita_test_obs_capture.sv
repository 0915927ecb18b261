// ita_test_obs_capture: the capture buffer against the observability model (trigger key of the
// parse result and decision at their interfaces, match and mask, both modes, every entry's
// header bytes and metadata, CAP_STATUS, CAP_INDEX, CAP_MATCHES, interrupts 6 and 7).
// Until-full captures with triggers on each field class, each with its mask: destination MAC,
// source MAC, VID, ethertype, ingress port, an IP address bit, protocol, a bit of each L4 port,
// presence bit, malformed flag, action with reason, egress port and queue, a queue alone, and
// an empty mask (every frame). Random traffic with errors, malformed stacks and every kind of
// destination runs while the entries already written are read and compared. Ring captures with
// N = 5 frames after a trigger and with N past the buffer (acts as CAP_ENTRIES - 1). Then two
// groups with MAC entries (one entry with the mirror action) and ingress mirroring of port 1:
// triggers on the mcast bit, the mirror bit, both, mirror without mcast, and a mask that
// ignores them, in both modes (each must see a match). Arm then stop (done without interrupt).
// Every capture ends quiet with the state registers, every written entry and the interrupt bits
// against the model. At the end every counter against the model.
class ita_test_obs_capture extends ita_test_obs_base;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_00_00_10;
  localparam logic [47:0] GROUP_MAC_MIRRORED = 48'h01_00_5E_00_00_11;
  localparam int unsigned MIRROR_PORT = 1;
  int unsigned  per_port;
  ita_mcast_cfg mcfg;

  function new(ita_env env, int unsigned per_port);
    super.new("obs_capture", env);
    this.per_port = per_port;
  endfunction

  static function logic [511:0] field(int unsigned lsb, int unsigned width, logic [127:0] v);
    logic [511:0] k;
    k = '0;
    for (int unsigned i = 0; i < width; i++) k[lsb+i] = v[i];
    return k;
  endfunction

  static function logic [511:0] ones(int unsigned lsb, int unsigned width);
    return field(lsb, width, '1);
  endfunction

  // Random traffic on every port; entries already written are read while it runs.
  task automatic traffic_and_reads(int unsigned n, string when);
    foreach (env.ports[p]) env.send_random(p, n);
    while (env.drivers_pending() > 0) begin
      logic        [31:0] st;
      int unsigned        k;
      cycles(400);
      orr.rd(ita_reg_addr_pkg::A_CAP_STATUS, st);
      k = st[25:16];
      // Entries 0 .. k - 1 are written (until full: never written again while armed).
      if (!om.cap.mode_ring && k > 0) begin
        int unsigned i;
        i = $urandom_range(k - 1);
        if (i < om.cap.count) cap_check_entry(i, {when, ", read under traffic"});
      end
    end
    env.drain(20000, 2000000, 1'b0);
    quiet();
  endtask

  task automatic one_capture(string when, logic [511:0] match, logic [511:0] mask, bit ring,
                             int unsigned post, int unsigned n);
    int unsigned trig0;
    int unsigned done0;
    cap_set_key(match, mask);
    cap_arm(ring, 1'b0, 1'b0, post);
    trig0 = om.cap.n_irq_trigger;
    done0 = om.cap.n_irq_done;
    traffic_and_reads(n, when);
    cap_check_status(when);
    cap_check_entries(when);
    irq_expect(when, om.cap.n_irq_trigger != trig0, om.cap.n_irq_done != done0, 1'b0);
    ita_log::info($sformatf(
                  "%s: %0d matches, %0d entries, triggered %0d, done %0d",
                  when,
                  om.cap.n_matches,
                  om.cap.count,
                  om.cap.triggered,
                  om.cap.done
                  ));
  endtask

  // Groups 0 and 1 on ports 0, 2 and the last one (none on the mirror port, ingress pruned),
  // MAC entries naming them in VLAN 1 (group 1's entry with the mirror action), frames from
  // port 1 mirrored to port 1, queue 1. A mirror copy is then never on a port of another copy
  // of its packet (port 1 has no member, and a frame of port 1 is not forwarded to port 1), so
  // the scoreboard can tell the copies apart. The sequences send to the group MACs as to
  // stations (listed four times each, on port 1 so that ports 0, 2 and 3 pick them).
  task automatic mcast_mirror_setup();
    int unsigned ports [$];
    int unsigned queues[$];
    mcfg = new(env);
    mcfg.wait_ready();
    ports = '{0, 2, env.np - 1};
    for (int g = 0; g < 2; g++) begin
      queues.delete();
      foreach (ports[i]) queues.push_back($urandom_range(env.qpp - 1));
      mcfg.set_group(g, ports, queues, 1'b1);
    end
    mcfg.mac_entry(12'd1, GROUP_MAC, 0, 0, 1'b0);
    mcfg.mac_entry(12'd1, GROUP_MAC_MIRRORED, 1, 0, 1'b1);
    mcfg.set_mirror(1'b1, MIRROR_PORT, 1);
    mcfg.set_mirror_ingress(1 << MIRROR_PORT);
    for (int k = 0; k < 4; k++) begin
      foreach (env.seq[p]) begin
        ita_station s;
        s = new(12'd1, GROUP_MAC, MIRROR_PORT);
        env.seq[p].stations.push_back(s);
        s = new(12'd1, GROUP_MAC_MIRRORED, MIRROR_PORT);
        env.seq[p].stations.push_back(s);
      end
    end
    mcfg.check_tables("multicast and mirror set-up");
  endtask

  // A capture that must see at least one match.
  task automatic capture_matched(string when, logic [511:0] match, logic [511:0] mask, bit ring,
                                 int unsigned post, int unsigned n);
    one_capture(when, match, mask, ring, post, n);
    if (om.cap.n_matches == 0) ita_log::error($sformatf("%s: no frame matched", when));
  endtask

  virtual task body();
    logic        [47:0] sta;
    logic        [47:0] stb;
    int unsigned        n_trig;
    int unsigned        n_mc;
    env.install_stations(3, 1);
    mixed_traffic(2, 70, 1'b0);
    sta = env.stations[2].mac;
    stb = env.seq[1].own_mac;
    // After reset: idle, nothing held.
    cap_check_status("after reset");
    // Until full, one field class at a time.
    one_capture("dmac", field(0, 48, sta), ones(0, 48), 1'b0, 0, per_port);
    one_capture("smac", field(48, 48, stb), ones(48, 48), 1'b0, 0, per_port);
    one_capture("vid 100", field(96, 12, 100), ones(96, 12), 1'b0, 0, per_port);
    one_capture("ethertype IPv6", field(108, 16, 16'h86DD), ones(108, 16), 1'b0, 0, per_port);
    one_capture("ingress port 2", field(124, 4, 2), ones(124, 4), 1'b0, 0, per_port);
    one_capture("src_ip bit 0 and dst_ip bit 1", field(128, 1, 1) | field(257, 1, 1), field(
                128, 1, 1) | field(257, 1, 1), 1'b0, 0, per_port);
    one_capture("ip_proto TCP", field(384, 8, 6), ones(384, 8), 1'b0, 0, per_port);
    one_capture("l4_dst_port bit 0 clear", field(408, 1, 0), ones(408, 1), 1'b0, 0, per_port);
    one_capture("l4_src_port bit 1 set", field(393, 1, 1), ones(393, 1), 1'b0, 0, per_port);
    one_capture("presence VLAN0", field(424 + ita_pkg::PRES_VLAN0, 1, 1), ones(
                424 + ita_pkg::PRES_VLAN0, 1), 1'b0, 0, per_port);
    one_capture("malformed", field(435, 1, 1), ones(435, 1), 1'b0, 0, per_port);
    one_capture("fragmented or not", field(436, 1, 0), field(437, 11, 0), 1'b0, 0, per_port / 2);
    one_capture("trap on DMAC miss", field(448, 2, ita_pkg::ACT_TRAP) | field(
                450, 5, ita_pkg::TRAP_DMAC_MISS), ones(448, 7), 1'b0, 0, per_port);
    one_capture("drop reason SMAC invalid", field(448, 2, ita_pkg::ACT_DROP) | field(
                450, 5, ita_pkg::DROP_SMAC_INVALID), ones(448, 7), 1'b0, 0, per_port);
    one_capture("egress port 1 queue 0", field(448, 2, ita_pkg::ACT_FORWARD) | field(455, 4, 1
                ) | field(459, 3, 0), ones(448, 2) | ones(455, 7), 1'b0, 0, per_port);
    one_capture("forward to queue 1", field(448, 2, ita_pkg::ACT_FORWARD) | field(459, 3, 1), ones(
                448, 2) | ones(459, 3), 1'b0, 0, per_port);
    one_capture("every frame", '0, '0, 1'b0, 0, per_port / 2);
    // A reserved key bit set in the mask and in the match: nothing matches.
    one_capture("reserved bit", field(500, 1, 1), ones(500, 1), 1'b0, 0, per_port / 2);
    if (om.cap.n_matches != 0) ita_log::error("a frame matched a reserved key bit of 1");
    // Ring mode.
    one_capture("ring, 5 after an IPv4 trigger", field(424 + ita_pkg::PRES_IPV4, 1, 1), ones(
                424 + ita_pkg::PRES_IPV4, 1), 1'b1, 5, per_port);
    one_capture("ring, 300 after (acts as entries - 1)", field(124, 4, 3), ones(124, 4), 1'b1, 300,
                per_port);
    one_capture("ring, trigger on the first frame", '0, '0, 1'b1, 0, per_port / 4 + 1);
    // The decision's mcast (462) and mirror (463) bits, with at least 12 frames per port and
    // capture, so that each of these captures sees a match in the short Edge-switch run.
    n_mc = (per_port < 12) ? 12 : per_port;
    mcast_mirror_setup();
    capture_matched("mcast", field(462, 1, 1), ones(462, 1), 1'b0, 0, n_mc);
    capture_matched("mirror", field(463, 1, 1), ones(463, 1), 1'b0, 0, n_mc);
    capture_matched("mcast and mirror", field(462, 2, 3), ones(462, 2), 1'b0, 0, n_mc);
    capture_matched("mirror, not mcast", field(462, 2, 2), ones(462, 2), 1'b0, 0, n_mc);
    capture_matched("mcast and mirror set, masked out; ingress port 2", field(462, 2, 3) | field(
                    124, 4, 2), ones(124, 4), 1'b0, 0, n_mc / 2);
    capture_matched("ring, 5 after an mcast trigger", field(462, 1, 1), ones(462, 1), 1'b1, 5,
                    n_mc);
    capture_matched("ring, 3 after a trigger on mcast and mirror", field(462, 2, 3), ones(462, 2),
                    1'b1, 3, n_mc);
    // Arm, then stop: done without an interrupt.
    cap_set_key(field(0, 48, 48'h0F_0F_0F_0F_0F_0F), ones(0, 48));
    cap_arm(1'b0, 1'b0, 1'b0, 0);
    orr.cap_stop(1'b0, 1'b0, 1'b0);
    om.cap.stop();
    cap_check_status("stopped");
    irq_expect("stopped", 1'b0, 1'b0, 1'b0);
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    ita_log::info($sformatf("%0d capture entries checked", n_cap_entries_checked));
    if (n_cap_entries_checked == 0) ita_log::error("no capture entry was checked");
  endtask
endclass
