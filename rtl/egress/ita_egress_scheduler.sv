// ita_egress_scheduler: three-level egress scheduler, at most one dequeue decision per cycle.
// Queue level: a token-bucket shaper per queue. Group level, per port (ita_sched_port): a
// strict-priority group (highest queue index first) and a DWRR group with signed deficits and
// its own shaper, placed among the strict priorities by the port's level. Port level: a shaper
// per port and round robin over the ports that the dispatcher marks eligible (no frame in
// progress or pending, egress FIFO credit, pause low, enabled). A granted port is held until
// the charge of its frame, taken from the dequeue response, is in its deficit and token
// registers, and for at least DEQ_MIN_GAP cycles. Buckets refill from a time base in the core
// clock. TBL_SCHED (ita_sched_tbl) holds weights, groups, levels, rates and bursts.
// Latency: i_q_nonempty in cycle t gives the dequeue request in t + 1: the one-hot port grant
// and the ports' choices are registered, o_grant_qid is encoded from those registers.
// A dequeue response in cycle r is charged at the clock edge ending cycle r + 2 (response
// register, charged-length register); the port's hold ends at the same edge.
// Handshakes: none; o_grant_valid is a pulse and is never refused; the dequeue response is a
// pulse for a held port; table access pulses.
module ita_egress_scheduler
  import ita_pkg::*;
  import ita_sched_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NA  = ita_pkg::ita_num_all_ports(CFG),
    localparam int unsigned       NQ  = ita_pkg::ita_num_queues(CFG)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    // queues and ports
    input  logic                    [NQ-1:0] i_q_nonempty,     // from the queue manager
    input  logic                    [NA-1:0] i_port_eligible,  // port may start a frame
    // dequeue request (from registers)
    output logic                             o_grant_valid,
    output ita_pkg::ita_qid_t                o_grant_qid,      // from registers, encoded
    output logic                    [NA-1:0] o_grant_port,     // one-hot, zero when none
    // dequeue response: the frame actually dequeued
    input  logic                             i_deq_valid,
    input  ita_pkg::ita_qid_t                i_deq_qid,
    input  ita_pkg::ita_len_t                i_deq_len,
    // scheduler registers
    input  ita_pkg::ita_sched_cfg_t          i_cfg,
    // table access (TBL_SCHED)
    input  ita_pkg::ita_tbl_req_t            i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t            o_tbl_rsp
);

  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned SEL_W = (QPP > 1) ? QPP_LOG2 : 1;
  localparam int unsigned PORT_IDX_W = (NA > 1) ? $clog2(NA) : 1;
  localparam int unsigned QW = $clog2(NQ);
  localparam int unsigned NB = NQ + 2 * NA;  // buckets: queues, ports, DWRR groups
  localparam int unsigned PORT_BUCKET = NQ;
  localparam int unsigned GROUP_BUCKET = NQ + NA;
  localparam int unsigned GAP_W = (DEQ_MIN_GAP > 2) ? $clog2(DEQ_MIN_GAP) : 1;

  if (NQ != NA * QPP) begin : g_check_queues
    $error("%m: %0d queues is not %0d ports of %0d queues", NQ, NA, QPP);
  end
  if (QPP >= (1 << LEVEL_W)) begin : g_check_level
    $error("%m: %0d queues per port do not fit the %0d-bit group level", QPP, LEVEL_W);
  end
  if (DEQ_MIN_GAP < 1) begin : g_check_gap
    $error("%m: DEQ_MIN_GAP must be at least 1");
  end

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  ita_queue_sched_cfg_t [              NQ-1:0]                qcfg;
  logic                 [              NA-1:0][  LEVEL_W-1:0] level;
  logic                 [              NB-1:0]                bucket_write;
  ita_bucket_cfg_t                                            bucket_wdata;
  ita_bucket_cfg_t      [              NB-1:0]                bucket_cfg;
  logic                 [              NB-1:0][  TOKEN_W-1:0] bucket_count;
  logic                 [              NB-1:0]                bucket_ok;
  logic                 [              NB-1:0]                bucket_charge;
  logic                 [              NQ-1:0][DEFICIT_W-1:0] deficit;
  // Time base
  logic                 [SCHED_TIMEBASE_W-1:0]                period;
  logic                 [SCHED_TIMEBASE_W-1:0]                tb_count_r;
  logic                                                       tick_r;
  // Charge pipeline
  logic                                                       c0_valid_r;
  ita_qid_t                                                   c0_qid_r;
  ita_len_t                                                   c0_len_r;
  logic                                                       c1_valid_r;
  logic                 [              NQ-1:0]                c1_queue_r;  // one-hot charge selects
  logic                 [              NA-1:0]                c1_port_r;
  logic                 [              NA-1:0]                c1_group_r;
  logic signed          [          CHARGE_W:0]                c1_neg_wire_r;
  logic signed          [          CHARGE_W:0]                c1_neg_dwrr_r;
  // Holds
  logic                 [              NA-1:0]                hold_r;
  logic                 [              NA-1:0][    GAP_W-1:0] gap_r;
  // Selection
  logic                 [              NA-1:0]                port_ok;
  logic                 [              NA-1:0]                port_req;
  logic                 [              NA-1:0][    SEL_W-1:0] port_choice;
  logic                 [              NA-1:0]                port_choice_dwrr;
  logic                 [              NA-1:0]                port_grant;
  logic                                                       port_grant_valid;
  logic                 [      PORT_IDX_W-1:0]                port_grant_idx;
  logic                                                       port_any_req;
  logic                                                       arb_locked;
  // Grant register
  logic                                                       grant_valid_r;
  logic                 [              NA-1:0]                grant_port_r;

  // ------------------------------------------------------------------------------------------
  // TBL_SCHED and the queue-level configuration
  // ------------------------------------------------------------------------------------------

  ita_sched_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tbl_req     (i_tbl_req),
      .o_tbl_rsp     (o_tbl_rsp),
      .o_bucket_write(bucket_write),
      .o_bucket_wdata(bucket_wdata),
      .i_bucket_cfg  (bucket_cfg),
      .i_bucket_count(bucket_count),
      .o_qcfg        (qcfg),
      .o_level       (level),
      .i_deficit     (deficit)
  );

  // ------------------------------------------------------------------------------------------
  // Time base: one refill tick every max(timebase, TIMEBASE_MIN) core cycles
  // ------------------------------------------------------------------------------------------

  // The period is reloaded from the register at every tick, so the first interval after reset
  // and every later one is the configured period.
  assign period = (i_cfg.timebase < SCHED_TIMEBASE_W'(TIMEBASE_MIN))
                ? SCHED_TIMEBASE_W'(TIMEBASE_MIN) : i_cfg.timebase;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tb_count_r <= '0;
      tick_r     <= 1'b0;
    end else begin
      tick_r <= (tb_count_r == '0);
      if (tb_count_r == '0) begin
        tb_count_r <= period - 1'b1;
      end else begin
        tb_count_r <= tb_count_r - 1'b1;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Charge pipeline: C0 response register, C1 charged lengths and selects, C2 state update
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_valid_r <= 1'b0;
    end else begin
      c0_valid_r <= i_deq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq_valid) begin
      c0_qid_r <= i_deq_qid;
      c0_len_r <= i_deq_len;
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < NQ; q++) begin
      bucket_charge[q] = c1_valid_r && c1_queue_r[q];
    end
    for (int unsigned p = 0; p < NA; p++) begin
      bucket_charge[PORT_BUCKET+p]  = c1_valid_r && c1_port_r[p];
      bucket_charge[GROUP_BUCKET+p] = c1_valid_r && c1_group_r[p];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c1_valid_r <= 1'b0;
      c1_queue_r <= '0;
      c1_port_r  <= '0;
      c1_group_r <= '0;
    end else begin
      c1_valid_r <= c0_valid_r;
      for (int unsigned q = 0; q < NQ; q++) begin
        c1_queue_r[q] <= c0_valid_r && (32'(c0_qid_r) == q);
      end
      for (int unsigned p = 0; p < NA; p++) begin
        c1_port_r[p] <= c0_valid_r && ((32'(c0_qid_r) >> QPP_LOG2) == p);
        c1_group_r[p] <= c0_valid_r && ((32'(c0_qid_r) >> QPP_LOG2) == p)
                      && qcfg[QW'(c0_qid_r)].dwrr;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c0_valid_r) begin
      c1_neg_wire_r <= -$signed({1'b0, CHARGE_W'(c0_len_r) + CHARGE_W'(i_cfg.shaper_overhead)});
      c1_neg_dwrr_r <= -$signed({1'b0, CHARGE_W'(c0_len_r) + CHARGE_W'(i_cfg.dwrr_overhead)});
    end
  end

  // ------------------------------------------------------------------------------------------
  // Token buckets: queues, ports, DWRR groups
  // ------------------------------------------------------------------------------------------

  for (genvar b = 0; b < NB; b++) begin : g_bucket
    ita_sched_bucket u_bucket (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_cfg_write(bucket_write[b]),
        .i_cfg_wdata(bucket_wdata),
        .o_cfg      (bucket_cfg[b]),
        .i_tick     (tick_r),
        .i_charge   (bucket_charge[b]),
        .i_neg_len  (c1_neg_wire_r),
        .o_ok       (bucket_ok[b]),
        .o_count    (bucket_count[b])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Holds: from the grant until the charge is applied, and at least DEQ_MIN_GAP cycles
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_r <= '0;
      gap_r  <= '0;
    end else begin
      for (int unsigned p = 0; p < NA; p++) begin
        if (port_grant[p]) begin
          hold_r[p] <= 1'b1;
        end else if (bucket_charge[PORT_BUCKET+p]) begin
          hold_r[p] <= 1'b0;
        end
        if (port_grant[p]) begin
          gap_r[p] <= GAP_W'(DEQ_MIN_GAP - 1);
        end else if (gap_r[p] != '0) begin
          gap_r[p] <= gap_r[p] - 1'b1;
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queue and group levels, per port
  // ------------------------------------------------------------------------------------------

  for (genvar p = 0; p < NA; p++) begin : g_port
    assign port_ok[p] = i_port_eligible[p] && bucket_ok[PORT_BUCKET+p] && !hold_r[p]
                     && (gap_r[p] == '0);

    ita_sched_port #(
        .QPP(QPP)
    ) u_port (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_backlogged   (i_q_nonempty[p*QPP+:QPP]),
        .i_q_ok         (bucket_ok[p*QPP+:QPP]),
        .i_group_ok     (bucket_ok[GROUP_BUCKET+p]),
        .i_port_ok      (port_ok[p]),
        .i_hold         (hold_r[p]),
        .i_qcfg         (qcfg[p*QPP+:QPP]),
        .i_level        (level[p]),
        .i_quantum_shift(i_cfg.quantum_shift),
        .i_charge       (bucket_charge[p*QPP+:QPP]),
        .i_neg_len      (c1_neg_dwrr_r),
        .o_req          (port_req[p]),
        .o_choice       (port_choice[p]),
        .o_choice_dwrr  (port_choice_dwrr[p]),
        .i_granted      (grant_port_r[p]),
        .o_deficit      (deficit[p*QPP+:QPP])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Port level: round robin
  // ------------------------------------------------------------------------------------------

  // Timing: the arbiter (no packet lock, every grant accepted) grants whenever a port
  // requests, so the OR of the requests, formed in parallel with the round robin, stands for
  // its grant valid in the pointer update and the grant register.
  assign port_any_req = (port_req != '0);

  ita_rr_arbiter #(
      .N              (NA),
      .HOLD_FOR_PACKET(1'b0)
  ) u_port_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (port_req),
      .o_grant      (port_grant),
      .o_grant_valid(port_grant_valid),
      .o_grant_idx  (port_grant_idx),
      .i_accept     (port_any_req),
      .i_last       (1'b1),
      .o_locked     (arb_locked)
  );

  // ------------------------------------------------------------------------------------------
  // Grant register: the one-hot port grant (each port registers its own choice)
  // ------------------------------------------------------------------------------------------

  // The decision cycle ends at the one-hot grant: the encoding of the port index and the
  // NA-to-1 select of the granted port's choice are done after the clock edge, from registers,
  // in the cycle of the dequeue request (no added latency). A port's choice register loads
  // while the port requests, so it holds the choice of the cycle in which it was granted.
  logic     [PORT_IDX_W-1:0] grant_port_idx;
  logic     [     SEL_W-1:0] grant_sel;
  ita_qid_t                  grant_qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_valid_r <= 1'b0;
      grant_port_r  <= '0;
    end else begin
      grant_valid_r <= port_any_req;
      grant_port_r  <= port_grant;
    end
  end

  // Index of the registered one-hot grant (zero when none) and the granted port's choice.
  ita_onehot_to_idx #(
      .N(NA)
  ) u_grant_port_idx (
      .i_onehot(grant_port_r),
      .o_idx   (grant_port_idx)
  );

  always_comb begin
    grant_sel = '0;
    for (int unsigned p = 0; p < NA; p++) begin
      grant_sel = grant_sel | (port_choice[p] & {SEL_W{grant_port_r[p]}});
    end
  end

  if (QPP > 1) begin : g_qid_multi
    assign grant_qid = ita_qid_t'((32'(grant_port_idx) << QPP_LOG2) | 32'(grant_sel));
  end else begin : g_qid_single
    logic unused_grant_sel;
    assign unused_grant_sel = ^grant_sel;
    assign grant_qid        = ita_qid_t'(grant_port_idx);
  end

  assign o_grant_valid = grant_valid_r;
  assign o_grant_qid   = grant_qid;
  assign o_grant_port  = grant_port_r;

  logic unused;
  assign unused = ^{arb_locked, port_choice_dwrr, port_grant_valid, port_grant_idx};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_grant_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        grant_port_r
    ) && (grant_valid_r == (grant_port_r != '0));
  endproperty
  a_grant_onehot :
  assert property (p_grant_onehot)
  else $error("%m: grant port %b is not one-hot", grant_port_r);

  // The eligible sets of the decision cycle, registered (checks only).
  logic [NQ-1:0] sva_nonempty_r;
  logic [NQ-1:0] sva_q_ok_r;
  logic [NA-1:0] sva_port_ok_r;

  always_ff @(posedge i_clk) begin
    sva_nonempty_r <= i_q_nonempty;
    sva_q_ok_r     <= bucket_ok[NQ-1:0];
    sva_port_ok_r  <= port_ok;
  end

  // The dequeue request, encoded from the registers, names a queue that was backlogged with
  // its shaper passing in the decision cycle, of the granted port, which was eligible then
  // (the port's choice is checked against its SP and DWRR sets in ita_sched_port).
  property p_grant_legal;
    @(posedge i_clk) disable iff (!i_rst_n)
    grant_valid_r |-> sva_nonempty_r[QW'(grant_qid)] && sva_q_ok_r[QW'(grant_qid)]
        && sva_port_ok_r[grant_port_idx] && grant_port_r[32'(grant_qid) >> QPP_LOG2];
  endproperty
  a_grant_legal :
  assert property (p_grant_legal)
  else $error("%m: dequeue request of queue %0d outside the eligible set", grant_qid);

  property p_grant_valid_any_req;
    @(posedge i_clk) disable iff (!i_rst_n) port_grant_valid == port_any_req;
  endproperty
  a_grant_valid_any_req :
  assert property (p_grant_valid_any_req)
  else $error("%m: port requests %b and round-robin grant valid differ", port_req);

  // Work conservation from the inputs and the state, apart from the request logic: a port
  // that may be granted (port_ok) and has a queue that may be chosen (backlogged, queue
  // shaper passing; strict priority, or DWRR with a non-negative deficit and the group shaper
  // passing) must get a grant in that cycle, and a grant goes only to such a port. Cycles in
  // which a port's DWRR candidates are all in debt (the replenish) have no such queue.
  logic [NQ-1:0] sva_q_work;
  logic [NA-1:0] sva_port_work;

  for (genvar q = 0; q < NQ; q++) begin : g_sva_work
    assign sva_q_work[q] = i_q_nonempty[q] && bucket_ok[q]
        && (!qcfg[q].dwrr || (!deficit[q][DEFICIT_W-1] && bucket_ok[GROUP_BUCKET+(q/QPP)]));
  end

  for (genvar p = 0; p < NA; p++) begin : g_sva_port_work
    assign sva_port_work[p] = port_ok[p] && (sva_q_work[p*QPP+:QPP] != '0);
  end

  property p_work_conserving;
    @(posedge i_clk) disable iff (!i_rst_n)
    ((sva_port_work == '0) || port_grant_valid)
        && (!port_grant_valid || ((port_grant & ~sva_port_work) == '0));
  endproperty
  a_work_conserving :
  assert property (p_work_conserving)
  else
    $error(
        "%m: ports with work %b, grant valid %b to %b", sva_port_work, port_grant_valid, port_grant
    );

  // A dequeue response comes only for a held port.
  property p_hold_response;
    @(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> hold_r[32'(i_deq_qid)>>QPP_LOG2];
  endproperty
  a_hold_response :
  assert property (p_hold_response)
  else $error("%m: dequeue response of queue %0d for a port that is not held", i_deq_qid);

  // Per queue: two dequeue requests at least DEQ_MIN_GAP cycles apart. Per port: a hold ends
  // within HOLD_TIMEOUT cycles.
  localparam int unsigned AGE_W = $clog2(HOLD_TIMEOUT + 1);
  logic [NQ-1:0][AGE_W-1:0] since_deq_r;
  logic [NA-1:0][AGE_W-1:0] hold_age_r;

  always_ff @(posedge i_clk) begin
    for (int unsigned q = 0; q < NQ; q++) begin
      if (!i_rst_n) begin
        since_deq_r[q] <= AGE_W'(HOLD_TIMEOUT);
      end else if (grant_valid_r && (32'(grant_qid) == q)) begin
        since_deq_r[q] <= '0;
      end else if (since_deq_r[q] != AGE_W'(HOLD_TIMEOUT)) begin
        since_deq_r[q] <= since_deq_r[q] + 1'b1;
      end
    end
    for (int unsigned p = 0; p < NA; p++) begin
      if (!i_rst_n || !hold_r[p]) begin
        hold_age_r[p] <= '0;
      end else if (hold_age_r[p] != AGE_W'(HOLD_TIMEOUT)) begin
        hold_age_r[p] <= hold_age_r[p] + 1'b1;
      end
    end
  end

  property p_deq_min_gap;
    @(posedge i_clk) disable iff (!i_rst_n)
    grant_valid_r |-> 32'(since_deq_r[QW'(grant_qid)]) + 1 >= DEQ_MIN_GAP;
  endproperty
  a_deq_min_gap :
  assert property (p_deq_min_gap)
  else $error("%m: queue %0d dequeued again within %0d cycles", grant_qid, DEQ_MIN_GAP);

  for (genvar p = 0; p < NA; p++) begin : g_hold_check
    property p_hold_timeout;
      @(posedge i_clk) disable iff (!i_rst_n) hold_age_r[p] != AGE_W'(HOLD_TIMEOUT);
    endproperty
    a_hold_timeout :
    assert property (p_hold_timeout)
    else $error("%m: port %0d held for %0d cycles without its response", p, HOLD_TIMEOUT);
  end
`endif

endmodule
