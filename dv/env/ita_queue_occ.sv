// ita_queue_occ: the queue manager's per-queue non-empty flags (o_q_nonempty, interfaces
// chapter "Queues: dequeue"), copied every core cycle by the bound probe ita_queue_probe and
// read by the tests: port_queued(p) is high while a queue of egress port p holds a packet not
// yet dequeued. copy_desc_in_use: copy descriptors taken less those given back since the last
// core reset (ita_desc_probe), zero when every copy has left; copy_descs_free is the queue
// manager's count of free copy descriptors; copy_ts_checked counts the copies whose enqueue
// timestamp ita_copy_ts_check compared (uc_ts_checked the unicast packets, uc_ts_exact those
// two cycles before their enqueue event). free_cells is the buffer manager's free-cell count
// (ita_queue_probe), which also keeps the last cycle with no free cell or no free copy
// descriptor (last_exhausted_cycle); n_evt_rx, n_evt_idrop and n_evt_deq count the
// statistics events of frames put on the core bus, frames dropped before it and copies
// dequeued since the core reset (ita_obs_evt_probe). Static members: one block per
// simulation.
class ita_queue_occ;
  static int unsigned     qpp                      = 8;
  static bit              nonempty            [$];
  static bit              seen                     = 1'b0;
  static longint          copy_desc_in_use         = 0;
  static longint unsigned copy_desc_underflows     = 0;  // releases with none in use
  static bit              desc_seen                = 1'b0;
  static int unsigned     queues_holding_cells     = 0;  // queues whose o_q_cells is not zero
  static int unsigned     copy_descs_free          = 0;
  static int unsigned     copy_ts_checked          = 0;  // copies ita_copy_ts_check checked
  static int unsigned     uc_ts_checked            = 0;  // unicast packets it checked
  static int unsigned     uc_ts_exact              = 0;  // of them, enqueued two cycles later
  // Set by a test that reorders a queue's entries through its pointers: the enqueue events no
  // longer name the dequeued packet, so the unicast timestamp check stops.
  static bit              uc_ts_off                = 1'b0;
  static int unsigned     free_cells               = 0;
  static bit              cells_seen               = 1'b0;
  static longint unsigned n_evt_rx                 = 0;
  static longint unsigned n_evt_idrop              = 0;
  static longint unsigned n_evt_deq                = 0;
  static bit              evt_seen                 = 1'b0;
  // The last core cycle with no free cell in either bank or no free copy descriptor (-1:
  // none since the core reset), and the buffer-exhaustion drops checked against it.
  static longint          last_exhausted_cycle     = -1;
  static longint unsigned n_exh_drops_checked      = 0;

  static function void evt_reset();
    last_exhausted_cycle = -1;
    n_evt_rx             = 0;
    n_evt_idrop          = 0;
    n_evt_deq            = 0;
    evt_seen             = 1'b1;
  endfunction

  static function void evt(bit rx, bit idrop, bit deq);
    evt_seen = 1'b1;
    if (rx) n_evt_rx++;
    if (idrop) n_evt_idrop++;
    if (deq) n_evt_deq++;
  endfunction

  // In reset (and so at the test's first reset, after the random state before it): nothing
  // in use, nothing counted.
  static function void desc_reset();
    copy_desc_in_use     = 0;
    copy_desc_underflows = 0;
    desc_seen            = 1'b1;
  endfunction

  static function void desc_event(bit alloc, bit free_desc);
    desc_seen = 1'b1;
    if (alloc) copy_desc_in_use++;
    if (free_desc) begin
      if (copy_desc_in_use == 0 && !alloc) copy_desc_underflows++;
      else copy_desc_in_use--;
    end
  endfunction

  static function void update(int unsigned q, bit v);
    while (nonempty.size() <= q) nonempty.push_back(1'b0);
    nonempty[q] = v;
    seen        = 1'b1;
  endfunction

  static function bit port_queued(int unsigned p);
    for (int unsigned q = p * qpp; q < (p + 1) * qpp && q < nonempty.size(); q++) begin
      if (nonempty[q]) return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
