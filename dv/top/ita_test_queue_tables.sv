// ita_test_queue_tables: the queue manager's tables and the stop-and-flush command through
// AXI4-Lite (queue manager chapter, "Table access" and "Stop and flush"), against the model. Idle:
// every queue reads empty; an index past TBL_QUEUE, TBL_DESC or the pointer view answers
// TBL_ERR_RANGE, a write of the queue view or of the pointers of a running queue TBL_ERR_BUSY, a
// flush of a running queue is refused. Then the queues of port 1 are stopped and frames of one
// ingress port (0) are sent to its stations: each stopped queue must hold the packets, bytes and
// cells of the frames the model sends to it, in the model's order: the busiest queue is walked
// through its pointer view and the link words (TBL_DESC), each entry's frame length and ingress
// port read from its information. A TBL_DESC write is read back. The first two entries of the
// busiest queue are swapped by a pointer write and a link write (the scoreboard's expectations
// swapped the same way); every other stopped queue is flushed: the packets released equal the
// model's, the queue reads empty, IRQ_RAW.queue_flush is set and cleared. The queues restart,
// random traffic runs on every port while TBL_QUEUE and TBL_DESC are read (every access answered
// TBL_OK), and after the drain the counters (flushed frames counted as DROP_QUEUE_FLUSH drops of
// their queue) and FREE_CELLS match the model.
class ita_test_queue_tables extends ita_test_base;
  int unsigned frames_stopped;
  int unsigned frames_per_port;
  int unsigned nq;
  int unsigned num_cells;
  int unsigned src              = 0;  // ingress port of the frames to the stopped queues
  int unsigned dst              = 1;  // egress port whose queues are stopped

  localparam int unsigned QPTR_BASE = 256;  // TBL_QUEUE pointer view
  localparam int unsigned IRQ_QUEUE_FLUSH = 10;

  function new(ita_env env, int unsigned frames_stopped, int unsigned frames_per_port,
               string name = "queue_tables");
    super.new(name, env);
    this.frames_stopped  = frames_stopped;
    this.frames_per_port = frames_per_port;
    nq                   = (env.np + 1) * env.qpp;
    num_cells            = env.cfg.buffer_bytes / ita_pkg::CELL_BYTES;
  endfunction

  task automatic tbl_op(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned index,
                        logic [127:0] wdata, output ita_pkg::ita_tbl_status_e st,
                        output logic [127:0] rdata);
    logic [ 1:0] resp;
    logic [23:0] ri;
    env.regs.tbl(t, op, 24'(index), wdata, (op == ita_pkg::TBL_OP_WRITE) ? 4 : 0, 4, 1'b0, resp, st,
                 ri, rdata);
  endtask

  task automatic tbl_ok(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned index,
                        logic [127:0] wdata, output logic [127:0] rdata);
    ita_pkg::ita_tbl_status_e st;
    tbl_op(t, op, index, wdata, st, rdata);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("table %s %s of %0d: %s", t.name(), op.name(), index, st.name()));
  endtask

  task automatic expect_status(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned index,
                               ita_pkg::ita_tbl_status_e exp_st);
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] d;
    string                            what;
    tbl_op(t, op, index, '0, st, d);
    what = $sformatf("table %s %s of %0d", t.name(), op.name(), index);
    if (st != exp_st) ita_log::error({what, ": ", st.name(), ", expected ", exp_st.name()});
  endtask

  // Queue view: packets, bytes, cells.
  task automatic queue_counts(int unsigned q, output int unsigned pkts, output int unsigned bytes,
                              output int unsigned cells);
    logic [127:0] d;
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, q, '0, d);
    bytes = d[63:32];
    pkts  = d[79:64];
    cells = d[99:80];
  endtask

  task automatic set_stop(int unsigned q, bit stop);
    logic [31:0] w;
    logic [15:0] a;
    a = A_QUEUE_STOP + 16'(4 * (q / 32));
    env.regs.rd(a, w);
    w[q%32] = stop;
    env.regs.wr(a, w);
  endtask

  // Flush; returns the released count and whether it was refused.
  task automatic flush(int unsigned q, output int unsigned released, output bit refused);
    logic        [31:0] st;
    int unsigned        polls;
    env.regs.wr(A_FLUSH_CTRL, 32'h8000_0000 | 32'(q));
    polls = 0;
    do begin
      env.regs.rd(A_FLUSH_STATUS, st);
      polls++;
    end while (!st[1] && polls < 1000);
    if (!st[1]) ita_log::error($sformatf("flush of queue %0d: not done after %0d polls", q, polls));
    released = st[31:16];
    refused  = st[2];
  endtask

  // The model's frames for queue q from port src, in order, not yet delivered.
  function automatic void model_queue(int unsigned q, ref ita_expect l[$]);
    l.delete();
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.deliver && !e.matched && !e.flushed && e.dst_port == dst && e.qid == q &&
          e.ingress_port == src)
        l.push_back(e);
    end
  endfunction

  // Stations installed, the queues of port dst stopped, frames_stopped frames of len bytes
  // sent from port src to dst's stations: their order in each queue is the order they were
  // sent in.
  task automatic stop_and_send(int unsigned len);
    ita_station to_dst[$];
    env.install_stations(4, 0);
    foreach (env.stations[i]) if (env.stations[i].port == dst) to_dst.push_back(env.stations[i]);
    for (int unsigned k = 0; k < env.qpp; k++) set_stop(dst * env.qpp + k, 1'b1);
    env.seq[src].stations  = to_dst;
    env.seq[src].w_unknown = 0;
    env.seq[src].w_cpu     = 0;
    env.seq[src].w_same    = 0;
    env.seq[src].fixed_len = len;
    env.send_random(src, frames_stopped);
  endtask

  // The model: the frames l of queue q are dropped by its flush, not delivered.
  function automatic void mark_flushed(int unsigned q, ref ita_expect l[$]);
    int unsigned key;
    foreach (l[i]) l[i].flushed = 1'b1;
    key = ita_scoreboard::key(dst, src, q);
    if (env.sb.fifo.exists(key)) begin
      ita_expect kept[$];
      foreach (env.sb.fifo[key][i])
      if (!env.sb.fifo[key][i].flushed) kept.push_back(env.sb.fifo[key][i]);
      env.sb.fifo[key] = kept;
    end
  endfunction

  function automatic int unsigned cells_of(int unsigned len);
    return (len + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
  endfunction

  task automatic idle_checks();
    int unsigned p;
    int unsigned b;
    int unsigned c;
    int unsigned rel;
    bit          refused;
    for (int unsigned q = 0; q < nq; q++) begin
      queue_counts(q, p, b, c);
      if (p != 0 || b != 0 || c != 0)
        ita_log::error($sformatf("idle queue %0d: %0d packets, %0d bytes, %0d cells", q, p, b, c));
    end
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, nq, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + nq, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, 0, ita_pkg::TBL_ERR_BUSY);
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, QPTR_BASE, ita_pkg::TBL_ERR_BUSY);
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_INSERT, 0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, num_cells, ita_pkg::TBL_ERR_RANGE);
    flush(dst * env.qpp, rel, refused);
    if (!refused || rel != 0)
      ita_log::error($sformatf("flush of a running queue: refused %0d, released %0d", refused, rel
                     ));
  endtask

  // Walks queue q through its pointer view and link words; every entry's information must
  // match the model's frame at that position.
  task automatic walk(int unsigned q, ref ita_expect l[$], output ita_pkg::ita_qlink_t pos[$]);
    logic                   [127:0] d;
    ita_pkg::ita_qlink_t            link;
    ita_pkg::ita_pkt_info_t         info;
    pos.delete();
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + q, '0, d);
    pos.push_back(ita_pkg::ita_qlink_t'(d[33:0]));
    if (l.size() >= 2) begin
      if (!d[68]) ita_log::error($sformatf("queue %0d: second entry not prefetched", q));
      pos.push_back(ita_pkg::ita_qlink_t'(d[67:34]));
    end
    // Entries past the second: the link word of the entry before.
    while (pos.size() < l.size()) begin
      tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, pos[$].next.index, '0, d);
      link = ita_pkg::ita_qlink_t'(d[97:64]);
      pos.push_back(link);
    end
    foreach (pos[i]) begin
      if (pos[i].next.copy) ita_log::error($sformatf("queue %0d entry %0d is a copy", q, i));
      tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, pos[i].next.index, '0, d);
      info = ita_pkg::ita_pkt_info_t'({d[104:98], d[63:0]});  // DSCP rewrite above the link
      if (info.frame_len != ita_pkg::ita_len_t'(l[i].in.len()) || info.src_port != src ||
          pos[i].next_cells != cells_of(
              l[i].in.len()
          ))
        ita_log::error($sformatf(
                       "queue %0d entry %0d (cell %0d): %0d bytes from port %0d in %0d cells, model %0d bytes from %0d",
                       q,
                       i,
                       pos[i].next_cell,
                       info.frame_len,
                       info.src_port,
                       pos[i].next_cells,
                       l[i].in.len(),
                       src
                       ));
    end
  endtask

  // Swaps the first two entries A, B of queue q: link[A] takes link[B], the pointers become
  // B, A (tail A when the queue holds two), and the scoreboard expects B before A.
  task automatic swap_first_two(int unsigned q, ref ita_qlink_t pos[$], ref ita_expect l[$],
                                input int unsigned n);
    logic        [127:0] d_a;
    logic        [127:0] d_b;
    logic        [127:0] w;
    logic        [127:0] d;
    logic        [127:0] ptr;
    int unsigned         k;
    ita_expect           tmp;
    ita_expect           f   [$];
    tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, pos[0].next.index, '0, d_a);
    tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, pos[1].next.index, '0, d_b);
    // The pointer rewrite below reorders the queue: enqueue events no longer name the dequeued
    // packets, so the unicast timestamp check (ita_copy_ts_check) stops for the rest of the run.
    ita_queue_occ::uc_ts_off = 1'b1;
    w                        = d_a;
    w[97:64]                 = d_b[97:64];
    tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_WRITE, pos[0].next.index, w, d);
    tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, pos[0].next.index, '0, d);
    if (d[97:0] != w[97:0])
      ita_log::error(
          $sformatf(
          "TBL_DESC %0d: read %025x after writing %025x", pos[0].next.index, d[97:0], w[97:0]));
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + q, '0, ptr);
    ptr[33:0]  = pos[1];
    ptr[67:34] = pos[0];
    ptr[68]    = 1'b1;
    if (n == 2) ptr[83:69] = pos[0].next;
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, QPTR_BASE + q, ptr, d);
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + q, '0, d);
    if (d[83:0] != ptr[83:0])
      ita_log::error($sformatf(
                     "queue %0d pointers: read %021x after writing %021x", q, d[83:0], ptr[83:0]));
    k = ita_scoreboard::key(dst, src, q);
    f = env.sb.fifo[k];
    if (f.size() < 2 || f[0] != l[0] || f[1] != l[1])
      ita_log::error($sformatf("queue %0d: the scoreboard does not expect the model's first two", q
                     ));
    tmp            = f[0];
    f[0]           = f[1];
    f[1]           = tmp;
    env.sb.fifo[k] = f;
  endtask

  virtual task body();
    ita_expect           l         [$];
    int unsigned         busiest;
    int unsigned         best;
    int unsigned         exp_total;
    int unsigned         got_total;
    int unsigned         waited;
    int unsigned         n_flushed;
    logic        [ 31:0] v;
    logic        [127:0] d;
    ita_qlink_t          pos       [$];
    ita_expect           swapped   [$];
    idle_checks();
    stop_and_send(200);
    // Every frame the model sends to port dst is enqueued: the queue counts say so.
    waited = 0;
    do begin
      cycles(2000);
      waited += 2000;
      exp_total = 0;
      got_total = 0;
      for (int unsigned k = 0; k < env.qpp; k++) begin
        int unsigned p;
        int unsigned b;
        int unsigned c;
        model_queue(dst * env.qpp + k, l);
        exp_total += l.size();
        queue_counts(dst * env.qpp + k, p, b, c);
        got_total += p;
      end
    end while ((env.drivers_pending() != 0 || got_total != exp_total) && waited < 200000);
    if (exp_total < 4) ita_log::error($sformatf("only %0d frames to port %0d", exp_total, dst));
    // Per queue: packets, bytes and cells as the model's frames give them.
    busiest = 0;
    best    = 0;
    for (int unsigned k = 0; k < env.qpp; k++) begin
      int unsigned q;
      int unsigned p;
      int unsigned b;
      int unsigned c;
      int unsigned eb;
      int unsigned ec;
      q = dst * env.qpp + k;
      model_queue(q, l);
      eb = 0;
      ec = 0;
      foreach (l[i]) begin
        eb += l[i].in.len();
        ec += cells_of(l[i].in.len());
      end
      queue_counts(q, p, b, c);
      if (p != l.size() || b != eb || c != ec)
        ita_log::error($sformatf(
                       "stopped queue %0d: %0d packets, %0d bytes, %0d cells; model %0d, %0d, %0d",
                       q,
                       p,
                       b,
                       c,
                       l.size(),
                       eb,
                       ec
                       ));
      if (l.size() > best) begin
        best    = l.size();
        busiest = q;
      end
    end
    // The busiest queue, entry by entry; then its first two entries swapped.
    model_queue(busiest, l);
    swapped = l;
    walk(busiest, l, pos);
    if (l.size() >= 2) swap_first_two(busiest, pos, l, l.size());
    else ita_log::error("no stopped queue holds two packets");
    // Every other stopped queue is flushed.
    n_flushed = 0;
    for (int unsigned k = 0; k < env.qpp; k++) begin
      int unsigned q;
      int unsigned rel;
      bit          refused;
      int unsigned p;
      int unsigned b;
      int unsigned c;
      q = dst * env.qpp + k;
      if (q == busiest) continue;
      model_queue(q, l);
      env.regs.wr(A_IRQ_STATUS, 32'(1) << IRQ_QUEUE_FLUSH);
      flush(q, rel, refused);
      if (refused || rel != l.size())
        ita_log::error(
            $sformatf(
            "flush of queue %0d: released %0d (refused %0d), model %0d", q, rel, refused, l.size()
            ));
      env.regs.rd(A_IRQ_RAW, v);
      if (!v[IRQ_QUEUE_FLUSH]) ita_log::error("IRQ_RAW.queue_flush not set after a flush");
      env.regs.wr(A_IRQ_STATUS, 32'(1) << IRQ_QUEUE_FLUSH);
      env.regs.rd(A_IRQ_RAW, v);
      if (v[IRQ_QUEUE_FLUSH]) ita_log::error("IRQ_RAW.queue_flush not cleared");
      queue_counts(q, p, b, c);
      if (p != 0 || b != 0 || c != 0)
        ita_log::error($sformatf("flushed queue %0d: %0d packets, %0d bytes, %0d cells", q, p, b, c
                       ));
      mark_flushed(q, l);
      n_flushed += l.size();
    end
    for (int unsigned k = 0; k < env.qpp; k++) set_stop(dst * env.qpp + k, 1'b0);
    // Random traffic on every port while the tables are read.
    env.seq[src].stations  = env.stations;
    env.seq[src].fixed_len = 0;
    foreach (env.ports[p]) env.send_random(p, frames_per_port);
    while (env.drivers_pending() > 0) begin
      tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, $urandom_range(nq - 1), '0, d);
      tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + $urandom_range(nq - 1), '0, d);
      tbl_ok(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, $urandom_range(num_cells - 1), '0, d);
    end
    env.drain();
    env.check_counters(1'b0, 1'b1);
    // The swapped queue delivered all its frames (a timing drop elsewhere is accounted).
    foreach (swapped[i])
      if (!swapped[i].matched)
        ita_log::error($sformatf(
                       "frame %0d of the swapped queue not delivered: %s", i, swapped[i].sprint()));
    foreach (env.sb.missing[i])
      ita_log::info($sformatf("not delivered (accounted): %s", env.sb.missing[i].sprint()));
    env.regs.rd(16'h0204, v);
    if (v != num_cells)
      ita_log::error($sformatf("after the drain: FREE_CELLS %0d of %0d", v, num_cells));
    ita_log::info($sformatf(
                  "%0d frames to the stopped port: queue %0d walked and swapped (%0d entries), %0d flushed",
                  exp_total,
                  busiest,
                  best,
                  n_flushed
                  ));
    if (env.sb.n_matched == 0) ita_log::error("no frame was delivered");
  endtask
endclass
