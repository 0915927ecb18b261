// ita_scoreboard: compares every frame the block transmits with the reference model's
// expectations (the edited frames of the model), byte for byte, on every MAC port and on the CPU trap port (frame bytes and the
// trap header's source port, reason, length, mirror and trace fields).
// A replicated packet (multicast replicator chapter) is expected as its copies, each in a FIFO of
// replicated copies per (egress port, ingress port, queue): copies keep the order of their
// packets per queue, but a unicast frame may pass the copies of an older packet, so the two
// kinds are ordered apart. An optional copy (a group changed in flight) that is passed over is
// not missing.
// Expectations are kept in one FIFO per (egress port, ingress port, queue); a transmitted frame
// must match the head of one of its port's FIFOs. A match further down a FIFO means the frames
// before it were not delivered: they are set aside as missing and must later be explained by
// the block's timing-dependent drop counters (ingress overflow, buffer full, abort on
// exhaustion, admission), or the test fails. A frame that matches nothing is an error.
// Latency (last ingress beat to first egress beat) is kept per frame in core-clock periods.
// Trap timestamps are checked pairwise: the difference of two trap frames' enqueue stamps must
// lie within what their ingress and egress times allow.
class ita_scoreboard;
  int unsigned     np;
  realtime         core_period                                                     = 1600ps;
  int unsigned     search_depth                                                    = 512;
  ita_expect       fifo[int unsigned]            [$];  // key: see key()
  int unsigned     keys_of_port[int unsigned]    [$];  // egress port -> FIFO keys
  ita_expect       missing                   [$];
  ita_expect       delivered                 [$];
  longint unsigned n_expected                                                      = 0;
  longint unsigned n_matched                                                       = 0;
  longint unsigned n_unexpected                                                    = 0;
  longint unsigned n_out_port[int unsigned];
  longint unsigned n_flushed                                                       = 0;
  longint unsigned n_copy_skips                                                    = 0;
  realtime         last_match_time                                                 = 0;
  real             lat_min                                                         = 1.0e30;
  real             lat_max                                                         = 0.0;
  real             lat_sum                                                         = 0.0;
  longint unsigned lat_n                                                           = 0;
  bit              keep_delivered                                                  = 1'b0;
  // With keep_delivered also every frame the block sent, as it sent it, in the order seen.
  ita_frame        sent                      [$];
  // Trap timestamp check state.
  bit              have_prev_trap                                                  = 1'b0;
  longint          prev_ts;
  real             prev_in_cyc;
  real             prev_out_cyc;

  function new(int unsigned np);
    this.np = np;
  endfunction

  static function int unsigned key(int unsigned dst, int unsigned src, int unsigned qid);
    return (dst << 16) | (src << 8) | qid;
  endfunction

  function void add_key(int unsigned dst, int unsigned k);
    if (!fifo.exists(k)) begin
      ita_expect empty[$];
      fifo[k] = empty;
      keys_of_port[dst].push_back(k);
    end
  endfunction

  // FIFO key of the replicated copies of (dst, src, qid).
  static function int unsigned copy_key(int unsigned dst, int unsigned src, int unsigned qid);
    return key(dst, src, qid) | (1 << 24);
  endfunction

  // Registers a frame the model expects to be transmitted (every copy of a replicated one).
  function void expect_frame(ita_expect e);
    int unsigned k;
    if (e.replicated) begin
      foreach (e.copies[i]) begin
        ita_expect c;
        c = e.copies[i];
        n_expected++;
        k = copy_key(c.dst_port, c.ingress_port, c.qid);
        add_key(c.dst_port, k);
        fifo[k].push_back(c);
        c.lists_left = 1;
      end
      return;
    end
    n_expected++;
    k = key(e.dst_port, e.ingress_port, e.qid);
    add_key(e.dst_port, k);
    fifo[k].push_back(e);
    e.lists_left = 1;
    foreach (e.alt_dst[i]) begin
      k = key(e.alt_dst[i], e.ingress_port, e.qid);
      add_key(e.alt_dst[i], k);
      fifo[k].push_back(e);
      e.lists_left++;
    end
  endfunction

  function bit trap_fields_match(ita_expect e, ita_frame f);
    if (!e.trap) return 1'b1;
    return f.trap.src_port == ita_pkg::ita_port_t'(e.logical_port) &&
           f.trap.trap_reason == 5'(e.trap_reason) && f.trap.mirror == e.mirror_copy &&
           f.trap.trace == e.in.inj.trace;
  endfunction

  // Drops already matched alternatives from the front of a FIFO.
  function void clean_head(int unsigned k);
    while (fifo[k].size() > 0 && (fifo[k][0].matched || fifo[k][0].missing)) begin
      void'(fifo[k].pop_front());
    end
  endfunction

  function void observe(ita_frame f);
    int unsigned best_k;
    int          best_depth;
    int unsigned sig;
    best_depth = -1;
    best_k     = 0;
    if (keep_delivered) sent.push_back(f);
    if (!n_out_port.exists(f.port)) n_out_port[f.port] = 0;
    n_out_port[f.port]++;
    if (keys_of_port.exists(f.port)) begin
      foreach (keys_of_port[f.port][i]) begin
        int unsigned k;
        k = keys_of_port[f.port][i];
        clean_head(k);
        for (int d = 0; d < fifo[k].size() && d < search_depth; d++) begin
          ita_expect e;
          e = fifo[k][d];
          if (best_depth >= 0 && d >= best_depth) break;
          if (e.matched || e.missing) continue;
          if (e.out_matches(f) && trap_fields_match(e, f)) begin
            best_depth = d;
            best_k     = k;
            break;
          end
        end
      end
    end
    if (best_depth < 0) begin
      n_unexpected++;
      ita_log::error($sformatf(
                     "port %0d: unexpected frame %s%s",
                     f.port,
                     f.sprint(),
                     f.is_cpu ? $sformatf(
                         " trap hdr %016x", 64'(f.trap)
                     ) : ""
                     ));
      report_near_miss(f);
      return;
    end
    for (int d = 0; d < best_depth; d++) begin
      ita_expect e;
      e = fifo[best_k][0];
      void'(fifo[best_k].pop_front());
      if (e.is_copy && !e.optional && n_copy_skips++ < 10) begin
        ita_log::info($sformatf("  passed over: %s, by %s", e.sprint(), f.sprint()));
      end
      skipped(e);
    end
    begin
      ita_expect e;
      real       lat;
      e          = fifo[best_k].pop_front();
      e.matched  = 1'b1;
      e.out      = f;
      e.out_port = f.port;
      n_matched++;
      last_match_time = $realtime;
      lat             = (f.t_first - e.in.t_last) / core_period;
      lat_sum += lat;
      lat_n++;
      if (lat < lat_min) lat_min = lat;
      if (lat > lat_max) lat_max = lat;
      if (keep_delivered) delivered.push_back(e);
      if (f.is_cpu) check_trap_timestamp(e, f);
    end
  endfunction

  // Explains an unexpected frame: the closest head of its port's FIFOs.
  function void report_near_miss(ita_frame f);
    if (!keys_of_port.exists(f.port)) return;
    foreach (keys_of_port[f.port][i]) begin
      int unsigned k;
      k = keys_of_port[f.port][i];
      if (fifo[k].size() > 0) begin
        ita_log::info($sformatf(
                      "  head of (src %0d, qid %0d): %s, first diff at byte %0d",
                      (k >> 8) & 8'hFF,
                      k & 8'hFF,
                      fifo[k][0].sprint(),
                      fifo[k][0].out_for(
                          f.port
                      ).first_diff(
                          f
                      )
                      ));
      end
    end
  endfunction

  function void check_trap_timestamp(ita_expect e, ita_frame f);
    real    in_cyc;
    real    out_cyc;
    longint ts;
    in_cyc  = e.in.t_last / core_period;
    out_cyc = f.t_first / core_period;
    ts      = longint'(f.trap.timestamp);
    if (have_prev_trap) begin
      longint d;
      d = (ts - prev_ts) & ((longint'(1) << ita_pkg::TIMESTAMP_W) - 1);
      if (d >= (longint'(1) << (ita_pkg::TIMESTAMP_W - 1)))
        d -= longint'(1) << ita_pkg::TIMESTAMP_W;
      if (real'(d) > out_cyc - prev_in_cyc + 2.0 || real'(d) < in_cyc - prev_out_cyc - 2.0) begin
        ita_log::error($sformatf(
                       "trap timestamp %0d after %0d: step %0d outside [%0.1f, %0.1f]",
                       ts,
                       prev_ts,
                       d,
                       in_cyc - prev_out_cyc,
                       out_cyc - prev_in_cyc
                       ));
      end
    end
    have_prev_trap = 1'b1;
    prev_ts        = ts;
    prev_in_cyc    = in_cyc;
    prev_out_cyc   = out_cyc;
  endfunction

  // A frame passed over in one FIFO: missing once no FIFO can deliver it any more.
  function void skipped(ita_expect e);
    if (e.matched || e.missing) return;
    if (e.lists_left > 0) e.lists_left--;
    if (e.lists_left == 0) begin
      e.missing = 1'b1;
      if (!e.optional) missing.push_back(e);
    end
  endfunction

  function longint unsigned pending();
    longint unsigned n;
    n = 0;
    foreach (fifo[k]) begin
      foreach (fifo[k][i]) begin
        if (!fifo[k][i].matched && !fifo[k][i].missing && !fifo[k][i].optional) n++;
      end
    end
    return n;
  endfunction

  // Moves everything still expected to the missing list (end of a run).
  function void close();
    foreach (fifo[k]) begin
      while (fifo[k].size() > 0) begin
        ita_expect e;
        e = fifo[k].pop_front();
        skipped(e);
      end
    end
  endfunction

  // Forgets every expectation (a reset of the block under traffic).
  function void flush();
    foreach (fifo[k]) begin
      foreach (fifo[k][i]) if (!fifo[k][i].matched && !fifo[k][i].missing) n_flushed++;
      fifo[k].delete();
    end
    missing.delete();
    have_prev_trap = 1'b0;
  endfunction

  function string latency_summary();
    if (lat_n == 0) return "latency: no frames";
    return $sformatf(
        "latency (core cycles) min %0.1f mean %0.1f max %0.1f over %0d frames",
        lat_min,
        lat_sum / lat_n,
        lat_max,
        lat_n
    );
  endfunction

  function void reset_latency();
    lat_min = 1.0e30;
    lat_max = 0.0;
    lat_sum = 0.0;
    lat_n   = 0;
  endfunction
endclass
