// ita_ctrl_tbl_engine: indirect table-access engine of the control unit, core clock.
// i_start (from the register file, only while o_busy is low) starts one access. A local access
// (the per-port configuration table, or an undefined table or operation, which the register
// file resolves itself) completes with the status and data given with i_start. Any other
// access sends one ita_tbl_req_t pulse to every unit and waits for the owner's response pulse
// or TBL_TIMEOUT_CYCLES, whichever comes first. On completion the status, read data and result
// index are latched (TBL_STATUS, TBL_RDATA*, TBL_RESULT_INDEX) and the held write response of
// the TBL_CMD write that started the access is offered to the response FIFO.
// A response that arrives while no access waits (after a timeout) is ignored, and so is one
// whose tag is not the tag of the access in flight (a late answer to an access that timed
// out, arriving after the next access's request).
// Latency: request pulse one cycle after i_start; write response one cycle after completion.
// Handshakes: i_start pulse; o_tbl_req/i_tbl_rsp pulses; o_rsp_valid/i_rsp_ready valid/ready.
module ita_ctrl_tbl_engine
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
(
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset, synchronous, active low
    // start, from the register file
    input logic i_start,  // pulse; only while o_busy is low
    input ita_reg_tag_t i_start_tag,  // tag of the TBL_CMD write
    input ita_tbl_req_t i_start_req,  // table, op, index, wdata (valid unused)
    input logic i_start_local,  // complete at once with the values below
    input ita_tbl_status_e i_local_status,
    input logic [TBL_DATA_W-1:0] i_local_rdata,
    // table-access bus
    output ita_tbl_req_t o_tbl_req,  // one-cycle request pulse
    input ita_tbl_rsp_t i_tbl_rsp,  // OR of every unit's response
    // results (TBL_STATUS, TBL_RDATA*, TBL_RESULT_INDEX)
    output logic o_busy,
    output logic o_done,  // an access completed since the last start
    output ita_tbl_status_e o_status,
    output logic [TBL_DATA_W-1:0] o_rdata,
    output logic [TBL_INDEX_W-1:0] o_result_index,
    output logic o_timeout,  // pulse: an access timed out
    // held write response of the TBL_CMD write
    output logic o_rsp_valid,
    input logic i_rsp_ready,
    output ita_reg_tag_t o_rsp_tag,
    output logic o_rsp_slverr
);

  localparam int unsigned TIMER_W = $clog2(TBL_TIMEOUT_CYCLES);

  typedef enum logic [1:0] {
    ENG_IDLE = 2'd0,
    ENG_WAIT = 2'd1,
    ENG_RESP = 2'd2
  } ita_eng_state_e;

  ita_eng_state_e                    state_r;
  ita_eng_state_e                    state_nxt;
  logic            [    TIMER_W-1:0] timer_r;
  logic            [    TIMER_W-1:0] timer_nxt;
  logic                              expired;
  logic                              rsp_take;  // owner's response completes the access
  logic                              finish;  // the access completes this cycle
  ita_tbl_status_e                   status_nxt;
  logic            [ TBL_DATA_W-1:0] rdata_nxt;
  logic            [TBL_INDEX_W-1:0] index_nxt;
  ita_tbl_status_e                   status_r;
  logic            [ TBL_DATA_W-1:0] rdata_r;
  logic            [TBL_INDEX_W-1:0] index_r;
  logic                              done_r;
  logic                              done_nxt;
  ita_reg_tag_t                      tag_r;
  ita_tbl_req_t                      req_r;
  ita_tbl_req_t                      req_nxt;
  logic                              timeout_r;

  // ------------------------------------------------------------------------------------------
  // Access state machine
  // ------------------------------------------------------------------------------------------

  assign expired  = (timer_r == TIMER_W'(TBL_TIMEOUT_CYCLES - 1));
  // A response with another access's tag is a late answer to an access that timed out.
  assign rsp_take = (state_r == ENG_WAIT) && i_tbl_rsp.valid && (i_tbl_rsp.tag == req_r.tag);
  assign finish   = (i_start && i_start_local) || rsp_take || ((state_r == ENG_WAIT) && expired);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // Waits for a start.
      ENG_IDLE: begin
        if (i_start) state_nxt = i_start_local ? ENG_RESP : ENG_WAIT;
      end
      // Waits for the owner's response or the timeout.
      ENG_WAIT: begin
        if (rsp_take || expired) state_nxt = ENG_RESP;
      end
      // Waits for the response FIFO to take the held write response.
      ENG_RESP: begin
        if (i_rsp_ready) state_nxt = ENG_IDLE;
      end
      default: state_nxt = ENG_IDLE;
    endcase
  end

  always_comb begin
    timer_nxt = timer_r;
    if (i_start) begin
      timer_nxt = '0;
    end else if (state_r == ENG_WAIT) begin
      timer_nxt = timer_r + TIMER_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      timer_r <= '0;
    end else begin
      state_r <= state_nxt;
      timer_r <= timer_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request pulse
  // ------------------------------------------------------------------------------------------

  always_comb begin
    req_nxt       = i_start_req;
    req_nxt.valid = i_start && !i_start_local && (state_r == ENG_IDLE);
    req_nxt.tag   = req_r.tag + TBL_TAG_W'(1);
  end

  // The valid bit is control state; the rest of the record is loaded with it.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
      req_r.tag   <= '0;
    end else begin
      req_r.valid <= req_nxt.valid;
      if (req_nxt.valid) req_r.tag <= req_nxt.tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_nxt.valid) begin
      req_r.table_id <= req_nxt.table_id;
      req_r.op       <= req_nxt.op;
      req_r.index    <= req_nxt.index;
      req_r.wdata    <= req_nxt.wdata;
    end
  end

  assign o_tbl_req = req_r;

  // ------------------------------------------------------------------------------------------
  // Results
  // ------------------------------------------------------------------------------------------

  always_comb begin
    status_nxt = status_r;
    rdata_nxt  = rdata_r;
    index_nxt  = index_r;
    if (i_start && i_start_local) begin
      status_nxt = i_local_status;
      rdata_nxt  = i_local_rdata;
      index_nxt  = i_start_req.index;
    end else if (rsp_take) begin
      status_nxt = i_tbl_rsp.status;
      rdata_nxt  = i_tbl_rsp.rdata;
      index_nxt  = i_tbl_rsp.index;
    end else if ((state_r == ENG_WAIT) && expired) begin
      status_nxt = TBL_ERR_TIMEOUT;
      rdata_nxt  = '0;
      index_nxt  = '0;
    end
  end

  always_comb begin
    done_nxt = done_r;
    if (i_start) done_nxt = 1'b0;
    if (finish) done_nxt = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r  <= TBL_OK;
      rdata_r   <= '0;
      index_r   <= '0;
      done_r    <= 1'b0;
      tag_r     <= '0;
      timeout_r <= 1'b0;
    end else begin
      status_r  <= status_nxt;
      rdata_r   <= rdata_nxt;
      index_r   <= index_nxt;
      done_r    <= done_nxt;
      timeout_r <= (state_r == ENG_WAIT) && expired && !rsp_take;
      if (i_start) tag_r <= i_start_tag;
    end
  end

  assign o_busy         = (state_r != ENG_IDLE);
  assign o_done         = done_r;
  assign o_status       = status_r;
  assign o_rdata        = rdata_r;
  assign o_result_index = index_r;
  assign o_timeout      = timeout_r;

  // OKAY when the unit did what it could (found, placed or reported a miss or a full table);
  // SLVERR on a timeout, a range error, an operation error or an undefined code.
  assign o_rsp_valid    = (state_r == ENG_RESP);
  assign o_rsp_tag      = tag_r;
  assign o_rsp_slverr   = !(status_r inside {TBL_OK, TBL_ERR_MISS, TBL_ERR_FULL});

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (TBL_TIMEOUT_CYCLES < 2 || !ita_is_pow2(TBL_TIMEOUT_CYCLES)) begin : g_check
    $error("%m: TBL_TIMEOUT_CYCLES (%0d) must be a power of two", TBL_TIMEOUT_CYCLES);
  end

`ifndef SYNTHESIS
  property p_start_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> (state_r == ENG_IDLE);
  endproperty
  a_start_when_idle :
  assert property (p_start_when_idle)
  else $error("%m: table access started while busy");

  // One request pulse per access: a pulse is followed by a wait without further pulses.
  property p_req_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_req.valid |=> !o_tbl_req.valid;
  endproperty
  a_req_pulse :
  assert property (p_req_pulse)
  else $error("%m: request valid longer than one cycle");

  property p_req_only_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_req.valid |-> (state_r == ENG_WAIT);
  endproperty
  a_req_only_waiting :
  assert property (p_req_only_waiting)
  else $error("%m: request pulse outside an access");

  property p_rsp_hold;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid && !i_rsp_ready |=> o_rsp_valid && $stable(
        {o_rsp_tag, o_rsp_slverr}
    );
  endproperty
  a_rsp_hold :
  assert property (p_rsp_hold)
  else $error("%m: held write response withdrawn or changed");
`endif

endmodule
