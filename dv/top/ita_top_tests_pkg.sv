// ita_top_tests_pkg: the top-level tests, one class per file, and ita_make_test, which maps
// a +TEST= name to a test object for the configuration the testbench was built with (null
// when the test does not exist or does not apply to the configuration).
`timescale 1ps / 1ps
package ita_top_tests_pkg;
  import ita_pkg::*;
  import ita_env_pkg::*;
  import ita_reg_addr_pkg::*;

`ifdef ITA_REG_TABLE
  `include "ita_reg_table.svh"
`endif
  `include "ita_test_registers.sv"
  `include "ita_test_random_unicast.sv"
  `include "ita_test_line_rate.sv"
  `include "ita_test_burst_accept.sv"
  `include "ita_test_collision_bp.sv"
  `include "ita_test_idle_latency.sv"
  `include "ita_test_cpu_write_race.sv"
  `include "ita_test_drain_held_frame.sv"
  `include "ita_test_ingress_overflow.sv"
  `include "ita_test_counters.sv"
  `include "ita_test_rx_error.sv"
  `include "ita_test_exhaustion.sv"
  `include "ita_test_mac_fill.sv"
  `include "ita_sw_port.sv"
  `include "ita_test_sw_driver.sv"
  `include "ita_test_line_rate_sweep.sv"
  `include "ita_test_incast_7to1.sv"
  `include "ita_learn_frames.sv"
  `include "ita_test_learning.sv"
  `include "ita_test_aging.sv"
  `include "ita_test_learn_rate.sv"
  `include "ita_test_buffer_tables.sv"
  `include "ita_test_queue_tables.sv"
  `include "ita_test_table_repair.sv"
  `include "ita_test_flush_deep_queue.sv"
  `include "ita_test_l3_base.sv"
  `include "ita_test_snapshot_live.sv"
  `include "ita_test_table_access_live.sv"
  `include "ita_test_tbl_timeout.sv"
  `include "ita_test_tbl_owner_stall.sv"
  `include "ita_test_fast_table_read.sv"
  `include "ita_test_axil_pipelined.sv"
  `include "ita_test_ctrl_reset_midaccess.sv"
  `include "ita_test_axil_reset_stall.sv"
  `include "ita_test_counter_read.sv"
  `include "ita_test_routing.sv"
  `include "ita_test_ecmp.sv"
  `include "ita_test_line_rate_ecmp.sv"
  `include "ita_test_lag.sv"
  `include "ita_test_line_rate_lag.sv"
  `include "ita_test_parse_depth.sv"
  `include "ita_acl_cfg.sv"
  `include "ita_test_acl.sv"
  `include "ita_test_acl_line_rate.sv"
  `include "ita_test_acl_counter_status.sv"
  // Multicast, flooding and mirroring.
  `include "ita_mcast_cfg.sv"
  `include "ita_vlan_cfg.sv"
  `include "ita_test_multicast.sv"
  `include "ita_test_mcast_rate.sv"
  `include "ita_test_mcast_paused_port.sv"
  `include "ita_test_mcast_desc_exhaustion.sv"
  `include "ita_test_mcast_exhaustion.sv"
  `include "ita_test_mcast_driver.sv"
  `include "ita_test_mcast_full_group.sv"
  `include "ita_test_mcast_full_groups.sv"
  `include "ita_vlan_case.sv"
  `include "ita_test_acl_driver.sv"
  `include "ita_test_vlan_bridging.sv"
  `include "ita_test_line_rate_vlan.sv"
  `include "ita_test_edit.sv"
  `include "ita_test_line_rate_edited.sv"
  // Observability unit.
  `include "ita_test_obs_base.sv"
  `include "ita_test_obs_watermark.sv"
  `include "ita_test_obs_hist.sv"
  `include "ita_test_obs_capture.sv"
  `include "ita_test_obs_freeze.sv"
  `include "ita_test_obs_trace.sv"
  `include "ita_test_trace_under_load.sv"
  `include "ita_test_obs_counters.sv"
  `include "ita_test_counter_write.sv"
  `include "ita_test_sched.sv"
  `include "ita_test_sched_corner.sv"
  `include "ita_test_dwrr_sporadic.sv"
  `include "ita_test_port_reset_midframe.sv"
  `include "ita_test_oversize_drop_bytes.sv"
  `include "ita_test_inject_bad_src_port.sv"
  `include "ita_test_core_reset_egress.sv"
  `include "ita_test_egress_port_reset_tail.sv"
  `include "ita_test_tbl_write_all.sv"
  // Simulation runs (make sim): pcap files and scenarios.
  `include "ita_scenario_cfg.sv"
  `include "ita_test_sim.sv"

  // Frames per port of the observability tests' traffic phases: +obs_per_port=<n>, else dflt.
  function automatic int unsigned obs_per_port(int unsigned dflt);
    int unsigned n;
    if ($value$plusargs("obs_per_port=%d", n) && n > 0) return n;
    return dflt;
  endfunction

  function automatic ita_test_base ita_make_test(string name, ita_env env, ita_config_e config_sel);
    bit edge_cfg;
    edge_cfg = (config_sel == ITA_CONFIG_EDGE_SWITCH);
    case (name)
      "registers": begin
        ita_test_registers t;
        t = new(env);
        return t;
      end
      "random_unicast": begin
        ita_test_random_unicast t;
        t = new(env, edge_cfg ? 240 : 160);
        return t;
      end
      "line_rate": begin
        ita_test_line_rate t;
        if (!edge_cfg) return null;
        t = new(env, name, 20000, 1'b0);
        return t;
      end
      "line_rate_mixed": begin
        ita_test_line_rate t;
        if (!edge_cfg) return null;
        t = new(env, name, 20000, 1'b1);
        return t;
      end
      "collision_bp": begin
        ita_test_collision_bp t;
        if (!edge_cfg) return null;
        t = new(env);
        return t;
      end
      "burst_accept": begin
        ita_test_burst_accept t;
        if (!edge_cfg) return null;
        t = new(env);
        return t;
      end
      "idle_latency": begin
        ita_test_idle_latency t;
        if (!edge_cfg) return null;
        t = new(env);
        return t;
      end
      "idle_latency_routed": begin
        ita_test_idle_latency t;
        if (!edge_cfg) return null;
        t = new(env, name, 1'b1);
        return t;
      end
      "buffer_tables": begin
        ita_test_buffer_tables t;
        t = new(env, edge_cfg ? 150 : 160);
        return t;
      end
      "queue_tables": begin
        ita_test_queue_tables t;
        t = new(env, edge_cfg ? 40 : 24, edge_cfg ? 100 : 120);
        return t;
      end
      "table_repair": begin
        ita_test_table_repair t;
        t = new(env, edge_cfg ? 12 : 8, edge_cfg ? 60 : 60);
        return t;
      end
      "flush_deep_queue": begin
        ita_test_flush_deep_queue t;
        if (!edge_cfg) return null;
        t = new(env, 3, 670, 40);
        return t;
      end
      "snapshot_live": begin
        ita_test_snapshot_live t;
        t = new(env, 16, edge_cfg ? 400 : 250);
        return t;
      end
      "table_access_live": begin
        ita_test_table_access_live t;
        t = new(env, 3, edge_cfg ? 400 : 250, edge_cfg ? 100 : 70);
        return t;
      end
      "tbl_timeout", "tbl_timeout_owner": begin
        ita_test_tbl_timeout t;
        t = new(env, name, edge_cfg ? 400 : 250, edge_cfg ? 100 : 70, name == "tbl_timeout_owner");
        return t;
      end
      "tbl_owner_stall": begin
        ita_test_tbl_owner_stall t;
        // Lab-min: half the frames to known stations, so that each egress port is offered
        // about 73 % of what it sends of back-to-back 60-byte frames (test plan, "Verification
        // closure"): with 70 % the buffer fills in a long enough run whatever the owners do.
        t = new(env, edge_cfg ? 400 : 250, edge_cfg ? 100 : 50);
        return t;
      end
      "fast_table_read": begin
        ita_test_fast_table_read t;
        t = new(env, edge_cfg ? 400 : 250, edge_cfg ? 100 : 70);
        return t;
      end
      "axil_pipelined": begin
        ita_test_axil_pipelined t;
        t = new(env, 40);
        return t;
      end
      "ctrl_reset_midaccess": begin
        ita_test_ctrl_reset_midaccess t;
        t = new(env, 60);
        return t;
      end
      "axil_reset_stall": begin
        ita_test_axil_reset_stall t;
        t = new(env);
        return t;
      end
      "counter_write": begin
        ita_test_counter_write t;
        t = new(env, edge_cfg ? 20 : 30, edge_cfg ? 4000 : 1200);
        return t;
      end
      "counter_read": begin
        ita_test_counter_read t;
        t = new(env, edge_cfg ? 40 : 60);
        return t;
      end
      "cpu_write_race": begin
        ita_test_cpu_write_race t;
        t = new(env);
        return t;
      end
      "drain_held_frame": begin
        ita_test_drain_held_frame t;
        t = new(env);
        return t;
      end
      "ingress_overflow": begin
        ita_test_ingress_overflow t;
        t = new(env);
        return t;
      end
      "counters": begin
        ita_test_counters t;
        t = new(env, edge_cfg ? 60 : 60);
        return t;
      end
      "rx_error": begin
        ita_test_rx_error t;
        t = new(env, edge_cfg ? 30 : 30);
        return t;
      end
      "exhaustion": begin
        ita_test_exhaustion t;
        t = new(env);
        return t;
      end
      "mac_fill": begin
        ita_test_mac_fill t;
        t = new(env, 90.0);
        return t;
      end
      "sim", "sim_scenario", "scenario_routing", "scenario_mcast", "scenario_sched",
      "scenario_learn": begin
        ita_test_sim t;
        t = new(env, name);
        return t;
      end
      "sw_driver": begin
        ita_test_sw_driver t;
        t = new(env);
        return t;
      end
      "line_rate_sweep": begin
        ita_test_line_rate_sweep t;
        int unsigned             none[$];
        if (!edge_cfg) return null;
        t = new(env, name, "line_rate_sweep_worst_drops", "line_rate_sweep_worst_len", 2000, none);
        return t;
      end
      "line_rate_vlan_untag": begin
        ita_test_line_rate_vlan t;
        if (!edge_cfg) return null;
        t = new(
            env,
            name,
            "line_rate_64b_vlan_untag_drops",
            "",
            $test$plusargs(
                "vlan_full"
            ) ? 20000 : 4000,
            '{64},
            1'b0
        );
        return t;
      end
      "line_rate_vlan_tag_sweep", "line_rate_vlan_untag_sweep": begin
        ita_test_line_rate_vlan t;
        int unsigned            lens  [$];
        int unsigned            part;
        int unsigned            parts;
        bit                     push;
        if (!edge_cfg) return null;
        push = (name == "line_rate_vlan_tag_sweep");
        // +vlan_lens=all: every length from 60 to 200 (make perf, in +sweep_parts parts);
        // otherwise, for make test, a sample at and around the word boundaries (tagging), or
        // the lengths whose untagged copies keep their word count (69, 95, 128, 133, 135) and
        // those beside them that end a word earlier (65, 68, 132).
        if ($test$plusargs("vlan_lens=all")) begin
          if (!$value$plusargs("sweep_part=%d", part)) part = 0;
          if (!$value$plusargs("sweep_parts=%d", parts)) parts = 1;
          for (int unsigned n = 60; n <= 200; n++) if ((n - 60) % parts == part) lens.push_back(n);
        end else if (push) begin
          lens = '{60, 64, 65, 125, 128, 192, 200};
        end else begin
          lens = '{65, 68, 69, 95, 128, 132, 133, 135};
        end
        t = new(env, name, {name, "_worst_drops"}, {name, "_worst_len"}, 2000, lens, push);
        return t;
      end
      "line_rate_65b": begin
        ita_test_line_rate_sweep t;
        if (!edge_cfg) return null;
        t = new(env, name, "line_rate_65b_drops", "", 20000, '{65});
        return t;
      end
      "incast_7to1": begin
        ita_test_incast_7to1 t;
        if (!edge_cfg) return null;
        t = new(env, 200);
        return t;
      end
      "learning": begin
        ita_test_learning t;
        t = new(env, edge_cfg ? 4 : 2);
        return t;
      end
      "learn_rx_error": begin
        ita_test_learning t;
        t = new(env, edge_cfg ? 4 : 2, 1'b1);
        return t;
      end
      "aging": begin
        ita_test_aging t;
        t = new(env, edge_cfg ? 4 : 2);
        return t;
      end
      "learn_rate": begin
        ita_test_learn_rate t;
        if (!edge_cfg) return null;
        t = new(env, 1200);
        return t;
      end
      "acl": begin
        ita_test_acl t;
        t = new(env, edge_cfg ? 120 : 150);
        return t;
      end
      "acl_driver": begin
        ita_test_acl_driver t;
        t = new(env);
        return t;
      end
      "acl_counter_status": begin
        ita_test_acl_counter_status t;
        t = new(env);
        return t;
      end
      "acl_line_rate": begin
        ita_test_acl_line_rate t;
        if (!edge_cfg) return null;
        t = new(env, 2500);
        return t;
      end
      "routing": begin
        ita_test_routing t;
        t = new(env, edge_cfg ? 60 : 60);
        return t;
      end
      "ecmp": begin
        ita_test_ecmp t;
        t = new(env, edge_cfg ? 400 : 120, 3);
        return t;
      end
      "line_rate_ecmp": begin
        ita_test_line_rate_ecmp t;
        if (!edge_cfg) return null;
        t = new(env, 40000);
        return t;
      end
      "lag": begin
        ita_test_lag t;
        t = new(env, edge_cfg ? 300 : 100, 3);
        return t;
      end
      "line_rate_lag": begin
        ita_test_line_rate_lag t;
        if (!edge_cfg) return null;
        t = new(env, 40000);
        return t;
      end
      "parse_depth": begin
        ita_test_parse_depth t;
        t = new(env);
        return t;
      end
      // Drained every 64 frames in Edge-switch, every 2 in Lab-min (256 cells: a batch's
      // copies must fit the buffer and the admission limits, the run is strict).
      "mcast_full_groups": begin
        ita_test_mcast_full_groups t;
        t = new(env, edge_cfg ? 64 : 2);
        return t;
      end
      "vlan_bridging": begin
        ita_test_vlan_bridging t;
        t = new(env, edge_cfg ? 2 : 3);
        return t;
      end
      "multicast": begin
        ita_test_multicast t;
        t = new(env, edge_cfg ? 40 : 60);
        return t;
      end
      "mcast_desc_exhaustion": begin
        ita_test_mcast_desc_exhaustion t;
        t = new(env, edge_cfg ? 4000 : 1500, edge_cfg ? 5000 : 200, edge_cfg ? 1500 : 150);
        return t;
      end
      "mcast_paused_port": begin
        ita_test_mcast_paused_port t;
        if (!edge_cfg) return null;
        t = new(env, 3000);
        return t;
      end
      "mcast_rate": begin
        ita_test_mcast_rate t;
        if (!edge_cfg) return null;
        t = new(env, 4000);
        return t;
      end
      "mcast_driver": begin
        ita_test_mcast_driver t;
        t = new(env, 40);
        return t;
      end
      "mcast_full_group": begin
        ita_test_mcast_full_group t;
        t = new(env, 8 * env.np);
        return t;
      end
      "mcast_exhaustion": begin
        ita_test_mcast_exhaustion t;
        t = new(env);
        return t;
      end
      "edit": begin
        ita_test_edit t;
        t = new(env, edge_cfg ? 60 : 80);
        return t;
      end
      "line_rate_edited": begin
        ita_test_line_rate_edited t;
        if (!edge_cfg) return null;
        t = new(env, 20000);
        return t;
      end
      // Observability unit. +obs_per_port=<n> sets the frames per port of a traffic phase
      // (the Edge-switch lines of the test list run short phases).
      "obs_watermark": begin
        ita_test_obs_watermark t;
        t = new(env, obs_per_port(edge_cfg ? 40 : 60));
        return t;
      end
      "obs_hist": begin
        ita_test_obs_hist t;
        t = new(env, obs_per_port(edge_cfg ? 40 : 60));
        return t;
      end
      "obs_capture": begin
        ita_test_obs_capture t;
        t = new(env, obs_per_port(edge_cfg ? 30 : 40));
        return t;
      end
      "obs_freeze": begin
        ita_test_obs_freeze t;
        t = new(env, obs_per_port(edge_cfg ? 30 : 40));
        return t;
      end
      "obs_trace": begin
        ita_test_obs_trace t;
        t = new(env);
        return t;
      end
      "trace_under_load": begin
        ita_test_trace_under_load t;
        t = new(env);
        return t;
      end
      "obs_counters": begin
        ita_test_obs_counters t;
        t = new(env, obs_per_port(edge_cfg ? 60 : 120));
        return t;
      end
      // Scheduler at the top level: functional in both configurations (weights 1 and 127 on
      // two DWRR queues), and in Edge-switch the figure (weights 1 to 127 over six DWRR queues).
      "sched_top": begin
        ita_test_sched t;
        t = new(env, name, 700, edge_cfg ? 5 : 1, '{1, 127}, 1'b0);
        return t;
      end
      "sched_top_perf": begin
        ita_test_sched t;
        if (!edge_cfg) return null;
        t = new(env, name, 5600, 1, '{1, 16, 32, 64, 100, 127}, 1'b1);
        return t;
      end
      "sched_corner": begin
        ita_test_sched_corner t;
        t = new(env, 3000);
        return t;
      end
      // A sporadic weight-127 DWRR queue against two backlogged ones (three DWRR queues below
      // the top queue).
      "port_reset_midframe": begin
        ita_test_port_reset_midframe t;
        t = new(env);
        return t;
      end
      "oversize_drop_bytes": begin
        ita_test_oversize_drop_bytes t;
        t = new(env);
        return t;
      end
      "inject_bad_src_port": begin
        ita_test_inject_bad_src_port t;
        t = new(env);
        return t;
      end
      "core_reset_egress": begin
        ita_test_core_reset_egress t;
        t = new(env);
        return t;
      end
      "egress_port_reset_tail": begin
        ita_test_egress_port_reset_tail t;
        t = new(env);
        return t;
      end
      "tbl_write_all": begin
        ita_test_tbl_write_all t;
        t = new(env);
        return t;
      end
      "dwrr_sporadic": begin
        ita_test_dwrr_sporadic t;
        t = new(env, name, edge_cfg ? 4 : 0);
        return t;
      end
      default: return null;
    endcase
  endfunction
endpackage
