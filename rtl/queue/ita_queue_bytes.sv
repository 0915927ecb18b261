// ita_queue_bytes: byte count of every queue (frame bytes of the packets it holds).
// Two update ports per cycle: E adds an enqueued frame's length, D subtracts a dequeued one's.
// Read-modify-write in two stages: R reads the counts of both queues (forwarded from the W
// stage's results of the previous update) and W writes the sums. When E and D name the same
// queue in one cycle, R forms the net change and W writes once.
// A table write (i_t_valid, never with i_e_valid) sets a queue's count through the E port's
// registers: W writes i_t_bytes, and a D of the same queue in the write's R cycle is dropped
// (the written value replaces it); updates in later cycles apply to the written value.
// o_e_count is the count of i_e_qid before this cycle's updates (after every earlier one);
// o_count gives every queue's registered count.
// Latency: a count updated in cycle t shows on o_e_count from cycle t + 1 on. No handshake.
module ita_queue_bytes #(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ         = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW        = $clog2(NQ),
    localparam int unsigned       BYTE_CNT_W = $clog2(CFG.buffer_bytes + 1)
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // enqueued frame
    input  logic                               i_e_valid,
    input  logic              [       NQW-1:0] i_e_qid,
    input  ita_pkg::ita_len_t                  i_e_len,
    output logic              [BYTE_CNT_W-1:0] o_e_count,     // count of i_e_qid before this cycle
    // dequeued frame
    input  logic                               i_d_valid,
    input  logic              [       NQW-1:0] i_d_qid,
    input  ita_pkg::ita_len_t                  i_d_len,
    // table write of a queue's count
    input  logic                               i_t_valid,
    input  logic              [       NQW-1:0] i_t_qid,
    input  logic              [BYTE_CNT_W-1:0] i_t_bytes,
    // every queue's count (registered)
    output logic              [BYTE_CNT_W-1:0] o_count  [NQ]
);

  if (BYTE_CNT_W <= ita_pkg::LEN_W) begin : g_check_width
    $error("%m: byte count of %0d bits cannot hold a frame", BYTE_CNT_W);
  end

  // Packed arrays: an unpacked array that is reset becomes a memory in synthesis, whose flops
  // keep the reset only inside their data logic, which a gate-level run from X does not resolve.
  typedef logic [BYTE_CNT_W-1:0] byte_cnt_t;
  byte_cnt_t [        NQ-1:0] count_r;
  // W stage
  logic                       w_e_valid_r;
  logic      [       NQW-1:0] w_e_qid_r;
  logic      [BYTE_CNT_W-1:0] w_e_old_r;
  logic      [BYTE_CNT_W-1:0] w_e_add_r;  // E length, or E minus D length on one queue
  logic                       w_e_set_r;  // the E registers carry a table write
  logic      [BYTE_CNT_W-1:0] w_e_set_val_r;
  logic                       w_d_valid_r;  // D alone on its queue
  logic      [       NQW-1:0] w_d_qid_r;
  logic      [BYTE_CNT_W-1:0] w_d_old_r;
  logic      [BYTE_CNT_W-1:0] w_d_sub_r;
  logic      [BYTE_CNT_W-1:0] w_e_new;
  logic      [BYTE_CNT_W-1:0] w_d_new;
  // R stage
  logic                       same_queue;
  logic      [       NQW-1:0] ew_qid;  // the queue of E or of the table write
  logic      [BYTE_CNT_W-1:0] e_add;
  logic      [BYTE_CNT_W-1:0] d_old;

  // ------------------------------------------------------------------------------------------
  // R stage: read with forwarding from W
  // ------------------------------------------------------------------------------------------

  assign w_e_new = w_e_set_r ? w_e_set_val_r : (w_e_old_r + w_e_add_r);
  assign w_d_new = w_d_old_r - w_d_sub_r;

  function automatic logic [BYTE_CNT_W-1:0] forwarded(
      logic [NQW-1:0] qid, logic [BYTE_CNT_W-1:0] stored, logic e_valid, logic [NQW-1:0] e_qid,
      logic [BYTE_CNT_W-1:0] e_new, logic d_valid, logic [NQW-1:0] d_qid,
      logic [BYTE_CNT_W-1:0] d_new);
    if (e_valid && (e_qid == qid)) begin
      return e_new;
    end
    if (d_valid && (d_qid == qid)) begin
      return d_new;
    end
    return stored;
  endfunction

  assign ew_qid = i_t_valid ? i_t_qid : i_e_qid;
  assign o_e_count = forwarded(
      i_e_qid, count_r[i_e_qid], w_e_valid_r, w_e_qid_r, w_e_new, w_d_valid_r, w_d_qid_r, w_d_new
  );
  assign d_old = forwarded(
      i_d_qid, count_r[i_d_qid], w_e_valid_r, w_e_qid_r, w_e_new, w_d_valid_r, w_d_qid_r, w_d_new
  );
  assign same_queue = (i_e_valid || i_t_valid) && i_d_valid && (ew_qid == i_d_qid);
  assign e_add = same_queue ? BYTE_CNT_W'(i_e_len) - BYTE_CNT_W'(i_d_len) : BYTE_CNT_W'(i_e_len);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_e_valid_r <= 1'b0;
      w_d_valid_r <= 1'b0;
    end else begin
      w_e_valid_r <= i_e_valid || i_t_valid;
      w_d_valid_r <= i_d_valid && !same_queue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_e_valid || i_t_valid) begin
      w_e_qid_r     <= ew_qid;
      w_e_old_r     <= o_e_count;
      w_e_add_r     <= e_add;
      w_e_set_r     <= i_t_valid;
      w_e_set_val_r <= i_t_bytes;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_d_valid) begin
      w_d_qid_r <= i_d_qid;
      w_d_old_r <= d_old;
      w_d_sub_r <= BYTE_CNT_W'(i_d_len);
    end
  end

  // ------------------------------------------------------------------------------------------
  // W stage: write the new counts (two different queues, or one net update)
  // ------------------------------------------------------------------------------------------

  for (genvar q = 0; q < NQ; q++) begin : g_count
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_r[q] <= '0;
      end else if (w_e_valid_r && (w_e_qid_r == NQW'(q))) begin
        count_r[q] <= w_e_new;
      end else if (w_d_valid_r && (w_d_qid_r == NQW'(q))) begin
        count_r[q] <= w_d_new;
      end
    end
    assign o_count[q] = count_r[q];
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A queue never gives out more bytes than it holds, nor holds more than the buffer.
  property p_t_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_t_valid |-> !i_e_valid;
  endproperty
  a_t_alone :
  assert property (p_t_alone)
  else $error("%m: byte-count write with an enqueue in its cycle");

  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) w_d_valid_r |-> (w_d_sub_r <= w_d_old_r);
  endproperty
  a_no_underflow :
  assert property (p_no_underflow)
  else $error("%m: queue %0d byte count below zero", w_d_qid_r);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) w_e_valid_r |-> (32'(w_e_new) <= CFG.buffer_bytes);
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("%m: queue %0d byte count above the buffer size", w_e_qid_r);

  property p_distinct_writes;
    @(posedge i_clk) disable iff (!i_rst_n) w_e_valid_r && w_d_valid_r |-> (w_e_qid_r != w_d_qid_r);
  endproperty
  a_distinct_writes :
  assert property (p_distinct_writes)
  else $error("%m: two byte-count writes to queue %0d", w_e_qid_r);
`endif

endmodule
