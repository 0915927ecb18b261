// ita_rep_check: binds the multicast replicator's hand-offs and copy counts (ita_rep_obs) to
// the model's replicated verdicts and checks them. A verdict the model replicates enters the
// wait list when its bus packet is bound to it (bus order). Hand-offs come in join order,
// which is bus order: a waiting verdict passed over by a later hand-off was dropped at the
// join (a timing-dependent drop: buffer full, abort on exhaustion), the one with the
// hand-off's tag was handed off. The copy counts come in hand-off order; each must lie
// between the model's certain copies and all its possible copies (the optional ones of a group
// in change). The switch model counts a verdict by what was found here (rep_handoff).
class ita_rep_check;
  ita_expect       waiting     [$];  // replicated, bound to a bus packet, no hand-off seen yet
  ita_expect       handed      [$];  // handed off, copy count not seen yet
  longint unsigned n_bound                                                                      = 0;
  longint unsigned n_handed                                                                     = 0;
  longint unsigned n_join_drops                                                                 = 0;
  longint unsigned n_counted                                                                    = 0;
  longint unsigned n_errors                                                                     = 0;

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
    while (ita_rep_obs::counts.size() > 0) begin
      int unsigned n;
      int unsigned certain;
      ita_expect   e;
      n = ita_rep_obs::counts.pop_front();
      if (handed.size() == 0) begin
        error($sformatf("a packet of %0d copies without a hand-off", n));
        continue;
      end
      e            = handed.pop_front();
      e.rep_copies = n;
      n_counted++;
      certain = 0;
      foreach (e.copies[i]) if (!e.copies[i].optional) certain++;
      if (n < certain || n > e.copies.size()) begin
        error($sformatf(
              "%0d copies of %s (model: %0d to %0d)", n, e.sprint(), certain, e.copies.size()));
      end
    end
    if (ita_rep_obs::n_order_errors != 0) begin
      error($sformatf(
            "%0d copy transfers with the first flag out of place", ita_rep_obs::n_order_errors));
      ita_rep_obs::n_order_errors = 0;
    end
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
