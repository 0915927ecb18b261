// ita_queue_tbl: table access of the queue manager (TBL_QUEUE, TBL_DESC; read only).
// Checks a new access (op READ, index in range; anything else is answered with its error).
// TBL_QUEUE reads the queue's registered state and counts in the cycle after the request.
// TBL_DESC waits for a slot (o_go: a cycle without a dequeue request or an info write) and
// reads the info RAM (head cell index) or the copy RAM (index 0x10000 + copy descriptor) with
// the entry's link word through the dequeue path of the lists; data three cycles after it.
// Latency: an error or a queue read is answered two cycles after the request; a descriptor
// read four cycles after its slot. Handshakes: i_tbl_req and o_tbl_rsp are pulses, one access
// outstanding (checked); the response copies the request's tag.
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
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // access from the control unit
    input  ita_pkg::ita_tbl_req_t                 i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                 o_tbl_rsp,
    // descriptor read slot
    input  logic                                  i_slot_busy,  // dequeue request or info write
    output logic                                  o_go,         // RAM read in the lists now
    output logic                                  o_go_copy,    // 1: copy descriptor
    output ita_pkg::ita_cell_ptr_t                o_go_index,
    // queue state of o_qid (combinational from registers)
    output logic                    [    NQW-1:0] o_qid,
    input  ita_pkg::ita_entry_t                   i_head,
    input  ita_pkg::ita_entry_t                   i_nxt,
    input  logic                                  i_nxt_ok,
    input  ita_pkg::ita_entry_t                   i_tail,
    input  logic                    [ PKTS_W-1:0] i_pkts,
    input  logic                    [BYTES_W-1:0] i_bytes,
    input  logic                    [  OCC_W-1:0] i_cells,
    // descriptor read results, three cycles after o_go
    input  ita_pkg::ita_pkt_info_t                i_info,
    input  ita_pkg::ita_copy_info_t               i_copy,
    input  ita_pkg::ita_qlink_t                   i_link
);

  import ita_pkg::*;

  localparam int unsigned NC = ita_num_cells(CFG);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  // TBL_DESC index bit that selects a copy descriptor instead of a packet's information.
  localparam int unsigned TBL_DESC_COPY_BIT = 16;
  // Slot (L), D1 and D2 stages of the lists; the response register loads in D3.
  localparam int unsigned TBL_STAGES = 3;

  if (CELL_PTR_W >= TBL_DESC_COPY_BIT) begin : g_check_desc_index
    $error("%m: head cell index overlaps the copy-descriptor select");
  end
  if (BYTES_W > 32 || PKTS_W > 16 || OCC_W > 16 + 4) begin : g_check_count_width
    $error("%m: queue counts do not fit their table fields");
  end

  logic                              tbl_mine;
  logic                              pend_r;  // a descriptor read waits for its slot
  logic                              queue_r;  // a queue read is answered next cycle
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
    end else if (i_tbl_req.index[TBL_DESC_COPY_BIT]) begin
      if ((32'(i_tbl_req.index) & ~(32'(1) << TBL_DESC_COPY_BIT)) >= NCD) begin
        check = TBL_ERR_RANGE;
      end
    end else if (32'(i_tbl_req.index) >= NC) begin
      check = TBL_ERR_RANGE;
    end
  end

  assign o_go       = pend_r && !i_slot_busy;
  assign o_go_copy  = copy_r;
  assign o_go_index = CELL_PTR_W'(index_r);
  assign o_qid      = NQW'(index_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r  <= 1'b0;
      queue_r <= 1'b0;
      err_r   <= 1'b0;
      stage_r <= '0;
    end else begin
      if (tbl_mine) begin
        pend_r <= (check == TBL_OK) && (i_tbl_req.table_id == TBL_DESC);
      end else if (o_go) begin
        pend_r <= 1'b0;
      end
      queue_r <= tbl_mine && (check == TBL_OK) && (i_tbl_req.table_id == TBL_QUEUE);
      err_r   <= tbl_mine && (check != TBL_OK);
      stage_r <= {stage_r[TBL_STAGES-2:0], o_go};
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_mine) begin
      copy_r       <= i_tbl_req.index[TBL_DESC_COPY_BIT];
      index_r      <= i_tbl_req.index;
      tag_r        <= i_tbl_req.tag;
      err_status_r <= check;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Read data and response
  // ------------------------------------------------------------------------------------------

  // Layouts (RDATA0 in bits 31:0): see the queue manager chapter, "Table access".
  always_comb begin
    rdata = '0;
    if (queue_r) begin
      rdata[15:0]    = 16'(i_head);
      rdata[31:16]   = 16'(i_tail);
      rdata[63:32]   = 32'(i_bytes);
      rdata[79:64]   = 16'(i_pkts);
      rdata[99:80]   = 20'(i_cells);
      rdata[115:100] = 16'(i_nxt);
      rdata[116]     = i_nxt_ok;
    end else if (copy_r) begin
      rdata[$bits(ita_copy_info_t)-1:0] = i_copy;
      rdata[64+:$bits(ita_qlink_t)]     = i_link;
    end else begin
      rdata[63:0]                   = i_info;
      rdata[64+:$bits(ita_qlink_t)] = i_link;
    end
  end

  assign answer = err_r || queue_r || stage_r[TBL_STAGES-1];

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

  logic unused_inputs;
  assign unused_inputs = ^{i_tbl_req.wdata};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // One access outstanding: a new one arrives only after the last was answered.
  property p_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n)
    tbl_mine |-> !pend_r && !queue_r && (stage_r == '0) && !err_r;
  endproperty
  a_one_outstanding :
  assert property (p_one_outstanding)
  else $error("%m: table access while another is outstanding");

  property p_slot_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_go |-> !i_slot_busy;
  endproperty
  a_slot_idle :
  assert property (p_slot_idle)
  else $error("%m: table read in a busy slot");
`endif

endmodule
