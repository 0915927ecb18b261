// ita_ctrl_tbl_engine: indirect table-access engine of the control unit, core clock.
// i_start (from the register file, only while o_busy is low) starts one access. A local access
// (the per-port configuration table, or an undefined table or operation, which the register
// file resolves itself) completes with the status and data given with i_start. Any other
// access sends one ita_tbl_req_t pulse to every unit and waits for the owner's response pulse
// with its tag or TBL_TIMEOUT_CYCLES from its start, whichever comes first. On completion the
// status, read data and result index are latched (TBL_STATUS, TBL_RDATA*, TBL_RESULT_INDEX)
// and the held write response of the TBL_CMD write is offered to the response FIFO.
// At most one request is outstanding on the bus: a request that timed out stays outstanding
// (its tag is the last one sent) until its late response arrives, which is discarded, or a
// core reset. An access started meanwhile holds its request until then; if its own timeout
// comes first it ends with TBL_ERR_TIMEOUT without a request.
// Latency: request pulse one cycle after i_start (held: two cycles after the late response);
// write response one cycle after completion.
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
  logic                              req_load;  // the request's fields are loaded
  logic                              timeout_r;
  logic                              stale_r;  // a timed-out request is outstanding
  logic                              stale_nxt;
  logic                              stale_rsp;  // its late response arrives
  logic                              held_r;  // the access waits to send its request
  logic                              held_nxt;
  logic                              issue_held;  // the held request is sent
  logic                              sent_expired;  // a sent request times out

  // ------------------------------------------------------------------------------------------
  // Access state machine
  // ------------------------------------------------------------------------------------------

  assign expired = (timer_r == TIMER_W'(TBL_TIMEOUT_CYCLES - 1));
  // While a timed-out request is outstanding no other is sent, so its tag is req_r.tag. A
  // response with another tag answers nothing outstanding.
  assign stale_rsp = stale_r && i_tbl_rsp.valid && (i_tbl_rsp.tag == req_r.tag);
  assign rsp_take     = (state_r == ENG_WAIT) && !held_r && i_tbl_rsp.valid &&
                        (i_tbl_rsp.tag == req_r.tag);
  assign sent_expired = (state_r == ENG_WAIT) && !held_r && expired && !rsp_take;
  // From registers only: the cycle after the late response was discarded (stale_r fell).
  assign issue_held = (state_r == ENG_WAIT) && held_r && !stale_r && !expired;
  assign finish = (i_start && i_start_local) || rsp_take || ((state_r == ENG_WAIT) && expired);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // Waits for a start.
      ENG_IDLE: begin
        if (i_start) state_nxt = i_start_local ? ENG_RESP : ENG_WAIT;
      end
      // Waits for the owner's response or the timeout (a held access for the timeout only).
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

  // ------------------------------------------------------------------------------------------
  // Outstanding request after a timeout
  // ------------------------------------------------------------------------------------------

  // Set when a sent request times out, cleared by its late response. The two cannot meet in
  // one cycle: no request is sent while one is stale.
  always_comb begin
    stale_nxt = stale_r;
    if (stale_rsp) stale_nxt = 1'b0;
    if (sent_expired) stale_nxt = 1'b1;
  end

  // A bus access started while a request is stale holds its request until the late response.
  always_comb begin
    held_nxt = held_r;
    if (i_start) held_nxt = !i_start_local && stale_r;
    else if (issue_held || ((state_r == ENG_WAIT) && expired)) held_nxt = 1'b0;
  end

  // A core reset clears the owners' pending accesses together with the stale request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      timer_r <= '0;
      stale_r <= 1'b0;
      held_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      timer_r <= timer_nxt;
      stale_r <= stale_nxt;
      held_r  <= held_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request pulse
  // ------------------------------------------------------------------------------------------

  // A start with no stale request sends at once (the normal access loses no cycle); a held
  // request is sent from req_r, loaded at its start.
  always_comb begin
    req_nxt       = i_start_req;
    req_nxt.valid = (i_start && !i_start_local && (state_r == ENG_IDLE) && !stale_r) || issue_held;
    req_nxt.tag   = req_r.tag + TBL_TAG_W'(1);
  end
  assign req_load = i_start && !i_start_local;

  // The valid bit and the tag are control state; the rest of the record is loaded at the start.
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
    if (req_load) begin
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
      timeout_r <= (state_r == ENG_WAIT) && expired && !rsp_take;  // also a held access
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

  // One request outstanding: none is sent while a timed-out one waits for its late response.
  property p_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) req_nxt.valid |-> !stale_r;
  endproperty
  a_one_outstanding :
  assert property (p_one_outstanding)
  else $error("%m: table request sent while a timed-out request is outstanding");

  property p_held_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) held_r |-> (state_r == ENG_WAIT);
  endproperty
  a_held_waiting :
  assert property (p_held_waiting)
  else $error("%m: held request outside an access");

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
