// ita_rep_emit: copy side of the multicast replicator. Holds the two gather buffers (NA + 1
// copy slots each, the packet's stored fields, and the copy count N), which the walk starts,
// fills slot by slot and closes; at the close N is the number of valid slots. The emitter
// sends the buffers in the order they were started and, from each, its valid slots in slot
// order, one copy per transfer: the first with first = 1 and copies = N, the rest with
// first = 0. A buffer with no valid slot sends one request with first = 1 and copies = 0.
// The buffer is free again after its last copy has entered the output register.
// Latency: the first copy is valid one cycle after the close. Throughput: one copy per cycle.
// Handshakes: o_cpy_valid / i_cpy_ready with o_cpy_valid and o_cpy from registers; the
// buffers by i_start, i_slot_wr, i_close (ita_rep_walk) and o_buf_free.
module ita_rep_emit
  import ita_pkg::*;
  import ita_rep_pkg::*;
#(
    parameter  ita_cfg_t    CFG    = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA     = ita_num_all_ports(CFG),
    localparam int unsigned NS     = NA + 1,
    localparam int unsigned SLOT_W = $clog2(NS)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // gather buffers, from the walk
    input  logic                       i_start,
    input  logic                       i_start_sel,
    input  ita_rep_pkt_t               i_start_pkt,
    input  ita_rep_slot_t [    NS-1:0] i_start_slots,
    input  logic                       i_slot_wr,
    input  logic                       i_slot_sel,
    input  logic          [SLOT_W-1:0] i_slot_idx,
    input  ita_rep_slot_t              i_slot,
    input  logic          [       1:0] i_close,
    output logic          [       1:0] o_buf_free,
    // copies to the queue manager
    output logic                       o_cpy_valid,    // registered
    input  logic                       i_cpy_ready,
    output ita_copy_req_t              o_cpy           // registered
);

  localparam int unsigned CNT_W = PORT_W + 1;  // ita_copy_req_t.copies

  if (NS > MAX_COPIES || NS >= (1 << CNT_W)) begin : g_check_copies
    $error("%m: %0d copies per packet exceed MAX_COPIES", NS);
  end

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_FILL = 2'd1,  // the walk writes its slots
    BUF_FULL = 2'd2   // closed: the emitter sends its copies
  } buf_state_e;

  // Number of set bits of a slot valid vector.
  function automatic logic [CNT_W-1:0] count_valid(logic [NS-1:0] valid);
    logic [CNT_W-1:0] count;
    count = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      count = count + CNT_W'(valid[s]);
    end
    return count;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Gather buffers
  // ------------------------------------------------------------------------------------------

  buf_state_e    [   1:0]            st_r;
  logic          [   1:0][   NS-1:0] vld_r;  // slot valid bits
  ita_rep_slot_t [   1:0][   NS-1:0] slot_r;  // slot data (valid bit unused: vld_r)
  ita_rep_pkt_t  [   1:0]            pkt_r;
  logic          [   1:0][CNT_W-1:0] copies_r;
  logic                              cur_r;  // buffer the emitter sends next
  logic                              first_r;  // the next copy is its packet's first
  logic                              emit;  // a copy (or an empty request) enters the output
  logic          [NS-1:0]            cur_vld;
  logic          [NS-1:0]            pick;  // one-hot: the lowest valid slot
  logic                              cur_any;
  logic                              cur_last;  // the picked slot is the last valid one
  ita_rep_slot_t                     pick_slot;
  logic                              out_valid_r;

  assign cur_vld  = vld_r[cur_r];
  assign cur_any  = |cur_vld;
  assign cur_last = ((cur_vld & ~pick) == '0);
  assign emit     = (st_r[cur_r] == BUF_FULL) && (!out_valid_r || i_cpy_ready);

  // The lowest valid slot: the round-robin pick with no requester served last.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SLOT_W-1:0] pick_idx;
  /* verilator lint_on UNUSEDSIGNAL */

  ita_rr_pick #(
      .N(NS)
  ) u_pick (
      .i_req (cur_vld),
      .i_last('0),
      .o_pick(pick),
      .o_idx (pick_idx)
  );

  always_comb begin
    pick_slot = '0;
    for (int unsigned s = 0; s < NS; s++) begin
      if (pick[s]) begin
        pick_slot = pick_slot | slot_r[cur_r][s];
      end
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_buf
    logic start_b;
    logic slot_b;
    logic emit_b;

    assign start_b       = i_start && (i_start_sel == 1'(b));
    assign slot_b        = i_slot_wr && (i_slot_sel == 1'(b));
    assign emit_b        = emit && (cur_r == 1'(b));
    assign o_buf_free[b] = (st_r[b] == BUF_FREE);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        st_r[b]  <= BUF_FREE;
        vld_r[b] <= '0;
      end else begin
        if (start_b) begin
          st_r[b] <= BUF_FILL;
        end else if (i_close[b]) begin
          st_r[b] <= BUF_FULL;
        end else if (emit_b && (!cur_any || cur_last)) begin
          st_r[b] <= BUF_FREE;
        end
        for (int unsigned s = 0; s < NS; s++) begin
          if (start_b) begin
            vld_r[b][s] <= i_start_slots[s].valid;
          end else if (slot_b && (i_slot_idx == SLOT_W'(s))) begin
            vld_r[b][s] <= i_slot.valid;
          end else if (emit_b && pick[s]) begin
            vld_r[b][s] <= 1'b0;
          end
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (start_b) begin
        pkt_r[b] <= i_start_pkt;
      end
      for (int unsigned s = 0; s < NS; s++) begin
        if (start_b) begin
          slot_r[b][s] <= i_start_slots[s];
        end else if (slot_b && (i_slot_idx == SLOT_W'(s))) begin
          slot_r[b][s] <= i_slot;
        end
      end
      if (i_close[b]) begin
        copies_r[b] <= count_valid(vld_r[b]);
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Emitter and output register
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cur_r       <= 1'b0;
      first_r     <= 1'b1;
      out_valid_r <= 1'b0;
    end else begin
      if (emit) begin
        out_valid_r <= 1'b1;
      end else if (i_cpy_ready) begin
        out_valid_r <= 1'b0;
      end
      if (emit && (!cur_any || cur_last)) begin
        cur_r   <= !cur_r;
        first_r <= 1'b1;
      end else if (emit) begin
        first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (emit) begin
      o_cpy.head_cell  <= pkt_r[cur_r].head_cell;
      o_cpy.cell_count <= pkt_r[cur_r].cell_count;
      o_cpy.frame_len  <= pkt_r[cur_r].frame_len;
      o_cpy.src_port   <= pkt_r[cur_r].src_port;
      o_cpy.qid        <= cur_any ? pick_slot.qid : '0;
      o_cpy.edit_idx   <= cur_any ? pick_slot.edit_idx : '0;
      o_cpy.mirror     <= cur_any && pick_slot.mirror;
      o_cpy.first      <= first_r;
      o_cpy.copies     <= first_r ? copies_r[cur_r] : '0;
    end
  end

  assign o_cpy_valid = out_valid_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Copy counting: copies sent since the last first copy, checked at the next first copy.
  logic [CNT_W-1:0] sent_r;
  logic [CNT_W-1:0] announced_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r      <= '0;
      announced_r <= '0;
    end else if (o_cpy_valid && i_cpy_ready) begin
      sent_r <= (o_cpy.first ? CNT_W'(0) : sent_r) + CNT_W'(o_cpy.copies != '0 || !o_cpy.first);
      announced_r <= o_cpy.first ? o_cpy.copies : announced_r;
    end
  end

  property p_copies_sent;
    @(posedge i_clk) disable iff (!i_rst_n) (o_cpy_valid && i_cpy_ready && o_cpy.first)
        |-> (sent_r == announced_r);
  endproperty
  a_copies_sent :
  assert property (p_copies_sent)
  else $error("%m: %0d copies sent of %0d announced", sent_r, announced_r);

  // A walk starts only a free buffer and closes only the buffer it fills.
  property p_start_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (st_r[i_start_sel] == BUF_FREE);
  endproperty
  a_start_free :
  assert property (p_start_free)
  else $error("%m: walk started a busy buffer");

  for (genvar b = 0; b < 2; b++) begin : g_close_check
    property p_close_fill;
      @(posedge i_clk) disable iff (!i_rst_n) i_close[b] |-> (st_r[b] == BUF_FILL);
    endproperty
    a_close_fill :
    assert property (p_close_fill)
    else $error("%m: close of a buffer that is not being filled");
  end

  // The copy is held while not taken.
  property p_cpy_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_cpy_valid && !i_cpy_ready) |=> (o_cpy_valid
        && $stable(
        o_cpy
    ));
  endproperty
  a_cpy_stable :
  assert property (p_cpy_stable)
  else $error("%m: copy changed while not taken");

  // A copy names a queue of the configuration.
  property p_cpy_qid;
    @(posedge i_clk) disable iff (!i_rst_n) (o_cpy_valid && (!o_cpy.first || o_cpy.copies != '0))
        |-> (32'(o_cpy.qid) < ita_num_queues(
        CFG
    ));
  endproperty
  a_cpy_qid :
  assert property (p_cpy_qid)
  else $error("%m: copy to queue %0d", o_cpy.qid);
`endif

endmodule
