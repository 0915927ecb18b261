// ita_obs_tbl_port: table-access port and read sequencer of one table of the observability
// unit, core clock. Takes a request for TABLE from the table-access bus (one access is
// outstanding at a time on the bus, so a request never finds the port busy: asserted) and
// holds its operation, index and tag (o_op, o_index). In the decode cycle (o_decode) it takes
// the table's status for them (i_status, combinational from o_op and o_index); a request that
// is not TBL_OK is answered at once. Otherwise the port asks for one read or write (o_rd_req,
// held until i_rd_grant; the table takes the write data from the bus itself), waits for the
// table's data (i_rd_valid, in the grant cycle or later) and registers it. The response (tag
// and index echoed, read data zero unless TBL_OK) is driven for one cycle from registers, all
// fields zero outside the pulse, since the top level ORs every unit's response. TBL_OP_ABORT:
// an access not yet granted is dropped (a read-and-clear table clears nothing, a write writes
// nothing) and the abort answered, TBL_OK with zero data; an abort while idle is answered the
// same way; in any other state the access's own answer answers it.
// Latency: decode one cycle after the request; the response two cycles after a refusal's
// decode, one cycle after i_rd_valid. Handshakes: request, response and i_rd_valid pulses;
// o_rd_req/i_rd_grant a level held until granted.
module ita_obs_tbl_port #(
    parameter ita_pkg::ita_table_e TABLE = ita_pkg::TBL_CAPTURE
) (
    input  logic                                                i_clk,       // core clock
    input  logic                                                i_rst_n,     // core reset
    // table-access bus
    input  ita_pkg::ita_tbl_req_t                               i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                               o_tbl_rsp,
    // the table's decode of the held request
    output logic                                                o_decode,    // decode cycle
    output ita_pkg::ita_tbl_op_e                                o_op,
    output logic                     [ita_pkg::TBL_INDEX_W-1:0] o_index,
    input  ita_pkg::ita_tbl_status_e                            i_status,    // for o_op, o_index
    // the table's read
    output logic                                                o_rd_req,    // until granted
    input  logic                                                i_rd_grant,  // read taken
    input  logic                                                i_rd_valid,  // read data
    input  logic                     [ ita_pkg::TBL_DATA_W-1:0] i_rd_data
);

  import ita_pkg::*;

  typedef enum logic [2:0] {
    TP_IDLE   = 3'd0,
    TP_DECODE = 3'd1,
    TP_READ   = 3'd2,  // read requested, not yet granted
    TP_WAIT   = 3'd3,  // read granted, data not yet valid
    TP_RESP   = 3'd4
  } ita_tbl_port_state_e;

  ita_tbl_port_state_e                   st_r;
  ita_tbl_port_state_e                   st_nxt;
  logic                                  take;
  logic                                  abort;  // TBL_OP_ABORT of the access that timed out
  logic                                  data_take;
  ita_tbl_op_e                           op_r;
  logic                [TBL_INDEX_W-1:0] index_r;
  logic                [  TBL_TAG_W-1:0] tag_r;
  ita_tbl_status_e                       status_r;
  logic                [ TBL_DATA_W-1:0] data_r;

  assign abort = i_tbl_req.valid && (i_tbl_req.table_id == TABLE) && (i_tbl_req.op == TBL_OP_ABORT);
  assign take = i_tbl_req.valid && (i_tbl_req.table_id == TABLE) && (st_r == TP_IDLE);
  assign data_take = i_rd_valid && (((st_r == TP_READ) && i_rd_grant) || (st_r == TP_WAIT));

  // ------------------------------------------------------------------------------------------
  // Sequencer
  // ------------------------------------------------------------------------------------------

  always_comb begin
    st_nxt = st_r;
    unique case (st_r)
      TP_IDLE:   if (take) st_nxt = abort ? TP_RESP : TP_DECODE;
      TP_DECODE: st_nxt = (i_status == TBL_OK) ? TP_READ : TP_RESP;
      TP_READ: begin
        if (i_rd_grant) st_nxt = i_rd_valid ? TP_RESP : TP_WAIT;
        else if (abort) st_nxt = TP_RESP;
      end
      TP_WAIT:   if (i_rd_valid) st_nxt = TP_RESP;
      TP_RESP:   st_nxt = TP_IDLE;
      default:   st_nxt = TP_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r <= TP_IDLE;
    end else begin
      st_r <= st_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request, status and data registers
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (take) begin
      op_r    <= i_tbl_req.op;
      index_r <= i_tbl_req.index;
      tag_r   <= i_tbl_req.tag;
    end
    // An abort answered from idle (a dropped read has the decode's TBL_OK and zero data).
    if (take && abort) begin
      status_r <= TBL_OK;
      data_r   <= '0;
    end else if (st_r == TP_DECODE) begin
      status_r <= i_status;
      data_r   <= '0;
    end else if (data_take) begin
      data_r <= i_rd_data;
    end
  end

  always_comb begin
    o_tbl_rsp = '0;
    if (st_r == TP_RESP) begin
      o_tbl_rsp.valid  = 1'b1;
      o_tbl_rsp.tag    = tag_r;
      o_tbl_rsp.status = status_r;
      o_tbl_rsp.index  = index_r;
      o_tbl_rsp.rdata  = data_r;
    end
  end

  assign o_decode = (st_r == TP_DECODE);
  assign o_op     = op_r;
  assign o_index  = index_r;
  assign o_rd_req = (st_r == TP_READ);

  logic unused_req;
  assign unused_req = ^{i_tbl_req.wdata};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_req_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tbl_req.valid && (i_tbl_req.table_id == TABLE) && !abort |-> (st_r == TP_IDLE);
  endproperty
  a_req_when_idle :
  assert property (p_req_when_idle)
  else $error("%m: request for table %0d while one is outstanding", TABLE);

  property p_grant_when_requested;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_grant |-> o_rd_req;
  endproperty
  a_grant_when_requested :
  assert property (p_grant_when_requested)
  else $error("%m: read granted without a read request");

  property p_req_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rd_req && !i_rd_grant |=> o_rd_req;
  endproperty
  a_req_held :
  assert property (p_req_held)
  else $error("%m: read request withdrawn before its grant");

  property p_rsp_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |=> !o_tbl_rsp.valid;
  endproperty
  a_rsp_pulse :
  assert property (p_rsp_pulse)
  else $error("%m: table response longer than one cycle");

  property p_ok_status_read;
    @(posedge i_clk) disable iff (!i_rst_n)
      (st_r == TP_DECODE) && (i_status != TBL_OK) |=> (st_r == TP_RESP);
  endproperty
  a_ok_status_read :
  assert property (p_ok_status_read)
  else $error("%m: a refused request was read");
`endif

endmodule
