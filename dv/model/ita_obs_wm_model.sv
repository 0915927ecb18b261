// ita_obs_wm_model: the queue, port and buffer watermarks of the observability chapter ("Queue
// watermarks") as the reference model keeps them, fed every core cycle with the queue
// manager's o_q_cells and o_q_bytes (ita_obs_qm_probe). Watermark w: queues 0 .. NQ - 1, then
// egress ports 0 .. NP (the sum over the port's queues of one cycle), then the buffer (the sum
// over every queue of one cycle), cells and bytes each.
// A read restarts a watermark from the occupancy of the cycle of the read, which the testbench
// only knows to lie between the start of its table access (read_begin) and its end (read_end).
// So three maxima are kept per watermark: def since the end of the previous read (cycles the
// block's value surely covers), pos since the start of the previous read (cycles it may cover),
// and next since the start of the read in progress. A read's value must lie in
// [def at read_begin, pos at read_end]; with the occupancy constant around the reads both are
// equal and the check is exact. While frozen nothing changes but by a read or a write. A write
// (observability chapter, "Queue watermarks") sets the watermark to the larger of the written value
// and the occupancy of its cycle, which lies between write_begin and write_end: its answer must
// lie between the written value maxed with the lowest and with the highest occupancy of that
// window, and from it on the watermark rises as before.
class ita_obs_wm_model;
  int unsigned     nq;
  int unsigned     np;  // MAC ports; ports 0 .. np are counted
  int unsigned     qpp;
  int unsigned     nw;
  bit              frozen;
  longint unsigned cur_c                                       [];
  longint unsigned cur_b                                       [];
  longint unsigned def_c                                       [];
  longint unsigned def_b                                       [];
  longint unsigned pos_c                                       [];
  longint unsigned pos_b                                       [];
  longint unsigned nxt_c                                       [];
  longint unsigned nxt_b                                       [];
  bit              reading                                     [];
  longint unsigned lo_c                                        [];  // def at read_begin
  longint unsigned lo_b                                        [];
  bit              writing                                     [];
  longint unsigned wmin_c                                      [];  // occupancy since write_begin
  longint unsigned wmin_b                                      [];
  longint unsigned wmax_c                                      [];
  longint unsigned wmax_b                                      [];
  longint unsigned n_cycles;

  function new(int unsigned np, int unsigned qpp);
    this.np  = np;
    this.qpp = qpp;
    nq       = (np + 1) * qpp;
    nw       = nq + np + 2;
    cur_c    = new[nw];
    cur_b    = new[nw];
    def_c    = new[nw];
    def_b    = new[nw];
    pos_c    = new[nw];
    pos_b    = new[nw];
    nxt_c    = new[nw];
    nxt_b    = new[nw];
    reading  = new[nw];
    lo_c     = new[nw];
    lo_b     = new[nw];
    writing  = new[nw];
    wmin_c   = new[nw];
    wmin_b   = new[nw];
    wmax_c   = new[nw];
    wmax_b   = new[nw];
    reset();
  endfunction

  // After a reset of the block: every watermark and every occupancy zero.
  function void reset();
    for (int unsigned w = 0; w < nw; w++) begin
      cur_c[w]   = 0;
      cur_b[w]   = 0;
      def_c[w]   = 0;
      def_b[w]   = 0;
      pos_c[w]   = 0;
      pos_b[w]   = 0;
      nxt_c[w]   = 0;
      nxt_b[w]   = 0;
      reading[w] = 1'b0;
      lo_c[w]    = 0;
      lo_b[w]    = 0;
      writing[w] = 1'b0;
    end
    frozen   = 1'b0;
    n_cycles = 0;
  endfunction

  // Watermark number of a TBL_WATERMARK index, -1 when the index is outside the table.
  function int widx(int unsigned tbl_index);
    if (tbl_index < nq) return int'(tbl_index);
    if (tbl_index >= 32'h100 && tbl_index <= 32'h100 + np) return int'(nq + tbl_index - 32'h100);
    if (tbl_index == 32'h200) return int'(nq + np + 1);
    return -1;
  endfunction

  function void occ(int unsigned q, longint unsigned cells, longint unsigned bytes);
    if (q >= nq) return;
    cur_c[q] = cells;
    cur_b[q] = bytes;
  endfunction

  // End of one cycle's occupancy: port and buffer sums of the cycle, then the maxima.
  function void cycle_done();
    longint unsigned tc;
    longint unsigned tb;
    tc = 0;
    tb = 0;
    for (int unsigned p = 0; p <= np; p++) begin
      longint unsigned sc;
      longint unsigned sb;
      sc = 0;
      sb = 0;
      for (int unsigned k = 0; k < qpp; k++) begin
        sc += cur_c[p*qpp+k];
        sb += cur_b[p*qpp+k];
      end
      cur_c[nq+p] = sc;
      cur_b[nq+p] = sb;
      tc += sc;
      tb += sb;
    end
    cur_c[nq+np+1] = tc;
    cur_b[nq+np+1] = tb;
    n_cycles++;
    for (int unsigned w = 0; w < nw; w++) begin
      if (!writing[w]) continue;
      if (cur_c[w] < wmin_c[w]) wmin_c[w] = cur_c[w];
      if (cur_b[w] < wmin_b[w]) wmin_b[w] = cur_b[w];
      if (cur_c[w] > wmax_c[w]) wmax_c[w] = cur_c[w];
      if (cur_b[w] > wmax_b[w]) wmax_b[w] = cur_b[w];
    end
    if (frozen) return;
    for (int unsigned w = 0; w < nw; w++) begin
      if (cur_c[w] > def_c[w]) def_c[w] = cur_c[w];
      if (cur_b[w] > def_b[w]) def_b[w] = cur_b[w];
      if (cur_c[w] > pos_c[w]) pos_c[w] = cur_c[w];
      if (cur_b[w] > pos_b[w]) pos_b[w] = cur_b[w];
      if (reading[w]) begin
        if (cur_c[w] > nxt_c[w]) nxt_c[w] = cur_c[w];
        if (cur_b[w] > nxt_b[w]) nxt_b[w] = cur_b[w];
      end
    end
  endfunction

  // Before the table access of watermark w starts.
  function void read_begin(int w);
    lo_c[w]    = def_c[w];
    lo_b[w]    = def_b[w];
    nxt_c[w]   = cur_c[w];
    nxt_b[w]   = cur_b[w];
    reading[w] = 1'b1;
  endfunction

  // After the table access has answered with cells and bytes: the check, then the restart.
  // Returns "" when the value lies in the model's range, else the difference.
  function string read_end(int w, longint unsigned cells, longint unsigned bytes);
    string s;
    s = "";
    if (cells < lo_c[w] || cells > pos_c[w])
      s = {s, $sformatf(" cells %0d outside [%0d, %0d]", cells, lo_c[w], pos_c[w])};
    if (bytes < lo_b[w] || bytes > pos_b[w])
      s = {s, $sformatf(" bytes %0d outside [%0d, %0d]", bytes, lo_b[w], pos_b[w])};
    pos_c[w]   = nxt_c[w];
    pos_b[w]   = nxt_b[w];
    def_c[w]   = cur_c[w];
    def_b[w]   = cur_b[w];
    reading[w] = 1'b0;
    return s;
  endfunction

  // Before the table write of watermark w starts.
  function void write_begin(int w);
    wmin_c[w]  = cur_c[w];
    wmin_b[w]  = cur_b[w];
    wmax_c[w]  = cur_c[w];
    wmax_b[w]  = cur_b[w];
    writing[w] = 1'b1;
  endfunction

  static function longint unsigned max2(longint unsigned a, longint unsigned b);
    return (a > b) ? a : b;
  endfunction

  // After the table write of cells and bytes has answered with the watermark it set (rc, rb):
  // the check, then the new state. Returns "" when the answer lies in the model's range.
  function string write_end(int w, longint unsigned cells, longint unsigned bytes,
                            longint unsigned rc, longint unsigned rb);
    string s;
    s = "";
    if (rc < max2(cells, wmin_c[w]) || rc > max2(cells, wmax_c[w]))
      s = {
        s,
        $sformatf(
            " cells %0d outside [%0d, %0d]", rc, max2(cells, wmin_c[w]), max2(cells, wmax_c[w])
        )
      };
    if (rb < max2(bytes, wmin_b[w]) || rb > max2(bytes, wmax_b[w]))
      s = {
        s,
        $sformatf(
            " bytes %0d outside [%0d, %0d]", rb, max2(bytes, wmin_b[w]), max2(bytes, wmax_b[w])
        )
      };
    // Cycles after the write's cycle raise it: surely the last one, possibly any of the window;
    // while frozen none does.
    def_c[w]   = frozen ? rc : max2(rc, cur_c[w]);
    def_b[w]   = frozen ? rb : max2(rb, cur_b[w]);
    pos_c[w]   = frozen ? rc : max2(rc, wmax_c[w]);
    pos_b[w]   = frozen ? rb : max2(rb, wmax_b[w]);
    writing[w] = 1'b0;
    return s;
  endfunction

  // Current occupancy of watermark w (for test decisions, not for expected values of reads).
  function longint unsigned cells_now(int w);
    return cur_c[w];
  endfunction
endclass
