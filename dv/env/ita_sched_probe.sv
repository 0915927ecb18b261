// ita_sched_probe: passive monitor bound into ita_queue_manager (interfaces chapter, "Queues:
// dequeue" and "Queues: enqueue"): every core-clock edge it hands the watched port's
// non-empty flags, the dequeue request (i_deq_valid, i_deq_qid) and the dequeue response
// (o_deq_valid, o_deq.qid, o_deq.frame_len) to ita_env_pkg::ita_sched_log, and reports each
// cycle in which a queue whose lists hold exactly one entry of one cell (o_q_pkts and the
// head's cell count) is both enqueued (o_evt_enq, the lists' L stage) and dequeued
// (i_deq_valid). The admission's cell count (o_q_cells) is not the lists' content: it charges a
// packet from the cycle after its J stage, which may be before its enqueue reaches L. In reset
// it drops the requests awaiting a response (a reset under traffic discards them). Drives
// nothing.
`timescale 1ps / 1ps
module ita_sched_probe #(
    parameter int unsigned NQ     = 72,  // queues of the configuration
    parameter int unsigned PKTS_W = 16   // width of a queue's entry count
) (
    input logic clk,  // core clock
    input logic rst_n,  // core reset, synchronized
    input logic [NQ-1:0] q_nonempty,  // a queue holds a packet not yet dequeued
    input logic [PKTS_W-1:0] q_pkts[NQ],  // entries in each queue's lists
    input ita_pkg::ita_qlink_t [NQ-1:0] q_head,  // each queue's first entry
    input logic deq_req,  // dequeue request
    input ita_pkg::ita_qid_t deq_req_qid,
    input logic deq_rsp,  // dequeue response
    input ita_pkg::ita_deq_desc_t deq_rsp_desc,
    input ita_pkg::ita_stat_evt_t evt_enq  // enqueue event
);
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      longint unsigned ne;
      int unsigned     base;
      ne   = 0;
      base = ita_env_pkg::ita_sched_log::port * ita_env_pkg::ita_sched_log::qpp;
      for (int unsigned q = 0; q < ita_env_pkg::ita_sched_log::qpp; q++) begin
        if (base + q < NQ && q_nonempty[base+q] === 1'b1) ne |= longint'(1) << q;
      end
      ita_env_pkg::ita_sched_log::step(ne, deq_req === 1'b1, int'(deq_req_qid), deq_rsp === 1'b1,
                                       int'(deq_rsp_desc.qid), int'(deq_rsp_desc.frame_len));
      if (deq_req === 1'b1 && evt_enq.valid === 1'b1 && evt_enq.has_qid === 1'b1
          && evt_enq.qid == deq_req_qid && q_pkts[deq_req_qid] == PKTS_W'(1)
          && q_head[deq_req_qid].next_cells == ita_pkg::CELL_CNT_W'(1)) begin
        ita_env_pkg::ita_sched_log::corner(int'(deq_req_qid));
      end
    end else begin
      ita_env_pkg::ita_sched_log::reset();
    end
  end
endmodule
