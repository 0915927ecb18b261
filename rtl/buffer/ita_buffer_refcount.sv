// ita_buffer_refcount: reference counts of stored packets, indexed by head cell.
// A refset writes the number of copies (copies = 0 frees the packet at once); each done (egress
// dispatcher) and each release (queue manager) takes one reference: the count is read,
// decremented and written back, and the packet is freed when it reaches zero. The counts live
// in one ita_ram_1r1w with its registered write stage; no initialisation is needed since every
// packet's count is written by its refset before any decrement reads it.
// Pipeline, one decrement operation per cycle: D0 chooses the done (merged with a release of
// the same packet, dec = 2) or else the oldest release when the walker grants a release credit
// (a reserved slot of its release job queue), registered; D1 reads the count; D2
// registers the macro's read data; D3 takes the newest of the two writes presented since the
// read, the write-buffer slot of the same head cell and the read data, then frees the packet
// (count = dec) or presents the write-back count - dec; a decrement of a packet whose refset is
// still buffered is folded into its slot instead. A refset taken in cycle t sits in a
// forwarded write-buffer slot from t+1 until the write port takes it, so it is in force for
// every decrement presented from t+1.
// Write port: the write-back when there is one, else the oldest write-buffer slot.
// Handshakes: refsets and releases valid/ready with o_refset_ready and o_rel_ready registered;
// a done is taken in every cycle.
// Outputs: o_zero_* (refset with copies = 0, to the walker's drop queue, only while
// i_xq_room), o_free_* (registered: the count reached zero in an operation with a done, to the
// walker's done queue) and, for an operation of a release alone, o_rel_reserve in D0 and
// o_rel_settle one cycle after D3 (registered), with o_rel_free_* when the count reached zero.
module ita_buffer_refcount
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CELL_IDX_W = $clog2(ita_num_cells(CFG))
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // reference sets from the queue manager (valid/ready)
    input  logic              i_refset_valid,
    output logic              o_refset_ready,    // registered
    input  ita_refset_t       i_refset,
    // dones from the egress dispatcher (pulse)
    input  logic              i_done_valid,
    input  ita_tx_done_t      i_done,
    // releases from the queue manager (valid/ready)
    input  logic              i_rel_valid,
    output logic              o_rel_ready,       // registered
    input  ita_tx_done_t      i_rel,
    // the walker's drop queue can take a job in this cycle
    input  logic              i_xq_room,
    // packets to free
    output logic              o_zero_valid,
    output ita_buf_free_job_t o_zero_job,
    output logic              o_free_valid,
    output ita_buf_free_job_t o_free_job,
    // release operations: walker slot credit, reservation, settle and freed packet
    input  logic              i_rel_credit,
    output logic              o_rel_reserve,
    output logic              o_rel_settle,      // registered
    output logic              o_rel_free_valid,  // registered, with o_rel_settle
    output ita_buf_free_job_t o_rel_free_job,
    // work in the pipeline
    output logic              o_busy
);

  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned MAX_REFS = NA + 1;  // every port, the CPU port and a mirror
  localparam int unsigned WB_SLOTS = 2;
  localparam int unsigned ZB_DEPTH = 4;
  localparam int unsigned RQ_DEPTH = 8;

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (WB_SLOTS != 2) begin : g_check_slots
    $error("%m: the write buffer's fold logic is written for two slots");
  end
  if (MAX_REFS >= (1 << REFCNT_W)) begin : g_check_copies
    $error("%m: %0d copies do not fit a %0d-bit count", MAX_REFS, REFCNT_W);
  end

  // ------------------------------------------------------------------------------------------
  // Refset write buffer (every slot forwarded) and zero buffer
  // ------------------------------------------------------------------------------------------

  logic refset_take;
  logic refset_zero;
  logic wb_ready_r;
  logic [WB_SLOTS-1:0] wb_v_r;
  ita_buf_count_wr_t wb_e_r[WB_SLOTS];
  logic [WB_SLOTS-1:0] wb_v_nxt;
  ita_buf_count_wr_t wb_e_nxt[WB_SLOTS];
  logic wb_pop;
  logic [WB_SLOTS-1:0] wb_hit;  // the decrement in D3 names the slot
  logic fold_lo;  // ... slot 0
  logic fold_hi;  // ... slot 1 (and not slot 0)
  logic do_free;  // D3: the count reaches zero
  logic do_wbk;  // D3: the count stays above zero
  logic port_wbk;  // D3: the write-back takes the port
  logic [REFCNT_W-1:0] wbk_data;  // D3: the decremented count
  logic zb_full;
  logic zb_valid;
  ita_buf_free_job_t zb_head;
  logic zb_pop;
  logic unused_zb_almost_full;
  logic unused_zb_empty;
  logic [$clog2(ZB_DEPTH+1)-1:0] unused_zb_count;

  ita_buf_free_job_t zb_in;

  assign zb_in          = '{head: i_refset.head_cell, count: i_refset.cell_count};
  assign o_refset_ready = wb_ready_r && !zb_full;
  assign refset_take    = i_refset_valid && o_refset_ready;
  assign refset_zero    = (i_refset.copies == '0);

  // Slot 0 is the oldest. A decrement of a packet whose refset is still buffered is folded
  // into its slot (the slot holds the newest count): in slot 0 the result is written at once
  // and the slot leaves, in slot 1 the slot takes the result; a result of zero frees the
  // packet and removes the slot. Otherwise the write port takes slot 0 in a cycle without a
  // write-back. The slots shift down and a new refset fills the first free one.
  always_comb begin
    logic placed;
    wb_v_nxt = wb_v_r;
    wb_e_nxt = wb_e_r;
    if (fold_hi) begin
      if (do_free) begin
        wb_v_nxt[1] = 1'b0;
      end else begin
        wb_e_nxt[1].copies = wbk_data;
      end
    end
    if (wb_pop) begin
      for (int unsigned i = 0; i + 1 < WB_SLOTS; i++) begin
        wb_v_nxt[i] = wb_v_nxt[i+1];
        wb_e_nxt[i] = wb_e_nxt[i+1];
      end
      wb_v_nxt[WB_SLOTS-1] = 1'b0;
    end
    placed = 1'b0;
    if (refset_take && !refset_zero) begin
      for (int unsigned i = 0; i < WB_SLOTS; i++) begin
        if (!placed && !wb_v_nxt[i]) begin
          wb_v_nxt[i] = 1'b1;
          wb_e_nxt[i] = '{head: i_refset.head_cell, copies: REFCNT_W'(i_refset.copies)};
          placed      = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wb_v_r     <= '0;
      wb_ready_r <= 1'b0;
    end else begin
      wb_v_r     <= wb_v_nxt;
      wb_ready_r <= !(&wb_v_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < WB_SLOTS; i++) begin
      if (wb_v_nxt[i]) begin
        wb_e_r[i] <= wb_e_nxt[i];
      end
    end
  end

  // A refset without copies needs no count: it leaves as a free job when the walker's drop
  // queue has room, and never holds up the count of a later packet.
  ita_fifo_sync #(
      .WIDTH($bits(ita_buf_free_job_t)),
      .DEPTH(ZB_DEPTH)
  ) u_zero_buffer (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (refset_take && refset_zero),
      .i_data       (zb_in),
      .o_full       (zb_full),
      .o_almost_full(unused_zb_almost_full),
      .o_valid      (zb_valid),
      .o_data       (zb_head),
      .i_pop        (zb_pop),
      .o_empty      (unused_zb_empty),
      .o_count      (unused_zb_count)
  );

  assign zb_pop       = zb_valid && i_xq_room;
  assign o_zero_valid = zb_pop;
  assign o_zero_job   = zb_head;

  // ------------------------------------------------------------------------------------------
  // D0: done register, release queue, operation choice
  // ------------------------------------------------------------------------------------------

  logic                                     dn_valid_r;
  ita_tx_done_t                             dn_r;
  logic                                     rq_valid;
  ita_tx_done_t                             rq_head;
  logic                                     rq_pop;
  logic                                     rq_almost_full;
  logic                                     unused_rq_full;
  logic                                     rq_empty;
  logic            [$clog2(RQ_DEPTH+1)-1:0] unused_rq_count;
  logic                                     merge;
  logic                                     op0_valid;
  ita_buf_dec_op_t                          op0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dn_valid_r <= 1'b0;
    end else begin
      dn_valid_r <= i_done_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_done_valid) begin
      dn_r <= i_done;
    end
  end

  // o_rel_ready is the queue's registered almost-full flag: while it is high the queue holds
  // at most DEPTH - 2 entries, so the release taken now always finds room.
  ita_fifo_sync #(
      .WIDTH      ($bits(ita_tx_done_t)),
      .DEPTH      (RQ_DEPTH),
      .ALMOST_FULL(RQ_DEPTH - 1)
  ) u_release_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_rel_valid && o_rel_ready),
      .i_data       (i_rel),
      .o_full       (unused_rq_full),
      .o_almost_full(rq_almost_full),
      .o_valid      (rq_valid),
      .o_data       (rq_head),
      .i_pop        (rq_pop),
      .o_empty      (rq_empty),
      .o_count      (unused_rq_count)
  );

  logic rel_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_ready_r <= 1'b0;
    end else begin
      rel_ready_r <= 1'b1;
    end
  end

  assign o_rel_ready   = rel_ready_r && !rq_almost_full;

  // The done never waits; the oldest release joins it when it names the same packet, else
  // takes a cycle without a done.
  // A release alone enters only with a slot of the walker's release job queue reserved for
  // its result: releases are not bounded by the egress reads, which bound the done queue.
  assign merge         = dn_valid_r && rq_valid && (rq_head.head_cell == dn_r.head_cell);
  assign o_rel_reserve = rq_valid && !dn_valid_r && i_rel_credit;
  assign rq_pop        = merge || o_rel_reserve;
  assign op0_valid     = dn_valid_r || o_rel_reserve;

  always_comb begin
    if (dn_valid_r) begin
      op0 = '{head: dn_r.head_cell, count: dn_r.cell_count, dec: merge ? 2'd2 : 2'd1};
    end else begin
      op0 = '{head: rq_head.head_cell, count: rq_head.cell_count, dec: 2'd1};
    end
  end

  // ------------------------------------------------------------------------------------------
  // D1 to D3: count memory, forwarding, update
  // ------------------------------------------------------------------------------------------

  logic                             op1_valid_r;
  ita_buf_dec_op_t                  op1_r;
  logic                             op2_valid_r;
  ita_buf_dec_op_t                  op2_r;
  logic                             op3_valid_r;
  ita_buf_dec_op_t                  op3_r;
  logic                             op1_rel_r;  // the operation is a release alone
  logic                             op2_rel_r;
  logic                             op3_rel_r;
  logic            [  REFCNT_W-1:0] rc_rd_data;
  logic            [  REFCNT_W-1:0] rd_data_r;
  logic                             wr_en;
  logic            [CELL_IDX_W-1:0] wr_addr;
  logic            [  REFCNT_W-1:0] wr_data;
  logic                             w1_valid_r;  // write presented in the last cycle
  logic            [CELL_IDX_W-1:0] w1_addr_r;
  logic            [  REFCNT_W-1:0] w1_data_r;
  logic                             w2_valid_r;  // write presented two cycles ago
  logic            [CELL_IDX_W-1:0] w2_addr_r;
  logic            [  REFCNT_W-1:0] w2_data_r;
  logic            [CELL_IDX_W-1:0] op3_head;
  logic            [  REFCNT_W-1:0] count;
  logic            [  REFCNT_W-1:0] dec;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      op1_valid_r <= 1'b0;
      op2_valid_r <= 1'b0;
      op3_valid_r <= 1'b0;
      op1_rel_r   <= 1'b0;
      op2_rel_r   <= 1'b0;
      op3_rel_r   <= 1'b0;
    end else begin
      op1_valid_r <= op0_valid;
      op2_valid_r <= op1_valid_r;
      op3_valid_r <= op2_valid_r;
      op1_rel_r   <= o_rel_reserve;
      op2_rel_r   <= op1_rel_r;
      op3_rel_r   <= op2_rel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (op0_valid) begin
      op1_r <= op0;
    end
    if (op1_valid_r) begin
      op2_r <= op1_r;
    end
    if (op2_valid_r) begin
      op3_r     <= op2_r;
      rd_data_r <= rc_rd_data;
    end
  end

  ita_ram_1r1w #(
      .DEPTH     (NUM_CELLS),
      .WIDTH     (REFCNT_W),
      .DUAL_CLOCK(1'b0),
      .WR_PIPE   (1'b1)
  ) u_counts (
      .i_clk     (i_clk),
      .i_rd_clk  (1'b0),
      .i_rst_n   (i_rst_n),
      .i_rd_rst_n(i_rst_n),
      .i_wr_en   (wr_en),
      .i_wr_addr (wr_addr),
      .i_wr_data (wr_data),
      .i_rd_en   (op1_valid_r),
      .i_rd_addr (op1_r.head[CELL_IDX_W-1:0]),
      .o_rd_data (rc_rd_data)
  );

  // The count read in D1 misses the writes presented in that cycle and in the next one (a
  // read returns the old word when its address is written in the same cycle); a refset still
  // in the write buffer has not been written at all. All of them are forwarded, newest first.
  assign op3_head = op3_r.head[CELL_IDX_W-1:0];

  always_comb begin
    count = rd_data_r;
    for (int unsigned i = 0; i < WB_SLOTS; i++) begin
      if (wb_v_r[i] && wb_e_r[i].head[CELL_IDX_W-1:0] == op3_head) begin
        count = wb_e_r[i].copies;
      end
    end
    if (w2_valid_r && w2_addr_r == op3_head) begin
      count = w2_data_r;
    end
    if (w1_valid_r && w1_addr_r == op3_head) begin
      count = w1_data_r;
    end
  end

  assign dec      = REFCNT_W'(op3_r.dec);
  assign do_free  = op3_valid_r && (count == dec);
  assign do_wbk   = op3_valid_r && (count > dec);
  assign wbk_data = count - dec;

  // The decrement belongs to a refset still in the write buffer (see the buffer above).
  for (genvar i = 0; i < WB_SLOTS; i++) begin : g_wb_hit
    assign wb_hit[i] = op3_valid_r && wb_v_r[i] && (wb_e_r[i].head[CELL_IDX_W-1:0] == op3_head);
  end
  assign fold_lo  = wb_hit[0];
  assign fold_hi  = wb_hit[1] && !wb_hit[0];

  // The write-back has the port (also for a packet folded in slot 0, which leaves with it); a
  // buffered refset waits (it stays forwarded).
  assign port_wbk = do_wbk && !fold_hi;
  assign wb_pop   = wb_v_r[0] && (fold_lo || !port_wbk);
  assign wr_en    = port_wbk || (wb_v_r[0] && !fold_lo);
  assign wr_addr  = port_wbk ? op3_head : wb_e_r[0].head[CELL_IDX_W-1:0];
  assign wr_data  = port_wbk ? wbk_data : wb_e_r[0].copies;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w1_valid_r <= 1'b0;
      w2_valid_r <= 1'b0;
    end else begin
      w1_valid_r <= wr_en;
      w2_valid_r <= w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wr_en) begin
      w1_addr_r <= wr_addr;
      w1_data_r <= wr_data;
    end
    if (w1_valid_r) begin
      w2_addr_r <= w1_addr_r;
      w2_data_r <= w1_data_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------

  // Registered: the walker's done queue may be a RAM, whose pins come from registers. A
  // packet freed by a release alone goes to the slot reserved for it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_free_valid     <= 1'b0;
      o_rel_settle     <= 1'b0;
      o_rel_free_valid <= 1'b0;
    end else begin
      o_free_valid     <= do_free && !op3_rel_r;
      o_rel_settle     <= op3_valid_r && op3_rel_r;
      o_rel_free_valid <= do_free && op3_rel_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (do_free) begin
      o_free_job <= '{head: op3_r.head, count: op3_r.count};
    end
  end

  // One job register serves both queues: at most one of the two valids is set.
  assign o_rel_free_job = o_free_job;

  assign o_busy = (|wb_v_r) || zb_valid || dn_valid_r || !rq_empty || op1_valid_r
               || op2_valid_r || op3_valid_r || o_free_valid || o_rel_settle;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A decrement finds a live count: at least the references it takes.
  property p_dec_live;
    @(posedge i_clk) disable iff (!i_rst_n) op3_valid_r |-> count >= dec;
  endproperty
  a_dec_live :
  assert property (p_dec_live)
  else $error("%m: %0d references taken from head cell %0d with count %0d", dec, op3_head, count);

  // A head cell has one live packet: at most one slot names the head of the decrement, and a
  // write-back to the memory never leaves a buffered refset of its head behind.
  property p_one_slot_hit;
    @(posedge i_clk) disable iff (!i_rst_n) !(&wb_hit);
  endproperty
  a_one_slot_hit :
  assert property (p_one_slot_hit)
  else $error("%m: two buffered refsets for head cell %0d", op3_head);

  for (genvar i = 0; i < WB_SLOTS; i++) begin : g_wb_check
    property p_wbk_not_buffered;
      @(posedge i_clk) disable iff (!i_rst_n)
      port_wbk && wb_v_nxt[i] |-> wb_e_nxt[i].head[CELL_IDX_W-1:0] != op3_head;
    endproperty
    a_wbk_not_buffered :
    assert property (p_wbk_not_buffered)
    else $error("%m: write-back and buffered refset for head cell %0d", op3_head);
  end

  // The write buffer is a queue: a valid slot only above valid slots.
  property p_wb_packed;
    @(posedge i_clk) disable iff (!i_rst_n) wb_v_r[1] |-> wb_v_r[0];
  endproperty
  a_wb_packed :
  assert property (p_wb_packed)
  else $error("%m: write buffer slot 1 valid without slot 0");

  property p_wb_room;
    @(posedge i_clk) disable iff (!i_rst_n) refset_take && !refset_zero |-> !(&wb_v_r) || wb_pop;
  endproperty
  a_wb_room :
  assert property (p_wb_room)
  else $error("%m: refset write buffer overflow");

  logic         rel_stall;
  logic         rel_stall_q;
  ita_tx_done_t rel_q;

  assign rel_stall = i_rel_valid && !o_rel_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rel_stall_q <= 1'b0;
    end else begin
      rel_stall_q <= rel_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    rel_q <= i_rel;
  end

  property p_rel_stable;
    @(posedge i_clk) disable iff (!i_rst_n) rel_stall_q |-> i_rel_valid && (i_rel == rel_q);
  endproperty
  a_rel_stable :
  assert property (p_rel_stable)
  else $error("%m: release changed or withdrawn while stalled");

  property p_rq_room;
    @(posedge i_clk) disable iff (!i_rst_n) i_rel_valid && o_rel_ready |-> !unused_rq_full;
  endproperty
  a_rq_room :
  assert property (p_rq_room)
  else $error("%m: release queue overflow");

  logic refset_stall;

  assign refset_stall = i_refset_valid && !o_refset_ready;

  // The payload of a stalled transfer, one cycle later.
  logic        refset_stall_q;
  ita_refset_t refset_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refset_stall_q <= 1'b0;
    end else begin
      refset_stall_q <= refset_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    refset_q <= i_refset;
  end

  property p_refset_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    refset_stall_q |-> i_refset_valid && (i_refset == refset_q);
  endproperty
  a_refset_stable :
  assert property (p_refset_stable)
  else $error("%m: refset changed or withdrawn while stalled");

  property p_head_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_refset_valid -> 32'(i_refset.head_cell) < NUM_CELLS)
    && (i_done_valid -> 32'(i_done.head_cell) < NUM_CELLS)
    && (i_rel_valid -> 32'(i_rel.head_cell) < NUM_CELLS);
  endproperty
  a_head_in_range :
  assert property (p_head_in_range)
  else $error("%m: refset, done or release for a head cell beyond the buffer");

  property p_count_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_refset_valid -> i_refset.cell_count != '0) && (i_done_valid -> i_done.cell_count != '0)
    && (i_rel_valid -> i_rel.cell_count != '0);
  endproperty
  a_count_nonzero :
  assert property (p_count_nonzero)
  else $error("%m: refset, done or release for a packet without cells");

  property p_copies_max;
    @(posedge i_clk) disable iff (!i_rst_n) i_refset_valid |-> 32'(i_refset.copies) <= MAX_REFS;
  endproperty
  a_copies_max :
  assert property (p_copies_max)
  else $error("%m: refset with %0d copies, more than %0d", i_refset.copies, MAX_REFS);
`endif

endmodule
