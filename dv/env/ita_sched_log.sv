// ita_sched_log: the dequeue requests and responses of one egress port at the queue manager's
// interface (interfaces chapter, "Queues: dequeue"), written every core cycle by the bound
// probe ita_sched_probe and read by the scheduling tests. Each dequeue of the watched port is
// one record: request cycle, queue, frame_len of the response, and whether every queue of
// dwrr_mask was non-empty in the cycle of the decision (the cycle before the request), with
// the number of the run of such cycles it fell in (run changes whenever a queue of the mask
// empties). Also counts the enqueue-dequeue corner case: a queue holding exactly one cell that
// is enqueued and dequeued in one cycle. Static members: one block per simulation.
class ita_sched_log;
  static int unsigned port = 0;
  static int unsigned qpp = 8;
  static longint unsigned dwrr_mask = 0;
  static bit seen = 1'b0;
  static longint unsigned cycle = 0;
  static longint unsigned run = 0;
  static bit all_busy = 1'b0;  // every queue of dwrr_mask non-empty, this cycle
  static bit all_busy_d = 1'b0;  // the same, one cycle earlier
  static longint unsigned run_d = 0;
  static longint unsigned nonempty = 0;  // the watched port's flags, this cycle
  // Records.
  static int unsigned rec_q[$];
  static int unsigned rec_len[$];
  static longint unsigned rec_cycle[$];
  static bit rec_busy[$];
  static longint unsigned rec_run[$];
  static int unsigned pending[$];  // record index of each request awaiting its response
  static longint unsigned n_corner = 0;
  static longint unsigned corner_q[int unsigned];

  static function void clear();
    rec_q.delete();
    rec_len.delete();
    rec_cycle.delete();
    rec_busy.delete();
    rec_run.delete();
    pending.delete();
    n_corner = 0;
    corner_q.delete();
  endfunction

  // A core reset discards the dequeue requests in flight: their responses never come.
  static function void reset();
    pending.delete();
  endfunction

  // One core cycle: the port's non-empty flags of this cycle, the dequeue request and response.
  static function void step(longint unsigned ne, bit req, int unsigned req_qid, bit rsp,
                            int unsigned rsp_qid, int unsigned rsp_len);
    seen = 1'b1;
    cycle++;
    all_busy_d = all_busy;
    run_d      = run;
    nonempty   = ne;
    all_busy   = dwrr_mask != 0 && (ne & dwrr_mask) == dwrr_mask;
    if (all_busy_d && !all_busy) run++;
    if (rsp && rsp_qid / qpp == port) begin
      if (pending.size() == 0) begin
        ita_log::error($sformatf(
                       "sched probe: dequeue response of queue %0d without request", rsp_qid));
      end else begin
        int unsigned i;
        i = pending.pop_front();
        if (rec_q[i] != rsp_qid % qpp) begin
          ita_log::error(
              $sformatf(
              "sched probe: response of queue %0d, request was queue %0d", rsp_qid % qpp, rec_q[i]
              ));
        end
        rec_len[i] = rsp_len;
      end
    end
    if (req && req_qid / qpp == port) begin
      pending.push_back(rec_q.size());
      rec_q.push_back(req_qid % qpp);
      rec_len.push_back(0);
      rec_cycle.push_back(cycle);
      rec_busy.push_back(all_busy_d);
      rec_run.push_back(run_d);
    end
  endfunction

  static function void corner(int unsigned qid);
    n_corner++;
    if (!corner_q.exists(qid)) corner_q[qid] = 0;
    corner_q[qid]++;
  endfunction
endclass
