// ita_obs_tbl_port: table-access port of one table of the observability unit, core clock.
// Takes a request for TABLE from the table-access bus (one access is outstanding at a time on
// the bus, so a request never finds the port busy: asserted), holds its operation, index and
// tag, and presents o_start for one cycle. The table's logic answers once with i_done, its
// status and read data; the port registers the response (tag and index echoed, read data
// zero unless the status is TBL_OK) and drives it for one cycle, all fields zero outside the
// pulse, since the top level ORs every unit's response.
// Latency: o_start one cycle after the request; the response one cycle after i_done.
// Handshakes: request, start, done and response are pulses.
module ita_obs_tbl_port #(
    parameter ita_pkg::ita_table_e TABLE = ita_pkg::TBL_CAPTURE
) (
    input  logic                                                i_clk,      // core clock
    input  logic                                                i_rst_n,    // core reset
    // table-access bus
    input  ita_pkg::ita_tbl_req_t                               i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t                               o_tbl_rsp,
    // the table's side
    output logic                                                o_start,    // pulse: request taken
    output ita_pkg::ita_tbl_op_e                                o_op,       // of the request
    output logic                     [ita_pkg::TBL_INDEX_W-1:0] o_index,
    input  logic                                                i_done,     // pulse: answer
    input  ita_pkg::ita_tbl_status_e                            i_status,
    input  logic                     [ ita_pkg::TBL_DATA_W-1:0] i_rdata
);

  import ita_pkg::*;

  logic                           take;
  logic                           start_r;
  logic                           busy_r;
  ita_tbl_op_e                    op_r;
  logic         [TBL_INDEX_W-1:0] index_r;
  logic         [  TBL_TAG_W-1:0] tag_r;
  ita_tbl_rsp_t                   rsp_r;

  assign take = i_tbl_req.valid && (i_tbl_req.table_id == TABLE) && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_r     <= 1'b0;
      busy_r      <= 1'b0;
      rsp_r.valid <= 1'b0;
    end else begin
      start_r     <= take;
      rsp_r.valid <= i_done;
      if (take) begin
        busy_r <= 1'b1;
      end else if (i_done) begin
        busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      op_r    <= i_tbl_req.op;
      index_r <= i_tbl_req.index;
      tag_r   <= i_tbl_req.tag;
    end
    if (i_done) begin
      rsp_r.tag    <= tag_r;
      rsp_r.status <= i_status;
      rsp_r.index  <= index_r;
      rsp_r.rdata  <= (i_status == TBL_OK) ? i_rdata : '0;
    end
  end

  assign o_tbl_rsp = rsp_r.valid ? rsp_r : '0;
  assign o_start   = start_r;
  assign o_op      = op_r;
  assign o_index   = index_r;

  logic unused_req;
  assign unused_req = ^{i_tbl_req.wdata};

`ifndef SYNTHESIS
  property p_req_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
      i_tbl_req.valid && (i_tbl_req.table_id == TABLE) |-> !busy_r;
  endproperty
  a_req_when_idle :
  assert property (p_req_when_idle)
  else $error("%m: request for table %0d while one is outstanding", TABLE);

  property p_done_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_done |-> busy_r && !start_r;
  endproperty
  a_done_when_busy :
  assert property (p_done_when_busy)
  else $error("%m: answer without a request");

  property p_rsp_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_rsp.valid |=> !o_tbl_rsp.valid;
  endproperty
  a_rsp_pulse :
  assert property (p_rsp_pulse)
  else $error("%m: table response longer than one cycle");
`endif

endmodule
