// ita_test_mcast_driver: multicast groups, flooding and mirroring set up by the software driver
// (sw/ita_driver.c) through DPI-C (ita_sw_port), Lab-min. ita_mcast_init reports the table
// sizes of the configuration; groups are created, given members (ita_mcast_member_add: at the
// end of the list), read back (ita_mcast_group_read), and checked after every change against
// the driver's documented semantics through the table access (the group entry's count and
// prune flag, and each of its list nodes in order); the reference model takes the lists so
// checked. Group MAC entries (ita_mac_insert_action, one of them mirrored), flooding
// (ita_flood_config, ita_flood_group_set) and mirroring to the CPU port (ita_mirror_config,
// ingress mirroring of port 0) are set by the driver too. Random mixed traffic then runs
// while members are removed from one group and added to another (each packet to those groups
// must take the old or the new list); finally a group is deleted (its frames end as
// DROP_MCAST_EMPTY), every counter must equal the model's, and every cell is free.
class ita_test_mcast_driver extends ita_test_multicast;
  int unsigned exp_ports[int unsigned] [$];  // members per group, as the driver keeps them
  int unsigned exp_queues[int unsigned][$];
  int unsigned exp_edits[int unsigned] [$];
  bit          exp_prune[int unsigned];

  function new(ita_env env, int unsigned frames_per_phase);
    super.new(env, frames_per_phase, "mcast_driver");
  endfunction

  task automatic drv(input int fn, input int a0 = 0, input int a1 = 0, input int a2 = 0,
                     input int a3 = 0, input longint a64 = 0, input string what = "");
    int rc;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, a64, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("driver %s: rc %0d", what, rc));
  endtask

  // The block's group g against the expected members, then into the model.
  task automatic load_group(int unsigned g);
    int unsigned count;
    mcfg.load_checked(g, exp_ports[g], exp_queues[g], exp_edits[g], exp_prune[g]);
    count = exp_ports[g].size();
    // The driver's own read-back.
    drv(ita_sw_port::SW_MCAST_GROUP_READ, g, .what("group read"));
    if (ita_sw_out(0) != count || ita_sw_out(1) != exp_prune[g]) begin
      ita_log::error(
          $sformatf(
          "ita_mcast_group_read %0d: %0d members prune %0d", g, ita_sw_out(0), ita_sw_out(1)));
    end
    for (int unsigned i = 0; i < count && i < 24; i++) begin
      int unsigned b;
      b = (ita_sw_out(2 + i / 4) >> (8 * (i % 4))) & 8'hFF;
      if (b[3:0] != exp_ports[g][i] || b[6:4] != exp_queues[g][i]) begin
        ita_log::error($sformatf("ita_mcast_group_read %0d member %0d: %02x", g, i, b));
      end
    end
  endtask

  task automatic create(int unsigned g, bit prune);
    drv(ita_sw_port::SW_MCAST_GROUP_CREATE, g, prune, .what("group create"));
    exp_ports[g].delete();
    exp_queues[g].delete();
    exp_edits[g].delete();
    exp_prune[g] = prune;
  endtask

  task automatic add(int unsigned g, int unsigned port, int unsigned queue, int edit_idx = -1);
    int unsigned e;
    e = (edit_idx < 0) ? $urandom_range(4095) : edit_idx;
    drv(ita_sw_port::SW_MCAST_MEMBER_ADD, g, port, queue, e, .what("member add"));
    exp_ports[g].push_back(port);
    exp_queues[g].push_back(queue);
    exp_edits[g].push_back(e);
  endtask

  // Removes the first member with this port and queue.
  task automatic remove(int unsigned g, int unsigned port, int unsigned queue);
    drv(ita_sw_port::SW_MCAST_MEMBER_REMOVE, g, port, queue, .what("member remove"));
    foreach (exp_ports[g][i]) begin
      if (exp_ports[g][i] == port && exp_queues[g][i] == queue) begin
        exp_ports[g].delete(i);
        exp_queues[g].delete(i);
        exp_edits[g].delete(i);
        break;
      end
    end
  endtask

  task automatic mac_group(logic [47:0] mac, int unsigned g, bit mirror);
    int unsigned a3;
    a3 = 1 | (int'(mirror) << 1) | (g << 16);
    drv(ita_sw_port::SW_MAC_INSERT_ACTION, 3, 1, 0, a3, longint'(mac), "MAC insert action");
    if (ita_sw_out(1) != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("MAC insert action: status %0d", ita_sw_out(1)));
      return;
    end
    begin
      ita_pkg::ita_mac_entry_t e;
      e                                                           = '0;
      e.mirror                                                    = mirror;
      e.group                                                     = 10'(g);
      e.mcast                                                     = 1'b1;
      e.valid                                                     = 1'b1;
      e.is_static                                                 = 1'b1;
      e.key.vid                                                   = 12'd1;
      e.key.mac                                                   = mac;
      env.model.mac.entries[ita_mac_table_model::key(12'd1, mac)] = e;
    end
    group_mac.push_back(mac);
  endtask

  virtual task body();
    int unsigned new_edit;
    mcfg = new(env);
    drv(ita_sw_port::SW_INIT, .what("init"));
    drv(ita_sw_port::SW_MCAST_INIT, 1000, .what("mcast init"));
    if (ita_sw_out(
            0
        ) != mcfg.mc.n_groups || ita_sw_out(
            1
        ) != mcfg.mc.n_nodes || ita_sw_out(
            2
        ) != mcfg.mc.max_nodes) begin
      ita_log::error($sformatf(
                     "ita_mcast_init: %0d groups, %0d nodes, %0d per group",
                     ita_sw_out(
                         0
                     ),
                     ita_sw_out(
                         1
                     ),
                     ita_sw_out(
                         2
                     )
                     ));
    end
    env.install_stations(3, 1);
    // Groups 1 and 2 through the driver, each checked after every change.
    create(1, 1'b1);
    add(1, 0, 1);
    add(1, 2, 0);
    add(1, env.np, 0);
    add(1, 3, env.qpp - 1);
    load_group(1);
    create(2, 1'b0);
    add(2, 1, 2 % env.qpp);
    add(2, 3, 3 % env.qpp);
    load_group(2);
    mac_group(48'h01_00_5E_10_00_01, 1, 1'b1);
    mac_group(48'h01_00_5E_10_00_02, 2, 1'b0);
    // Flooding of every port but the ingress port, broadcasts too; mirror to the CPU port of
    // port 0's forwards and of the mirrored group entry.
    drv(ita_sw_port::SW_FLOOD_CONFIG, ita_pkg::FLOOD_ALL, 1, .what("flood config"));
    mcfg.mc.flood_mode  = ita_pkg::FLOOD_ALL;
    mcfg.mc.bcast_flood = 1'b1;
    drv(ita_sw_port::SW_FLOOD_GROUP, 3, 0, 2, .what("flood group"));
    drv(ita_sw_port::SW_MIRROR_CONFIG, 1, env.np, 1, 1, .what("mirror config"));
    foreach (mcfg.mc.mirror_ingress[p]) mcfg.mc.mirror_ingress[p] = (p == 0);
    mcfg.mc.mirror_enable = 1'b1;
    mcfg.mc.mirror_port   = env.np;
    mcfg.mc.mirror_queue  = 1;
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    run_phase("driver set-up", frames_per_phase);
    // Members removed from group 1 and added to group 2 while frames run.
    mcfg.mc.add_version_current(1);
    mcfg.mc.add_version_current(2);
    // Each version with the edit indices its nodes will hold: the present members keep theirs,
    // the member added to group 2 gets new_edit.
    new_edit = $urandom_range(4095);
    mcfg.mc.add_version(1, 1'b1, '{0, env.np, 3}, '{1, 0, env.qpp - 1},
                        '{
                            mcfg.mc.member_edit(1, 0, 1),
                            mcfg.mc.member_edit(1, env.np, 0),
                            mcfg.mc.member_edit(1, 3, env.qpp - 1)
                        });
    mcfg.mc.add_version(1, 1'b1, '{0, env.np}, '{1, 0},
                        '{mcfg.mc.member_edit(1, 0, 1), mcfg.mc.member_edit(1, env.np, 0)});
    mcfg.mc.add_version(2, 1'b0, '{1, 3, 0}, '{2 % env.qpp, 3 % env.qpp, 0},
                        '{
                            mcfg.mc.member_edit(2, 1, 2 % env.qpp),
                            mcfg.mc.member_edit(2, 3, 3 % env.qpp),
                            new_edit
                        });
    mcfg.mc.versions_open(1);
    mcfg.mc.versions_open(2);
    traffic_knobs(1'b0);
    w_unicast = 20;
    w_group   = 60;
    send_mix(frames_per_phase);
    cycles(2000);
    remove(1, 2, 0);
    cycles(1500);
    remove(1, 3, env.qpp - 1);
    cycles(1500);
    add(2, 0, 0, new_edit);
    while (env.drivers_pending() > 0) cycles(200);
    env.drain(20000, 4000000, 1'b0);
    if (mcfg.mc.check_versions(env.model.res) != 0) ita_log::error("member changes: mixed lists");
    mcfg.mc.versions_close(1);
    mcfg.mc.versions_close(2);
    load_group(1);
    load_group(2);
    // Group 2 deleted: its frames now have no copy (but a mirror of port 0's).
    drv(ita_sw_port::SW_MCAST_GROUP_DELETE, 2, .what("group delete"));
    exp_ports[2].delete();
    exp_queues[2].delete();
    exp_edits[2].delete();
    begin
      logic                     [31:0] v;
      ita_pkg::ita_tbl_status_e        st;
      mcfg.tbl_read(ita_pkg::TBL_MCAST, 2, v, st);
      exp_prune[2] = v[18];  // the driver's documentation leaves the flag of an empty group open
    end
    load_group(2);
    run_phase("group deleted", frames_per_phase / 2);
    env.drain();
    env.check_counters(1'b0, 1'b1);
    check_free("at the end");
    ita_log::info($sformatf(
                  "%0d driver calls, %0d register accesses; %0d replicated, %0d empty, %0d rebound",
                  ita_sw_port::n_calls,
                  ita_sw_port::n_accesses,
                  mcfg.mc.n_replicated,
                  mcfg.mc.n_empty,
                  mcfg.mc.n_rebound
                  ));
    ita_log::info($sformatf("block drops:%s", mcfg.drop_summary()));
    if (mcfg.mc.n_replicated == 0 || mcfg.mc.n_empty == 0 || mcfg.mc.n_mirrored == 0) begin
      ita_log::error("check did not run: no group, empty group or mirror copy");
    end
  endtask
endclass
