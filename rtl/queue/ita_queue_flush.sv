// ita_queue_flush: the stop-and-flush command of the queue manager.
// i_go names a queue; an absent queue or one that is not stopped (i_q_stop) is refused at once
// (done with refused set and no packet). Otherwise SETTLE: SETTLE_CYCLES cycles in which dequeue
// requests that the egress scheduler issued before it saw the stop reach the lists; then the
// command takes the queue's packet count and RUN dequeues that many entries through the lists'
// dequeue port, in cycles without a scheduler request, DEQ_MIN_GAP apart, with at most one in
// flight and a slot free in the output FIFO. Each flushed entry (marked at the lists' D3 stage)
// leaves the output FIFO as a release (o_rel, valid/ready, to the release merge) and a drop event
// (reason DROP_QUEUE_FLUSH, valid/ready, to the drop-event merge); the entry goes when both were
// taken. Entries enqueued after the count was taken stay queued. o_done pulses when the last entry
// has left, with the packets released.
// Latency: a flush of n entries takes about SETTLE_CYCLES + 4 n cycles without traffic.
// Handshakes: i_go pulse (ignored while busy); o_deq valid only (the lists' port is free);
// o_rel and o_evt valid/ready.
module ita_queue_flush #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NQ = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned NQW = $clog2(NQ),
    localparam int unsigned PKTS_W = $clog2(
        ita_pkg::ita_num_cells(CFG) + ita_pkg::ita_num_copy_descs(CFG) + 1
    )
) (
    input logic i_clk,
    input logic i_rst_n,
    // command
    input logic [NQ-1:0] i_q_stop,
    input logic i_go,  // pulse
    input logic [NQW-1:0] i_qid,
    input logic i_qid_ok,  // i_qid names a queue
    output logic o_busy,
    output logic o_done,  // pulse
    output logic o_refused,  // with o_done
    output logic [15:0] o_pkts,  // with o_done
    // the lists' dequeue port
    input logic [PKTS_W-1:0] i_q_pkts[NQ],
    input logic i_sched_deq,  // the scheduler's request this cycle
    output logic o_deq,  // a flush dequeue this cycle
    output logic [NQW-1:0] o_deq_qid,
    input logic i_out_valid,  // a flushed entry at D3
    input ita_pkg::ita_deq_desc_t i_out,
    // release and drop event of each flushed entry
    output logic o_rel_valid,
    input logic i_rel_ready,
    output ita_pkg::ita_tx_done_t o_rel,
    output logic o_evt_valid,
    input logic i_evt_ready,
    output ita_pkg::ita_stat_evt_t o_evt
);

  import ita_pkg::*;

  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam int unsigned GAP_W = $clog2(DEQ_MIN_GAP + 1);
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_W = $bits(ita_deq_desc_t);

  typedef enum logic [1:0] {
    FL_IDLE,
    FL_SETTLE,
    FL_RUN,
    FL_DRAIN
  } fl_state_e;

  if (DEQ_MIN_GAP <= DEQ_LATENCY || SETTLE_CYCLES < DEQ_MIN_GAP + DEQ_LATENCY) begin : g_check
    $error("%m: one flush dequeue in flight needs DEQ_MIN_GAP > DEQ_LATENCY");
  end

  fl_state_e state_r;
  fl_state_e state_nxt;
  logic [NQW-1:0] qid_r;
  logic [SETTLE_W-1:0] settle_r;
  logic [PKTS_W-1:0] left_r;  // entries still to dequeue
  logic [GAP_W-1:0] gap_r;  // cycles since the last flush dequeue, saturating
  logic [DEQ_LATENCY-1:0] flight_r;  // a flush dequeue 1 .. DEQ_LATENCY cycles ago
  logic [15:0] pkts_r;
  logic out_valid;
  logic [OUT_W-1:0] out_data;
  ita_deq_desc_t out_head;
  logic out_full;
  logic out_almost_full;
  logic out_empty;
  logic [$clog2(OUT_DEPTH+1)-1:0] out_count;
  logic rel_sent_r;  // the head's release was taken
  logic evt_sent_r;  // the head's drop event was taken
  logic rel_take;
  logic evt_take;
  logic out_pop;
  logic go_ok;
  logic go_refuse;

  assign go_ok = i_go && (state_r == FL_IDLE) && i_qid_ok && i_q_stop[i_qid];
  assign go_refuse = i_go && (state_r == FL_IDLE) && !(i_qid_ok && i_q_stop[i_qid]);

  // ------------------------------------------------------------------------------------------
  // Dequeue issue
  // ------------------------------------------------------------------------------------------

  // One entry in flight at most, and a free output slot for it.
  assign o_deq = (state_r == FL_RUN) && (left_r != '0) && !i_sched_deq
              && (gap_r >= GAP_W'(DEQ_MIN_GAP)) && (flight_r == '0)
              && (32'(out_count) < OUT_DEPTH);
  assign o_deq_qid = qid_r;

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      FL_IDLE:   if (go_ok) state_nxt = FL_SETTLE;
      FL_SETTLE: if (settle_r == SETTLE_W'(SETTLE_CYCLES)) state_nxt = FL_RUN;
      FL_RUN:    if ((left_r == '0) || ((left_r == PKTS_W'(1)) && o_deq)) state_nxt = FL_DRAIN;
      FL_DRAIN:  if ((flight_r == '0) && out_empty && !out_valid) state_nxt = FL_IDLE;
      default:   state_nxt = FL_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= FL_IDLE;
      settle_r <= '0;
      left_r   <= '0;
      gap_r    <= '0;
      flight_r <= '0;
      pkts_r   <= '0;
      qid_r    <= '0;
    end else begin
      state_r  <= state_nxt;
      flight_r <= {flight_r[DEQ_LATENCY-2:0], o_deq};
      if (go_ok) begin
        qid_r    <= i_qid;
        settle_r <= '0;
        pkts_r   <= '0;
        gap_r    <= GAP_W'(DEQ_MIN_GAP);
      end else if (state_r == FL_SETTLE) begin
        settle_r <= settle_r + 1'b1;
      end
      // The count is taken when SETTLE ends: every scheduler dequeue of the queue is done.
      if ((state_r == FL_SETTLE) && (state_nxt == FL_RUN)) begin
        left_r <= i_q_pkts[qid_r];
      end else if (o_deq) begin
        left_r <= left_r - 1'b1;
      end
      if (o_deq) begin
        gap_r <= '0;
      end else if (gap_r < GAP_W'(DEQ_MIN_GAP)) begin
        gap_r <= gap_r + 1'b1;
      end
      if (out_pop) begin
        pkts_r <= pkts_r + 1'b1;
      end
    end
  end

  assign o_busy = (state_r != FL_IDLE);

  // ------------------------------------------------------------------------------------------
  // Flushed entries: release and drop event
  // ------------------------------------------------------------------------------------------

  ita_fifo_sync #(
      .WIDTH(OUT_W),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_out_valid),
      .i_data       (i_out),
      .o_full       (out_full),
      .o_almost_full(out_almost_full),
      .o_valid      (out_valid),
      .o_data       (out_data),
      .i_pop        (out_pop),
      .o_empty      (out_empty),
      .o_count      (out_count)
  );

  assign out_head = ita_deq_desc_t'(out_data);
  assign rel_take = o_rel_valid && i_rel_ready;
  assign evt_take = o_evt_valid && i_evt_ready;
  assign out_pop  = out_valid && (rel_sent_r || rel_take) && (evt_sent_r || evt_take);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_sent_r <= 1'b0;
      evt_sent_r <= 1'b0;
    end else if (out_pop) begin
      rel_sent_r <= 1'b0;
      evt_sent_r <= 1'b0;
    end else begin
      if (rel_take) rel_sent_r <= 1'b1;
      if (evt_take) evt_sent_r <= 1'b1;
    end
  end

  assign o_rel_valid      = out_valid && !rel_sent_r;
  assign o_rel.head_cell  = out_head.head_cell;
  assign o_rel.cell_count = out_head.cell_count;

  always_comb begin
    o_evt         = '0;
    o_evt.valid   = out_valid && !evt_sent_r;
    o_evt.port    = out_head.src_port;
    o_evt.qid     = out_head.qid;
    o_evt.has_qid = 1'b1;
    o_evt.reason  = DROP_QUEUE_FLUSH;
    o_evt.bytes   = STAT_BYTES_W'(out_head.frame_len);
  end
  assign o_evt_valid = o_evt.valid;

  // Done: the cycle the last entry left (or a refused command); pkts_r counts the pops.
  logic done_r;
  logic refused_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r    <= 1'b0;
      refused_r <= 1'b0;
    end else begin
      done_r    <= go_refuse || ((state_r == FL_DRAIN) && (state_nxt == FL_IDLE));
      refused_r <= go_refuse;
    end
  end

  assign o_done    = done_r;
  assign o_refused = refused_r;
  assign o_pkts    = refused_r ? '0 : pkts_r;

  // The descriptor's other fields are the egress side's.
  logic unused_fifo;
  assign unused_fifo = ^{out_full, out_almost_full, out_head};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A flushed entry belongs to the queue being flushed and comes with a free output slot.
  property p_out_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_out_valid |-> !out_full && (i_out.qid == QID_W'(qid_r));
  endproperty
  a_out_queue :
  assert property (p_out_queue)
  else $error("%m: flushed entry of queue %0d while flushing %0d", i_out.qid, qid_r);

  // The scheduler leaves the queue alone once it is stopped and the command runs.
  property p_no_sched_deq;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == FL_RUN) |-> i_q_stop[qid_r];
  endproperty
  a_no_sched_deq :
  assert property (p_no_sched_deq)
  else $error("%m: queue %0d restarted while it is flushed", qid_r);

  // Flushed entries: exactly the dequeues issued, DEQ_LATENCY later.
  property p_out_latency;
    @(posedge i_clk) disable iff (!i_rst_n) o_deq |-> ##DEQ_LATENCY i_out_valid;
  endproperty
  a_out_latency :
  assert property (p_out_latency)
  else $error("%m: flush dequeue without its entry");
`endif

endmodule
