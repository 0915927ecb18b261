// ita_mcast_model: multicast groups, flooding and mirroring in the reference model, written
// from the multicast replicator chapter ("Group table", "List memory", "Request and the
// copies it makes") and the action resolver chapter (rules 6g0, 6b0, 6g, the flood modes,
// rule 10 and the priority of forward, trap, mirror and drop). It holds the group table, the
// list nodes and the 0x0700 registers as the tests wrote them, gives the resolver model the
// group, flood and mirror fields of a decision, and turns a replicated decision into its
// copies in slot order: group nodes in list order (disabled ports and a pruned ingress port
// skipped), or the flood ports in ascending order, or the one forwarded copy, then the mirror
// copy. Each copy is an ita_expect of its own (port, queue, mirror flag) that the scoreboard
// expects in order per (egress port, ingress port, queue) among replicated copies.
// A group rewritten while frames run: the test gives the model every version the group will
// have (versions_open) before the frames start; a frame to the group may then take the copies
// of any one version, so each copy records the versions that make it (ver_mask) and is
// optional unless every version makes it. The replicator check (ita_rep_check) keeps the
// versions whose copies are exactly the queues and mirror flags the block's copy port sent
// (ver_fit) and withdraws the other copies; check_versions() then requires of every such
// packet that its delivered copies are those of one of them (never a mixture of lists).
typedef class ita_resolver_model;

class ita_mcast_model;
  typedef struct {
    int unsigned base;
    int unsigned count;
    bit          prune;
  } group_t;

  typedef struct {
    int unsigned port;
    int unsigned queue;
    int unsigned edit_idx;
  } node_t;

  // One copy of a packet as the slot order makes it.
  typedef struct {
    int unsigned port;
    int unsigned queue;
    bit          mirror;
    int unsigned edit_idx;  // the copy's edit index for the packet editor (0: no edit)
  } copy_t;

  ita_pkg::ita_cfg_t cfg;
  int unsigned       np;
  int unsigned       qpp;
  int unsigned       n_groups;
  int unsigned       n_nodes;
  int unsigned       max_nodes;
  group_t            groups[int unsigned];  // written entries; every other group is empty
  node_t             nodes[int unsigned];  // written nodes; every other node is port 0, queue 0
  // Versions of a group in change (entry and members), while versions_on[g] is set.
  typedef struct {
    bit          prune;
    int unsigned count;
    node_t       n[16];
  } version_t;
  version_t versions[int unsigned][$];
  bit versions_on[int unsigned];
  ita_expect ver_pkts[$];  // packets replicated from a group in change
  // Registers (0x0700 - 0x07FF).
  ita_pkg::ita_flood_mode_e flood_mode;
  bit bcast_flood;
  bit flood_grp_en[ita_pkg::MAX_PORTS + 1];
  int unsigned flood_grp[ita_pkg::MAX_PORTS + 1];
  bit mirror_ingress[ita_pkg::MAX_PORTS + 1];
  bit mirror_enable;
  int unsigned mirror_port;
  int unsigned mirror_queue;
  // Statistics of the model's decisions since the last reset.
  longint unsigned n_replicated;
  longint unsigned n_rebound;
  longint unsigned n_copies;
  longint unsigned n_mirrored;
  longint unsigned n_flooded;
  longint unsigned n_empty;

  function new(ita_pkg::ita_cfg_t cfg);
    this.cfg = cfg;
    np = cfg.num_ports;
    qpp = cfg.queues_per_port;
    n_groups = cfg.mcast_groups;
    // One node per port and group (multicast replicator chapter, "Sizes"), at least 64.
    n_nodes   = (cfg.mcast_groups * (cfg.num_ports + 1) > 64) ? cfg.mcast_groups * (cfg.num_ports + 1)
                                                             : 64;
    max_nodes = cfg.num_ports + 1;
    reset();
  endfunction

  // Reset: the clear sweep empties every group and node; every register field is 0.
  function void reset();
    groups.delete();
    nodes.delete();
    versions.delete();
    versions_on.delete();
    ver_pkts.delete();
    flood_mode    = ita_pkg::FLOOD_ALL;
    bcast_flood   = 1'b0;
    mirror_enable = 1'b0;
    mirror_port   = 0;
    mirror_queue  = 0;
    foreach (flood_grp_en[p]) begin
      flood_grp_en[p]   = 1'b0;
      flood_grp[p]      = 0;
      mirror_ingress[p] = 1'b0;
    end
    n_replicated = 0;
    n_rebound    = 0;
    n_copies     = 0;
    n_mirrored   = 0;
    n_flooded    = 0;
    n_empty      = 0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Table writes and their legality (both tables: TBL_ERR_RANGE writes nothing)
  // ---------------------------------------------------------------------------------------

  function bit group_legal(int unsigned g, int unsigned base, int unsigned count);
    return g < n_groups && count <= max_nodes && base + count <= n_nodes;
  endfunction

  function bit node_legal(int unsigned n, int unsigned port, int unsigned queue);
    return n < n_nodes && port <= np && queue < qpp;
  endfunction

  function void write_group(int unsigned g, int unsigned base, int unsigned count, bit prune);
    group_t e;
    e.base    = base;
    e.count   = count;
    e.prune   = prune;
    groups[g] = e;
  endfunction

  function void write_node(int unsigned n, int unsigned port, int unsigned queue,
                           int unsigned edit_idx);
    node_t e;
    e.port     = port;
    e.queue    = queue;
    e.edit_idx = edit_idx;
    nodes[n]   = e;
  endfunction

  function group_t group(int unsigned g);
    group_t e;
    if (groups.exists(g)) return groups[g];
    e.base  = 0;
    e.count = 0;
    e.prune = 1'b0;
    return e;
  endfunction

  function node_t node(int unsigned n);
    node_t e;
    if (nodes.exists(n)) return nodes[n];
    e.port     = 0;
    e.queue    = 0;
    e.edit_idx = 0;
    return e;
  endfunction

  // A version of group g from its members.
  function void add_version(int unsigned g, bit prune, int unsigned ports[$],
                            int unsigned queues[$], int unsigned edits[$]);
    version_t v;
    v.prune = prune;
    v.count = ports.size();
    foreach (ports[i]) begin
      v.n[i].port     = ports[i];
      v.n[i].queue    = queues[i];
      v.n[i].edit_idx = edits[i];
    end
    versions[g].push_back(v);
  endfunction

  // The edit index of the first node of group g with this port and queue (0 if none).
  function int unsigned member_edit(int unsigned g, int unsigned port, int unsigned queue);
    group_t gr;
    gr = group(g);
    for (int unsigned i = 0; i < gr.count; i++) begin
      if (node(gr.base + i).port == port && node(gr.base + i).queue == queue)
        return node(gr.base + i).edit_idx;
    end
    return 0;
  endfunction

  // The group's present version (the table as written), as a version.
  function void add_version_current(int unsigned g);
    group_t      gr;
    int unsigned ports [$];
    int unsigned queues[$];
    int unsigned edits [$];
    gr = group(g);
    for (int unsigned i = 0; i < gr.count; i++) begin
      ports.push_back(node(gr.base + i).port);
      queues.push_back(node(gr.base + i).queue);
      edits.push_back(node(gr.base + i).edit_idx);
    end
    add_version(g, gr.prune, ports, queues, edits);
  endfunction

  function void versions_open(int unsigned g);
    versions_on[g] = 1'b1;
  endfunction

  function void versions_close(int unsigned g);
    versions_on.delete(g);
    versions.delete(g);
  endfunction

  // Every packet of a group in change took exactly one version, among those that fit the
  // block's copy port (ver_fit, where the replicator probe saw the packet's copies): the block's
  // copy count N is that version's number of copies, and the ports of the delivered
  // copies are ports of that version's copies, as often at most as it names them (a copy may
  // have been refused). Ports, not queues: copies of one packet on one port may carry the same
  // bytes, so the scoreboard may have bound a copy to another version's entry of its packet.
  // The first version that fits is taken: the copies of it that the scoreboard bound keep
  // their binding (copies of one port differ in queue and may differ in bytes: a member's
  // edit, a mirror's trap header), a delivered copy bound to another version's copy goes to
  // the first unbound copy of the picked version on its port (n_rebound counts them), the
  // version's other copies are drops, and the copies of other versions were never made. Run
  // after the frames of the change have drained. Returns the number of packets that fit no
  // version.
  function int unsigned check_versions(ita_resolver_model res);
    int unsigned bad;
    bad = 0;
    foreach (ver_pkts[i]) begin
      ita_expect   e;
      int          pick;
      int unsigned got  [int unsigned];
      e = ver_pkts[i];
      foreach (e.copies[j]) begin
        if (!e.copies[j].matched) continue;
        if (!got.exists(e.copies[j].dst_port)) got[e.copies[j].dst_port] = 0;
        got[e.copies[j].dst_port]++;
      end
      pick = -1;
      for (int v = 0; v < 32 && (e.ver_all >> v) != 0; v++) begin
        copy_t       c    [$];
        int unsigned have [int unsigned];
        bit          fits;
        if (e.ver_fit != 0 && !e.ver_fit[v]) continue;
        slot_copies(e, res, v, c);
        fits = (e.rep_handoff != 1 || e.rep_copies == c.size());
        foreach (c[k]) have[c[k].port] = have.exists(c[k].port) ? have[c[k].port] + 1 : 1;
        foreach (got[p]) if (!have.exists(p) || have[p] < got[p]) fits = 1'b0;
        if (fits) begin
          pick = v;
          break;
        end
      end
      if (pick < 0) begin
        bad++;
        if (bad <= 5) begin
          ita_log::error(
              $sformatf(
              "copies of %s are of no single version (block: %0d copies)", e.sprint(), e.rep_copies
              ));
        end
        continue;
      end
      // The scoreboard's binding stands where it bound a copy of the picked version (copies of
      // one port may differ in bytes: a member's edit, a mirror's trap header); the delivered
      // copies it bound to copies of other versions go to the version's unbound copies of
      // their port, in slot order.
      foreach (e.copies[j]) begin
        ita_expect c;
        c          = e.copies[j];
        c.optional = !c.ver_mask[pick];
        if (c.matched && !c.optional) got[c.dst_port]--;
        else c.matched = 1'b0;
      end
      foreach (e.copies[j]) begin
        ita_expect c;
        c = e.copies[j];
        if (!c.optional && !c.matched && got.exists(c.dst_port) && got[c.dst_port] > 0) begin
          c.matched = 1'b1;
          got[c.dst_port]--;
          n_rebound++;
        end
      end
    end
    ver_pkts.delete();
    return bad;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Resolver: floods and mirrors
  // ---------------------------------------------------------------------------------------

  // The flood decision of rules 6b0 and 6g for a frame of lookup VID vid from port lport.
  function void flood(ita_expect e, logic [11:0] vid, int unsigned lport, int unsigned queue);
    ita_pkg::ita_flood_mode_e m;
    m = flood_mode;
    if (m == ita_pkg::FLOOD_PORT && lport <= np && flood_grp_en[lport]) begin
      set_group(e, flood_grp[lport], queue);
    end else begin
      set_forward(e, queue);
      e.flood = 1'b1;
    end
  endfunction

  function void set_group(ita_expect e, int unsigned g, int unsigned queue);
    set_forward(e, queue);
    e.mcast       = 1'b1;
    e.mcast_group = g;
  endfunction

  // A group or flood forward: dst_port 0, queue as rule 7 (qid as the queue manager forms it).
  function void set_forward(ita_expect e, int unsigned queue);
    e.deliver     = 1'b1;
    e.dst_port    = 0;
    e.queue_id    = queue;
    e.qid         = queue;
    e.has_qid     = 1'b1;
    e.trap        = 1'b0;
    e.trap_reason = ita_pkg::TRAP_NONE;
  endfunction

  // Rule 10 on a forward that rule 5 or 6 made; entry_mirror: the destination entry's or the
  // next hop's mirror bit (0 where the rule used neither).
  function void mirror_rule(ita_expect e, int unsigned lport, bit entry_mirror,
                            ita_resolver_model res);
    if (!e.deliver || e.trap) return;
    if (!mirror_enable || mirror_port > np || !res.port_enabled(mirror_port)) return;
    if (!((lport <= np && mirror_ingress[lport]) || entry_mirror)) return;
    e.mirror      = 1'b1;
    e.mirror_port = mirror_port;
    if (mirror_port == np) e.trap_reason = ita_pkg::TRAP_MIRROR;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Replicator: the copies of a replicated packet
  // ---------------------------------------------------------------------------------------

  // Group g's node copies for a frame of port src, in list order (ver >= 0: that version of
  // a group in change).
  function void group_copies(int unsigned g, int unsigned src, ita_resolver_model res, int ver,
                             ref copy_t c[$]);
    group_t gr;
    c.delete();
    if (g >= n_groups) return;
    gr = group(g);
    if (ver >= 0) begin
      gr.count = versions[g][ver].count;
      gr.prune = versions[g][ver].prune;
    end
    for (int unsigned i = 0; i < gr.count; i++) begin
      node_t n;
      copy_t k;
      n = (ver >= 0) ? versions[g][ver].n[i] : node(gr.base + i);
      if (!res.port_enabled(n.port)) continue;
      if (gr.prune && n.port == src) continue;
      k.port     = n.port;
      k.queue    = n.queue;
      k.mirror   = 1'b0;
      k.edit_idx = n.edit_idx;
      c.push_back(k);
    end
  endfunction

  // The slot order of a decision: group or flood or the one forwarded copy, then the mirror.
  function void slot_copies(ita_expect e, ita_resolver_model res, int ver, ref copy_t c[$]);
    copy_t k;
    c.delete();
    if (e.mcast) begin
      group_copies(e.mcast_group, e.logical_port, res, ver, c);
    end else if (e.flood) begin
      for (int unsigned p = 0; p < np; p++) begin
        if (p == e.logical_port || !res.port_enabled(p) || !e.flood_ports[p]) continue;
        k.port     = p;
        k.queue    = e.queue_id % qpp;
        k.mirror   = 1'b0;
        k.edit_idx = 0;
        c.push_back(k);
      end
    end else begin
      k.port     = e.dst_port;
      k.queue    = e.queue_id;
      k.mirror   = 1'b0;
      k.edit_idx = e.l3_forward ? e.nexthop : 0;
      c.push_back(k);
    end
    if (e.mirror) begin
      k.port     = e.mirror_port;
      k.queue    = mirror_queue % qpp;
      k.mirror   = 1'b1;
      k.edit_idx = 0;
      c.push_back(k);
    end
  endfunction

  function bit in_change(ita_expect e);
    return e.mcast && versions_on.exists(e.mcast_group);
  endfunction

  function ita_expect make_copy(ita_expect e, copy_t k, bit optional);
    ita_expect c;
    c              = new(e.in);
    c.parsed       = e.parsed;
    c.pr           = e.pr;
    c.ingress_port = e.ingress_port;
    c.logical_port = e.logical_port;
    c.deliver      = 1'b1;
    c.dst_port     = k.port;
    c.queue_id     = k.queue;
    c.qid          = k.port * qpp + k.queue;
    c.has_qid      = 1'b1;
    // A copy to the CPU port leaves with the trap header: the packet's trap reason (TRAP_MIRROR
    // when its mirror goes to the CPU, else TRAP_NONE) and the copy's mirror flag.
    c.trap         = (k.port == np);
    c.trap_reason  = e.trap_reason;
    c.mirror_copy  = k.mirror;
    c.is_copy      = 1'b1;
    // The packet editor edits the copy through its own edit index (ita_switch_model).
    c.l3_forward   = (k.edit_idx != 0);
    c.nexthop      = k.edit_idx;
    c.optional     = optional;
    c.parent       = e;
    c.bridged_vid  = e.bridged_vid;
    return c;
  endfunction

  // Fills e.copies for a decision the queue manager hands to the replicator. For a group in
  // change the copies are the union of its versions' copies, each with the versions that make
  // it.
  function void replicate(ita_expect e, ita_resolver_model res);
    copy_t cur[$];
    e.replicated = 1'b1;
    e.copies.delete();
    if (in_change(e)) begin
      int unsigned nv;
      nv        = versions[e.mcast_group].size();
      e.ver_all = (1 << nv) - 1;
      for (int v = 0; v < nv; v++) begin
        bit used[int];
        slot_copies(e, res, v, cur);
        foreach (cur[i]) begin
          int at;
          at = -1;
          foreach (e.copies[j]) begin
            if (!used.exists(
                    j
                ) && e.copies[j].dst_port == cur[i].port && e.copies[j].queue_id == cur[i].queue &&
                    e.copies[j].mirror_copy == cur[i].mirror) begin
              at = j;
              break;
            end
          end
          if (at < 0) begin
            e.copies.push_back(make_copy(e, cur[i], 1'b1));
            at = e.copies.size() - 1;
          end
          used[at] = 1'b1;
          e.copies[at].ver_mask |= (1 << v);
        end
      end
      foreach (e.copies[j]) e.copies[j].optional = (e.copies[j].ver_mask != e.ver_all);
      ver_pkts.push_back(e);
    end else begin
      slot_copies(e, res, -1, cur);
      foreach (cur[i]) e.copies.push_back(make_copy(e, cur[i], 1'b0));
    end
    n_replicated++;
    n_copies += e.copies.size();
    if (e.mirror) n_mirrored++;
    if (e.flood) n_flooded++;
    if (e.copies.size() == 0) n_empty++;
  endfunction
endclass
