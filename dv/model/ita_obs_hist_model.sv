// ita_obs_hist_model: the per-queue latency histogram of the observability chapter ("Latency
// histogram") as the reference model counts it. Its input is every dequeue response of the
// queue manager as the bound probe saw it (ita_obs_probe::deqs: the copy's enqueue timestamp
// and the now of the response's cycle), so the delay is d = (now - timestamp) mod 2^24, the
// chapter's definition; the binning, the gating by the counter freeze and the snapshot are the
// model's. The points at which software changed HIST_CFG, froze or released the counters or
// took a snapshot are given by the test as now values (mark_*), at moments with no dequeue
// close by, so that the block's exact cycle does not matter.
class ita_obs_hist_model;
  localparam int unsigned BINS = 8;
  localparam longint unsigned TS_MOD = 64'd1 << ita_pkg::TIMESTAMP_W;

  typedef struct {
    longint from;
    int unsigned  base;
    int unsigned  shift;
  } cfg_rec_t;
  typedef struct {
    longint from;
    longint       to;  // -1 while frozen
  } frz_rec_t;

  int unsigned nq;
  cfg_rec_t    cfgs                                                                     [$];
  frz_rec_t    freezes                                                                  [$];
  longint      live_from;  // last clear point (snapshot with clear, or reset)
  longint      snap_from;  // the live_from in force at the last snapshot
  longint      snap_at;  // the last snapshot point, -1 before the first
  int unsigned first_deq;  // ita_obs_probe::deqs index of the first dequeue since reset

  function new(int unsigned nq);
    this.nq = nq;
    reset();
  endfunction

  function void reset();
    cfg_rec_t c;
    cfgs.delete();
    freezes.delete();
    c.from  = 0;
    c.base  = 64;
    c.shift = 6;
    cfgs.push_back(c);
    live_from = 0;
    snap_from = 0;
    snap_at   = -1;
    first_deq = ita_obs_probe::deqs.size();
  endfunction

  // Bin of a delay with base b and shift s (shifts above 23 act as 23).
  static function int unsigned bin_of(longint unsigned d, int unsigned b, int unsigned s);
    longint unsigned k;
    if (s > 23) s = 23;
    if (d < b) return 0;
    k = 1 + ((d - b) >> s);
    return (k > 7) ? 7 : int'(k);
  endfunction

  function void mark_cfg(longint now, int unsigned base, int unsigned shift);
    cfg_rec_t c;
    c.from  = now;
    c.base  = base;
    c.shift = shift;
    cfgs.push_back(c);
  endfunction

  function void mark_freeze(longint now);
    frz_rec_t f;
    if (freezes.size() > 0 && freezes[$].to < 0) return;
    f.from = now;
    f.to   = -1;
    freezes.push_back(f);
  endfunction

  function void mark_release(longint now);
    if (freezes.size() > 0 && freezes[$].to < 0) freezes[$].to = now;
  endfunction

  function void mark_snapshot(longint now, bit clear);
    snap_at   = now;
    snap_from = live_from;
    if (clear) live_from = now;
  endfunction

  function bit is_frozen(longint now);
    foreach (freezes[i]) begin
      if (now >= freezes[i].from && (freezes[i].to < 0 || now < freezes[i].to)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void cfg_at(longint now, output int unsigned b, output int unsigned s);
    b = cfgs[0].base;
    s = cfgs[0].shift;
    foreach (cfgs[i]) begin
      if (cfgs[i].from <= now) begin
        b = cfgs[i].base;
        s = cfgs[i].shift;
      end
    end
  endfunction

  // Bins (copies and bytes) of every queue for dequeues with now in [from, to) (to < 0: up to
  // the last one seen), not frozen. Index qid * 8 + bin.
  function void count_bins(longint from, longint to, output longint unsigned n[],
                           output longint unsigned bytes[]);
    n     = new[nq * BINS];
    bytes = new[nq * BINS];
    foreach (n[i]) begin
      n[i]     = 0;
      bytes[i] = 0;
    end
    for (int unsigned i = first_deq; i < ita_obs_probe::deqs.size(); i++) begin
      ita_obs_probe::deq_rec_t r;
      longint unsigned         d;
      int unsigned             b;
      int unsigned             s;
      int unsigned             k;
      r = ita_obs_probe::deqs[i];
      if (r.now < from) continue;
      if (to >= 0 && r.now >= to) continue;
      if (is_frozen(r.now)) continue;
      if (r.d.qid >= nq) continue;
      d = (longint'(r.now) - longint'(r.d.timestamp)) & (TS_MOD - 1);
      cfg_at(r.now, b, s);
      k = bin_of(d, b, s);
      n[r.d.qid*BINS+k]++;
      bytes[r.d.qid*BINS+k] += r.d.frame_len;
    end
  endfunction

  function void live(output longint unsigned n[], output longint unsigned bytes[]);
    count_bins(live_from, -1, n, bytes);
  endfunction

  // The last snapshot's bins (zero before the first snapshot).
  function void snapshot(output longint unsigned n[], output longint unsigned bytes[]);
    if (snap_at < 0) begin
      count_bins(0, 0, n, bytes);
      return;
    end
    count_bins(snap_from, snap_at, n, bytes);
  endfunction

  // The increments of one bin row (qid * 8 + bin) by the now of their dequeue response, for
  // the dequeues since reset that are not frozen: n copies and b bytes. A table write of the
  // row in cycle c (observability chapter, "Latency histogram") leaves the written value plus the
  // increments of cycle c and every later one.
  function void row_incs(int unsigned row, ref longint unsigned n[longint],
                         ref longint unsigned b[longint]);
    n.delete();
    b.delete();
    for (int unsigned i = first_deq; i < ita_obs_probe::deqs.size(); i++) begin
      ita_obs_probe::deq_rec_t r;
      longint unsigned         d;
      int unsigned             base;
      int unsigned             shift;
      r = ita_obs_probe::deqs[i];
      if (is_frozen(r.now) || r.d.qid >= nq || r.d.qid != row / BINS) continue;
      d = (longint'(r.now) - longint'(r.d.timestamp)) & (TS_MOD - 1);
      cfg_at(r.now, base, shift);
      if (bin_of(d, base, shift) != row % BINS) continue;
      if (!n.exists(r.now)) begin
        n[r.now] = 0;
        b[r.now] = 0;
      end
      n[r.now] += 1;
      b[r.now] += r.d.frame_len;
    end
  endfunction

  // Dequeues counted per queue since reset, for the coverage of the bins.
  function int unsigned n_deqs();
    return ita_obs_probe::deqs.size() - first_deq;
  endfunction
endclass
