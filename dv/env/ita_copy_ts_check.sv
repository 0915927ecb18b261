// ita_copy_ts_check: passive checker bound into ita_queue_manager (queue manager chapter,
// "Queue entries": a copy's timestamp is the core cycle of its enqueue; a unicast packet's is
// the cycle of the join, whose pair is in A two cycles before its enqueue's L stage at the
// earliest, "Pipeline"). Keeps its own time base (zero in reset, one more every core cycle, as
// the queue manager counts) and, per queue, the cycles of the enqueue events (o_evt_enq) in
// order. A scheduler dequeue (o_deq) takes the oldest one of its queue, and a flushed entry (a
// DROP_QUEUE_FLUSH drop event of the queue) likewise; a dequeued copy's timestamp must equal
// the cycle of its enqueue event, and a unicast packet's must lie at least two cycles before
// it (exactly two when its reference set was taken in its J cycle; later when it waited in the
// reference-set FIFO; half the timestamp range or more counts as after it), modulo the
// timestamp width. Counts the entries checked in
// ita_env_pkg::ita_queue_occ. Drives nothing.
`timescale 1ps / 1ps
module ita_copy_ts_check #(
    parameter int unsigned NQ = 72  // queues of the configuration
) (
    input logic                   clk,        // core clock
    input logic                   rst_n,      // core reset, synchronized
    input ita_pkg::ita_stat_evt_t evt_enq,    // enqueue event
    input ita_pkg::ita_stat_evt_t evt_drop,   // drop event (flushed entries)
    input logic                   deq_valid,  // dequeue response
    input ita_pkg::ita_deq_desc_t deq         // dequeued entry
);
  longint unsigned now_r;
  longint unsigned enq_at[NQ][$];

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      now_r <= 0;
      for (int unsigned q = 0; q < NQ; q++) enq_at[q].delete();
    end else begin
      if (deq_valid === 1'b1) begin
        if (enq_at[deq.qid].size() == 0) begin
          ita_env_pkg::ita_log::error($sformatf(
                                      "queue %0d: dequeue without an enqueue event", deq.qid));
        end else begin
          longint unsigned t;
          t = enq_at[deq.qid].pop_front();
          if (!deq.copy && !ita_env_pkg::ita_queue_occ::uc_ts_off) begin
            ita_pkg::ita_timestamp_t age;
            age = ita_pkg::ita_timestamp_t'(t) - deq.timestamp;
            ita_env_pkg::ita_queue_occ::uc_ts_checked++;
            if (age == ita_pkg::ita_timestamp_t'(2)) ita_env_pkg::ita_queue_occ::uc_ts_exact++;
            if (age < ita_pkg::ita_timestamp_t'(2) || age >= ita_pkg::ita_timestamp_t'(1 << 23))
              ita_env_pkg::ita_log::error($sformatf(
                                          "queue %0d: packet of head cell %0d dequeued with timestamp %0d, enqueue event at %0d: not two or more cycles before it",
                                          deq.qid,
                                          deq.head_cell,
                                          deq.timestamp,
                                          ita_pkg::ita_timestamp_t'(t)
                                          ));
          end
          if (deq.copy) begin
            ita_env_pkg::ita_queue_occ::copy_ts_checked++;
            if (deq.timestamp !== ita_pkg::ita_timestamp_t'(t))
              ita_env_pkg::ita_log::error($sformatf(
                                          "queue %0d: copy of head cell %0d dequeued with timestamp %0d, enqueued at %0d",
                                          deq.qid,
                                          deq.head_cell,
                                          deq.timestamp,
                                          ita_pkg::ita_timestamp_t'(t)
                                          ));
          end
        end
      end
      if (evt_drop.valid === 1'b1 && evt_drop.has_qid === 1'b1
          && evt_drop.reason == ita_pkg::DROP_QUEUE_FLUSH && enq_at[evt_drop.qid].size() != 0)
        void'(enq_at[evt_drop.qid].pop_front());
      if (evt_enq.valid === 1'b1) enq_at[evt_enq.qid].push_back(now_r);
      now_r <= now_r + 1;
    end
  end
endmodule
