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
// A fast access (i_start_fast: a row read of the fast path or the snapshot window) ends with
// the o_fast_done pulse and o_fin_status/o_fin_rdata instead: TBL_STATUS, TBL_RDATA* and
// TBL_RESULT_INDEX keep the last TBL_CMD access's values, and no write response is offered.
// i_flush (the control side in reset) drops the held write response of the access in
// progress: the access it answers no longer exists.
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
    input logic i_start_fast,  // a fast-path row read: ends with o_fast_done
    input logic i_flush,  // control side in reset: drop the held write response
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
    // end of a fast access
    output logic o_fast_done,  // pulse
    output ita_tbl_status_e o_fin_status,  // with o_fast_done
    output logic [TBL_DATA_W-1:0] o_fin_rdata,  // with o_fast_done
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
  logic                              bus_end;  // a bus access ends: answer or timeout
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
  logic                              fast_r;  // the access is a fast-path row read
  logic                              drop_r;  // its write response is dropped
  logic                              drop_nxt;
  ita_tbl_status_e                   fin_status;  // status of the bus access ending now
  logic            [ TBL_DATA_W-1:0] fin_rdata;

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
  assign bus_end = rsp_take || ((state_r == ENG_WAIT) && expired);

  always_comb begin
    state_nxt = state_r;
    unique case (state_r)
      // Waits for a start.
      ENG_IDLE: begin
        if (i_start) state_nxt = i_start_local ? ENG_RESP : ENG_WAIT;
      end
      // Waits for the owner's response or the timeout (a held access for the timeout only).
      // A fast access or one whose response is dropped ends here.
      ENG_WAIT: begin
        if (rsp_take || expired) state_nxt = (fast_r || drop_nxt) ? ENG_IDLE : ENG_RESP;
      end
      // Waits for the response FIFO to take the held write response.
      ENG_RESP: begin
        if (i_rsp_ready || i_flush) state_nxt = ENG_IDLE;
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

  // A control-side reset during the access: its answer has nowhere to go.
  always_comb begin
    drop_nxt = drop_r;
    if (i_start) drop_nxt = 1'b0;
    if (i_flush) drop_nxt = 1'b1;
  end

  // A core reset clears the owners' pending accesses together with the stale request.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      timer_r <= '0;
      stale_r <= 1'b0;
      held_r  <= 1'b0;
      fast_r  <= 1'b0;
      drop_r  <= 1'b0;
    end else begin
      state_r <= state_nxt;
      timer_r <= timer_nxt;
      stale_r <= stale_nxt;
      held_r  <= held_nxt;
      drop_r  <= drop_nxt;
      if (i_start) fast_r <= i_start_fast;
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

  assign o_tbl_req  = req_r;

  // ------------------------------------------------------------------------------------------
  // Results
  // ------------------------------------------------------------------------------------------

  // The bus access's result: the owner's answer, or the timeout.
  assign fin_status = rsp_take ? i_tbl_rsp.status : TBL_ERR_TIMEOUT;
  assign fin_rdata  = rsp_take ? i_tbl_rsp.rdata : '0;

  // TBL_STATUS, TBL_RDATA* and TBL_RESULT_INDEX follow TBL_CMD accesses only.
  always_comb begin
    status_nxt = status_r;
    rdata_nxt  = rdata_r;
    index_nxt  = index_r;
    if (i_start && i_start_local) begin
      status_nxt = i_local_status;
      rdata_nxt  = i_local_rdata;
      index_nxt  = i_start_req.index;
    end else if (rsp_take && !fast_r) begin
      status_nxt = i_tbl_rsp.status;
      rdata_nxt  = i_tbl_rsp.rdata;
      index_nxt  = i_tbl_rsp.index;
    end else if ((state_r == ENG_WAIT) && expired && !fast_r) begin
      status_nxt = TBL_ERR_TIMEOUT;
      rdata_nxt  = '0;
      index_nxt  = '0;
    end
  end

  always_comb begin
    done_nxt = done_r;
    if (i_start && !i_start_fast) done_nxt = 1'b0;
    if ((i_start && i_start_local) || (bus_end && !fast_r)) done_nxt = 1'b1;
  end

  assign o_fast_done  = fast_r && bus_end;
  assign o_fin_status = fin_status;
  assign o_fin_rdata  = fin_rdata;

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

  // A fast access never offers a write response; a local access is never fast.
  property p_fast_no_rsp;
    @(posedge i_clk) disable iff (!i_rst_n) o_rsp_valid |-> !fast_r;
  endproperty
  a_fast_no_rsp :
  assert property (p_fast_no_rsp)
  else $error("%m: write response offered for a fast access");

  property p_fast_not_local;
    @(posedge i_clk) disable iff (!i_rst_n) i_start && i_start_fast |-> !i_start_local;
  endproperty
  a_fast_not_local :
  assert property (p_fast_not_local)
  else $error("%m: fast access started as a local one");

  // The request rule against a count of the bus's own: a request is outstanding from its pulse
  // until the response with its tag (h_out_r, kept apart from the design's stale flag). No
  // request while one is outstanding; the stale flag only while one is; outstanding exactly
  // when the flag is set or a sent request of the current access waits.
  logic h_out_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) h_out_r <= 1'b0;
    else if (o_tbl_req.valid) h_out_r <= 1'b1;
    else if (i_tbl_rsp.valid && (i_tbl_rsp.tag == req_r.tag)) h_out_r <= 1'b0;
  end

  property p_req_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) o_tbl_req.valid |-> !h_out_r;
  endproperty
  a_req_one_outstanding :
  assert property (p_req_one_outstanding)
  else $error("%m: table request sent while another is outstanding");

  property p_out_state;
    @(posedge i_clk) disable iff (!i_rst_n)
      h_out_r == (stale_r || ((state_r == ENG_WAIT) && !held_r && !o_tbl_req.valid));
  endproperty
  a_out_state :
  assert property (p_out_state)
  else $error("%m: outstanding request and engine state disagree");

  property p_rsp_hold;
    @(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_rsp_valid && !i_rsp_ready |=> i_flush || (o_rsp_valid && $stable(
        {o_rsp_tag, o_rsp_slverr}
    ));
  endproperty
  a_rsp_hold :
  assert property (p_rsp_hold)
  else $error("%m: held write response withdrawn or changed");
`endif

`ifdef FORMAL
  // One-expression forms for the SymbiYosys proof (dv/formal/ita_ctrl_tbl_engine.sby). The
  // environment's rules are assumptions there: reset in the first cycle; a start only while
  // idle, never local and fast at once; the owners answer a request once, with its tag, and
  // only while it is outstanding (a response with another tag may come at any time and must
  // be ignored); the response FIFO takes the held write response at any time. f_out_r is the
  // bus's own count of outstanding requests (0 or 1), apart from the design's stale flag.
  logic f_started_r;
  logic f_out_r;

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
    if (!i_rst_n) f_out_r <= 1'b0;
    else if (o_tbl_req.valid) f_out_r <= 1'b1;
    else if (i_tbl_rsp.valid && (i_tbl_rsp.tag == req_r.tag)) f_out_r <= 1'b0;
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_start || (state_r == ENG_IDLE));
      assume (!(i_start && i_start_local && i_start_fast));
      assume (!(i_tbl_rsp.valid && (i_tbl_rsp.tag == req_r.tag)) || (f_out_r && !o_tbl_req.valid));
      f_one_outstanding : assert (!(o_tbl_req.valid && f_out_r));
      f_stale_outstanding : assert (!stale_r || f_out_r);
      f_out_state :
      assert (f_out_r == (stale_r || ((state_r == ENG_WAIT) && !held_r && !o_tbl_req.valid)));
      f_held_waiting : assert (!held_r || (state_r == ENG_WAIT));
      f_req_waiting : assert (!o_tbl_req.valid || (state_r == ENG_WAIT));
    end
  end
`endif

endmodule
