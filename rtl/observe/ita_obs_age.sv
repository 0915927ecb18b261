// ita_obs_age: age tracker of the observability unit, core clock. Tells for every dequeue
// response whether the copy waited 2^24 core cycles or more, which its 24-bit timestamp alone
// cannot show (the delay wraps). Per queue, four counts of queued copies by the epoch of
// 2^23 cycles of their enqueue event (n1 the current epoch, n2 and n3 the two before, n4
// earlier); an enqueue event adds to n1, a copy that leaves (dequeue response or
// stop-and-flush drop event; a queue's copies leave in order) is taken from the oldest
// non-zero count, which is its epoch; at an epoch start (now mod 2^23 = 0) the counts move
// one epoch down (n4 += n3). The leaving copy's epoch, the delay d = now - timestamp and
// u = now mod 2^23 give the verdict (observability chapter, "Age of the queued copies"):
// aged when epoch 4, or epoch 3 and d < u + 2^22, or epoch 2 and d <= u.
// Latency: events registered (stage A, counts updated at its end), verdict registered
// (stage B): o_aged is valid two cycles after i_deq_valid. Handshakes: observed pulses.
module ita_obs_age #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input  logic                    i_clk,         // core clock
    input  logic                    i_rst_n,       // core reset
    // observed events (queue manager)
    input  ita_pkg::ita_stat_evt_t  i_evt_enq,     // a copy enqueued
    input  ita_pkg::ita_stat_evt_t  i_evt_drop,    // drop events (stop-and-flush among them)
    input  logic                    i_deq_valid,   // dequeue response
    input  ita_pkg::ita_deq_desc_t  i_deq,
    input  ita_pkg::ita_timestamp_t i_now,         // core cycles since reset, as the timestamps
    // verdict, two cycles after i_deq_valid
    output logic                    o_aged_valid,
    output logic                    o_aged
);

  import ita_pkg::*;

  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned CNT_W = $clog2(ita_num_cells(CFG) + ita_num_copy_descs(CFG) + 1);
  localparam int unsigned EPOCH_W = TIMESTAMP_W - 1;  // epochs of 2^23 cycles
  localparam int unsigned EPOCHS = 4;

  typedef logic [CNT_W-1:0] count_t;
  typedef logic [EPOCH_W-1:0] offset_t;

  // Epoch of a leaving copy, one-hot: bit k is epoch k + 1.
  typedef logic [EPOCHS-1:0] epoch_t;

  // ------------------------------------------------------------------------------------------
  // Stage A: the events, registered
  // ------------------------------------------------------------------------------------------

  logic           a_enq_r;
  ita_qid_t       a_enq_qid_r;
  logic           a_deq_r;
  ita_qid_t       a_deq_qid_r;
  logic           a_flush_r;
  ita_qid_t       a_flush_qid_r;
  logic           a_shift_r;  // the counts move one epoch down at the end of this cycle
  ita_timestamp_t a_delay_r;  // d = now - timestamp
  offset_t        a_offset_r;  // u = now mod 2^23
  ita_timestamp_t a_half_r;  // u + 2^22 (no carry chain: u is 23 bits)

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_enq_r   <= 1'b0;
      a_deq_r   <= 1'b0;
      a_flush_r <= 1'b0;
      a_shift_r <= 1'b0;
    end else begin
      a_enq_r <= i_evt_enq.valid && i_evt_enq.has_qid;
      a_deq_r <= i_deq_valid;
      a_flush_r <= i_evt_drop.valid && i_evt_drop.has_qid
                && (i_evt_drop.reason == DROP_QUEUE_FLUSH);
      // The cycle before an epoch start: the events of this cycle belong to the old epoch.
      a_shift_r <= (i_now[EPOCH_W-1:0] == '1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_evt_enq.valid) a_enq_qid_r <= i_evt_enq.qid;
    if (i_evt_drop.valid) a_flush_qid_r <= i_evt_drop.qid;
    if (i_deq_valid) begin
      a_deq_qid_r <= i_deq.qid;
      a_delay_r   <= i_now - i_deq.timestamp;
      a_offset_r  <= i_now[EPOCH_W-1:0];
      a_half_r    <= {1'b0, i_now[EPOCH_W-1:0]} + TIMESTAMP_W'(1 << (EPOCH_W - 1));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Counts per queue
  // ------------------------------------------------------------------------------------------

  count_t [NQ-1:0][EPOCHS-1:0] n_r;
  epoch_t [NQ-1:0]             oldest;  // epoch of the copy that would leave each queue
  logic   [NQ-1:0]             leave;

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    logic                enq;
    logic                deq;
    logic                flush;
    count_t [EPOCHS-1:0] after;  // the counts after this cycle's events, before the shift

    assign enq      = a_enq_r && (a_enq_qid_r == ita_qid_t'(q));
    assign deq      = a_deq_r && (a_deq_qid_r == ita_qid_t'(q));
    assign flush    = a_flush_r && (a_flush_qid_r == ita_qid_t'(q));
    assign leave[q] = deq || flush;

    // The oldest non-zero count; an empty queue reports epoch 1 (checked below).
    always_comb begin
      oldest[q] = 4'b0001;
      if (n_r[q][3] != '0) oldest[q] = 4'b1000;
      else if (n_r[q][2] != '0) oldest[q] = 4'b0100;
      else if (n_r[q][1] != '0) oldest[q] = 4'b0010;
    end

    always_comb begin
      for (int unsigned k = 0; k < EPOCHS; k++) begin
        after[k] = n_r[q][k] - count_t'(leave[q] && oldest[q][k]);
      end
      after[0] = after[0] + count_t'(enq);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        n_r[q] <= '0;
      end else if (a_shift_r) begin
        n_r[q][3] <= n_r[q][3] + n_r[q][2] - count_t'(leave[q] && (oldest[q][3] || oldest[q][2]));
        n_r[q][2] <= after[1];
        n_r[q][1] <= after[0];
        n_r[q][0] <= '0;
      end else begin
        n_r[q] <= after;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage B: the verdict of the dequeued copy
  // ------------------------------------------------------------------------------------------

  epoch_t deq_epoch;

  assign deq_epoch = oldest[a_deq_qid_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_aged_valid <= 1'b0;
    end else begin
      o_aged_valid <= a_deq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_deq_r) begin
      o_aged <= deq_epoch[3] || (deq_epoch[2] && (a_delay_r < a_half_r))
             || (deq_epoch[1] && (a_delay_r <= TIMESTAMP_W'(a_offset_r)));
    end
  end

  // Event and descriptor fields the tracker does not use.
  logic unused_fields;
  assign unused_fields = ^{i_evt_enq.port, i_evt_enq.reason, i_evt_enq.bytes, i_evt_drop.port,
                           i_evt_drop.bytes, i_deq};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A copy leaves only a queue that holds one, one copy per queue and cycle.
  for (genvar q = 0; q < NQ; q++) begin : g_check
    property p_leave_held;
      @(posedge i_clk) disable iff (!i_rst_n) leave[q] |-> (n_r[q] != '0);
    endproperty
    a_leave_held :
    assert property (p_leave_held)
    else $error("%m: a copy left queue %0d, whose counts are all zero", q);
  end

  property p_one_leave;
    @(posedge i_clk) disable iff (!i_rst_n)
    !(a_deq_r && a_flush_r && (a_deq_qid_r == a_flush_qid_r));
  endproperty
  a_one_leave :
  assert property (p_one_leave)
  else $error("%m: dequeue and flush of queue %0d in one cycle", a_deq_qid_r);

  property p_epoch_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) a_deq_r |-> $onehot(
        deq_epoch
    );
  endproperty
  a_epoch_onehot :
  assert property (p_epoch_onehot)
  else $error("%m: epoch select %b", deq_epoch);

  property p_qid_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!a_deq_r || (32'(a_deq_qid_r) < NQ)) && (!a_enq_r || (32'(a_enq_qid_r) < NQ));
  endproperty
  a_qid_range :
  assert property (p_qid_range)
  else $error("%m: event of a queue beyond the %0d queues", NQ);
`endif

endmodule
