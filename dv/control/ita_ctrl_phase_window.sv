// ita_ctrl_phase_window: phase "snapshot window" of the control testbench (register
// reference, "Snapshot window"; control unit chapter, "Fast table reads and the snapshot
// window"). The counter engine's stand-in answers TBL_SNAPSHOT from its snapshot number (zero
// before the first since the core reset, TBL_ERR_BUSY between o_snap_go and i_snap_done, which
// the bench drives), so a word of another snapshot shows. Reads before the first snapshot
// (zero), of rows whose index is no counter (SLVERR, zero, TBL_ERR_RANGE); each row read once
// for its four words until a go, FAST_RDATA1..3 answering the window's row, FAST_INDEX
// unchanged; a FAST_RDATA0 row of TBL_SNAPSHOT serving the window; writes (SLVERR) and
// 0xE000 - 0xFFFF (SLVERR, no access). The atomicity rule: a go empties the row buffer, so
// during the copy every window read answers SLVERR with TBL_ERR_BUSY (a row read each) and
// after it the words of a row read before the go come from the new snapshot, never from the
// old one; with the go write in flight among back-to-back window reads of one row, the reads
// answer the old snapshot up to a point and SLVERR after it, never the old snapshot again.
class ita_ctrl_phase_window extends ita_ctrl_phase;
  ita_ctrl_fast_model f;
  ita_ctrl_axil_pipe  pipe;
  int unsigned        n_reads = 0;

  function new(ita_ctrl_env env);
    super.new(env);
    name = "snapshot window";
  endfunction

  // A window byte address: counter pair row (even index) r, word w.
  static function automatic logic [15:0] win(int unsigned r, int unsigned w);
    return 16'h8000 + 16'((r >> 1) * 16 + w * 4);
  endfunction

  // A row whose counters exist (a port's, a queue's or a drop reason's).
  function automatic int unsigned good_row();
    case ($urandom_range(
        2
    ))
      0: return $urandom_range(env.np) * 8 + 2 * $urandom_range(2);
      1:
      return 'h400 + $urandom_range(
          (env.np + 1) * env.cfg.queues_per_port - 1
      ) * 8 + 2 * $urandom_range(
          2
      );
      default: return 'h800 + 2 * $urandom_range(31);
    endcase
  endfunction

  task automatic win_read(input logic [15:0] a, input string what, input int exp_row = -1);
    logic [31:0] d;
    logic [ 1:0] r;
    logic [31:0] ed;
    logic [ 1:0] er;
    bit          made_row;
    env.rd(a, d, r);
    n_reads++;
    f.read(a, what, ed, er, made_row);
    if (r !== er || d !== ed)
      ita_ub::fail(
          $sformatf(
          "%s: read %04h = %08h response %0d, expected %08h response %0d", what, a, d, r, ed, er));
    if (!made_row) f.check_all_matched(what);
    if (exp_row >= 0 && made_row != exp_row)
      ita_ub::fail($sformatf("%s: read %04h: row read %0d, expected %0d", what, a, made_row, exp_row
                   ));
  endtask

  // Every word of a row, in a random order, the first with its row read.
  task automatic read_row(input int unsigned row, input string what, input int first_row = 1);
    int unsigned w[$] = '{0, 1, 2, 3};
    w.shuffle();
    foreach (w[i]) win_read(win(row, w[i]), what, (i == 0) ? first_row : 0);
  endtask

  task automatic snap_go();
    env.wr(A_SNAP_CTRL, 32'h1, 4'h1, OKAY, "window: snapshot go");
    m.m_snap_clear = 1'b0;
    m.m_snap_busy  = 1'b1;
    f.snap_go();
  endtask

  task automatic snap_done();
    env.pulse_snap_done();
    m.m_snap_busy              = 1'b0;
    m.m_irq_raw[IRQ_SNAP_DONE] = 1'b1;
    repeat (4) @(negedge vif.ctrl_clk);
  endtask

  task automatic run();
    int unsigned        rows      [$];
    int unsigned        r0;
    int unsigned        e0;
    int unsigned        n0;
    int unsigned        n_busy;
    bit                 seen_busy;
    logic        [63:0] c;
    logic        [31:0] ctl;
    f             = env.fast;
    rsp.silent_on = 1'b0;
    rsp.k_lat_min = 0;
    rsp.k_lat_max = 12;
    if (rsp.snap_epoch != 0) ita_ub::fail("window: a snapshot since the core reset (bench order)");
    while (rows.size() < 4) begin
      r0 = good_row();
      if (!(r0 inside {rows})) rows.push_back(r0);
    end
    // Before the first snapshot: zero; a row index that is no counter: SLVERR, zero.
    foreach (rows[i]) read_row(rows[i], "window before a snapshot");
    win_read(win(8 * (env.np + 1) + 2 * $urandom_range(2), $urandom_range(3)), "window range");
    win_read(win(6, $urandom_range(3)), "window range k=6");
    win_read(A_FAST_STATUS, "window range status");
    win_read(A_FAST_RDATA0 + 16'h4, "window range word");
    // First snapshot; reads during the copy answer TBL_ERR_BUSY, each with a row read.
    snap_go();
    for (int i = 0; i < 3; i++) begin
      win_read(win(rows[0], $urandom_range(3)), "window during the copy", 1);
      win_read(A_FAST_STATUS, "window during the copy");
    end
    win_read(A_FAST_RDATA0 + 16'(4 * $urandom_range(1, 3)), "window during the copy");
    repeat ($urandom_range(30)) @(negedge vif.core_clk);
    snap_done();
    // Snapshot 1: each row read once for its words; the buffer follows the last row read.
    foreach (rows[i]) read_row(rows[i], "window snapshot 1");
    read_row(rows[1], "window snapshot 1 again");
    read_row(rows[1], "window snapshot 1 from the buffer", 0);
    for (int w = 1; w < 4; w++) win_read(A_FAST_RDATA0 + 16'(4 * w), "FAST_RDATA after window");
    win_read(A_FAST_INDEX, "FAST_INDEX after window");
    win_read(A_FAST_STATUS, "FAST_STATUS after window");
    // A FAST_RDATA0 row of TBL_SNAPSHOT serves the window. Last word 0: FAST_RDATA0 advances
    // FAST_INDEX, the window's row reads (below) do not.
    ctl = {6'd0, 2'd0, 8'd2, 11'd0, 5'(TBL_SNAPSHOT)};
    env.wr(A_FAST_CTRL, ctl, 4'hF, f.write(A_FAST_CTRL, ctl, 4'hF), "window");
    env.wr(A_FAST_INDEX, 24'(rows[2]), 4'hF, f.write(A_FAST_INDEX, 24'(rows[2]), 4'hF), "window");
    win_read(A_FAST_RDATA0, "FAST_RDATA0 of TBL_SNAPSHOT", 1);
    win_read(win(rows[2], 3), "window after FAST_RDATA0 of TBL_SNAPSHOT", 0);
    win_read(win(rows[2], 1), "window after FAST_RDATA0 of TBL_SNAPSHOT", 0);
    win_read(A_FAST_INDEX, "FAST_INDEX after FAST_RDATA0 of TBL_SNAPSHOT");
    // Writes and the unmapped top of the range.
    for (int i = 0; i < 3; i++) begin
      env.wr(win(rows[i], $urandom_range(3)), $urandom, 4'hF, SLVERR, "window write");
      win_read(16'hE000 + 16'(4 * $urandom_range(16'h7FF)), "window unmapped");
    end
    win_read(win(rows[2], 0), "window after writes", 0);
    // Atomicity: the frame counter of a row read, a snapshot taken, then its byte counter:
    // from a new row read of the new snapshot.
    for (int k = 0; k < 3; k++) begin
      r0 = rows[$urandom_range(rows.size()-1)];
      win_read(win(r0, 0), "window atomicity");
      win_read(win(r0, 1), "window atomicity", 0);
      snap_go();
      repeat ($urandom_range(20)) @(negedge vif.core_clk);
      if ($urandom_range(1) == 0)
        win_read(win(r0, 2 + $urandom_range(1)), "window atomicity during the copy", 1);
      snap_done();
      win_read(win(r0, 2), "window atomicity new snapshot", 1);
      win_read(win(r0, 3), "window atomicity new snapshot", 0);
      win_read(win(r0, $urandom_range(1)), "window atomicity new snapshot", 0);
      win_read(A_FAST_INDEX, "FAST_INDEX after window row reads");
      env.wr_model(A_IRQ_STATUS, 32'h10, 4'hF, "window: clear snap_done");
    end
    // The go write in flight among back-to-back reads of one row's words.
    pipe = new(env.axil);
    for (int k = 0; k < 3; k++) begin
      r0 = rows[$urandom_range(rows.size()-1)];
      read_row(r0, "window before the go in flight", -1);
      e0 = rsp.snap_epoch;
      n0 = rsp.ent.size();
      pipe.clear();
      for (int i = 0; i < 16; i++) pipe.add_read(win(r0, $urandom_range(3)));
      pipe.add_write(A_SNAP_CTRL, 32'h1, 4'h1);
      pipe.k_valid_pct = 60;
      pipe.run();
      if (pipe.wr[0].resp !== OKAY) ita_ub::fail("window: go in flight answered SLVERR");
      seen_busy = 1'b0;
      n_busy    = 0;
      foreach (pipe.rd[i]) begin
        c = ita_ctrl_tbl_resp::snap_counter(24'(r0 + pipe.rd[i].addr[3]), e0);
        if (pipe.rd[i].resp === OKAY && !seen_busy) begin
          if (pipe.rd[i].data !== c[32*pipe.rd[i].addr[2]+:32])
            ita_ub::fail($sformatf(
                         "window, go in flight: read %04h = %08h, expected %08h",
                         pipe.rd[i].addr,
                         pipe.rd[i].data,
                         c[32*pipe.rd[i].addr[2]+:32]
                         ));
        end else if (pipe.rd[i].resp === SLVERR && pipe.rd[i].data === '0) begin
          seen_busy = 1'b1;
          n_busy++;
        end else
          ita_ub::fail($sformatf(
                       "window, go in flight: read %0d (%04h) = %08h response %0d after a SLVERR",
                       i,
                       pipe.rd[i].addr,
                       pipe.rd[i].data,
                       pipe.rd[i].resp
                       ));
      end
      // One row read per read after the go (the buffer empty, every read refused).
      if (rsp.ent.size() - n0 != n_busy)
        ita_ub::fail(
            $sformatf(
            "window, go in flight: %0d row reads for %0d refused reads", rsp.ent.size() - n0, n_busy
            ));
      m.m_snap_clear = 1'b0;
      m.m_snap_busy  = 1'b1;
      f.snap_go();
      f.ptr = rsp.ent.size();
      if (n_busy > 0) begin
        f.status = 3'(TBL_ERR_BUSY);
        foreach (f.row[i]) f.row[i] = '0;
      end
      snap_done();
      read_row(r0, "window after the go in flight");
      env.wr_model(A_IRQ_STATUS, 32'h10, 4'hF, "window: clear snap_done");
    end
    f.check_all_matched("snapshot window");
    $display("snapshot window: %0d reads, %0d row reads, %0d snapshots", n_reads, f.n_rows,
             rsp.snap_epoch);
    env.check_all("after the snapshot window");
  endtask
endclass
