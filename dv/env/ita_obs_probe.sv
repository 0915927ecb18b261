// ita_obs_probe: what the observability unit's reference model sees of the block, filled by the
// bound probe modules at the interfaces the observability chapter names as the unit's inputs:
// the queue manager's occupancy outputs (o_q_cells, o_q_bytes), its dequeue responses (o_deq),
// its decision and stored-packet inputs (the resolver's decisions and the buffer manager's
// stored-packet records), the start word of every packet on the core bus and the statistics
// events at the observability unit's inputs (before its freeze gating). Every time is
// "now" of the chapter's time base: core cycles since the core reset left, as the queue
// manager's enqueue timestamp counts them; the queue-manager probe keeps that counter and the
// offset to the testbench's core-cycle number, so the other probes convert. Static members:
// one block per simulation.
typedef class ita_obs_wm_model;

class ita_obs_probe;
  typedef struct {
    longint                 now;
    ita_pkg::ita_deq_desc_t d;
  } deq_rec_t;
  typedef struct {
    longint                   now;
    ita_pkg::ita_pkt_stored_t p;
  } stored_rec_t;
  // Statistics event sources at the observability unit's inputs.
  typedef enum int unsigned {
    EVT_RX,
    EVT_IDROP,
    EVT_DROP,
    EVT_ENQ,
    EVT_DEQ,
    EVT_TX
  } evt_src_e;
  typedef struct {
    longint                 now;
    evt_src_e               src;
    ita_pkg::ita_stat_evt_t e;
  } evt_rec_t;

  static bit seen = 1'b0;
  static longint now = 0;
  static longint tb_offset = 0;  // testbench core cycle minus now
  static ita_obs_wm_model wm = null;  // fed every cycle when set
  static deq_rec_t deqs[$];  // every dequeue response since clear()
  static longint dec_now[int unsigned];  // packet tag -> now of its decision
  static stored_rec_t stored[int unsigned];  // packet tag -> stored-packet record
  static longint sop_now[int unsigned];  // packet tag -> now of its start word
  static bit log_evts = 1'b0;  // keep evts (set by the tests)
  static evt_rec_t evts[$];  // statistics events since clear(), while log_evts
  static longint snap_now[$];  // now of every snapshot go since clear(), while log_evts
  static longint unsigned n_deq = 0;
  static longint unsigned n_dec = 0;
  static longint unsigned n_stored = 0;

  static function void clear();
    deqs.delete();
    dec_now.delete();
    stored.delete();
    sop_now.delete();
    evts.delete();
    snap_now.delete();
    n_deq    = 0;
    n_dec    = 0;
    n_stored = 0;
  endfunction

  // Called once per core cycle by the queue-manager probe, before the events of the cycle.
  static function void cycle(longint tb_cycle, longint now_v);
    seen      = 1'b1;
    now       = now_v;
    tb_offset = tb_cycle - now_v;
  endfunction

  static function longint to_now(longint tb_cycle);
    return tb_cycle - tb_offset;
  endfunction

  static function void occ(int unsigned q, longint unsigned cells, longint unsigned bytes);
    if (wm != null) wm.occ(q, cells, bytes);
  endfunction

  static function void occ_done();
    if (wm != null) wm.cycle_done();
  endfunction

  static function void deq(ita_pkg::ita_deq_desc_t d);
    deq_rec_t r;
    r.now = now;
    r.d   = d;
    deqs.push_back(r);
    n_deq++;
  endfunction

  static function void decision(ita_pkg::ita_decision_t d);
    dec_now[int'(d.tag)] = now;
    n_dec++;
  endfunction

  static function void stored_pkt(ita_pkg::ita_pkt_stored_t p);
    stored_rec_t r;
    r.now               = now;
    r.p                 = p;
    stored[int'(p.tag)] = r;
    n_stored++;
  endfunction

  static function void evt(longint tb_cycle, evt_src_e src, ita_pkg::ita_stat_evt_t e);
    evt_rec_t r;
    if (!log_evts) return;
    r.now = to_now(tb_cycle);
    r.src = src;
    r.e   = e;
    evts.push_back(r);
  endfunction

  static function void snap(longint tb_cycle);
    if (log_evts) snap_now.push_back(to_now(tb_cycle));
  endfunction

  static function void bus_sop(longint tb_cycle, ita_pkg::ita_pkt_tag_t tag);
    sop_now[int'(tag)] = to_now(tb_cycle);
  endfunction
endclass
