// ita_lpm_update_req: request capture and decode of the route-table update sequencer
// (ita_lpm_update). A table access of this module's table is held in a register until the
// sequencer takes it; at the take its operation, tag, masked key, length, next hop and index
// are copied into the fields the walk uses for the rest of the access. The raw READ's level and
// address, and whether they name an existing entry, are decoded from the held request.
// TBL_OP_ABORT of this table (the control unit, the cycle after the access timed out): while
// the sequencer has no access in progress (idle, answering one, or in the clear sweep with
// the access still held, which is then dropped) the abort is answered here, o_abort_rsp the
// cycle after it; otherwise o_abort stays high until the sequencer's response, which answers
// it. Both answers carry o_abort_tag.
// Latency: o_pend rises the cycle after the request; the fields change the cycle after i_take.
// Handshakes: i_tbl_req is a pulse, one access outstanding; i_take only while o_pend.
module ita_lpm_update_req
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // table access
    input  ita_tbl_req_t                   i_tbl_req,
    output logic                           o_pend,        // a request waits for the take
    input  logic                           i_take,        // the sequencer starts it
    input  logic                           i_busy,        // an access is in progress
    input  logic                           i_done,        // the sequencer answers it
    // abort of the access
    output logic                           o_abort,       // pending for the access in progress
    output logic                           o_abort_rsp,   // pulse: answer an abort now
    output logic         [  TBL_TAG_W-1:0] o_abort_tag,
    // the held request, decoded
    output logic         [ TBL_DATA_W-1:0] o_wdata,       // its raw data word
    output logic         [LPM_LEVEL_W-1:0] o_read_level,  // a READ's level
    output logic         [ LPM_ADDR_W-1:0] o_read_addr,   // a READ's address
    output logic                           o_read_ok,     // the READ names an entry or a level
    output logic                           o_read_free,   // the READ asks a free-node count
    // the fields taken at i_take
    output ita_tbl_op_e                    o_op,
    output logic         [  TBL_TAG_W-1:0] o_tag,
    output logic         [  LPM_KEY_W-1:0] o_key,         // masked to o_len
    output logic         [  LPM_LEN_W-1:0] o_len,
    output logic         [   LPM_NH_W-1:0] o_nh,
    output logic         [TBL_INDEX_W-1:0] o_index
);

  localparam ita_table_e TABLE = V6 ? TBL_ROUTE_V6 : TBL_ROUTE_V4;
  localparam int unsigned K = lpm_levels(CFG, V6);
  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned SHORT = lpm_short_bits(CFG);

  typedef logic [LPM_KEY_W-1:0] key_t;
  typedef logic [LPM_LEN_W-1:0] len_t;

  logic         pend_r;
  ita_tbl_req_t req_r;
  logic         req_hit;  // a request of this table
  key_t         req_key;
  len_t         req_len;

  // The request's valid and table are decoded at its capture; the rest of wdata is reserved.
  logic         unused_req;
  assign unused_req = ^{req_r.valid, req_r.table_id};

  logic abort_hit;  // an abort of this table
  logic abort_here;  // answered without the sequencer
  logic abort_r;
  logic abort_rsp_r;

  assign req_hit = i_tbl_req.valid && (i_tbl_req.table_id == TABLE) &&
      (i_tbl_req.op != TBL_OP_ABORT);
  assign abort_hit = i_tbl_req.valid && (i_tbl_req.table_id == TABLE) &&
      (i_tbl_req.op == TBL_OP_ABORT);
  // A take at this edge starts the access, so the sequencer answers the abort.
  assign abort_here = abort_hit && !i_busy && !i_take;
  assign o_abort = abort_r;
  assign o_abort_rsp = abort_rsp_r;
  assign req_key = key_t'(req_r.wdata[TBL_ROUTE_KEY_LSB+:LPM_KEY_W]) & key_t'((65'd1 << W) - 1);
  assign req_len = req_r.wdata[TBL_ROUTE_LEN_LSB+:LPM_LEN_W];
  assign o_pend = pend_r;
  assign o_wdata = req_r.wdata;
  assign o_read_level = LPM_LEVEL_W'(req_r.index[TBL_ROUTE_LEVEL_LSB+:TBL_ROUTE_LEVEL_W]);
  assign o_read_addr = req_r.index[LPM_ADDR_W-1:0];

  // A raw READ names an existing level and address; a status READ an existing level.
  assign o_read_free = (32'(o_read_level) == LPM_LEVEL_FREE);

  always_comb begin
    o_read_ok = lpm_is_short(CFG, V6, o_read_level) && (32'(o_read_addr) < (1 << SHORT));
    if (o_read_free) o_read_ok = (32'(o_read_addr) < K);
    for (int unsigned k = 0; k < K; k++) begin
      if (32'(o_read_level) == k) begin
        o_read_ok = 32'(o_read_addr) < (1 << (lpm_node_log2(CFG, V6, k) + lpm_stride(CFG, V6, k)));
      end
    end
  end

  // Held while the sequencer is busy or the clear sweep runs.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else if (req_hit) begin
      pend_r <= 1'b1;
    end else if (i_take || abort_here) begin
      pend_r <= 1'b0;
    end
  end

  // An abort for the access in progress waits for the sequencer's response.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r     <= 1'b0;
      abort_rsp_r <= 1'b0;
    end else begin
      abort_rsp_r <= abort_here;
      if (abort_hit && !abort_here) begin
        abort_r <= 1'b1;
      end else if (i_done) begin
        abort_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (abort_hit) begin
      o_abort_tag <= i_tbl_req.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_hit) begin
      req_r <= i_tbl_req;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_take) begin
      o_op    <= req_r.op;
      o_tag   <= req_r.tag;
      o_key   <= lpm_key_mask(CFG, V6, req_key, req_len);
      o_len   <= req_len;
      o_nh    <= req_r.wdata[TBL_ROUTE_NH_LSB+:LPM_NH_W];
      o_index <= req_r.index;
    end
  end

`ifndef SYNTHESIS
  // The sequencer takes only a held request.
  property p_take_pending;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> pend_r;
  endproperty
  a_take_pending :
  assert property (p_take_pending)
  else $error("%m: request taken with none held");

  // A new access never comes while an abort waits for its answer (the control unit holds the
  // next access to this owner until the answer).
  property p_no_req_in_abort;
    @(posedge i_clk) disable iff (!i_rst_n) abort_r |-> !req_hit;
  endproperty
  a_no_req_in_abort :
  assert property (p_no_req_in_abort)
  else $error("%m: request while an abort waits for its answer");
`endif

endmodule
