// ita_sched_model: the egress scheduler of the reference model, cycle by cycle, from the
// egress scheduler chapter: per port the SP and DWRR groups with the group placement, the
// deficits with their charge, replenish and reset on empty (deficit round robin as Shreedhar
// and Varghese define it: a queue left without packets after its turn has its deficit counter
// reset, so the reset follows the charge of the frame that emptied it and a queue ends at
// min(deficit - charge, 0); a debt is kept), the token buckets of every queue,
// port and DWRR group with refill ticks, burst limit and wire-length charge, and the port
// holds. It does not pick a grant: for every cycle it gives the set of legal grants (which
// port may be granted, and for each port the queues its choice may name), and the test checks
// the design's grant against it and then tells the model which grant was taken.
// Cycle protocol, for the cycle t that ends at a clock edge:
//   begin_cycle(nonempty, port_eligible)   inputs of cycle t; forms the sets of cycle t
//   legal(...) / any_request()             the legal grants of cycle t
//   end_cycle(grant, qid, deq, tick)       the grant decided in cycle t (seen registered in
//                                          t + 1), the dequeue response presented in cycle t,
//                                          and whether the time base ticked in cycle t; applies
//                                          the register updates of the edge ending cycle t
// The refill tick's phase is the design's choice (the chapter fixes only its period); the
// test passes the tick of each cycle and checks the period separately.
class ita_sched_model;
  localparam int unsigned TOKEN_FRAC_W = 13;
  localparam int unsigned DEQ_MIN_GAP = 4;
  localparam int unsigned FRAME_MAX = 1522;

  int unsigned np;  // MAC ports
  int unsigned na;  // ports including the CPU port
  int unsigned qpp;
  int unsigned nq;

  // Largest sizes (fixed arrays: this simulator is much faster on them than on dynamic ones).
  localparam int unsigned MAX_NA = ita_pkg::MAX_PORTS + 1;
  localparam int unsigned MAX_NQ = MAX_NA * ita_pkg::MAX_QUEUES_PER_PORT;
  localparam int unsigned MAX_NB = MAX_NQ + 2 * MAX_NA;

  // Configuration (TBL_SCHED and the three registers).
  int unsigned     weight         [MAX_NQ];  // 0 to 127 (0 acts as 1)
  bit              dwrr           [MAX_NQ];
  int unsigned     level          [MAX_NA];  // 0 to 15 (above QPP acts as QPP)
  int unsigned     timebase;  // P
  int unsigned     shaper_ovh;
  int unsigned     dwrr_ovh;
  int unsigned     quantum_shift;
  // Buckets: qid 0 .. nq-1, then port buckets nq .. nq+na-1, then group buckets.
  bit              b_enable       [MAX_NB];
  longint unsigned b_rate         [MAX_NB];
  longint unsigned b_burst        [MAX_NB];  // bytes

  // State.
  longint          deficit        [MAX_NQ];  // bytes
  longint          tokens         [MAX_NB];  // 2^-13 byte units
  longint          tokens_prev    [MAX_NB];  // count during the previous cycle (the burst compare)
  bit              tick_pending   [MAX_NB];  // a tick deferred by a charge of the same bucket
  int unsigned     held_left      [MAX_NA];  // the port is held while > 0 (the minimum gap)
  // The DWRR queue (index within the port) served last, -1 before the first: the round robin
  // names the first dwrr_ok queue after it, else the lowest (chapter, "Queue level").
  int              dwrr_last      [MAX_NA];
  bit              charge_wait    [MAX_NA];  // the port is held until its charge is written
  bit              in_flight      [MAX_NQ];  // a DWRR queue granted, its charge not yet written
  // Charge pipeline: a response presented in cycle t is written at the edge ending t + 2.
  typedef struct {
    bit          valid;
    int unsigned qid;
    int unsigned len;
  } resp_t;
  resp_t c0;  // registered response (C0)
  resp_t c1;  // C1: lengths computed, selects registered

  // Sets of the current cycle.
  bit backlogged[MAX_NQ];
  bit port_elig_in[MAX_NA];
  bit sp_ok[MAX_NQ];
  bit dwrr_cand[MAX_NQ];
  bit dwrr_ok[MAX_NQ];
  bit port_req[MAX_NA];
  bit charged[MAX_NB];
  longint count_now[MAX_NB];  // count during the cycle being ended

  function new(int unsigned np, int unsigned qpp);
    this.np  = np;
    this.na  = np + 1;
    this.qpp = qpp;
    this.nq  = na * qpp;
    reset();
  endfunction

  // Reset values: every queue SP, weight 1, shapers off, P = 128, overheads 24 and 0,
  // quantum shift 6.
  function void reset();
    for (int unsigned q = 0; q < MAX_NQ; q++) begin
      weight[q]     = 1;
      dwrr[q]       = 1'b0;
      deficit[q]    = 0;
      in_flight[q]  = 1'b0;
      backlogged[q] = 1'b0;
      sp_ok[q]      = 1'b0;
      dwrr_cand[q]  = 1'b0;
      dwrr_ok[q]    = 1'b0;
    end
    for (int unsigned p = 0; p < MAX_NA; p++) begin
      level[p]        = 0;
      held_left[p]    = 0;
      charge_wait[p]  = 1'b0;
      port_elig_in[p] = 1'b0;
      port_req[p]     = 1'b0;
      dwrr_last[p]    = -1;
    end
    for (int unsigned b = 0; b < MAX_NB; b++) begin
      b_enable[b]     = 1'b0;
      b_rate[b]       = 0;
      b_burst[b]      = 0;
      tokens[b]       = 0;
      tokens_prev[b]  = 0;
      tick_pending[b] = 1'b0;
    end
    timebase      = 128;
    shaper_ovh    = 24;
    dwrr_ovh      = 0;
    quantum_shift = 6;
    c0            = '{default: 0};
    c1            = '{default: 0};
  endfunction

  function int unsigned n_buckets();
    return nq + 2 * na;
  endfunction

  function int unsigned port_bucket(int unsigned p);
    return nq + p;
  endfunction

  function int unsigned group_bucket(int unsigned p);
    return nq + na + p;
  endfunction

  function int unsigned port_of(int unsigned qid);
    return qid / qpp;
  endfunction

  function longint quantum(int unsigned qid);
    return longint'((weight[qid] == 0) ? 1 : weight[qid]) << quantum_shift;
  endfunction

  function bit bucket_ok(int unsigned b);
    return !b_enable[b] || tokens[b] >= 0;
  endfunction

  function bit held(int unsigned p);
    return held_left[p] > 0 || charge_wait[p];
  endfunction

  function int unsigned eff_level(int unsigned p);
    return (level[p] > qpp) ? qpp : level[p];
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sets of one cycle
  // ---------------------------------------------------------------------------------------

  function void begin_cycle(const ref bit nonempty[MAX_NQ], const ref bit port_eligible[MAX_NA]);
    for (int unsigned q = 0; q < nq; q++) begin
      bit tok_ok;
      backlogged[q] = nonempty[q];
      tok_ok        = bucket_ok(q);
      sp_ok[q]      = nonempty[q] && tok_ok && !dwrr[q];
      dwrr_cand[q]  = nonempty[q] && tok_ok && dwrr[q];
      dwrr_ok[q]    = dwrr_cand[q] && deficit[q] >= 0 && bucket_ok(group_bucket(port_of(q)));
    end
    for (int unsigned p = 0; p < na; p++) begin
      bit any_q;
      port_elig_in[p] = port_eligible[p];
      any_q           = 1'b0;
      for (int unsigned k = 0; k < qpp; k++) begin
        if (sp_ok[p*qpp+k] || dwrr_ok[p*qpp+k]) any_q = 1'b1;
      end
      port_req[p] = port_eligible[p] && bucket_ok(port_bucket(p)) && !held(p) && any_q;
    end
  endfunction

  // The requesting ports and their eligible queues, for messages.
  function string requests_s();
    string r;
    r = "";
    for (int unsigned p = 0; p < na; p++) begin
      if (!port_req[p]) continue;
      r = {r, $sformatf("port %0d (level %0d):", p, eff_level(p))};
      for (int unsigned k = 0; k < qpp; k++) begin
        int unsigned q;
        q = p * qpp + k;
        if (sp_ok[q]) r = {r, $sformatf(" q%0d sp", k)};
        if (dwrr_ok[q]) r = {r, $sformatf(" q%0d dwrr deficit %0d", k, deficit[q])};
      end
      r = {r, "; "};
    end
    return r;
  endfunction

  function bit any_request();
    for (int unsigned p = 0; p < na; p++) if (port_req[p]) return 1'b1;
    return 1'b0;
  endfunction

  // The DWRR queue (index within port p) the round robin must name: the first dwrr_ok queue
  // after the one served last, else the lowest dwrr_ok queue; -1 when none is dwrr_ok.
  function int dwrr_pick(int unsigned p);
    int lowest;
    lowest = -1;
    for (int k = 0; k < int'(qpp); k++) begin
      if (!dwrr_ok[p*qpp+k]) continue;
      if (k > dwrr_last[p]) return k;
      if (lowest < 0) lowest = k;
    end
    return lowest;
  endfunction

  // The queue (index within the port) that port p's choice must name, or -1 when its choice
  // is the DWRR group (then dwrr_pick names the queue).
  function int sp_choice(int unsigned p, output bit dwrr_wins);
    int best_sp;
    bit any_dwrr;
    best_sp  = -1;
    any_dwrr = 1'b0;
    for (int k = int'(qpp) - 1; k >= 0; k--) begin
      if (sp_ok[p*qpp+k] && best_sp < 0) best_sp = k;
      if (dwrr_ok[p*qpp+k]) any_dwrr = 1'b1;
    end
    dwrr_wins = any_dwrr && (best_sp < 0 || best_sp < int'(eff_level(p)));
    return dwrr_wins ? -1 : best_sp;
  endfunction

  // Is a grant of qid legal in this cycle? why explains a refusal.
  function bit legal(int unsigned qid, output string why);
    int unsigned p;
    int unsigned k;
    int          sp;
    bit          dw;
    p   = port_of(qid);
    k   = qid % qpp;
    why = "";
    if (qid >= nq) begin
      why = "queue index out of range";
      return 1'b0;
    end
    if (!port_req[p]) begin
      why = $sformatf(
          "port %0d does not request (eligible %0d, held %0d, port tokens ok %0d)",
          p,
          port_elig_in[p],
          held(
              p
          ),
          bucket_ok(
              port_bucket(p)
          )
      );
      return 1'b0;
    end
    sp = sp_choice(p, dw);
    if (dw) begin
      if (!dwrr_ok[qid]) begin
        why = $sformatf(
            "DWRR group wins on port %0d but queue %0d is not dwrr_ok (cand %0d, deficit %0d)",
            p,
            k,
            dwrr_cand[qid],
            deficit[qid]
        );
        return 1'b0;
      end
      if (dwrr_pick(p) != int'(k)) begin
        why = $sformatf(
            "DWRR round robin on port %0d names queue %0d after queue %0d, not %0d",
            p,
            dwrr_pick(
                p
            ),
            dwrr_last[p],
            k
        );
        return 1'b0;
      end
      return 1'b1;
    end
    if (sp != int'(k)) begin
      why = $sformatf("port %0d must take SP queue %0d", p, sp);
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Register updates at the edge ending the cycle
  // ---------------------------------------------------------------------------------------

  function void charge_bucket(int unsigned b, longint w);
    if (b_enable[b]) tokens[b] -= w <<< TOKEN_FRAC_W;
  endfunction

  // grant: a grant was decided in this cycle (to qid); deq: the dequeue response presented
  // in this cycle (deq_qid, deq_len); tick: the time base ticked in this cycle.
  function void end_cycle(bit grant, int unsigned qid, bit deq, int unsigned deq_qid,
                          int unsigned deq_len, bit tick);
    for (int unsigned b = 0; b < n_buckets(); b++) begin
      charged[b]   = 1'b0;
      count_now[b] = tokens[b];
    end
    // Deficits: replenish (port not held, candidates but none non-negative), reset on empty
    // (a queue without packets and without a charge in flight: its turn is over).
    for (int unsigned p = 0; p < na; p++) begin
      bit any_cand;
      bit any_nonneg;
      any_cand   = 1'b0;
      any_nonneg = 1'b0;
      for (int unsigned k = 0; k < qpp; k++) begin
        if (dwrr_cand[p*qpp+k]) begin
          any_cand = 1'b1;
          if (deficit[p*qpp+k] >= 0) any_nonneg = 1'b1;
        end
      end
      for (int unsigned k = 0; k < qpp; k++) begin
        int unsigned q;
        q = p * qpp + k;
        if (!dwrr[q]) begin
          deficit[q] = 0;
        end else if (!backlogged[q]) begin
          if (deficit[q] > 0 && !in_flight[q]) deficit[q] = 0;
        end else if (!held(p) && any_cand && !any_nonneg && deficit[q] < 0) begin
          deficit[q] += quantum(q);
        end
      end
    end
    // Charge stage C2: the response of two cycles ago.
    if (c1.valid) begin
      int unsigned p;
      longint      w;
      p = port_of(c1.qid);
      w = c1.len + shaper_ovh;
      if (dwrr[c1.qid]) deficit[c1.qid] -= c1.len + dwrr_ovh;
      charge_bucket(c1.qid, w);
      charged[c1.qid] = 1'b1;
      charge_bucket(port_bucket(p), w);
      charged[port_bucket(p)] = 1'b1;
      if (dwrr[c1.qid]) begin
        charge_bucket(group_bucket(p), w);
        charged[group_bucket(p)] = 1'b1;
      end
      charge_wait[p]    = 1'b0;
      in_flight[c1.qid] = 1'b0;
    end
    // Refill: at a tick (or the cycle after, when a charge of the bucket met it), an enabled
    // bucket below its burst in the previous cycle adds its rate. A disabled bucket holds 0.
    for (int unsigned b = 0; b < n_buckets(); b++) begin
      if (!b_enable[b]) begin
        tokens[b]       = 0;
        tick_pending[b] = 1'b0;
      end else if (tick || tick_pending[b]) begin
        if (charged[b]) begin
          tick_pending[b] = 1'b1;
        end else begin
          tick_pending[b] = 1'b0;
          if (tokens_prev[b] < longint'(b_burst[b] << TOKEN_FRAC_W)) tokens[b] += b_rate[b];
        end
      end
      // The burst compare of the next cycle sees the count of this one.
      tokens_prev[b] = count_now[b];
    end
    // Pipeline and holds.
    c1 = c0;
    c0 = '{valid: deq, qid: deq_qid, len: deq_len};
    for (int unsigned p = 0; p < na; p++) if (held_left[p] > 0) held_left[p]--;
    if (grant) begin
      // Held from the grant register (next cycle) for at least DEQ_MIN_GAP - 1 decisions and
      // until the charge is written.
      held_left[port_of(qid)]   = DEQ_MIN_GAP - 1;
      charge_wait[port_of(qid)] = 1'b1;
      // The round robin's pointer moves past a DWRR queue that is granted (seen by the
      // port's next decision, after the hold).
      if (dwrr[qid]) dwrr_last[port_of(qid)] = int'(qid % qpp);
      in_flight[qid] = dwrr[qid];
    end
  endfunction

  // Whole bytes of a bucket as TBL_SCHED reports them (count >> 13, sign-extended).
  function longint tokens_bytes(int unsigned b);
    return tokens[b] >>> TOKEN_FRAC_W;
  endfunction
endclass
