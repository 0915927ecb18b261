// ita_obs_trace_model: the packet tracer of the observability chapter ("Packet tracer") as the
// reference model predicts its records: the trace numbering, the record ring of TRACE_RECORDS,
// and the expected record of a traced frame. Decisions (action, reasons, destination and queue
// of a forward or trap, routing and next hop), the parse fields, the verdict, the stages and
// the queue come from the switch model's verdict on the frame; the packet tag, start lane and
// the head cell come from the interfaces where the block assigns them (core bus, stored-packet
// record), the enqueue timestamp and the dequeue cycle from the dequeue response; other cycle
// fields are checked against the cycle of the handshake the probes saw at the same interface
// (CYCLE_TOL cycles either side).
class ita_obs_trace_model;
  localparam int unsigned RECORDS = 4;
  localparam int unsigned WORDS = 8;
  localparam int CYCLE_TOL = 0;
  localparam longint unsigned TS_MASK = (64'd1 << ita_pkg::TIMESTAMP_W) - 1;
  // Stage bits of word 0.
  localparam int unsigned ST_AGG = 0;
  localparam int unsigned ST_PARSER = 1;
  localparam int unsigned ST_RESOLVER = 4;
  localparam int unsigned ST_BUFFER = 5;
  localparam int unsigned ST_ENQUEUE = 6;
  localparam int unsigned ST_DEQUEUE = 7;
  localparam int unsigned ST_EGRESS = 10;
  // Verdicts.
  localparam int unsigned V_DEQUEUED = 1;
  localparam int unsigned V_DROPPED = 2;
  localparam int unsigned V_ABORTED = 3;
  localparam int unsigned V_TIMEOUT = 4;

  typedef struct {
    logic [127:0] w[WORDS];
    logic [127:0] care[WORDS];
    // Cycle fields checked within CYCLE_TOL: word, low bit, expected now (-1: not checked).
    int unsigned  cyc_word[4];
    int unsigned  cyc_lsb[4];
    longint       cyc_exp[4];
    string        what;
  } rec_t;

  int unsigned     np;
  int unsigned     qpp;
  int unsigned     n_traces;  // traces completed since reset or clear
  longint unsigned n_missed;

  function new(int unsigned np, int unsigned qpp);
    this.np  = np;
    this.qpp = qpp;
    reset();
  endfunction

  function void reset();
    n_traces = 0;
    n_missed = 0;
  endfunction

  // w with the field [lsb +: width] set to value.
  static function logic [127:0] setf(logic [127:0] w, int unsigned lsb, int unsigned width,
                                     logic [127:0] value);
    logic [127:0] m;
    m = ((128'd1 << width) - 1) << lsb;
    return (w & ~m) | ((value << lsb) & m);
  endfunction

  // The record of the next trace of frame e (bus packet pkt). verdict as above; for a dequeued
  // frame deq is the dequeue response the probe saw.
  function rec_t expect_record(ita_expect e, ita_bus_pkt pkt, int unsigned verdict,
                               ita_obs_probe::deq_rec_t deq, bit have_stored,
                               ita_obs_probe::stored_rec_t st);
    rec_t                              r;
    logic                       [10:0] stages;
    ita_pkg::ita_parse_result_t        pr;
    ita_pkg::ita_decision_t            bd;
    int unsigned                       action;
    int unsigned                       dst;
    int unsigned                       queue;
    int unsigned                       cells;
    longint                            t_sop;
    pr = e.pr;
    bd = pkt.dec;
    for (int i = 0; i < WORDS; i++) begin
      r.w[i]    = '0;
      r.care[i] = '1;
    end
    r.what              = e.in.sprint();
    stages              = '0;
    stages[ST_AGG]      = 1'b1;
    stages[ST_PARSER]   = 1'b1;
    stages[ST_RESOLVER] = 1'b1;
    stages[ST_BUFFER]   = 1'b1;
    if (verdict == V_DEQUEUED) begin
      stages[ST_ENQUEUE] = 1'b1;
      stages[ST_DEQUEUE] = 1'b1;
      stages[ST_EGRESS]  = 1'b1;
    end
    // Word 0: identity, stages, verdict, aggregator.
    r.w[0] = setf(r.w[0], 0, 12, 128'(pkt.tag));
    r.w[0] = setf(r.w[0], 12, 8, 128'(n_traces % 256));
    r.w[0] = setf(r.w[0], 20, 11, 128'(stages));
    r.w[0] = setf(r.w[0], 31, 1, 128'(0));
    r.w[0] = setf(r.w[0], 32, 3, 128'(verdict));
    r.w[0] = setf(r.w[0], 35, 4, 128'(pkt.port));
    r.w[0] = setf(r.w[0], 39, 3, 128'(pkt.lane));
    r.w[0] = setf(r.w[0], 66, 11, 128'(e.in.len()));
    t_sop = ita_obs_probe::sop_now.exists(int'(pkt.tag)) ? ita_obs_probe::sop_now[int'(pkt.tag)] :
        -1;
    r.care[0][65:42] = '0;
    r.cyc_word[0] = 0;
    r.cyc_lsb[0] = 42;
    r.cyc_exp[0] = t_sop;
    // Words 1 to 4: parse result.
    r.w[1] = setf(r.w[1], 0, 11, 128'(pr.presence));
    r.w[1] = setf(r.w[1], 11, 1, 128'(pr.malformed));
    r.w[1] = setf(r.w[1], 12, 4, 128'(pr.malformed_cause));
    r.w[1] = setf(r.w[1], 16, 1, 128'(pr.fragmented));
    r.w[1] = setf(r.w[1], 17, 8, 128'(pr.payload_offset));
    for (int unsigned i = 0; i < ita_pkg::PRES_W; i++) begin
      r.w[1] = setf(r.w[1], 25 + 8 * i, 8, 128'(pr.hdr_offset[i]));
    end
    r.w[1]           = setf(r.w[1], 113, 8, 128'(pr.ip_proto));
    r.w[2]           = pr.src_ip;
    r.w[3]           = pr.dst_ip;
    r.w[4]           = setf(r.w[4], 0, 16, 128'(pr.l4_src_port));
    r.w[4]           = setf(r.w[4], 16, 16, 128'(pr.l4_dst_port));
    r.care[4][55:32] = '0;
    r.cyc_word[1]    = 4;
    r.cyc_lsb[1]     = 32;
    r.cyc_exp[1]     = ita_obs_probe::to_now(pkt.result_cycle);
    // Word 5: decision and stored packet.
    if (!e.dec_deliver) begin
      action = ita_pkg::ACT_DROP;
      dst    = bd.dst_port;
      queue  = bd.queue_id;
    end else if (e.dec_trap_reason != ita_pkg::TRAP_NONE) begin
      action = ita_pkg::ACT_TRAP;
      dst    = np;
      queue  = bd.queue_id;
    end else begin
      action = ita_pkg::ACT_FORWARD;
      dst    = e.dst_port;
      queue  = e.queue_id;
    end
    r.w[5] = setf(r.w[5], 0, 2, 128'(action));
    r.w[5] = setf(r.w[5], 2, 4, 128'(dst));
    r.w[5] = setf(r.w[5], 6, 3, 128'(queue));
    r.w[5] = setf(r.w[5], 9, 1, 128'(bd.mcast));
    r.w[5] = setf(r.w[5], 10, 10, 128'(bd.mcast_group));
    r.w[5] = setf(r.w[5], 20, 1, 128'(bd.mirror));
    r.w[5] = setf(r.w[5], 21, 4, 128'(bd.mirror_port));
    r.w[5] = setf(r.w[5], 25, 5, 128'(e.dec_deliver ? ita_pkg::DROP_NONE : e.dec_drop_reason));
    r.w[5] = setf(r.w[5], 30, 4, 128'(e.dec_trap_reason));
    r.w[5] = setf(r.w[5], 34, 1, 128'(e.l3_forward));
    r.w[5] = setf(r.w[5], 35, 12, 128'(e.l3_forward ? e.nexthop : bd.edit.nexthop));
    r.care[5][70:47] = '0;
    r.cyc_word[2] = 5;
    r.cyc_lsb[2] = 47;
    r.cyc_exp[2] = ita_obs_probe::dec_now.exists(int'(pkt.tag)) ?
        ita_obs_probe::dec_now[int'(pkt.tag)] : -1;
    cells = (e.in.len() + ita_pkg::CELL_BYTES - 1) / ita_pkg::CELL_BYTES;
    r.w[5] = setf(r.w[5], 71, 14, have_stored ? 128'(st.p.head_cell) : 128'(0));
    r.w[5] = setf(r.w[5], 85, 5, 128'(cells));
    r.w[5] = setf(r.w[5], 90, 1, 128'(e.in.err));
    r.w[5] = setf(r.w[5], 91, 5, 128'(e.in.err ? ita_pkg::DROP_RX_ERROR : ita_pkg::DROP_NONE));
    r.care[5][119:96] = '0;
    r.cyc_word[3] = 5;
    r.cyc_lsb[3] = 96;
    r.cyc_exp[3] = have_stored ? st.now : -1;
    // Words 6 and 7: dequeue and egress (zero unless dequeued).
    if (verdict == V_DEQUEUED) begin
      longint unsigned lat;
      lat    = (longint'(deq.now) - longint'(deq.d.timestamp)) & TS_MASK;
      r.w[6] = setf(r.w[6], 0, 7, 128'(e.qid));
      r.w[6] = setf(r.w[6], 7, 24, 128'(deq.d.timestamp));
      r.w[6] = setf(r.w[6], 64, 24, 128'(longint'(deq.now) & TS_MASK));
      r.w[6] = setf(r.w[6], 88, 24, 128'(lat));
      r.w[6] = setf(r.w[6], 112, 1, 128'(0));
      r.w[6] = setf(r.w[6], 113, 1, 128'(0));
      r.w[7] = setf(r.w[7], 0, 4, 128'(e.qid / qpp));
    end
    return r;
  endfunction

  // Differences of a record read from the block against the expectation ("" if none).
  static function string diff(rec_t r, logic [127:0] got[WORDS]);
    string s;
    s = "";
    for (int i = 0; i < WORDS; i++) begin
      if (((got[i] ^ r.w[i]) & r.care[i]) != '0) begin
        s = {s, $sformatf(" w%0d got %032x exp %032x care %032x;", i, got[i], r.w[i], r.care[i])};
      end
    end
    for (int i = 0; i < 4; i++) begin
      longint g;
      longint d;
      g = longint'((got[r.cyc_word[i]] >> r.cyc_lsb[i]) & 128'(TS_MASK));
      if (r.cyc_exp[i] < 0) begin
        s = {s, $sformatf(" cycle field %0d: the probe saw no event to compare with;", i)};
        continue;
      end
      d = (g - r.cyc_exp[i]) & longint'(TS_MASK);
      if (d >= (longint'(1) << (ita_pkg::TIMESTAMP_W - 1)))
        d -= longint'(1) << ita_pkg::TIMESTAMP_W;
      if (d < -CYCLE_TOL || d > CYCLE_TOL) begin
        s = {
          s,
          $sformatf(
              " cycle field w%0d[%0d]: %0d, probe %0d;",
              r.cyc_word[i],
              r.cyc_lsb[i],
              g,
              r.cyc_exp[i] & longint'(TS_MASK)
          )
        };
      end
    end
    return s;
  endfunction
endclass
