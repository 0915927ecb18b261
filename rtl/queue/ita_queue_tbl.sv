// ita_queue_tbl: table access of the queue manager (TBL_QUEUE, TBL_DESC).
// Checks a new access (op and index; anything else is answered with its error). TBL_QUEUE
// index q reads the queue's registered state and counts in the cycle after the request and
// writes the counts (packets in the slot, o_cnt_wr; bytes and cells after it, answered with
// i_cnt_done); index QPTR_INDEX_BASE + q reads the pointer view at once and writes it in a
// slot. Both writes only while the queue is stopped and no flush runs on it, else
// TBL_ERR_BUSY. TBL_DESC writes like it reads.
// A slot is a cycle without a dequeue request, an enqueue or an info write (i_slot_busy low):
// TBL_DESC reads the info RAM (head cell index) or the copy RAM (index 0x10000 + copy
// descriptor) with the entry's link word through the dequeue path of the lists (data three
// cycles after it), or writes them (o_wr).
// Latency: an error or a queue read is answered two cycles after the request; a slot access
// four cycles after its slot. TBL_OP_ABORT drops an access that waits for its slot and is
// answered like an error (TBL_OK, zero data), unless the aborted access is in its slot or
// answered already (its answer answers the abort). Handshakes: i_tbl_req and o_tbl_rsp are
// pulses, one access outstanding (checked); the response copies the request's tag.
module ita_queue_tbl #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NQ = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned NQW = $clog2(NQ),
    localparam int unsigned OCC_W = ita_pkg::CELL_PTR_W + 4,
    localparam int unsigned PKTS_W = $clog2(
        ita_pkg::ita_num_cells(CFG) + ita_pkg::ita_num_copy_descs(CFG) + 1
    ),
    localparam int unsigned BYTES_W = $clog2(CFG.buffer_bytes + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    // access from the control unit
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp,
    // descriptor read slot
    input logic i_slot_busy,  // dequeue, enqueue or info write
    output logic o_go,  // RAM read in the lists now
    output logic o_wr,  // RAM write in the lists now
    output logic o_qptr_wr,  // pointer write of o_qid now
    output logic o_cnt_wr,  // count write of o_qid now
    output logic [PKTS_W-1:0] o_cnt_pkts,
    output logic [BYTES_W-1:0] o_cnt_bytes,
    output logic [OCC_W-1:0] o_cnt_cells,
    input logic i_cnt_done,  // the byte and cell counts are written
    output ita_pkg::ita_pkt_info_t o_wr_info,
    output ita_pkg::ita_copy_desc_t o_wr_copy_info,
    output ita_pkg::ita_qlink_t o_wr_link,
    output ita_queue_pkg::ita_qm_qptr_t o_qptr,
    // queue state for the pointer-write check
    input logic [NQ-1:0] i_q_stop,
    input logic i_flush_busy,
    input logic [NQW-1:0] i_flush_qid,
    output logic o_go_copy,  // 1: copy descriptor
    output ita_pkg::ita_cell_ptr_t o_go_index,
    // queue state of o_qid (combinational from registers)
    output logic [NQW-1:0] o_qid,
    input ita_pkg::ita_entry_t i_head,
    input ita_pkg::ita_entry_t i_nxt,
    input logic i_nxt_ok,
    input ita_pkg::ita_entry_t i_tail,
    input ita_pkg::ita_qlink_t i_head_pos,
    input ita_pkg::ita_qlink_t i_nxt_pos,
    input logic [PKTS_W-1:0] i_pkts,
    input logic [BYTES_W-1:0] i_bytes,
    input logic [OCC_W-1:0] i_cells,
    // descriptor read results, three cycles after o_go
    input ita_pkg::ita_pkt_info_t i_info,
    input ita_pkg::ita_copy_desc_t i_copy,
    input ita_pkg::ita_qlink_t i_link
);

  import ita_pkg::*;
  import ita_queue_pkg::*;

  localparam int unsigned NC = ita_num_cells(CFG);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  // TBL_DESC index bit that selects a copy descriptor instead of a packet's information.
  localparam int unsigned TBL_DESC_COPY_BIT = 16;
  // TBL_DESC packet entry: the packet information's DSCP rewrite lies above the link word,
  // its other fields in bits 63:0.
  localparam int unsigned DSCP_EDIT_W = $bits(ita_dscp_edit_t);
  localparam int unsigned TBL_DESC_INFO_W = $bits(ita_pkt_info_t) - DSCP_EDIT_W;
  localparam int unsigned TBL_DESC_DSCP = 64 + $bits(ita_qlink_t);
  // Slot (L), D1 and D2 stages of the lists; the response register loads in D3.
  localparam int unsigned TBL_STAGES = 3;

  if (CELL_PTR_W >= TBL_DESC_COPY_BIT) begin : g_check_desc_index
    $error("%m: head cell index overlaps the copy-descriptor select");
  end
  if (TBL_DESC_INFO_W != 64 || TBL_DESC_DSCP + DSCP_EDIT_W > TBL_DATA_W) begin : g_check_layout
    $error("%m: packet information does not fit the TBL_DESC layout");
  end
  if (BYTES_W > 32 || PKTS_W > 16 || OCC_W > 16 + 4) begin : g_check_count_width
    $error("%m: queue counts do not fit their table fields");
  end

  logic                              tbl_mine;
  logic                              tbl_abort;  // TBL_OP_ABORT of the access that timed out
  logic                              abort_due;  // the aborted access's answer is under way
  logic                              take;  // a request (or an abort) is taken
  logic                              pend_r;  // a slot access waits for its slot
  logic                              queue_r;  // a queue read is answered next cycle
  logic                              qptr_r;  // a pointer-view read is answered next cycle
  logic                              write_r;  // the slot access writes
  logic                              desc_r;  // the slot access is TBL_DESC (else pointers)
  logic            [ TBL_DATA_W-1:0] wdata_r;
  logic                              is_qptr;  // TBL_QUEUE pointer view
  logic            [        NQW-1:0] qptr_qid;
  logic                              qptr_sel_r;  // the access names the pointer view
  logic                              copy_r;
  logic            [TBL_INDEX_W-1:0] index_r;
  logic                              err_r;
  ita_tbl_status_e                   err_status_r;
  ita_tbl_status_e                   check;
  logic            [ TBL_STAGES-1:0] stage_r;  // slot taken one to three cycles ago
  ita_tbl_rsp_t                      rsp_r;
  logic            [  TBL_TAG_W-1:0] tag_r;
  logic            [ TBL_DATA_W-1:0] rdata;
  logic                              answer;
  logic                              cnt_wait_r;  // a count write waits for i_cnt_done

  assign tbl_mine = i_tbl_req.valid
                  && ((i_tbl_req.table_id == TBL_QUEUE) || (i_tbl_req.table_id == TBL_DESC));
  assign tbl_abort = tbl_mine && (i_tbl_req.op == TBL_OP_ABORT);
  assign abort_due = tbl_abort && (o_go || o_wr || o_qptr_wr || o_cnt_wr || (stage_r != '0)
                                   || cnt_wait_r || queue_r || qptr_r || err_r || rsp_r.valid);
  assign take = tbl_mine && !abort_due;

  // ------------------------------------------------------------------------------------------
  // Request check and slot
  // ------------------------------------------------------------------------------------------

  assign is_qptr = (i_tbl_req.table_id == TBL_QUEUE) && (32'(i_tbl_req.index) >= QPTR_INDEX_BASE);
  assign qptr_qid = NQW'(32'(i_tbl_req.index) - QPTR_INDEX_BASE);

  // A pointer or count write needs a stopped queue that is not being flushed (no dequeue
  // walks it).
  logic [NQW-1:0] wr_qid;

  assign wr_qid = is_qptr ? qptr_qid : NQW'(i_tbl_req.index);

  always_comb begin
    check = TBL_OK;
    if ((i_tbl_req.op != TBL_OP_READ) && (i_tbl_req.op != TBL_OP_WRITE)) begin
      check = TBL_ERR_OP;
    end else if (i_tbl_req.table_id == TBL_QUEUE) begin
      if (is_qptr ? (32'(i_tbl_req.index) >= QPTR_INDEX_BASE + NQ) : (32'(i_tbl_req.index) >= NQ))
      begin
        check = TBL_ERR_RANGE;
      end else if ((i_tbl_req.op == TBL_OP_WRITE) &&
                   (!i_q_stop[wr_qid] || (i_flush_busy && (i_flush_qid == wr_qid))))
      begin
        check = TBL_ERR_BUSY;
      end
    end else if (i_tbl_req.index[TBL_DESC_COPY_BIT]) begin
      if ((32'(i_tbl_req.index) & ~(32'(1) << TBL_DESC_COPY_BIT)) >= NCD) begin
        check = TBL_ERR_RANGE;
      end
    end else if (32'(i_tbl_req.index) >= NC) begin
      check = TBL_ERR_RANGE;
    end
  end

  // The packet information of a TBL_DESC write, from its two places in the layout.
  logic [$bits(ita_pkt_info_t)-1:0] wr_info;

  assign wr_info        = {wdata_r[TBL_DESC_DSCP+:DSCP_EDIT_W], wdata_r[TBL_DESC_INFO_W-1:0]};

  assign o_go           = pend_r && !i_slot_busy && desc_r && !write_r;
  assign o_wr           = pend_r && !i_slot_busy && desc_r && write_r;
  assign o_qptr_wr      = pend_r && !i_slot_busy && !desc_r && qptr_sel_r;
  assign o_cnt_wr       = pend_r && !i_slot_busy && !desc_r && !qptr_sel_r;
  assign o_cnt_bytes    = BYTES_W'(wdata_r[63:32]);
  assign o_cnt_pkts     = PKTS_W'(wdata_r[79:64]);
  assign o_cnt_cells    = OCC_W'(wdata_r[99:80]);
  assign o_go_copy      = copy_r;
  assign o_go_index     = CELL_PTR_W'(index_r);
  assign o_qid          = qptr_sel_r ? NQW'(32'(index_r) - QPTR_INDEX_BASE) : NQW'(index_r);
  assign o_wr_info      = ita_pkt_info_t'(wr_info);
  assign o_wr_copy_info = ita_copy_desc_t'(wdata_r[$bits(ita_copy_desc_t)-1:0]);
  assign o_wr_link      = ita_qlink_t'(wdata_r[64+:$bits(ita_qlink_t)]);
  assign o_qptr         = ita_qm_qptr_t'(wdata_r[$bits(ita_qm_qptr_t)-1:0]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r     <= 1'b0;
      cnt_wait_r <= 1'b0;
      queue_r    <= 1'b0;
      err_r      <= 1'b0;
      stage_r    <= '0;
    end else begin
      if (take) begin
        pend_r <= (check == TBL_OK)
               && ((i_tbl_req.table_id == TBL_DESC) || (i_tbl_req.op == TBL_OP_WRITE));
      end else if (o_go || o_wr || o_qptr_wr || o_cnt_wr) begin
        pend_r <= 1'b0;
      end
      cnt_wait_r <= o_cnt_wr || (cnt_wait_r && !i_cnt_done);
      queue_r <= take && (check == TBL_OK) && (i_tbl_req.table_id == TBL_QUEUE) && !is_qptr
              && (i_tbl_req.op == TBL_OP_READ);
      qptr_r <= take && (check == TBL_OK) && is_qptr && (i_tbl_req.op == TBL_OP_READ);
      err_r <= take && (check != TBL_OK);
      stage_r <= {stage_r[TBL_STAGES-2:0], o_go || o_wr || o_qptr_wr};
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      copy_r       <= i_tbl_req.index[TBL_DESC_COPY_BIT];
      write_r      <= (i_tbl_req.op == TBL_OP_WRITE);
      desc_r       <= (i_tbl_req.table_id == TBL_DESC);
      wdata_r      <= i_tbl_req.wdata;
      qptr_sel_r   <= is_qptr;
      index_r      <= i_tbl_req.index;
      tag_r        <= i_tbl_req.tag;
      err_status_r <= tbl_abort ? TBL_OK : check;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data and response
  // ------------------------------------------------------------------------------------------

  ita_qm_qptr_t qptr_rd;

  assign qptr_rd = '{tail: i_tail, nxt_ok: i_nxt_ok, nxt: i_nxt_pos, head: i_head_pos};

  // Layouts (RDATA0 in bits 31:0): see the queue manager chapter, "Table access".
  always_comb begin
    rdata = '0;
    if (write_r) begin
      rdata = '0;
    end else if (qptr_r) begin
      rdata[$bits(ita_qm_qptr_t)-1:0] = qptr_rd;
    end else if (queue_r) begin
      rdata[15:0]    = 16'(i_head);
      rdata[31:16]   = 16'(i_tail);
      rdata[63:32]   = 32'(i_bytes);
      rdata[79:64]   = 16'(i_pkts);
      rdata[99:80]   = 20'(i_cells);
      rdata[115:100] = 16'(i_nxt);
      rdata[116]     = i_nxt_ok;
    end else if (copy_r) begin
      rdata[$bits(ita_copy_desc_t)-1:0] = i_copy;
      rdata[64+:$bits(ita_qlink_t)]     = i_link;
    end else begin
      rdata[TBL_DESC_INFO_W-1:0]        = i_info[TBL_DESC_INFO_W-1:0];
      rdata[64+:$bits(ita_qlink_t)]     = i_link;
      rdata[TBL_DESC_DSCP+:DSCP_EDIT_W] = i_info.dscp;
    end
  end

  assign answer = err_r || queue_r || qptr_r || stage_r[TBL_STAGES-1] || (cnt_wait_r && i_cnt_done);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
    end else begin
      rsp_r.valid <= answer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (answer) begin
      rsp_r.status <= err_r ? err_status_r : TBL_OK;
      rsp_r.index  <= index_r;
      rsp_r.tag    <= tag_r;
      rsp_r.rdata  <= err_r ? '0 : rdata;
    end
  end

  assign o_tbl_rsp = rsp_r;

  logic unused_wdata;
  assign unused_wdata = ^{wdata_r};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One access outstanding: a new one arrives only after the last was answered.
  property p_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n)
    tbl_mine && !tbl_abort |-> !pend_r && !queue_r && !qptr_r && (stage_r == '0) && !err_r
                               && !cnt_wait_r;
  endproperty
  a_one_outstanding :
  assert property (p_one_outstanding)
  else $error("%m: table access while another is outstanding");

  property p_slot_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_go || o_wr || o_qptr_wr || o_cnt_wr) |-> !i_slot_busy;
  endproperty
  a_slot_idle :
  assert property (p_slot_idle)
  else $error("%m: table read in a busy slot");
`endif

endmodule
