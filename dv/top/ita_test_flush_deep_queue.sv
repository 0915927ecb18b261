// ita_test_flush_deep_queue: stop-and-flush of a deep queue under traffic (buffer manager
// chapter, "Free walker"; queue manager chapter, "Stop and flush"). Queue 0 of egress port 1 is
// stopped and filled with 1,500-byte frames from every other MAC port (their VLAN priority
// cleared, so every one lands in queue 0) until it holds frames_per_round of them, as many as
// the buffer can take (24 cells each); random traffic then runs between the other ports while
// the queue is flushed: the packets released equal the model's and the queue reads empty.
// rounds rounds flush frames_per_round frames each (at least 2,000 in all). After the drain the
// counters (flushed frames counted as DROP_QUEUE_FLUSH drops of their queue) match the model,
// and the free cell count, the free copy descriptors and the admission usage are back at their
// reset values, exactly.
class ita_test_flush_deep_queue extends ita_test_base;
  int unsigned rounds;
  int unsigned frames_per_round;
  int unsigned traffic_per_port;
  int unsigned num_cells;
  int unsigned dst = 1;  // egress port of the stopped queue
  int unsigned qid;  // the stopped queue: queue 0 of port dst

  localparam int unsigned FRAME_LEN = 1500;

  function new(ita_env env, int unsigned rounds, int unsigned frames_per_round,
               int unsigned traffic_per_port);
    super.new("flush_deep_queue", env);
    this.rounds           = rounds;
    this.frames_per_round = frames_per_round;
    this.traffic_per_port = traffic_per_port;
    num_cells             = env.cfg.buffer_bytes / ita_pkg::CELL_BYTES;
    qid                   = dst * env.qpp;
    max_core_cycles       = 6000000;
  endfunction

  task automatic queue_pkts(output int unsigned pkts);
    logic                     [  1:0] resp;
    logic                     [ 23:0] ri;
    logic                     [127:0] d;
    ita_pkg::ita_tbl_status_e         st;
    env.regs.tbl(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, 24'(qid), '0, 0, 4, 1'b0, resp, st, ri,
                 d);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("TBL_QUEUE read: %s", st.name()));
    pkts = d[79:64];
  endtask

  task automatic set_stop(bit stop);
    logic [31:0] w;
    logic [15:0] a;
    a = A_QUEUE_STOP + 16'(4 * (qid / 32));
    env.regs.rd(a, w);
    w[qid%32] = stop;
    env.regs.wr(a, w);
  endtask

  // The model's frames for the stopped queue, not yet delivered or flushed.
  function automatic void model_queue(ref ita_expect l[$]);
    l.delete();
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.deliver && !e.matched && !e.flushed && e.dst_port == dst && e.qid == qid)
        l.push_back(e);
    end
  endfunction

  // A 1,500-byte frame from port p to a station of port dst, in queue 0 (VLAN priority 0).
  function automatic ita_frame fill_frame(int unsigned p);
    ita_frame f;
    f = env.seq[p].next();
    if (f.data.size() >= 18 && ((f.data[12] == 8'h81 && f.data[13] == 8'h00) ||
                                (f.data[12] == 8'h88 && f.data[13] == 8'hA8)))
      f.data[14][7:5] = 3'd0;
    return f;
  endfunction

  virtual task body();
    ita_station         to_dst [$];
    ita_station         others [$];
    ita_expect          l      [$];
    int unsigned        pkts;
    int unsigned        waited;
    int unsigned        total;
    int unsigned        sent;
    logic        [31:0] v;
    env.install_stations(4, 0);
    foreach (env.stations[i]) begin
      if (env.stations[i].port == dst) to_dst.push_back(env.stations[i]);
      else if (env.stations[i].port < env.np) others.push_back(env.stations[i]);
    end
    total = 0;
    for (int unsigned r = 0; r < rounds; r++) begin
      set_stop(1'b1);
      // Fill: 1,500-byte frames from every other MAC port to the stopped queue.
      foreach (env.ports[p]) begin
        if (p == dst) continue;
        env.seq[p].stations  = to_dst;
        env.seq[p].w_known   = 100;
        env.seq[p].w_unknown = 0;
        env.seq[p].w_cpu     = 0;
        env.seq[p].w_same    = 0;
        env.seq[p].l2_only   = 1'b1;
        env.seq[p].fixed_len = FRAME_LEN;
      end
      sent = 0;
      while (sent < frames_per_round) begin
        foreach (env.ports[p]) begin
          if (p == dst || sent >= frames_per_round) continue;
          env.ports[p].send(fill_frame(p));
          sent++;
        end
      end
      waited = 0;
      do begin
        cycles(2000);
        waited += 2000;
        model_queue(l);
        queue_pkts(pkts);
      end while ((env.drivers_pending() != 0 || pkts != l.size()) && waited < 400000);
      if (pkts != l.size() || l.size() < frames_per_round)
        ita_log::error($sformatf(
                       "round %0d: queue %0d holds %0d packets, model %0d of %0d sent",
                       r,
                       qid,
                       pkts,
                       l.size(),
                       frames_per_round
                       ));
      // Traffic between the other ports while the queue is flushed.
      foreach (env.ports[p]) begin
        if (p == dst) continue;
        env.seq[p].stations  = others;
        env.seq[p].w_known   = 90;
        env.seq[p].w_unknown = 0;
        env.seq[p].w_cpu     = 0;
        env.seq[p].w_same    = 10;
        env.seq[p].l2_only   = 1'b0;
        env.seq[p].fixed_len = 0;
        env.send_random(p, traffic_per_port);
      end
      cycles(500);
      flush(r, l);
      total += l.size();
      set_stop(1'b0);
      env.drain(20000, 2000000, 1'b0);
    end
    env.drain();
    env.check_counters(1'b0, 1'b1);
    if (total < rounds * frames_per_round)
      ita_log::error($sformatf(
                     "%0d frames flushed, fewer than %0d", total, rounds * frames_per_round));
    // Everything is back at its reset value.
    cycles(2000);
    env.regs.rd(A_FREE_CELLS, v);
    if (v != num_cells)
      ita_log::error($sformatf("after the drain: FREE_CELLS %0d of %0d", v, num_cells));
    env.regs.rd(A_ADM_USED_CELLS, v);
    if (v != 0) ita_log::error($sformatf("after the drain: ADM_USED_CELLS %0d", v));
    env.regs.rd(A_ADM_TRAP_CELLS, v);
    if (v != 0) ita_log::error($sformatf("after the drain: ADM_TRAP_CELLS %0d", v));
    if (!ita_queue_occ::seen)
      ita_log::error("copy descriptor count not seen (queue probe not bound)");
    else if (ita_queue_occ::copy_descs_free != ita_pkg::ita_num_copy_descs(env.cfg))
      ita_log::error($sformatf(
                     "after the drain: %0d of %0d copy descriptors free",
                     ita_queue_occ::copy_descs_free,
                     ita_pkg::ita_num_copy_descs(
                         env.cfg
                     )
                     ));
    ita_log::info(
        $sformatf(
        "%0d rounds, %0d frames of %0d bytes flushed from queue %0d", rounds, total, FRAME_LEN, qid
        ));
    if (env.sb.n_matched == 0) ita_log::error("no frame was delivered");
  endtask

  // Flushes the stopped queue; its frames are the model's flush drops, not deliveries.
  task automatic flush(int unsigned r, ref ita_expect l[$]);
    logic        [31:0] st;
    int unsigned        polls;
    model_queue(l);
    env.regs.wr(A_FLUSH_CTRL, 32'h8000_0000 | 32'(qid));
    polls = 0;
    do begin
      env.regs.rd(A_FLUSH_STATUS, st);
      polls++;
    end while (!st[1] && polls < 20000);
    if (!st[1] || st[2] || st[31:16] != l.size())
      ita_log::error($sformatf(
                     "round %0d: flush of queue %0d: done %0d, refused %0d, released %0d, model %0d",
                     r,
                     qid,
                     st[1],
                     st[2],
                     st[31:16],
                     l.size()
                     ));
    queue_pkts(polls);
    if (polls != 0) ita_log::error($sformatf("flushed queue %0d holds %0d packets", qid, polls));
    foreach (l[i]) l[i].flushed = 1'b1;
    foreach (env.sb.fifo[k]) begin
      ita_expect kept[$];
      foreach (env.sb.fifo[k][i]) if (!env.sb.fifo[k][i].flushed) kept.push_back(env.sb.fifo[k][i]);
      env.sb.fifo[k] = kept;
    end
  endtask
endclass
