// ita_queue_tbl: table access of the queue manager (TBL_QUEUE, TBL_DESC; read only).
// Checks a new access (op READ, index in range; anything else is answered with its error the
// next cycle), then holds it pending until the queue lists have an idle slot: a cycle without
// a dequeue request and, for a queue read, without an enqueue in the L stage. While a queue
// read is pending, o_join_hold stops the join so that the enqueue slot comes free. The slot
// cycle drives o_go into the lists' L stage; their W-stage results two cycles later are
// formatted into the response register.
// Latency: an error is answered two cycles after the request; a read three cycles after its
// slot. Handshakes: i_tbl_req and o_tbl_rsp are pulses, one access outstanding (checked).
module ita_queue_tbl #(
    parameter  ita_pkg::ita_cfg_t CFG        = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ         = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW        = $clog2(NQ),
    localparam int unsigned       ND         = ita_pkg::ita_num_descs(CFG),
    localparam int unsigned       DPW        = $clog2(ND),
    localparam int unsigned       PKT_CNT_W  = $clog2(ND + 1),
    localparam int unsigned       BYTE_CNT_W = $clog2(CFG.buffer_bytes + 1),
    localparam int unsigned       DESC_W     = $bits(ita_pkg::ita_deq_desc_t) - ita_pkg::QID_W
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    // access from the control unit
    input  ita_pkg::ita_tbl_req_t                  i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                  o_tbl_rsp,
    // slot selection
    input  logic                                   i_deq_valid,  // dequeue request this cycle
    input  logic                                   i_enq_valid,  // enqueue in the lists' L stage
    output logic                                   o_join_hold,  // keep the next enqueue slot free
    output logic                                   o_go,         // read in the lists' L stage now
    output logic                                   o_go_desc,    // 1: descriptor, 0: queue
    output logic                  [       DPW-1:0] o_go_index,   // descriptor or queue index
    output logic                  [       NQW-1:0] o_queue_qid,  // queue of the read (byte count)
    // results, W stage of the lists (two cycles after o_go)
    input  logic                  [       DPW-1:0] i_head,
    input  logic                  [       DPW-1:0] i_tail,
    input  logic                  [ PKT_CNT_W-1:0] i_pkts,
    input  logic                  [       DPW-1:0] i_next,       // link of the descriptor read
    input  logic                  [    DESC_W-1:0] i_desc_data,  // descriptor read
    input  logic                  [BYTE_CNT_W-1:0] i_bytes       // byte count of o_queue_qid
);

  import ita_pkg::*;

  // TBL_DESC index bit that selects a descriptor's edit instructions instead of its fields.
  localparam int unsigned TBL_DESC_EDIT_BIT = 16;
  // Slot (L), C and W stages of the lists; the response register loads in W.
  localparam int unsigned TBL_STAGES = 2;

  if (DPW >= TBL_DESC_EDIT_BIT) begin : g_check_desc_index
    $error("%m: descriptor index of %0d bits overlaps the edit-record select", DPW);
  end
  if (BYTE_CNT_W > 32 || PKT_CNT_W > 32) begin : g_check_count_width
    $error("%m: queue counts do not fit their 32-bit table fields");
  end

  logic                              tbl_mine;
  logic                              pend_r;
  logic                              desc_r;  // TBL_DESC (else TBL_QUEUE)
  logic                              edit_r;  // TBL_DESC edit record
  logic            [TBL_INDEX_W-1:0] index_r;
  logic                              err_r;  // answer an error in the next cycle
  ita_tbl_status_e                   err_status_r;
  ita_tbl_status_e                   check;
  logic            [ TBL_STAGES-1:0] stage_r;  // slot taken one and two cycles ago
  ita_tbl_rsp_t                      rsp_r;
  logic            [  TBL_TAG_W-1:0] tag_r;
  logic            [ TBL_DATA_W-1:0] rdata;
  ita_deq_desc_t                     desc_fields;

  assign tbl_mine = i_tbl_req.valid
                  && ((i_tbl_req.table_id == TBL_QUEUE) || (i_tbl_req.table_id == TBL_DESC));

  // ------------------------------------------------------------------------------------------
  // Request check and slot
  // ------------------------------------------------------------------------------------------

  always_comb begin
    check = TBL_OK;
    if (i_tbl_req.op != TBL_OP_READ) begin
      check = TBL_ERR_OP;
    end else if (i_tbl_req.table_id == TBL_QUEUE) begin
      if (32'(i_tbl_req.index) >= NQ) begin
        check = TBL_ERR_RANGE;
      end
    end else if ((32'(i_tbl_req.index) & ~(32'(1) << TBL_DESC_EDIT_BIT)) >= ND) begin
      check = TBL_ERR_RANGE;
    end
  end

  // A descriptor read needs only a cycle without a dequeue request; a queue read also needs
  // an empty enqueue slot, which the join leaves free while the read waits.
  assign o_join_hold = pend_r && !desc_r;
  assign o_go        = pend_r && !i_deq_valid && (desc_r || !i_enq_valid);
  assign o_go_desc   = desc_r;
  assign o_go_index  = index_r[DPW-1:0];
  assign o_queue_qid = index_r[NQW-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r  <= 1'b0;
      err_r   <= 1'b0;
      stage_r <= '0;
    end else begin
      if (tbl_mine) begin
        pend_r <= (check == TBL_OK);
      end else if (o_go) begin
        pend_r <= 1'b0;
      end
      err_r   <= tbl_mine && (check != TBL_OK);
      stage_r <= {stage_r[TBL_STAGES-2:0], o_go};
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_mine) begin
      desc_r       <= (i_tbl_req.table_id == TBL_DESC);
      edit_r       <= i_tbl_req.index[TBL_DESC_EDIT_BIT];
      index_r      <= i_tbl_req.index;
      tag_r        <= i_tbl_req.tag;
      err_status_r <= check;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data and response
  // ------------------------------------------------------------------------------------------

  // Read data layouts (32-bit words, RDATA0 in bits 31:0):
  // TBL_QUEUE: head, tail, bytes, packets. TBL_DESC: {frame_len, cell_count, head_cell},
  // {trace, mirror, action, src_port, timestamp}, trap_reason, next descriptor; with the edit
  // bit in the index: the ita_edit_t in bits 75:0.
  assign desc_fields = ita_deq_desc_t'({QID_W'(0), i_desc_data});

  always_comb begin
    rdata = '0;
    if (!desc_r) begin
      rdata[31:0]   = 32'(i_head);
      rdata[63:32]  = 32'(i_tail);
      rdata[95:64]  = 32'(i_bytes);
      rdata[127:96] = 32'(i_pkts);
    end else if (edit_r) begin
      rdata[$bits(ita_edit_t)-1:0] = desc_fields.edit;
    end else begin
      rdata[CELL_PTR_W-1:0]  = desc_fields.head_cell;
      rdata[16+:CELL_CNT_W]  = desc_fields.cell_count;
      rdata[21+:LEN_W]       = desc_fields.frame_len;
      rdata[32+:TIMESTAMP_W] = desc_fields.timestamp;
      rdata[56+:PORT_W]      = desc_fields.src_port;
      rdata[61:60]           = desc_fields.action;
      rdata[62]              = desc_fields.mirror;
      rdata[63]              = desc_fields.trace;
      rdata[64+:4]           = desc_fields.trap_reason;
      rdata[96+:DPW]         = i_next;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_r.valid <= 1'b0;
    end else begin
      rsp_r.valid <= err_r || stage_r[TBL_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (err_r || stage_r[TBL_STAGES-1]) begin
      rsp_r.status <= err_r ? err_status_r : TBL_OK;
      rsp_r.index  <= index_r;
      rsp_r.tag    <= tag_r;
      rsp_r.rdata  <= err_r ? '0 : rdata;
    end
  end

  assign o_tbl_rsp = rsp_r;

  logic unused_inputs;
  assign unused_inputs = ^{i_tbl_req.wdata, desc_fields.qid};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One access outstanding: a new one arrives only after the last was answered.
  property p_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) tbl_mine |-> !pend_r && (stage_r == '0) && !err_r;
  endproperty
  a_one_outstanding :
  assert property (p_one_outstanding)
  else $error("%m: table access while another is outstanding");

  // The slot never coincides with a dequeue request, nor a queue read with an enqueue.
  property p_slot_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_go |-> !i_deq_valid && (desc_r || !i_enq_valid);
  endproperty
  a_slot_idle :
  assert property (p_slot_idle)
  else $error("%m: table read outside an idle slot");
`endif

endmodule
