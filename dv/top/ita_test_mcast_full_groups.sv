// ita_test_mcast_full_groups: every multicast group at full membership at once (multicast
// replicator chapter, "Sizes": one list node per port and group). Every group g of the
// configuration gets NA nodes, every MAC port and the CPU port (queue 0, no pruning, so the
// ingress port gets its copy too), in consecutive nodes g * NA .. g * NA + NA - 1, and a group
// MAC entry in VLAN 1; every write must be taken (TBL_OK) and is checked against the model.
// Then one frame to each group, from the ports in turn, in batches with a drain between them:
// every packet must make NA copies, each delivered byte for byte against the model; at the end
// every counter equals the model's (strict) and the buffer's free count is back at reset.
// Plusargs for shorter runs: +full_groups=<n> sets up the first n groups only,
// +full_groups_frames=<n> sends n frames, frame k to group k modulo the groups. A packet short
// of a copy is printed with the model's verdict on it.
class ita_test_mcast_full_groups extends ita_test_base;
  int unsigned  batch;
  ita_mcast_cfg mcfg;

  function new(ita_env env, int unsigned batch);
    super.new("mcast_full_groups", env);
    this.batch      = batch;
    max_core_cycles = 200000000;
  endfunction

  function logic [47:0] group_mac(int unsigned g);
    return 48'h01_00_5E_40_00_00 | 48'(g);
  endfunction

  virtual task body();
    int unsigned        ng;
    int unsigned        na;
    int unsigned        full;
    int unsigned        nf;
    logic        [31:0] v;
    mcfg = new(env);
    // The table set-up runs on an idle block: the port clocks stop meanwhile (the AXI4-Lite
    // master keeps its random delays).
    env.port_clocks_stop();
    mcfg.wait_ready();
    ng = mcfg.mc.n_groups;
    na = env.np + 1;
    // +full_groups=<n>: the first n groups only (a shorter run of the same set-up).
    if ($value$plusargs("full_groups=%d", full) && full != 0 && full < ng) ng = full;
    // +full_groups_frames=<n>: n frames, frame k to group k modulo the groups (one per group).
    if (!$value$plusargs("full_groups_frames=%d", nf) || nf == 0) nf = ng;
    for (int unsigned g = 0; g < ng; g++) begin
      for (int unsigned i = 0; i < na; i++) mcfg.write_node(g * na + i, (g + i) % na, 0, 0);
      mcfg.write_group(g, g * na, na, 1'b0);
      mcfg.mac_entry(12'd1, group_mac(g), g, 0, 1'b0);
    end
    // Read back a sample: the first, a middle and the last group.
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned              g;
      ita_pkg::ita_tbl_status_e st;
      g = (k == 0) ? 0 : ((k == 1) ? ng / 2 : ng - 1);
      mcfg.tbl_read(ita_pkg::TBL_MCAST, g, v, st);
      if (st != ita_pkg::TBL_OK || v[13:0] != 14'(g * na) || v[17:14] != 4'(na)) begin
        ita_log::error($sformatf("group %0d reads %08x (%s)", g, v, st.name()));
      end
    end
    ita_log::info($sformatf("%0d groups of %0d members each written", ng, na));
    env.port_clocks_run();
    // Ethernet, IPv4 and UDP frames of random lengths: a random header stack can put bytes
    // that start with 4 or 6 under an MPLS label without room for the IP header they announce,
    // which the parser rightly flags as malformed and the resolver drops (no copy to count).
    foreach (env.seq[p]) begin
      env.seq[p].ipv4_udp      = 1'b1;
      env.seq[p].w_known       = 0;
      env.seq[p].w_unknown     = 1;
      env.seq[p].w_cpu         = 0;
      env.seq[p].w_same        = 0;
      env.seq[p].pct_malformed = 0;
      env.seq[p].pct_err       = 0;
      env.seq[p].pct_err_mid   = 0;
      env.seq[p].pct_runt      = 0;
    end
    for (int unsigned k = 0; k < nf; k++) begin
      ita_frame           f;
      int unsigned        p;
      logic        [47:0] da;
      p  = k % env.np;
      f  = env.seq[p].next();
      da = group_mac(k % ng);
      for (int unsigned b = 0; b < 6; b++) f.data[b] = da[47-8*b-:8];
      f.err  = 1'b0;
      f.desc = {f.desc, " full-groups"};
      env.ports[p].send(f);
      if ((k + 1) % batch == 0 || k + 1 == nf) begin
        while (env.drivers_pending() > 0) cycles(100);
        env.drain(20000, 4000000, 1'b0);
      end
    end
    env.drain();
    env.check_counters(1'b1, 1'b1);
    env.regs.rd(ita_reg_addr_pkg::A_FREE_CELLS, v);
    if (v != ita_pkg::ita_num_cells(env.cfg)) begin
      ita_log::error(
          $sformatf("%0d cells free at the end, reset value %0d", v, ita_pkg::ita_num_cells(env.cfg)
          ));
    end
    full = 0;
    foreach (env.verdicts[i]) begin
      if (env.verdicts[i].copies.size() == na) full++;
      else ita_log::info($sformatf("short packet: %s", env.verdicts[i].sprint()));
    end
    ita_log::info($sformatf(
                  "%0d packets with %0d copies each (of %0d frames); %0d copies in all",
                  full,
                  na,
                  nf,
                  mcfg.mc.n_copies
                  ));
    // Packets short of a copy: a figure (make perf), an error when not zero.
    figure("mcast_full_groups_short_packets", $sformatf("%0d", nf - full), "packets", "0",
           full == nf);
    if (env.sb.pending() != 0) ita_log::error("copies still pending at the end");
  endtask
endclass
