// ita_test_mcast_full_group: packets that fill every copy slot of the multicast replicator
// (multicast replicator chapter, "Request and the copies it makes": NA nodes, every MAC port
// and the CPU port, plus the mirror copy, NA + 1 copies, the buffer manager's reference limit),
// against the reference model. Two full groups (every port once, random queues, no pruning, so
// that the ingress port gets its copy too; nonzero edit indices, so that a group copy and the
// unedited mirror copy on one port differ in bytes): group 0's MAC entry is mirrored, group
// 1's is not. One frame at a time from every port in turn (so that copies on one port in two
// queues cannot be confused), each drained before the next: frames to group 0 with the mirror
// destination on the CPU port (told apart from the group's CPU copy by the trap header's
// mirror flag) or on a MAC port, frames to group 1 with and without ingress mirroring of their
// port. Every packet's copy count N (ita_rep_check) and every copy are checked, all delivered;
// at the end every counter equals the model's (strict), and at least one packet of NA + 1
// copies must have been made for each mirror destination kind.
class ita_test_mcast_full_group extends ita_test_base;
  localparam logic [47:0] MAC_MIRRORED = 48'h01_00_5E_00_00_40;
  localparam logic [47:0] MAC_PLAIN = 48'h01_00_5E_00_00_41;
  int unsigned  frames;
  ita_mcast_cfg mcfg;

  function new(ita_env env, int unsigned frames);
    super.new("mcast_full_group", env);
    this.frames     = frames;
    max_core_cycles = 4000000;
  endfunction

  // Group g of every MAC port and the CPU port, in random order and queues, edit indices 1 to
  // 4095.
  task automatic full_group(int unsigned g);
    int unsigned ports [$];
    int unsigned queues[$];
    for (int unsigned p = 0; p <= env.np; p++) ports.push_back(p);
    ports.shuffle();
    foreach (ports[i]) begin
      queues.push_back($urandom_range(env.qpp - 1));
      mcfg.next_edits.push_back($urandom_range(4095, 1));
    end
    mcfg.set_group(g, ports, queues, 1'b0);
  endtask

  // A frame of port p to mac: VLAN 1 (the group entries' VLAN), no error, well formed.
  function ita_frame group_frame(int unsigned p, logic [47:0] mac);
    ita_frame f;
    f = env.seq[p].next();
    for (int unsigned b = 0; b < 6; b++) f.data[b] = mac[47-8*b-:8];
    f.desc = {f.desc, " full-group"};
    return f;
  endfunction

  virtual task body();
    int unsigned full_cpu_mirror;
    int unsigned full_port_mirror;
    mcfg = new(env);
    mcfg.wait_ready();
    full_group(0);
    full_group(1);
    mcfg.mac_entry(12'd1, MAC_MIRRORED, 0, 0, 1'b1);
    mcfg.mac_entry(12'd1, MAC_PLAIN, 1, 0, 1'b0);
    mcfg.check_tables("after set-up");
    foreach (env.seq[p]) begin
      env.seq[p].w_known       = 0;
      env.seq[p].w_unknown     = 1;
      env.seq[p].w_cpu         = 0;
      env.seq[p].w_same        = 0;
      env.seq[p].pct_malformed = 0;
    end
    for (int unsigned k = 0; k < frames; k++) begin
      int unsigned p;
      int unsigned kind;
      ita_frame    f;
      p    = k % env.np;
      kind = (k / env.np) % 4;
      // Group 0 is mirrored by its entry, to the CPU port (kind 0) or to a MAC port (kind 1);
      // group 1 by ingress mirroring of port p to the CPU port (kind 2), or not at all (kind 3:
      // NA copies, no mirror).
      case (kind)
        0:       mcfg.set_mirror(1'b1, env.np, $urandom_range(env.qpp - 1));
        1:       mcfg.set_mirror(1'b1, $urandom_range(env.np - 1), $urandom_range(env.qpp - 1));
        2:       mcfg.set_mirror(1'b1, env.np, $urandom_range(env.qpp - 1));
        default: mcfg.set_mirror(1'b0, 0, 0);
      endcase
      mcfg.set_mirror_ingress((kind == 2) ? (1 << p) : '0);
      f = group_frame(p, (kind < 2) ? MAC_MIRRORED : MAC_PLAIN);
      env.ports[p].send(f);
      env.drain(5000, 200000, 1'b0);
      if (env.sb.pending() != 0) begin
        ita_log::error($sformatf("%s: %0d copies not delivered", f.sprint(), env.sb.pending()));
      end
    end
    env.drain();
    env.check_counters(1'b1, 1'b1);
    mcfg.check_tables("at the end");
    full_cpu_mirror  = 0;
    full_port_mirror = 0;
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (!e.replicated || !e.mirror || e.copies.size() != mcfg.mc.max_nodes + 1) continue;
      if (e.rep_handoff != 1 || e.rep_copies != e.copies.size()) continue;
      if (e.mirror_port == env.np) full_cpu_mirror++;
      else full_port_mirror++;
    end
    ita_log::info($sformatf(
                  {
                    "%0d frames in, %0d copies delivered; packets of %0d copies: %0d mirrored to",
                    " the CPU port, %0d to a MAC port"
                  },
                  env.n_in,
                  env.sb.n_matched,
                  mcfg.mc.max_nodes + 1,
                  full_cpu_mirror,
                  full_port_mirror
                  ));
    if (full_cpu_mirror == 0 || full_port_mirror == 0) begin
      ita_log::error("check did not run: no packet filled every copy slot with each mirror kind");
    end
    if (env.rep.n_counted == 0) ita_log::error("check did not run: no copy count was compared");
  endtask
endclass
