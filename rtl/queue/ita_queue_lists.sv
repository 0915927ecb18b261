// ita_queue_lists: per-queue linked lists of packet descriptors (queue manager core).
// Each queue keeps head, tail and packet count; descriptor data and the next-descriptor links
// are in two ita_ram_1r1w. One enqueue and one dequeue per cycle in three stages:
// L (list): counts and o_q_nonempty update at the end of the cycle; head and tail are read
//   with forwarding from the younger stages. C (commit): enqueue writes the descriptor, its
//   link or the head, and the tail; dequeue reads the head's data and link and releases it.
// W (write-back): the dequeued data leaves on o_deq_*; the link read in C becomes the head.
// Two dequeues of one queue in a row take the head straight from the link RAM's output.
// Enqueue and dequeue of one queue in the same L cycle: the dequeue goes first, so on a
// single-packet queue the enqueue finds it empty and writes the head itself.
// The table read rides in the dequeue slot (a cycle without a request; a queue read also in
// a cycle without an enqueue) and sees every operation of earlier L cycles and none later.
// Latency: o_deq_valid and table results two cycles after the L cycle; o_free one cycle.
// Handshakes: none (valid only); a dequeue must name a non-empty queue (checked).
module ita_queue_lists #(
    parameter  ita_pkg::ita_cfg_t CFG       = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ        = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW       = $clog2(NQ),
    localparam int unsigned       ND        = ita_pkg::ita_num_descs(CFG),
    localparam int unsigned       DPW       = $clog2(ND),
    localparam int unsigned       PKT_CNT_W = $clog2(ND + 1),
    localparam int unsigned       DESC_W    = $bits(ita_pkg::ita_deq_desc_t) - ita_pkg::QID_W
) (
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    // enqueue of a kept packet, L stage
    input  logic                 i_enq_valid,
    input  logic [      NQW-1:0] i_enq_qid,
    input  logic [      DPW-1:0] i_enq_desc,    // descriptor taken from the free list
    input  logic [   DESC_W-1:0] i_enq_data,    // ita_deq_desc_t without its qid
    // dequeue request, L stage
    input  logic                 i_deq_valid,   // requires o_q_nonempty[i_deq_qid]
    input  logic [      NQW-1:0] i_deq_qid,
    // table read in the dequeue slot, L stage
    input  logic                 i_tbl_valid,   // requires !i_deq_valid
    input  logic                 i_tbl_desc,    // 1: descriptor; 0: queue (requires !i_enq_valid)
    input  logic [      DPW-1:0] i_tbl_index,
    // queue state
    output logic [       NQ-1:0] o_q_nonempty,  // registered
    // dequeued descriptor, W stage
    output logic                 o_deq_valid,
    output logic [      NQW-1:0] o_deq_qid,
    output logic [   DESC_W-1:0] o_desc_data,   // also the table's descriptor read
    // released descriptor, C stage
    output logic                 o_free_valid,
    output logic [      DPW-1:0] o_free_desc,
    // table read results, W stage
    output logic [      DPW-1:0] o_tbl_head,
    output logic [      DPW-1:0] o_tbl_tail,
    output logic [PKT_CNT_W-1:0] o_tbl_pkts,
    output logic [      DPW-1:0] o_tbl_next     // link of the descriptor read
);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (NQ < 2 || NQW > ita_pkg::QID_W) begin : g_check_queues
    $error("%m: %0d queues do not fit the queue index", NQ);
  end
  if (DPW < NQW) begin : g_check_index
    $error("%m: table index of %0d bits cannot name %0d queues", DPW, NQ);
  end

  // ------------------------------------------------------------------------------------------
  // Queue state
  // ------------------------------------------------------------------------------------------

  logic [DPW-1:0] head_r[NQ];  // meaningful while the queue holds a packet
  logic [DPW-1:0] tail_r[NQ];
  logic [PKT_CNT_W-1:0] pkts_r[NQ];  // packets counted at L
  logic [NQ-1:0] nonempty_r;
  logic [NQ-1:0] cnt_one;  // pkts_r == 1
  logic [NQ-1:0] enq_hit;
  logic [NQ-1:0] deq_hit;

  // ------------------------------------------------------------------------------------------
  // Pipeline registers
  // ------------------------------------------------------------------------------------------

  // Dequeue slot, C stage: a dequeue, a queue read or a descriptor read.
  logic c_deq_r;
  logic c_tbl_queue_r;
  logic c_tbl_desc_r;
  logic [NQW-1:0] c_qid_r;
  logic c_last_r;  // the dequeue takes the queue's only packet
  logic [DPW-1:0] c_head_r;  // head as read at L
  logic c_head_from_ram_r;  // the head arrives on the link RAM output now
  logic [DPW-1:0] c_tbl_index_r;
  logic [DPW-1:0] c_tbl_tail_r;
  logic [PKT_CNT_W-1:0] c_tbl_pkts_r;
  // Enqueue, C stage.
  logic ce_valid_r;
  logic [NQW-1:0] ce_qid_r;
  logic [DPW-1:0] ce_desc_r;
  logic [DESC_W-1:0] ce_data_r;
  logic ce_empty_r;  // the queue is empty after the L-cycle dequeue
  logic [DPW-1:0] ce_tail_r;  // tail as read at L
  // W stage.
  logic w_deq_r;
  logic [NQW-1:0] w_qid_r;
  logic w_last_r;
  logic [DPW-1:0] w_tbl_head_r;
  logic [DPW-1:0] w_tbl_tail_r;
  logic [PKT_CNT_W-1:0] w_tbl_pkts_r;

  // ------------------------------------------------------------------------------------------
  // L stage: counts, non-empty flags, head and tail reads
  // ------------------------------------------------------------------------------------------

  logic deq_ok;  // the request names a non-empty queue
  logic deq_last;
  logic enq_empty;
  logic [NQW-1:0] slot_qid;  // queue read in the dequeue slot
  logic slot_c_from_ram;
  logic slot_ce_head;
  logic slot_w_head;
  logic [DPW-1:0] slot_head;
  logic [NQW-1:0] tail_qid;  // queue whose tail is read
  logic [DPW-1:0] tail_read;
  logic [DPW-1:0] next_rd_data;  // link RAM output (W stage)
  logic wb_valid;  // W writes the link read in C into the head

  assign deq_ok = i_deq_valid && nonempty_r[i_deq_qid];

  for (genvar q = 0; q < NQ; q++) begin : g_queue_count
    logic [PKT_CNT_W-1:0] pkts_nxt;

    assign enq_hit[q] = i_enq_valid && (i_enq_qid == NQW'(q));
    assign deq_hit[q] = deq_ok && (i_deq_qid == NQW'(q));
    assign cnt_one[q] = (pkts_r[q] == PKT_CNT_W'(1));

    always_comb begin
      pkts_nxt = pkts_r[q];
      if (enq_hit[q] && !deq_hit[q]) begin
        pkts_nxt = pkts_r[q] + 1'b1;
      end else if (deq_hit[q] && !enq_hit[q]) begin
        pkts_nxt = pkts_r[q] - 1'b1;
      end
    end

    // Non-empty after this cycle: an enqueue, or a packet left after the dequeue.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pkts_r[q]     <= '0;
        nonempty_r[q] <= 1'b0;
      end else begin
        pkts_r[q]     <= pkts_nxt;
        nonempty_r[q] <= enq_hit[q] || (nonempty_r[q] && !(deq_hit[q] && cnt_one[q]));
      end
    end
  end

  assign o_q_nonempty = nonempty_r;

  // The dequeue goes first: it takes the only packet when the count is one, and an enqueue in
  // the same cycle to that queue then finds it empty.
  assign deq_last = cnt_one[i_deq_qid];
  assign enq_empty = !nonempty_r[i_enq_qid]
                   || (cnt_one[i_enq_qid] && deq_ok && (i_deq_qid == i_enq_qid));

  // Head read with forwarding, youngest first: a dequeue in C that leaves packets behind gives
  // the head on the link RAM output next cycle; an enqueue in C into an empty queue writes
  // the head now; W writes the link RAM output into the head now.
  assign slot_qid = i_tbl_valid ? i_tbl_index[NQW-1:0] : i_deq_qid;
  assign slot_c_from_ram = c_deq_r && !c_last_r && (c_qid_r == slot_qid);
  assign slot_ce_head = ce_valid_r && ce_empty_r && (ce_qid_r == slot_qid);
  assign slot_w_head = wb_valid && (w_qid_r == slot_qid);

  always_comb begin
    slot_head = head_r[slot_qid];
    if (slot_ce_head) begin
      slot_head = ce_desc_r;
    end else if (slot_w_head) begin
      slot_head = next_rd_data;
    end
  end

  // Tail read: only an enqueue in C changes a tail.
  assign tail_qid  = i_enq_valid ? i_enq_qid : i_tbl_index[NQW-1:0];
  assign tail_read = (ce_valid_r && (ce_qid_r == tail_qid)) ? ce_desc_r : tail_r[tail_qid];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_deq_r       <= 1'b0;
      c_tbl_queue_r <= 1'b0;
      c_tbl_desc_r  <= 1'b0;
      ce_valid_r    <= 1'b0;
    end else begin
      c_deq_r       <= deq_ok;
      c_tbl_queue_r <= i_tbl_valid && !i_tbl_desc;
      c_tbl_desc_r  <= i_tbl_valid && i_tbl_desc;
      ce_valid_r    <= i_enq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (deq_ok || i_tbl_valid) begin
      c_qid_r           <= slot_qid;
      c_last_r          <= deq_last;
      c_head_r          <= slot_head;
      c_head_from_ram_r <= slot_c_from_ram;
      c_tbl_index_r     <= i_tbl_index;
      c_tbl_tail_r      <= tail_read;
      c_tbl_pkts_r      <= pkts_r[slot_qid];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_enq_valid) begin
      ce_qid_r   <= i_enq_qid;
      ce_desc_r  <= i_enq_desc;
      ce_data_r  <= i_enq_data;
      ce_empty_r <= enq_empty;
      ce_tail_r  <= tail_read;
    end
  end

  // ------------------------------------------------------------------------------------------
  // C stage: descriptor and link RAMs, head and tail writes
  // ------------------------------------------------------------------------------------------

  logic [DPW-1:0] c_head;  // head of the dequeued queue
  logic           ram_rd_en;
  logic [DPW-1:0] ram_rd_addr;
  logic           link_wr_en;

  // Back-to-back dequeues of one queue: the link read by the older one is the head now. This
  // is the one path from a RAM output to a RAM address; the select is a register.
  assign c_head      = c_head_from_ram_r ? next_rd_data : c_head_r;
  assign ram_rd_en   = c_deq_r || c_tbl_desc_r;
  assign ram_rd_addr = c_tbl_desc_r ? c_tbl_index_r : c_head;
  // An enqueue into a non-empty queue links behind the tail. With two or more packets left
  // after a dequeue, the dequeued head is never that tail, so the link read never meets the
  // link write; on a queue that empties the link read is not used.
  assign link_wr_en  = ce_valid_r && !ce_empty_r;

  ita_ram_1r1w #(
      .DEPTH     (ND),
      .WIDTH     (DESC_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_desc_ram (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (ce_valid_r),
      .i_wr_addr(ce_desc_r),
      .i_wr_data(ce_data_r),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(o_desc_data)
  );

  ita_ram_1r1w #(
      .DEPTH     (ND),
      .WIDTH     (DPW),
      .DUAL_CLOCK(1'b0)
  ) u_link_ram (
      .i_clk    (i_clk),
      .i_rd_clk (1'b0),
      .i_wr_en  (link_wr_en),
      .i_wr_addr(ce_tail_r),
      .i_wr_data(ce_desc_r),
      .i_rd_en  (ram_rd_en),
      .i_rd_addr(ram_rd_addr),
      .o_rd_data(next_rd_data)
  );

  assign o_free_valid = c_deq_r;
  assign o_free_desc  = c_head;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_deq_r <= 1'b0;
    end else begin
      w_deq_r <= c_deq_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_deq_r) begin
      w_qid_r  <= c_qid_r;
      w_last_r <= c_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (c_tbl_queue_r) begin
      w_tbl_head_r <= c_head;
      w_tbl_tail_r <= c_tbl_tail_r;
      w_tbl_pkts_r <= c_tbl_pkts_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // W stage: head write-back, outputs
  // ------------------------------------------------------------------------------------------

  assign wb_valid = w_deq_r && !w_last_r;

  // Head writes: an enqueue into an empty queue (C) is younger than the write-back (W) and
  // wins when both address one queue (the W write then names a packet already dequeued).
  for (genvar q = 0; q < NQ; q++) begin : g_queue_ptrs
    always_ff @(posedge i_clk) begin
      if (ce_valid_r && ce_empty_r && (ce_qid_r == NQW'(q))) begin
        head_r[q] <= ce_desc_r;
      end else if (wb_valid && (w_qid_r == NQW'(q))) begin
        head_r[q] <= next_rd_data;
      end
    end

    always_ff @(posedge i_clk) begin
      if (ce_valid_r && (ce_qid_r == NQW'(q))) begin
        tail_r[q] <= ce_desc_r;
      end
    end
  end

  assign o_deq_valid = w_deq_r;
  assign o_deq_qid   = w_qid_r;
  assign o_tbl_head  = w_tbl_head_r;
  assign o_tbl_tail  = w_tbl_tail_r;
  assign o_tbl_pkts  = w_tbl_pkts_r;
  assign o_tbl_next  = next_rd_data;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_qids_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_enq_valid || (32'(i_enq_qid) < NQ)) && (!i_deq_valid || (32'(i_deq_qid) < NQ));
  endproperty
  a_qids_in_range :
  assert property (p_qids_in_range)
  else $error("%m: queue index out of range");

  property p_deq_nonempty;
    @(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> nonempty_r[i_deq_qid];
  endproperty
  a_deq_nonempty :
  assert property (p_deq_nonempty)
  else $error("%m: dequeue of empty queue %0d", i_deq_qid);

  property p_tbl_slot;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_tbl_valid |-> !i_deq_valid && (i_tbl_desc || !i_enq_valid);
  endproperty
  a_tbl_slot :
  assert property (p_tbl_slot)
  else $error("%m: table read outside an idle slot");

  // The forwarding cases are exclusive: a dequeue in C that leaves packets behind means the
  // enqueue of the same L cycle found the queue non-empty.
  property p_fwd_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n) !(slot_c_from_ram && slot_ce_head);
  endproperty
  a_fwd_exclusive :
  assert property (p_fwd_exclusive)
  else $error("%m: head forwarded from two sources");

  // The link written by an enqueue is never the one read in the same cycle for a dequeue
  // that uses it.
  property p_link_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n)
    link_wr_en && c_deq_r && !c_last_r |-> (ce_tail_r != c_head);
  endproperty
  a_link_no_collision :
  assert property (p_link_no_collision)
  else $error("%m: link read and write of descriptor %0d in one cycle", c_head);

  for (genvar q = 0; q < NQ; q++) begin : g_count_checks
    property p_count_flag;
      @(posedge i_clk) disable iff (!i_rst_n) nonempty_r[q] == (pkts_r[q] != '0);
    endproperty
    a_count_flag :
    assert property (p_count_flag)
    else $error("%m: queue %0d non-empty flag disagrees with its count", q);

    property p_count_range;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(pkts_r[q]) <= ND;
    endproperty
    a_count_range :
    assert property (p_count_range)
    else $error("%m: queue %0d count above the descriptor count", q);
  end
`endif

endmodule
