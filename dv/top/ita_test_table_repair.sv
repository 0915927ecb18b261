// ita_test_table_repair: a stopped queue's counts written and a leaked cell returned to its free
// list, through AXI4-Lite (queue manager chapter, "Table access"; buffer manager chapter,
// "Returning a cell to its free list"). The queues of port 1 are stopped and frames of 200 bytes
// (four cells each) from port 0 queue there; every queue but the first frame's is flushed. The head
// entry's cell count is rewritten to one in the pointer view (the bound cell checker told of the
// new count): the queue's flush then releases the head packet with one cell, its other three cells
// stay allocated with no owner (FREE_CELLS three short once the flush is done) and the queue's cell
// count stays at three. The counts are written: on a running queue TBL_ERR_BUSY; on the stopped
// queue a test value read back, then zero, after which the admission's used cells (ADM_USED_CELLS)
// are back at zero (the zero written through the driver, ita_queue_set_counts over DPI-C, which a
// running queue refuses). The leaked cells are returned through TBL_FREE_LIST (one through the
// driver, ita_free_list_return): a free cell (the head) and a cell returned already are refused
// with TBL_ERR_FULL and change nothing, a leaked one is accepted and read back as the last entry of
// its bank's list; the last leaked cell is returned while random traffic runs on every port. After
// the drain FREE_CELLS is every cell, the counters match the model (flushed frames as
// DROP_QUEUE_FLUSH drops), and the run's leak check (cells, admission usage, copy descriptors)
// passes.
class ita_test_table_repair extends ita_test_queue_tables;
  localparam int unsigned FL_STATUS_WORDS = 3;  // TBL_FREE_LIST status words before the return
  localparam int unsigned LEN = 200;  // frame bytes: four cells

  function new(ita_env env, int unsigned frames_stopped, int unsigned frames_per_port);
    super.new(env, frames_stopped, frames_per_port, "table_repair");
  endfunction

  function automatic int unsigned ret_index();
    return num_cells + FL_STATUS_WORDS;
  endfunction

  task automatic free_cells(output int unsigned n);
    logic [31:0] v;
    env.regs.rd(A_FREE_CELLS, v);
    n = v[15:0];
  endtask

  task automatic expect_return(int unsigned c_idx, ita_pkg::ita_tbl_status_e exp, string why);
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] d;
    tbl_op(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, ret_index(), 128'(c_idx), st, d);
    if (st != exp)
      ita_log::error(
          $sformatf("return of cell %0d (%s): %s, expected %s", c_idx, why, st.name(), exp.name()));
  endtask

  // Counts of queue q written through its queue view and read back.
  task automatic write_counts(int unsigned q, int unsigned pkts, int unsigned bytes,
                              int unsigned cells);
    logic        [127:0] w;
    logic        [127:0] d;
    int unsigned         p;
    int unsigned         b;
    int unsigned         c;
    w        = '0;
    w[63:32] = 32'(bytes);
    w[79:64] = 16'(pkts);
    w[99:80] = 20'(cells);
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, q, w, d);
    queue_counts(q, p, b, c);
    if (p != pkts || b != bytes || c != cells)
      ita_log::error($sformatf(
                     "queue %0d counts read %0d, %0d, %0d after writing %0d, %0d, %0d",
                     q,
                     p,
                     b,
                     c,
                     pkts,
                     bytes,
                     cells
                     ));
  endtask

  virtual task body();
    ita_expect           l        [$];
    ita_qlink_t          pos      [$];
    logic        [127:0] d;
    logic        [127:0] ptr;
    ita_qlink_t          head_pos;
    logic        [ 31:0] v;
    int unsigned         q;
    int unsigned         waited;
    int unsigned         chain    [4];
    int unsigned         n_free;
    int unsigned         p;
    int unsigned         b;
    int unsigned         c;
    int unsigned         rel;
    bit                  refused;
    int                  rc;
    stop_and_send(LEN);
    // The queue that the model gives the first frame: wait until it holds all of its frames.
    waited = 0;
    q      = 0;
    do begin
      cycles(2000);
      waited += 2000;
      foreach (env.verdicts[i]) begin
        if (env.verdicts[i].deliver && env.verdicts[i].dst_port == dst) begin
          q = env.verdicts[i].qid;
          break;
        end
      end
      model_queue(q, l);
      queue_counts(q, p, b, c);
    end while ((env.drivers_pending() != 0 || p != l.size() || l.size() == 0) && waited < 200000);
    if (l.size() == 0) ita_log::error($sformatf("no frame queued to port %0d", dst));
    if (p != l.size() || b != LEN * l.size() || c != cells_of(LEN) * l.size())
      ita_log::error(
          $sformatf(
          "stopped queue %0d: %0d packets, %0d bytes, %0d cells; model %0d", q, p, b, c, l.size()));
    // The other stopped queues are flushed: only queue q holds cells from here on.
    for (int unsigned k = 0; k < env.qpp; k++) begin
      int unsigned oq;
      ita_expect   ol [$];
      oq = dst * env.qpp + k;
      if (oq == q) continue;
      model_queue(oq, ol);
      flush(oq, rel, refused);
      if (refused || rel != ol.size())
        ita_log::error(
            $sformatf(
            "flush of queue %0d: released %0d (refused %0d), model %0d", oq, rel, refused, ol.size()
            ));
      mark_flushed(oq, ol);
    end
    // Counts of a running queue are not written.
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, src * env.qpp, ita_pkg::TBL_ERR_BUSY);
    // The head packet's cell chain (TBL_CELL_LINK), then its count rewritten to one.
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, QPTR_BASE + q, '0, ptr);
    head_pos = ita_pkg::ita_qlink_t'(ptr[33:0]);
    chain[0] = head_pos.next_cell;
    for (int unsigned k = 1; k < 4; k++) begin
      tbl_ok(ita_pkg::TBL_CELL_LINK, ita_pkg::TBL_OP_READ, chain[k-1], '0, d);
      chain[k] = d[15:0];
    end
    ptr[4:0]                                                = 5'd1;
    ita_buffer_own_pkg::ita_buffer_own_adj::cells[chain[0]] = 1;
    tbl_ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, QPTR_BASE + q, ptr, d);
    // Flush: the head packet leaves with one cell, three stay allocated.
    flush(q, rel, refused);
    if (refused || rel != l.size())
      ita_log::error(
          $sformatf(
          "flush of queue %0d: released %0d (refused %0d), model %0d", q, rel, refused, l.size()));
    mark_flushed(q, l);
    waited = 0;
    do begin
      cycles(1000);
      waited += 1000;
      free_cells(n_free);
    end while (n_free != num_cells - 3 && waited < 100000);
    if (n_free != num_cells - 3)
      ita_log::error(
          $sformatf(
          "after the flush: FREE_CELLS %0d, expected %0d (three leaked)", n_free, num_cells - 3));
    queue_counts(q, p, b, c);
    if (p != 0 || b != 0 || c != 3)
      ita_log::error(
          $sformatf(
          "flushed queue %0d: %0d packets, %0d bytes, %0d cells; expected 0, 0, 3", q, p, b, c));
    // The stopped queue's counts: a test value, then zero.
    write_counts(q, 5, 1234, 7);
    env.regs.rd(A_ADM_USED_CELLS, v);
    if (v[15:0] != 7) ita_log::error($sformatf("ADM_USED_CELLS %0d with the count at 7", v[15:0]));
    // Zero through the driver (ita_queue_set_counts over DPI-C); on a running queue refused.
    ita_sw_port::call(env, ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, rc);
    ita_sw_port::call(env, ita_sw_port::SW_QUEUE_SET_COUNTS, int'(src * env.qpp), 0, 0, 0, 0, rc);
    if (ita_sw_out(0) != int'(ita_pkg::TBL_ERR_BUSY) || rc == ita_sw_port::ITA_OK)
      ita_log::error(
          $sformatf("ita_queue_set_counts of a running queue: rc %0d, status %0d", rc, ita_sw_out(0)
          ));
    ita_sw_port::call(env, ita_sw_port::SW_QUEUE_SET_COUNTS, int'(q), 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK || ita_sw_out(0) != int'(ita_pkg::TBL_OK))
      ita_log::error($sformatf(
                     "ita_queue_set_counts(%0d, 0, 0, 0): rc %0d, status %0d", q, rc, ita_sw_out(0)
                     ));
    queue_counts(q, p, b, c);
    if (p != 0 || b != 0 || c != 0)
      ita_log::error($sformatf("queue %0d counts read %0d, %0d, %0d after writing zero", q, p, b, c
                     ));
    env.regs.rd(A_ADM_USED_CELLS, v);
    if (v[15:0] != 0) ita_log::error($sformatf("ADM_USED_CELLS %0d after the repair", v[15:0]));
    // Returns: a free cell and a returned one are refused; the leaked ones are accepted.
    expect_return(chain[0], ita_pkg::TBL_ERR_FULL, "free");
    expect_return(chain[1], ita_pkg::TBL_OK, "leaked");
    expect_return(chain[1], ita_pkg::TBL_ERR_FULL, "returned already");
    // Through the driver (ita_free_list_return over DPI-C).
    ita_sw_port::call(env, ita_sw_port::SW_FREE_LIST_RETURN, int'(chain[2]), 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK || ita_sw_out(0) != int'(ita_pkg::TBL_OK))
      ita_log::error($sformatf(
                     "ita_free_list_return(%0d): rc %0d, status %0d", chain[2], rc, ita_sw_out(0)));
    tbl_ok(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, num_cells + (chain[2] % 2), '0, d);
    begin
      int unsigned k;
      k = d[31:0] - 1;
      tbl_ok(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, (chain[2] % 2) * (num_cells / 2) + k, '0,
             d);
      if (!d[32] || d[15:0] != chain[2] / 2)
        ita_log::error($sformatf(
                       "cell %0d returned: last entry of bank %0d reads row %0d (%0d)",
                       chain[2],
                       chain[2] % 2,
                       d[15:0],
                       d[32]
                       ));
    end
    free_cells(n_free);
    if (n_free != num_cells - 1)
      ita_log::error($sformatf(
                     "FREE_CELLS %0d after two returns, expected %0d", n_free, num_cells - 1));
    // The queues restart; the last leaked cell goes back while traffic runs on every port.
    for (int unsigned k = 0; k < env.qpp; k++) set_stop(dst * env.qpp + k, 1'b0);
    env.seq[src].stations  = env.stations;
    env.seq[src].fixed_len = 0;
    foreach (env.ports[i]) env.send_random(i, frames_per_port);
    cycles(3000);
    expect_return(chain[3], ita_pkg::TBL_OK, "leaked, under traffic");
    while (env.drivers_pending() > 0) cycles(1000);
    env.drain();
    env.check_counters(1'b0, 1'b1);
    free_cells(n_free);
    if (n_free != num_cells)
      ita_log::error($sformatf("after the drain: FREE_CELLS %0d of %0d", n_free, num_cells));
    ita_log::info($sformatf(
                  "queue %0d: %0d frames flushed, cells %0d %0d %0d leaked and returned",
                  q,
                  l.size(),
                  chain[1],
                  chain[2],
                  chain[3]
                  ));
    if (env.sb.n_matched == 0) ita_log::error("no frame was delivered");
  endtask
endclass
