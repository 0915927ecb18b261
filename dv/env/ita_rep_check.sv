// ita_rep_check: binds the multicast replicator's hand-offs and copies (ita_rep_obs) to the
// model's replicated verdicts and checks them. A verdict the model replicates enters the
// wait list when its bus packet is bound to it (bus order). Hand-offs come in join order,
// which is bus order: a waiting verdict passed over by a later hand-off was dropped at the
// join (a timing-dependent drop: buffer full, abort on exhaustion), the one with the
// hand-off's tag was handed off. The packets' copies come in hand-off order; each packet's N
// must lie between the model's certain copies and all its possible copies (the optional ones
// of a group in change). For a packet of a group in change, the queues and mirror flags of
// the copies sent must be exactly the copies of one version of the group; the copies of the
// versions not taken are withdrawn from the scoreboard before any copy can leave the block.
// Two versions may copy to one port in different queues with the same bytes, and a MAC port
// frame carries no queue: a withdrawn copy left in the scoreboard would take a copy of
// another queue and pass over that queue's expected frames. The switch model counts a
// verdict by what was found here (rep_handoff).
class ita_rep_check;
  ita_expect waiting[$];  // replicated, bound to a bus packet, no hand-off seen yet
  ita_expect handed[$];  // handed off, copy count not seen yet
  longint unsigned n_bound = 0;
  longint unsigned n_handed = 0;
  longint unsigned n_join_drops = 0;
  longint unsigned n_counted = 0;
  longint unsigned n_errors = 0;
  longint unsigned n_withdrawn = 0;
  longint unsigned n_versions_taken = 0;

  function void bound(ita_expect e);
    if (!e.replicated) return;
    waiting.push_back(e);
    n_bound++;
  endfunction

  function void error(string msg);
    n_errors++;
    ita_log::error($sformatf("replicator: %s", msg));
  endfunction

  function void service();
    while (ita_rep_obs::tags.size() > 0) begin
      ita_pkg::ita_pkt_tag_t tag;
      ita_expect             e;
      tag = ita_rep_obs::tags.pop_front();
      while (waiting.size() > 0 && waiting[0].blk_tag != tag) begin
        waiting[0].rep_handoff = 0;
        n_join_drops++;
        void'(waiting.pop_front());
      end
      if (waiting.size() == 0) begin
        error($sformatf("hand-off of bus tag %0d, which the model does not replicate", tag));
        continue;
      end
      e             = waiting.pop_front();
      e.rep_handoff = 1;
      handed.push_back(e);
      n_handed++;
    end
    while (ita_rep_obs::pkts.size() > 0) begin
      ita_rep_obs::pkt_copies_t r;
      int unsigned              certain;
      ita_expect                e;
      r = ita_rep_obs::pkts.pop_front();
      if (handed.size() == 0) begin
        error($sformatf("a packet of %0d copies without a hand-off", r.n));
        continue;
      end
      e            = handed.pop_front();
      e.rep_copies = r.n;
      n_counted++;
      certain = 0;
      foreach (e.copies[i]) if (!e.copies[i].optional) certain++;
      if (r.n < certain || r.n > e.copies.size()) begin
        error($sformatf(
              "%0d copies of %s (model: %0d to %0d)", r.n, e.sprint(), certain, e.copies.size()));
      end else if (e.ver_all != 0) begin
        take_version(e, r);
      end
    end
    if (ita_rep_obs::n_order_errors != 0) begin
      error($sformatf(
            "%0d copy transfers with the first flag out of place", ita_rep_obs::n_order_errors));
      ita_rep_obs::n_order_errors = 0;
    end
  endfunction

  // A packet of a group in change: each copy sent is bound to the packet's copy of its queue
  // and mirror flag (a multiset: two nodes may name one queue); the versions whose copies are
  // exactly those bound remain possible (ver_fit). A copy sent is certain from now on (it is
  // delivered or counted as refused); a copy not sent is withdrawn: never made, not missing.
  function void take_version(ita_expect e, ita_rep_obs::pkt_copies_t r);
    bit    sent[int];
    string got;
    got = "";
    for (int unsigned k = 0; k < r.n && k < ita_rep_obs::MAX_COPIES; k++) begin
      int at;
      at  = -1;
      got = {got, $sformatf(" %0d%s", r.qid[k], r.mirror[k] ? "m" : "")};
      foreach (e.copies[j]) begin
        if (!sent.exists(
                j
            ) && e.copies[j].qid == r.qid[k] && e.copies[j].mirror_copy == r.mirror[k]) begin
          at = j;
          break;
        end
      end
      if (at < 0) begin
        error($sformatf("copy to queue %0d of %s, which no version makes", r.qid[k], e.sprint()));
        return;
      end
      sent[at] = 1'b1;
    end
    e.ver_fit = 0;
    for (int unsigned v = 0; v < 32 && (e.ver_all >> v) != 0; v++) begin
      bit fits;
      fits = 1'b1;
      foreach (e.copies[j]) if (e.copies[j].ver_mask[v] != sent.exists(j)) fits = 1'b0;
      if (fits) e.ver_fit |= 1 << v;
    end
    if (e.ver_fit == 0) begin
      error($sformatf("copies (queues%s) of %s are of no single version", got, e.sprint()));
      return;
    end
    foreach (e.copies[j]) begin
      ita_expect c;
      c = e.copies[j];
      if (sent.exists(j)) begin
        c.optional = 1'b0;
      end else if (c.matched) begin
        error($sformatf(
              "a frame on port %0d was bound to the copy to queue %0d of %s, %s",
              c.dst_port,
              c.queue_id,
              e.sprint(),
              "which the copy port did not send"
              ));
      end else begin
        c.optional = 1'b1;
        c.missing  = 1'b1;
        n_withdrawn++;
      end
    end
    n_versions_taken++;
  endfunction

  // End of a run, with every frame delivered or given up: the verdicts still waiting were
  // dropped at the join; a handed-off packet without its copies is an error.
  function void settle();
    service();
    foreach (waiting[i]) begin
      waiting[i].rep_handoff = 0;
      n_join_drops++;
    end
    waiting.delete();
    if (handed.size() != 0) begin
      error($sformatf("%0d handed-off packets never got their copies", handed.size()));
      handed.delete();
    end
    if (ita_rep_obs::bound && n_bound != 0 && ita_rep_obs::n_handoffs == 0) begin
      error("check did not run: no hand-off was seen for the replicated packets");
    end
  endfunction

  function void clear();
    waiting.delete();
    handed.delete();
    ita_rep_obs::clear();
  endfunction
endclass
