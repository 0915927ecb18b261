// ita_sched_tb: unit testbench of the egress scheduler (ita_egress_scheduler), written from the
// egress scheduler chapter. The testbench plays the queue manager (packet lists per queue,
// i_q_nonempty from the cycle after an enqueue or a dequeue request, dequeue responses in order
// after a random latency of 1 to 6 cycles with the frame's length), the dispatcher (random
// port eligibility: frame time after each grant, back-pressure dips, pause intervals) and the
// control unit (TBL_SCHED writes and reads, the three registers).
// Checks, every cycle, against ita_sched_model: a grant names a queue of the legal set (the
// highest sp_ok queue, or a dwrr_ok queue when the DWRR group wins at its level; a requesting
// port, not held, shapers of queue, group and port non-negative), the one-hot port matches
// the queue, and a cycle with a requesting port has a grant; the refill ticks come every P
// cycles; TBL_SCHED reads of the deficits and token counts equal the model's; long-run DWRR
// shares within the chapter's fairness bound; the single-packet queue that is dequeued and
// enqueued in one cycle while its shaper runs out is not granted again before its refill.
// Phases (each from reset): reset configuration (strict priority); random configurations
// (weights, groups, levels, rates, bursts, overheads, quantum shift) with queues that empty
// and refill, pause and back-pressure; the single-packet shaper corner case; a sporadic
// high-weight DWRR queue (deficits read back after each burst, bytes served); DWRR fairness.
// PERF = 1 adds the figures dwrr_share_max_error_pct (one port, every queue in the DWRR group,
// 20,000 frames of 60 to 1522 bytes) and shaper_rate_max_error_pct (queue and port shapers at
// several rates over a long run).
// Parameters: CONFIG_SEL (0 Edge-switch, 1 Lab-min), PERF. Plusargs: +test_name=<name>.
`ifndef ITA_SCHED_TICK
`define ITA_SCHED_TICK tick_r
`endif
module ita_sched_tb #(
    parameter int unsigned CONFIG_SEL = 0,
    parameter bit          PERF       = 1'b0
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam real F_CORE = 625.0e6;

  import "DPI-C" function void ita_tb_exit(int code);

  `include "ita_sched_model.sv"

  string                   test_name = "ita_sched_tb";

  logic                    clk;
  logic                    rst_n;
  logic           [NQ-1:0] q_nonempty;
  logic           [NA-1:0] port_eligible;
  logic                    grant_valid;
  ita_qid_t                grant_qid;
  logic           [NA-1:0] grant_port;
  logic                    deq_valid;
  ita_qid_t                deq_qid;
  ita_len_t                deq_len;
  ita_sched_cfg_t          sched_cfg;
  ita_tbl_req_t            tbl_req;
  ita_tbl_rsp_t            tbl_rsp;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_egress_scheduler #(
      .CFG(CFG)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_q_nonempty   (q_nonempty),
      .i_port_eligible(port_eligible),
      .o_grant_valid  (grant_valid),
      .o_grant_qid    (grant_qid),
      .o_grant_port   (grant_port),
      .i_deq_valid    (deq_valid),
      .i_deq_qid      (deq_qid),
      .i_deq_len      (deq_len),
      .i_cfg          (sched_cfg),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp)
  );

  // The time base's tick: its phase is the design's choice, so the model takes it from the
  // design and the testbench checks its period.
  wire tick_probe = dut.`ITA_SCHED_TICK;

  int  errors = 0;
  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  longint cycle = 0;
  ita_sched_model m;  // the model, stepped every cycle
  ita_sched_model tgt;  // the configuration to write (its state is not used)

  // ------------------------------------------------------------------------------------------
  // Queue manager and dispatcher side
  // ------------------------------------------------------------------------------------------

  int unsigned pkts[NQ][$];  // lengths of the packets of each queue, not yet requested
  typedef struct {
    longint      cycle;
    int unsigned qid;
    int unsigned len;
  } resp_t;
  resp_t resp_q[$];  // dequeue responses to present, in order
  longint last_resp_cycle = 0;
  int unsigned busy_left[NA];  // port busy (a frame being sent) for this many cycles
  int unsigned pause_left[NA];  // port paused for this many cycles
  // Knobs of the current phase.
  int unsigned arrive_pct = 30;  // chance per cycle that a packet arrives at some queue
  int unsigned burst_max = 8;  // packets per arrival
  int unsigned dip_pct = 5;  // chance of a one-cycle back-pressure dip per port and cycle
  int unsigned pause_pct = 0;  // per mille per port and cycle: a pause interval starts
  bit keep_backlog = 1'b0;  // refill every queue of keep_q to keep_depth packets
  bit keep_q[NQ];
  bit force_idle = 1'b0;  // every port ineligible (reconfiguration)
  int unsigned keep_depth = 4;
  int unsigned len_min = FRAME_MIN_BYTES;
  int unsigned len_max = FRAME_MAX_BYTES;
  bit frame_time = 1'b1;  // hold the port busy for the frame's wire time after a grant
  int unsigned lat_max = 6;

  // Statistics of the current phase.
  longint unsigned grants[NQ];
  longint unsigned charged_bytes[NQ];  // frame_len + DWRR overhead of dequeued frames
  longint unsigned wire_bytes[NQ];  // frame_len + shaper overhead
  longint first_grant_cycle[NQ];
  longint last_grant_cycle[NQ];
  longint unsigned wire_sum[NQ];  // wire bytes of every grant of the queue
  longint unsigned last_wire[NQ];  // wire bytes of its last grant
  longint unsigned port_wire_sum[NA];
  longint unsigned port_last_wire[NA];
  longint port_first_grant[NA];
  longint port_last_grant[NA];
  longint last_tick = -1;
  int unsigned ticks_since_set = 0;  // ticks since the last reset or change of P, less one
  longint unsigned n_ticks = 0;
  longint unsigned corner_hits = 0;  // single-packet dequeue and enqueue, shaper ran out
  int corner_qid = -1;  // the queue of the corner case
  longint unsigned n_grants = 0;
  bit [NA-1:0] grant_port_exp;

  // Knobs of the measuring phases: no random arrivals (only the kept backlog), every port
  // always eligible, the queue manager's latency of 2.
  function automatic void backlog_only();
    arrive_pct = 0;
    dip_pct    = 0;
    pause_pct  = 0;
    frame_time = 1'b0;
    lat_max    = 2;
  endfunction

  function automatic int unsigned rand_len();
    return $urandom_range(len_max, len_min);
  endfunction

  function automatic void clear_stats();
    foreach (grants[q]) begin
      grants[q]            = 0;
      charged_bytes[q]     = 0;
      wire_bytes[q]        = 0;
      first_grant_cycle[q] = -1;
      last_grant_cycle[q]  = -1;
      wire_sum[q]          = 0;
      last_wire[q]         = 0;
    end
    foreach (port_first_grant[p]) begin
      port_first_grant[p] = -1;
      port_last_grant[p]  = -1;
      port_wire_sum[p]    = 0;
      port_last_wire[p]   = 0;
    end
    n_grants = 0;
  endfunction

  function automatic void arrivals();
    if (keep_backlog) begin
      for (int unsigned q = 0; q < NQ; q++) begin
        if (keep_q[q]) while (pkts[q].size() < keep_depth) pkts[q].push_back(rand_len());
      end
    end
    if ($urandom_range(99) < arrive_pct) begin
      int unsigned q;
      int unsigned n;
      q = $urandom_range(NQ - 1);
      n = $urandom_range(burst_max, 1);
      repeat (n) pkts[q].push_back(rand_len());
    end
  endfunction

  // Port eligibility of the next cycle.
  function automatic void eligibility();
    for (int unsigned p = 0; p < NA; p++) begin
      bit el;
      if (busy_left[p] > 0) busy_left[p]--;
      if (pause_left[p] > 0) pause_left[p]--;
      else if (pause_pct != 0 && $urandom_range(999) < pause_pct)
        pause_left[p] = $urandom_range(400, 20);
      el = (busy_left[p] == 0) && (pause_left[p] == 0) && !($urandom_range(99) < dip_pct) &&
          !force_idle;
      port_eligible[p] = el;
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Control side: TBL_SCHED and the registers
  // ------------------------------------------------------------------------------------------

  logic         [TBL_TAG_W-1:0] tag = '0;
  bit                           tbl_issue = 1'b0;  // drive the request below in the next cycle
  ita_tbl_req_t                 tbl_next;

  // One TBL_SCHED access, inside the cycle loop (the model keeps stepping). Every access is
  // made with the ports idle and the queues empty, right after a refill tick, so that whether
  // the design applies a write one or two cycles after the request changes no decision and
  // no token count (ticks are at least 8 cycles apart).
  task automatic tbl(input ita_tbl_op_e op, input int unsigned index, input logic [127:0] wdata,
                     output logic [127:0] rdata, output ita_tbl_status_e status);
    int unsigned waited;
    waited = 0;
    while (!(tick_prev && !tbl_issue)) begin
      step();
      if (++waited > 2000) begin
        fail("no refill tick for 2000 cycles");
        break;
      end
    end
    tag               = tag + 1'b1;
    tbl_next          = '0;
    tbl_next.valid    = 1'b1;
    tbl_next.tag      = tag;
    tbl_next.table_id = TBL_SCHED;
    tbl_next.op       = op;
    tbl_next.index    = TBL_INDEX_W'(index);
    tbl_next.wdata    = wdata;
    tbl_issue         = 1'b1;
    step();
    waited = 0;
    while (!(tbl_rsp.valid === 1'b1)) begin
      step();
      if (++waited > 20) begin
        fail($sformatf("TBL_SCHED index 0x%0x: no response", index));
        status = TBL_ERR_TIMEOUT;
        rdata  = '0;
        return;
      end
    end
    if (tbl_rsp.tag !== tag)
      fail($sformatf("TBL_SCHED response tag %0d, request %0d", tbl_rsp.tag, tag));
    status = tbl_rsp.status;
    rdata  = tbl_rsp.rdata;
  endtask

  task automatic tbl_write(int unsigned index, logic [127:0] wdata);
    logic            [127:0] rd;
    ita_tbl_status_e         st;
    tbl(TBL_OP_WRITE, index, wdata, rd, st);
    if (st != TBL_OK) fail($sformatf("TBL_SCHED write 0x%0x: status %s", index, st.name()));
  endtask

  function automatic logic [127:0] entry_bits(bit enable, int unsigned weight, bit dwrr,
                                              int unsigned level, longint unsigned rate,
                                              longint unsigned burst);
    logic [127:0] w;
    w        = '0;
    w[0]     = enable;
    w[14:8]  = 7'(weight);
    w[15]    = dwrr;
    w[19:16] = 4'(level);
    w[57:32] = 26'(rate);
    w[79:64] = 16'(burst);
    return w;
  endfunction

  // The three registers of the target configuration, into the design and the model (with
  // the ports idle; a change of P restarts the tick period check).
  function automatic void set_regs();
    if (tgt.timebase != m.timebase) begin
      last_tick       = -1;
      ticks_since_set = 0;
    end
    sched_cfg                 = '0;
    sched_cfg.timebase        = 10'(tgt.timebase);
    sched_cfg.shaper_overhead = 8'(tgt.shaper_ovh);
    sched_cfg.dwrr_overhead   = 8'(tgt.dwrr_ovh);
    sched_cfg.quantum_shift   = 3'(tgt.quantum_shift);
    m.timebase                = tgt.timebase;
    m.shaper_ovh              = tgt.shaper_ovh;
    m.dwrr_ovh                = tgt.dwrr_ovh;
    m.quantum_shift           = tgt.quantum_shift;
  endfunction

  // Steps to the cycle after a refill tick, where tbl() issues its request at once.
  task automatic align_tick();
    int unsigned waited;
    waited = 0;
    while (!tick_prev) begin
      step();
      if (++waited > 2000) begin
        fail("no refill tick for 2000 cycles");
        break;
      end
    end
  endtask

  // The target configuration (tgt) into the design, entry by entry, each copied into the
  // model in the cycle its write is issued (after the tick that tbl() waits for, so that the
  // model never refills a bucket the design has not enabled yet). Only entries that differ
  // are written.
  task automatic configure();
    force_idle = 1'b1;
    set_regs();
    for (int unsigned q = 0; q < NQ; q++) begin
      if (tgt.b_enable[q] == m.b_enable[q] && tgt.weight[q] == m.weight[q] &&
          tgt.dwrr[q] == m.dwrr[q] && tgt.b_rate[q] == m.b_rate[q] &&
          tgt.b_burst[q] == m.b_burst[q])
        continue;
      align_tick();
      m.b_enable[q] = tgt.b_enable[q];
      m.weight[q]   = tgt.weight[q];
      m.dwrr[q]     = tgt.dwrr[q];
      m.b_rate[q]   = tgt.b_rate[q];
      m.b_burst[q]  = tgt.b_burst[q];
      tbl_write(q, entry_bits(
                tgt.b_enable[q], tgt.weight[q], tgt.dwrr[q], 0, tgt.b_rate[q], tgt.b_burst[q]));
    end
    for (int unsigned p = 0; p < NA; p++) begin
      int unsigned b;
      b = m.port_bucket(p);
      if (tgt.b_enable[b] != m.b_enable[b] || tgt.b_rate[b] != m.b_rate[b] ||
          tgt.b_burst[b] != m.b_burst[b]) begin
        align_tick();
        m.b_enable[b] = tgt.b_enable[b];
        m.b_rate[b]   = tgt.b_rate[b];
        m.b_burst[b]  = tgt.b_burst[b];
        tbl_write(32'h100 + p, entry_bits(tgt.b_enable[b], 0, 0, 0, tgt.b_rate[b], tgt.b_burst[b]));
      end
      b = m.group_bucket(p);
      if (tgt.b_enable[b] != m.b_enable[b] || tgt.b_rate[b] != m.b_rate[b] ||
          tgt.b_burst[b] != m.b_burst[b] || tgt.level[p] != m.level[p]) begin
        align_tick();
        m.b_enable[b] = tgt.b_enable[b];
        m.b_rate[b]   = tgt.b_rate[b];
        m.b_burst[b]  = tgt.b_burst[b];
        m.level[p]    = tgt.level[p];
        tbl_write(32'h200 + p, entry_bits(
                  tgt.b_enable[b], 0, 0, tgt.level[p], tgt.b_rate[b], tgt.b_burst[b]));
      end
    end
    force_idle = 1'b0;
  endtask

  // Reads back every entry: configuration fields as written (a level above QPP reads as
  // written), deficits and whole-byte token counts as the model has them. Made with the ports
  // idle and the queues empty right after a tick, so nothing changes during a read.
  task automatic read_back();
    force_idle = 1'b1;
    for (int unsigned i = 0; i < NQ + 2 * NA; i++) begin
      logic            [127:0] rd;
      ita_tbl_status_e         st;
      int unsigned             index;
      longint                  tok_dut;
      index = (i < NQ) ? i : (i < NQ + NA) ? 32'h100 + (i - NQ) : 32'h200 + (i - NQ - NA);
      tbl(TBL_OP_READ, index, '0, rd, st);
      if (st != TBL_OK) begin
        fail($sformatf("TBL_SCHED read 0x%0x: status %s", index, st.name()));
        continue;
      end
      if (rd[0] !== m.b_enable[i] || rd[57:32] !== 26'(m.b_rate[i]) ||
          rd[79:64] !== 16'(m.b_burst[i]))
        fail($sformatf("TBL_SCHED 0x%0x reads %032x: enable/rate/burst differ", index, rd));
      if (i < NQ) begin
        if (rd[14:8] !== 7'(m.weight[i]) || rd[15] !== m.dwrr[i])
          fail($sformatf("TBL_SCHED 0x%0x reads weight %0d dwrr %0d", index, rd[14:8], rd[15]));
        if (longint'($signed(rd[95:80])) != m.deficit[i])
          fail($sformatf("queue %0d deficit %0d, model %0d", i, $signed(rd[95:80]), m.deficit[i]));
      end else if (i >= NQ + NA) begin
        if (rd[19:16] !== 4'(m.level[i-NQ-NA]))
          fail($sformatf("TBL_SCHED 0x%0x reads level %0d", index, rd[19:16]));
      end
      tok_dut = longint'($signed(rd[127:96]));
      if (tok_dut != m.tokens_bytes(i))
        fail($sformatf(
             "TBL_SCHED 0x%0x tokens %0d bytes, model %0d", index, tok_dut, m.tokens_bytes(i)));
    end
    begin
      logic            [127:0] rd;
      ita_tbl_status_e         st;
      tbl(TBL_OP_READ, 32'h300, '0, rd, st);
      if (st != TBL_ERR_RANGE) fail($sformatf("TBL_SCHED index 0x300: status %s", st.name()));
      tbl(TBL_OP_INSERT, 0, '0, rd, st);
      if (st != TBL_ERR_OP) fail($sformatf("TBL_SCHED insert: status %s", st.name()));
    end
    force_idle = 1'b0;
  endtask

  // ------------------------------------------------------------------------------------------
  // The cycle loop
  // ------------------------------------------------------------------------------------------

  bit nonempty_b[ita_sched_model::MAX_NQ];
  bit eligible_b[ita_sched_model::MAX_NA];
  bit resp_now;
  resp_t resp_cur;
  bit stop_traffic = 1'b0;  // no arrivals; what is queued is still served
  bit tick_prev = 1'b0;  // the tick of the cycle that just ended

  // One cycle: at the falling edge the registered grant of the previous cycle is checked
  // against the model's sets of that cycle and applied; then the inputs of the new cycle are
  // driven and the model forms its sets.
  task automatic step();
    bit          g;
    int unsigned gq;
    bit          tick_now;
    @(negedge clk);
    cycle++;
    g        = (grant_valid === 1'b1);
    gq       = int'(grant_qid);
    // The tick register's value during the cycle that just ended.
    tick_now = tick_hist;
    if (tick_now) begin
      int unsigned period;
      period = (m.timebase < 8) ? 8 : m.timebase;
      // The first interval after a reset or a change of P is the design's choice (the
      // chapter fixes the period, not the phase).
      if (last_tick >= 0 && ticks_since_set > 0 && cycle - last_tick != longint'(period))
        fail($sformatf("time-base ticks %0d cycles apart, P = %0d", cycle - last_tick, period));
      if (last_tick >= 0) ticks_since_set++;
      last_tick = cycle;
      n_ticks++;
    end
    if (g) begin
      string       why;
      int unsigned p;
      p = gq / QPP;
      if (gq >= NQ) begin
        fail($sformatf("grant of queue %0d out of range", gq));
        g = 1'b0;
      end else begin
        grant_port_exp    = '0;
        grant_port_exp[p] = 1'b1;
        if (grant_port !== grant_port_exp)
          fail($sformatf("grant of queue %0d with port vector %b", gq, grant_port));
        if (!m.legal(gq, why)) fail($sformatf("grant of queue %0d (port %0d): %s", gq, p, why));
        if (pkts[gq].size() == 0) begin
          fail($sformatf("grant of queue %0d, which holds no packet", gq));
          g = 1'b0;
        end
      end
    end else if (m.any_request()) begin
      fail($sformatf("no grant in a cycle with a requesting port: %s", m.requests_s()));
    end
    m.end_cycle(g, gq, resp_now, resp_cur.qid, resp_cur.len, tick_now);
    tick_prev = tick_now;
    if (g) begin
      int unsigned len;
      int unsigned p;
      int unsigned lat;
      bit          single;
      resp_t       r;
      p      = gq / QPP;
      len    = pkts[gq].pop_front();
      single = (pkts[gq].size() == 0);
      n_grants++;
      grants[gq]++;
      charged_bytes[gq] += len + m.dwrr_ovh;
      wire_bytes[gq] += len + m.shaper_ovh;
      wire_sum[gq] += len + m.shaper_ovh;
      last_wire[gq] = len + m.shaper_ovh;
      if (first_grant_cycle[gq] < 0) first_grant_cycle[gq] = cycle;
      last_grant_cycle[gq] = cycle;
      port_wire_sum[p] += len + m.shaper_ovh;
      port_last_wire[p] = len + m.shaper_ovh;
      if (port_first_grant[p] < 0) port_first_grant[p] = cycle;
      port_last_grant[p] = cycle;
      // The corner case: the single-packet queue is refilled in the cycle of each dequeue
      // request, so it never empties and every one of its grants is a candidate; a hit is a
      // grant whose frame takes the shaper's tokens negative.
      if (int'(gq) == corner_qid && single) begin
        if (m.b_enable[gq] && m.tokens[gq] - (longint'(len + m.shaper_ovh) <<< 13) < 0) begin
          corner_hits++;
        end
        pkts[gq].push_back(rand_len());
      end
      lat     = $urandom_range(lat_max, 1);
      r.cycle = cycle + lat;
      if (resp_q.size() > 0 && r.cycle <= resp_q[$].cycle) r.cycle = resp_q[$].cycle + 1;
      r.qid = gq;
      r.len = len;
      resp_q.push_back(r);
      if (frame_time) busy_left[p] = ((len + 24) * 2) / 10 + 1;
    end
    // Inputs of the new cycle.
    if (!stop_traffic) arrivals();
    eligibility();
    for (int unsigned q = 0; q < NQ; q++) begin
      nonempty_b[q] = (pkts[q].size() > 0);
      q_nonempty[q] = nonempty_b[q];
    end
    for (int unsigned p = 0; p < NA; p++) eligible_b[p] = port_eligible[p];
    resp_now = (resp_q.size() > 0 && resp_q[0].cycle <= cycle);
    if (resp_now) resp_cur = resp_q.pop_front();
    deq_valid = resp_now;
    deq_qid   = ita_qid_t'(resp_now ? resp_cur.qid : 0);
    deq_len   = ita_len_t'(resp_now ? resp_cur.len : 0);
    tbl_req   = tbl_issue ? tbl_next : '0;
    tbl_issue = 1'b0;
    m.begin_cycle(nonempty_b, eligible_b);
  endtask

  // The tick register as it was during each cycle, sampled at the rising edge.
  bit tick_hist = 1'b0;
  always @(posedge clk) tick_hist <= (tick_probe === 1'b1);

  task automatic run_cycles(longint n);
    repeat (n) step();
  endtask

  // Stops arrivals, serves the queues for a while, then flushes what is left (a shaped queue
  // can take long) with the ports idle, and waits for every response to be charged.
  task automatic drain();
    stop_traffic = 1'b1;
    keep_backlog = 1'b0;
    run_cycles(3000);
    force_idle = 1'b1;
    run_cycles(16);
    foreach (pkts[q]) pkts[q].delete();
    run_cycles(16);
    if (resp_q.size() != 0) fail("drain: dequeue responses left");
    force_idle   = 1'b0;
    stop_traffic = 1'b0;
  endtask

  // Reset of the design and the model, the inputs idle, the target configuration at its
  // reset values.
  task automatic do_reset();
    rst_n                     = 1'b0;
    q_nonempty                = '0;
    port_eligible             = '0;
    deq_valid                 = 1'b0;
    deq_qid                   = '0;
    deq_len                   = '0;
    tbl_req                   = '0;
    tbl_issue                 = 1'b0;
    sched_cfg                 = '0;
    sched_cfg.timebase        = 10'd128;
    sched_cfg.shaper_overhead = 8'd24;
    sched_cfg.dwrr_overhead   = 8'd0;
    sched_cfg.quantum_shift   = 3'd6;
    foreach (pkts[q]) pkts[q].delete();
    resp_q.delete();
    foreach (busy_left[p]) begin
      busy_left[p]  = 0;
      pause_left[p] = 0;
    end
    foreach (nonempty_b[q]) nonempty_b[q] = 1'b0;
    foreach (eligible_b[p]) eligible_b[p] = 1'b0;
    foreach (keep_q[q]) keep_q[q] = 1'b0;
    keep_backlog = 1'b0;
    stop_traffic = 1'b0;
    force_idle   = 1'b0;
    len_min      = FRAME_MIN_BYTES;
    len_max      = FRAME_MAX_BYTES;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    m.reset();
    tgt.reset();
    resp_now        = 1'b0;
    tick_prev       = 1'b0;
    last_tick       = -1;
    ticks_since_set = 0;
    clear_stats();
    m.begin_cycle(nonempty_b, eligible_b);
  endtask

  function automatic void random_config(bit shapers);
    for (int unsigned q = 0; q < NQ; q++) begin
      tgt.weight[q] = $urandom_range(127);
      tgt.dwrr[q] = ($urandom_range(99) < 60);
      tgt.b_enable[q] = shapers && ($urandom_range(99) < 30);
      tgt.b_rate[q] = ($urandom_range(99) < 50) ? $urandom_range(20000, 200) :
          $urandom_range(2000000, 20000);
      tgt.b_burst[q] = $urandom_range(8000, 64);
    end
    for (int unsigned p = 0; p < NA; p++) begin
      int unsigned b;
      tgt.level[p]    = $urandom_range(QPP + 2);
      b               = tgt.port_bucket(p);
      tgt.b_enable[b] = shapers && ($urandom_range(99) < 30);
      tgt.b_rate[b]   = $urandom_range(5242880, 50000);
      tgt.b_burst[b]  = $urandom_range(16000, 1600);
      b               = tgt.group_bucket(p);
      tgt.b_enable[b] = shapers && ($urandom_range(99) < 30);
      tgt.b_rate[b]   = $urandom_range(3000000, 20000);
      tgt.b_burst[b]  = $urandom_range(16000, 64);
    end
    tgt.shaper_ovh    = ($urandom_range(1) == 0) ? 24 : $urandom_range(255);
    tgt.dwrr_ovh      = ($urandom_range(1) == 0) ? 0 : $urandom_range(255);
    tgt.quantum_shift = $urandom_range(7);
    tgt.timebase      = ($urandom_range(1) == 0) ? 128 : $urandom_range(300, 8);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  // Strict priority out of reset: every queue SP, no shaper.
  task automatic phase_reset_config();
    do_reset();
    arrive_pct = 40;
    burst_max  = 8;
    pause_pct  = 2;
    dip_pct    = 10;
    lat_max    = 2;
    frame_time = 1'b1;
    run_cycles(8000);
    drain();
    read_back();
  endtask

  // A random configuration under random traffic: queues that empty and refill, pause
  // intervals, back-pressure dips, frame times, random response latency; then a second
  // configuration on the same state (deficits and tokens carried over).
  task automatic phase_random(int unsigned n);
    do_reset();
    for (int k = 0; k < 2; k++) begin
      random_config(1'b1);
      configure();
      arrive_pct = $urandom_range(80, 10);
      burst_max  = $urandom_range(12, 1);
      pause_pct  = $urandom_range(4);
      dip_pct    = $urandom_range(30);
      lat_max    = $urandom_range(6, 1);
      frame_time = $urandom_range(1);
      run_cycles(n);
      drain();
      read_back();
    end
  endtask

  // Fairness of one port's DWRR group: every queue of port fp backlogged all the time, no
  // shaper, the port always eligible. Over an interval of m replenishes the chapter bounds
  // |sent_i / Q_i - sent_j / Q_j| < 2 + C_MAX / Q_i + C_MAX / Q_j (in rounds). The share
  // error of queue i is |share_i - Q_i / sum(Q)| relative to Q_i / sum(Q).
  task automatic phase_fairness(int unsigned fp, int unsigned n_frames, int unsigned wts[$],
                                bit figure);
    longint unsigned total;
    longint unsigned wsum;
    real             max_rel;
    real             max_abs;
    real             c_max;
    do_reset();
    for (int unsigned k = 0; k < QPP; k++) begin
      tgt.weight[fp*QPP+k] = wts[k];
      tgt.dwrr[fp*QPP+k]   = 1'b1;
    end
    tgt.level[fp] = $urandom_range(QPP);
    configure();
    backlog_only();
    keep_backlog = 1'b1;
    for (int unsigned k = 0; k < QPP; k++) keep_q[fp*QPP+k] = 1'b1;
    keep_depth = 4;
    run_cycles(200);
    clear_stats();
    begin
      longint guard;
      guard = 0;
      while (n_grants < n_frames && guard < 100 * longint'(n_frames)) begin
        step();
        guard++;
      end
      if (n_grants < n_frames)
        fail($sformatf("DWRR: %0d of %0d frames granted", n_grants, n_frames));
    end
    keep_backlog = 1'b0;
    total        = 0;
    wsum         = 0;
    for (int unsigned k = 0; k < QPP; k++) begin
      total += charged_bytes[fp*QPP+k];
      wsum += m.quantum(fp * QPP + k);
    end
    max_rel = 0.0;
    max_abs = 0.0;
    c_max   = real'(FRAME_MAX_BYTES + m.dwrr_ovh);
    for (int unsigned i = 0; i < QPP; i++) begin
      real share;
      real wshare;
      real qi;
      real e;
      qi     = real'(m.quantum(fp * QPP + i));
      share  = real'(charged_bytes[fp*QPP+i]) / real'(total);
      wshare = qi / real'(wsum);
      e      = (share > wshare) ? share - wshare : wshare - share;
      if (e / wshare * 100.0 > max_rel) max_rel = e / wshare * 100.0;
      if (e * 100.0 > max_abs) max_abs = e * 100.0;
      for (int unsigned j = 0; j < QPP; j++) begin
        real qj;
        real d;
        qj = real'(m.quantum(fp * QPP + j));
        d  = real'(charged_bytes[fp*QPP+i]) / qi - real'(charged_bytes[fp*QPP+j]) / qj;
        if (d < 0) d = -d;
        if (d >= 2.0 + c_max / qi + c_max / qj)
          fail($sformatf("DWRR port %0d queues %0d and %0d: %0.2f rounds apart", fp, i, j, d));
      end
    end
    $display("DWRR port %0d: %0d frames, %0d bytes, weights %p, quantum shift %0d", fp, n_grants,
             total, wts, m.quantum_shift);
    for (int unsigned k = 0; k < QPP; k++) begin
      $display("  queue %0d: weight %0d, %0d frames, %0d bytes", k, wts[k], grants[fp*QPP+k],
               charged_bytes[fp*QPP+k]);
    end
    $display("  largest share error %0.3f %% of the weight share (%0.3f percentage points)",
             max_rel, max_abs);
    if (figure) begin
      $display("FIGURE dwrr_share_max_error_pct %0.3f percent target <=2 %s", max_rel,
               (max_rel <= 2.0) ? "PASS" : "FAIL");
    end
    drain();
    read_back();
  endtask

  // A sporadic high-weight DWRR queue: queue 0 of port fp (weight 127) gets bursts of two to
  // four frames, the port's other queues (weights 1 to 4, DWRR) stay backlogged. Each burst is
  // served and the queue empties; the port is then drained and every deficit read back against
  // the model, whose reset on empty follows the frame's charge (a queue emptied by its last
  // frame ends at min(deficit - charge, 0)), and the grants are checked every cycle against the
  // model's legal set (the sporadic queue, at deficit 0 on its next burst, is eligible at once).
  // Share: every byte offered to the sporadic queue is served within 600 cycles of its burst,
  // and the queue's share of the charged bytes equals its offered share exactly.
  task automatic phase_sporadic(int unsigned fp, int unsigned bursts);
    int unsigned     sq;
    longint unsigned offered;
    longint unsigned total;
    do_reset();
    sq = fp * QPP;
    for (int unsigned k = 0; k < QPP; k++) begin
      tgt.weight[sq+k] = (k == 0) ? 127 : $urandom_range(4, 1);
      tgt.dwrr[sq+k]   = 1'b1;
      keep_q[sq+k]     = (k != 0);
    end
    tgt.level[fp] = 0;
    configure();
    backlog_only();
    keep_depth = 2;
    clear_stats();
    offered = 0;
    total   = 0;
    for (int unsigned b = 0; b < bursts; b++) begin
      int unsigned n;
      keep_backlog = 1'b1;
      n            = $urandom_range(4, 2);
      repeat (n) begin
        int unsigned len;
        len = rand_len();
        pkts[sq].push_back(len);
        offered += len + m.dwrr_ovh;
      end
      run_cycles(600);
      if (pkts[sq].size() != 0)
        fail($sformatf(
             "sporadic queue %0d: %0d frames left 600 cycles after its burst", sq, pkts[sq].size()
             ));
      drain();
      read_back();
    end
    for (int unsigned k = 0; k < QPP; k++) total += charged_bytes[sq+k];
    $display("DWRR sporadic queue %0d: %0d bursts, %0d frames, %0d of %0d bytes offered served,",
             sq, bursts, grants[sq], charged_bytes[sq], offered);
    $display("  share %0.3f %% of the port's %0d charged bytes",
             100.0 * real'(charged_bytes[sq]) / real'((total == 0) ? 1 : total), total);
    if (charged_bytes[sq] != offered)
      fail($sformatf(
           "sporadic queue %0d: %0d bytes served, %0d offered", sq, charged_bytes[sq], offered));
    foreach (keep_q[q]) keep_q[q] = 1'b0;
  endtask

  // The driver's rate increment for a rate in bit/s (egress scheduler chapter, "Rate").
  function automatic longint unsigned rate_of(real bps, int unsigned p_tb);
    return longint'(bps * real'(p_tb) * 8192.0 / (8.0 * F_CORE) + 0.5);
  endfunction

  // Shapers at several rates: a queue shaper on queue 0 of some ports (the only backlogged
  // queue of its port), a port shaper on others (every queue of the port backlogged), frames
  // of 60 to 1522 bytes, the ports always eligible. The measured rate is the wire bytes of the
  // grants after the first over the cycles from the first to the last grant; the error is
  // against the asked rate (the integer increment's rounding included).
  task automatic phase_shapers(longint n_cycles, bit figure);
    real rates   [$];
    int  kind    [$];  // 0 queue shaper, 1 port shaper
    real max_err;
    do_reset();
    // From 10 Mb/s (a few frames in the run) to 25 Gb/s.
    rates = '{10.0e6, 100.0e6, 1.0e9, 5.0e9, 25.0e9, 2.0e9, 20.0e9, 10.0e9, 500.0e6};
    kind  = '{0, 0, 0, 0, 0, 1, 1, 1, 0};
    // The functional run is too short for the lowest rate to grant twice.
    if (!figure) rates[0] = 100.0e6;
    if (NA < 9) kind = '{0, 0, 1, 0, 1};
    for (int unsigned p = 0; p < NA && p < rates.size(); p++) begin
      int unsigned b;
      b               = (kind[p] == 0) ? p * QPP : tgt.port_bucket(p);
      tgt.b_enable[b] = 1'b1;
      tgt.b_rate[b]   = rate_of(rates[p], tgt.timebase);
      tgt.b_burst[b]  = 3000;
      for (int unsigned k = 0; k < QPP; k++) keep_q[p*QPP+k] = (kind[p] == 1) || (k == 0);
    end
    configure();
    clear_stats();
    backlog_only();
    keep_backlog = 1'b1;
    keep_depth   = 2;
    run_cycles(n_cycles);
    keep_backlog = 1'b0;
    max_err      = 0.0;
    for (int unsigned p = 0; p < NA && p < rates.size(); p++) begin
      longint unsigned bytes;
      longint          span;
      real             meas;
      real             err;
      int unsigned     b;
      b = (kind[p] == 0) ? p * QPP : m.port_bucket(p);
      // The tokens of the grants before the last were refilled between the first grant (at
      // a count of 0 or just above) and the last (at a count just at or above 0).
      if (kind[p] == 0) begin
        bytes = wire_sum[p*QPP] - last_wire[p*QPP];
        span  = last_grant_cycle[p*QPP] - first_grant_cycle[p*QPP];
      end else begin
        bytes = port_wire_sum[p] - port_last_wire[p];
        span  = port_last_grant[p] - port_first_grant[p];
      end
      if (span <= 0) begin
        fail($sformatf("shaper on port %0d: fewer than two grants", p));
        continue;
      end
      meas = real'(bytes) * 8.0 * F_CORE / real'(span);
      err  = (meas - rates[p]) / rates[p] * 100.0;
      if (err < 0) err = -err;
      if (err > max_err) max_err = err;
      $display(
          "shaper, %s of port %0d: asked %0.4g bit/s (increment %0d), measured %0.6g bit/s, error %0.3f %%",
          kind[p] ? "port" : "queue 0", p, rates[p], m.b_rate[b], meas, err);
    end
    if (figure) begin
      $display("FIGURE shaper_rate_max_error_pct %0.3f percent target <=1 %s", max_err,
               (max_err <= 1.0) ? "PASS" : "FAIL");
    end else if (max_err > 1.0) begin
      fail($sformatf("shaper rate error %0.3f %% above 1 %%", max_err));
    end
    drain();
  endtask

  // The requirements' corner case: queue cq, the highest SP queue of its port, holds one
  // packet; in the cycle of each of its dequeue requests a new packet is enqueued (so the queue
  // stays backlogged with one packet), and the hits are the dequeues whose frame takes its
  // shaper negative. The model then refuses any
  // grant of the queue until a refill makes the count non-negative; the lower queues of the
  // port stay backlogged, so a shaper that missed the charge would let cq win at once.
  task automatic phase_corner();
    int unsigned cp;
    do_reset();
    cp                       = $urandom_range(NA - 1);
    corner_qid               = cp * QPP + QPP - 1;
    tgt.b_enable[corner_qid] = 1'b1;
    tgt.b_rate[corner_qid]   = rate_of(5.0e9, tgt.timebase);
    tgt.b_burst[corner_qid]  = 200;
    configure();
    backlog_only();
    len_max      = 300;
    corner_hits  = 0;
    keep_backlog = 1'b1;
    keep_depth   = 2;
    for (int unsigned k = 0; k + 1 < QPP; k++) keep_q[cp*QPP+k] = 1'b1;
    pkts[corner_qid].push_back(rand_len());
    run_cycles(6000);
    if (corner_hits < 5)
      fail($sformatf("corner case reached %0d times, expected at least 5", corner_hits));
    $display("corner case: %0d dequeues of a single-packet queue refilled in the same cycle",
             corner_hits);
    $display("  with its shaper run out by the frame (queue %0d)", corner_qid);
    corner_qid = -1;
    drain();
    read_back();
  endtask

  // ------------------------------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------------------------------

  initial begin
    int unsigned wts[$];
    void'($value$plusargs("test_name=%s", test_name));
    m   = new(NP, QPP);
    tgt = new(NP, QPP);
    if (!PERF) begin
      phase_reset_config();
      for (int r = 0; r < 3; r++) phase_random(10000);
      phase_corner();
      phase_sporadic($urandom_range(NA - 1), 8);
      for (int r = 0; r < 2; r++) begin
        wts.delete();
        for (int unsigned k = 0; k < QPP; k++) wts.push_back($urandom_range(127, 1));
        phase_fairness($urandom_range(NA - 1), 3000, wts, 1'b0);
      end
      phase_shapers(200000, 1'b0);
    end else begin
      // The figures' weights span the range, 1 to 127.
      if (QPP == 8) wts = '{1, 2, 5, 10, 20, 40, 80, 127};
      else wts = '{1, 10, 40, 127};
      phase_fairness(0, 20000, wts, 1'b1);
      phase_shapers(1500000, 1'b1);
    end
    $display("%0d cycles, %0d ticks", cycle, n_ticks);
    if (n_ticks == 0) fail("no time-base tick seen");
    if (errors == 0) begin
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    end
    $display("FAIL %s: %0d errors", test_name, errors);
    ita_tb_exit(1);
  end
endmodule
