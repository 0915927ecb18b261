// ita_ctrl_tbl_engine: indirect table-access engine of the control unit, core clock.
// i_start (from the register file, only while o_busy is low) starts one access. A local access
// (the per-port configuration table, or an undefined table or operation) completes with the
// status and data given with i_start. Any other access sends one ita_tbl_req_t pulse to every
// unit and waits for its owner's response pulse (i_tbl_rsp, one input per owner) with its tag
// or TBL_TIMEOUT_CYCLES from its start. On completion status, read data and result index are
// latched (TBL_STATUS, TBL_RDATA*, TBL_RESULT_INDEX) and the held write response of the
// TBL_CMD write is offered to the response FIFO.
// Requests are tracked per owner: at most one is outstanding at each. A timed-out request
// stays outstanding at its owner (stale flag and tag of that owner) until a response with its
// tag, which is discarded, or a core reset; for a table of TBL_ABORTABLE the engine also sends
// one TBL_OP_ABORT pulse the next cycle, which the owner answers as soon as it has dropped the
// access. An access to a stale owner holds its request until then, and ends with
// TBL_ERR_TIMEOUT without a request if its own timeout comes first. Other owners are not held.
// A fast access (i_start_fast) ends with o_fast_done and o_fin_status/o_fin_rdata instead and
// leaves the TBL_CMD results and the write response alone. i_flush (control side in reset)
// drops the held write response of the access in progress.
// Latency: request one cycle after i_start (held: two cycles after the late response); write
// response one cycle after completion. Handshakes: i_start pulse; o_tbl_req/i_tbl_rsp pulses;
// o_rsp_valid/i_rsp_ready valid/ready.
module ita_ctrl_tbl_engine
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
#(
    // Tables (bit per ita_table_e) whose owner drops an access on TBL_OP_ABORT.
    parameter logic [31:0] TBL_ABORTABLE = '0
) (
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
    input ita_tbl_rsp_own_t i_tbl_rsp,  // each owner's response (ita_tbl_owner_e)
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

  ita_eng_state_e                                      state_r;
  ita_eng_state_e                                      state_nxt;
  logic            [       TIMER_W-1:0]                timer_r;
  logic            [       TIMER_W-1:0]                timer_nxt;
  logic                                                expired;
  ita_tbl_owner_e                                      owner_r;  // owner of the access
  ita_tbl_owner_e                                      start_owner;
  ita_tbl_rsp_t                                        own_rsp;  // its owner's response input
  logic                                                rsp_take;  // it completes the access
  logic                                                bus_end;  // answer or timeout
  ita_tbl_status_e                                     status_nxt;
  logic            [    TBL_DATA_W-1:0]                rdata_nxt;
  logic            [   TBL_INDEX_W-1:0]                index_nxt;
  ita_tbl_status_e                                     status_r;
  logic            [    TBL_DATA_W-1:0]                rdata_r;
  logic            [   TBL_INDEX_W-1:0]                index_r;
  logic                                                done_r;
  logic                                                done_nxt;
  ita_reg_tag_t                                        tag_r;
  ita_tbl_req_t                                        req_r;
  ita_tbl_req_t                                        req_nxt;
  logic                                                req_load;  // request fields loaded
  logic                                                timeout_r;
  logic            [NUM_TBL_OWNERS-1:0]                stale_r;  // timed-out request waits
  logic            [NUM_TBL_OWNERS-1:0]                stale_nxt;
  logic            [NUM_TBL_OWNERS-1:0][TBL_TAG_W-1:0] stale_tag_r;  // its tag
  logic            [NUM_TBL_OWNERS-1:0]                stale_rsp;  // its late response arrives
  logic                                                held_r;  // request waits to be sent
  logic                                                held_nxt;
  logic                                                issue_held;  // held request is sent
  logic                                                sent_expired;  // sent request times out
  logic                                                abortable_r;  // its owner can abort
  logic                                                abort_nxt;  // abort pulse next cycle
  ita_tbl_owner_e                                      owner_of_nxt;  // of req_nxt
  logic                                                fast_r;  // a fast-path row read
  logic                                                drop_r;  // write response dropped
  logic                                                drop_nxt;
  ita_tbl_status_e                                     fin_status;  // the bus access's result
  logic            [    TBL_DATA_W-1:0]                fin_rdata;

  // ------------------------------------------------------------------------------------------
  // Access state machine
  // ------------------------------------------------------------------------------------------

  assign expired = (timer_r == TIMER_W'(TBL_TIMEOUT_CYCLES - 1));
  assign start_owner = tbl_owner(i_start_req.table_id);
  // The access's owner is a register, so this selection does not depend on the response.
  assign own_rsp = i_tbl_rsp[owner_r];
  // While a request is outstanding at an owner no other is sent to it, so only the response
  // with the tag of the access's own request completes it.
  assign rsp_take = (state_r == ENG_WAIT) && !held_r && own_rsp.valid && (own_rsp.tag == req_r.tag);
  assign sent_expired = (state_r == ENG_WAIT) && !held_r && expired && !rsp_take;
  // From registers only: the cycle after the owner's late response was discarded.
  assign issue_held = (state_r == ENG_WAIT) && held_r && !stale_r[owner_r] && !expired;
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
  // Outstanding requests after a timeout, per owner
  // ------------------------------------------------------------------------------------------

  // A timed-out request is outstanding at its owner until a response with its tag: the late
  // answer, or an aborting owner's answer to the abort pulse (whichever comes first; the other,
  // if any, matches nothing and is ignored). The set and the clear of one owner cannot meet in
  // one cycle: no request is sent to an owner while it is stale.
  assign abort_nxt = sent_expired && abortable_r;

  for (genvar own = 0; own < NUM_TBL_OWNERS; own++) begin : g_owner
    assign stale_rsp[own] = stale_r[own] && i_tbl_rsp[own].valid
                         && (i_tbl_rsp[own].tag == stale_tag_r[own]);

    always_comb begin
      stale_nxt[own] = stale_r[own];
      if (stale_rsp[own]) stale_nxt[own] = 1'b0;
      if (sent_expired && (owner_r == ita_tbl_owner_e'(own))) begin
        stale_nxt[own] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (sent_expired && (owner_r == ita_tbl_owner_e'(own))) stale_tag_r[own] <= req_r.tag;
    end
  end

  // A bus access started while its owner is stale holds its request until the late response.
  always_comb begin
    held_nxt = held_r;
    if (i_start) held_nxt = !i_start_local && stale_r[start_owner];
    else if (issue_held || ((state_r == ENG_WAIT) && expired)) held_nxt = 1'b0;
  end

  // A control-side reset during the access: its answer has nowhere to go.
  always_comb begin
    drop_nxt = drop_r;
    if (i_start) drop_nxt = 1'b0;
    if (i_flush) drop_nxt = 1'b1;
  end

  // A core reset clears the owners' pending accesses together with the stale requests.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENG_IDLE;
      timer_r <= '0;
      stale_r <= '0;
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

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      owner_r     <= start_owner;
      abortable_r <= TBL_ABORTABLE[i_start_req.table_id];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request pulse
  // ------------------------------------------------------------------------------------------

  // A start whose owner is not stale sends at once (the normal access loses no cycle); a held
  // request is sent from req_r, loaded at its start. The abort pulse repeats the timed-out
  // request's table, index and tag with TBL_OP_ABORT; it comes the cycle after the timeout,
  // before any later start can send (a start comes at the earliest in that cycle).
  always_comb begin
    req_nxt = i_start_req;
    req_nxt.valid = (i_start && !i_start_local && (state_r == ENG_IDLE) && !stale_r[start_owner])
                 || issue_held;
    req_nxt.tag = req_r.tag + TBL_TAG_W'(1);
  end
  assign req_load     = i_start && !i_start_local;
  // The owner that a request of this cycle goes to: a held one's, else the start's.
  assign owner_of_nxt = issue_held ? owner_r : start_owner;

  // The valid bit, the tag and the operation are control state; the rest of the record is
  // loaded at the start.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_r.valid <= 1'b0;
      req_r.tag   <= '0;
      req_r.op    <= TBL_OP_READ;
    end else begin
      req_r.valid <= req_nxt.valid || abort_nxt;
      if (req_nxt.valid) req_r.tag <= req_nxt.tag;
      if (abort_nxt) req_r.op <= TBL_OP_ABORT;
      else if (req_load) req_r.op <= req_nxt.op;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_load) begin
      req_r.table_id <= req_nxt.table_id;
      req_r.index    <= req_nxt.index;
      req_r.wdata    <= req_nxt.wdata;
    end
  end

  assign o_tbl_req  = req_r;

  // ------------------------------------------------------------------------------------------
  // Results
  // ------------------------------------------------------------------------------------------

  // The bus access's result: the owner's answer, or the timeout.
  assign fin_status = rsp_take ? own_rsp.status : TBL_ERR_TIMEOUT;
  assign fin_rdata  = rsp_take ? own_rsp.rdata : '0;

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
      status_nxt = own_rsp.status;
      rdata_nxt  = own_rsp.rdata;
      index_nxt  = own_rsp.index;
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

  // One request pulse per access: a request is followed by a wait without further pulses (an
  // abort pulse may be followed by the next access's request at once).
  logic req_sent;  // a request pulse that is not an abort
  assign req_sent = o_tbl_req.valid && (o_tbl_req.op != TBL_OP_ABORT);

  property p_req_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) req_sent |=> !o_tbl_req.valid;
  endproperty
  a_req_pulse :
  assert property (p_req_pulse)
  else $error("%m: request valid longer than one cycle");

  property p_req_only_waiting;
    @(posedge i_clk) disable iff (!i_rst_n) req_sent |-> (state_r == ENG_WAIT);
  endproperty
  a_req_only_waiting :
  assert property (p_req_only_waiting)
  else $error("%m: request pulse outside an access");

  // An abort only the cycle after a timeout, for a table whose owner aborts.
  property p_abort_after_timeout;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_tbl_req.valid && (o_tbl_req.op == TBL_OP_ABORT) |-> timeout_r
      && TBL_ABORTABLE[o_tbl_req.table_id];
  endproperty
  a_abort_after_timeout :
  assert property (p_abort_after_timeout)
  else $error("%m: abort pulse without a timeout of an aborting owner");

  // One request outstanding per owner: none is sent to an owner whose timed-out request waits
  // for its late response.
  property p_one_outstanding;
    @(posedge i_clk) disable iff (!i_rst_n) req_nxt.valid |-> !stale_r[owner_of_nxt];
  endproperty
  a_one_outstanding :
  assert property (p_one_outstanding)
  else $error("%m: table request sent while the owner's timed-out request is outstanding");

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

  // Each owner's response is a pulse.
  for (genvar own = 0; own < NUM_TBL_OWNERS; own++) begin : g_rsp_pulse
    a_rsp_pulse :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_tbl_rsp[own].valid |=> !i_tbl_rsp[own].valid)
    else $error("%m: owner %0d response valid longer than one cycle", own);
  end

  // The request rule against a count of the bus's own, per owner: a request is outstanding at
  // its owner from its pulse until the owner's response with its tag (an abort pulse repeats
  // the tag and changes nothing; h_out_r, kept apart from the design's stale flags). No
  // request to an owner while one is outstanding there; an owner is stale only while one is;
  // the access's own owner has one outstanding exactly when it is stale or the access's sent
  // request waits.
  logic [NUM_TBL_OWNERS-1:0][TBL_TAG_W-1:0] h_tag_r;
  logic [NUM_TBL_OWNERS-1:0]                h_out_r;
  for (genvar own = 0; own < NUM_TBL_OWNERS; own++) begin : g_h_out
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        h_out_r[own] <= 1'b0;
      end else if (req_sent && (tbl_owner(o_tbl_req.table_id) == ita_tbl_owner_e'(own))) begin
        h_out_r[own] <= 1'b1;
        h_tag_r[own] <= o_tbl_req.tag;
      end else if (i_tbl_rsp[own].valid && (i_tbl_rsp[own].tag == h_tag_r[own])) begin
        h_out_r[own] <= 1'b0;
      end
    end

    a_req_one_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) req_sent && (tbl_owner(
        o_tbl_req.table_id
    ) == ita_tbl_owner_e'(own)) |-> !h_out_r[own])
    else $error("%m: table request sent while another is outstanding at owner %0d", own);

    a_stale_outstanding :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) stale_r[own] |-> h_out_r[own])
    else $error("%m: owner %0d stale without an outstanding request", own);
  end

  property p_out_state;
    @(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ENG_WAIT) && !o_tbl_req.valid |->
      h_out_r[owner_r] == (stale_r[owner_r] || !held_r);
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
  // idle, never local and fast at once, never TBL_OP_ABORT on the bus; each owner answers a
  // request once, with its tag, only while it is outstanding there and not in its own cycle (a
  // response with another tag may come at any time and must be ignored); the response FIFO
  // takes the held write response at any time. f_out_r is the bus's own record of the request
  // outstanding at each owner, apart from the stale flags.
  logic f_started_r;
  logic [NUM_TBL_OWNERS-1:0] f_out_r;
  logic [NUM_TBL_OWNERS-1:0][TBL_TAG_W-1:0] f_tag_r;
  logic f_req;  // a request pulse that is not an abort
  ita_tbl_owner_e f_req_owner;

  initial f_started_r = 1'b0;

  assign f_req       = o_tbl_req.valid && (o_tbl_req.op != TBL_OP_ABORT);
  assign f_req_owner = tbl_owner(o_tbl_req.table_id);

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
  end

  for (genvar own = 0; own < NUM_TBL_OWNERS; own++) begin : g_formal
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        f_out_r[own] <= 1'b0;
      end else if (f_req && (f_req_owner == ita_tbl_owner_e'(own))) begin
        f_out_r[own] <= 1'b1;
        f_tag_r[own] <= o_tbl_req.tag;
      end else if (i_tbl_rsp[own].valid && (i_tbl_rsp[own].tag == f_tag_r[own])) begin
        f_out_r[own] <= 1'b0;
      end
    end

    always_comb begin
      if (i_rst_n) begin
        assume (!(i_tbl_rsp[own].valid && (i_tbl_rsp[own].tag == f_tag_r[own]))
                || (f_out_r[own] && !(f_req && (f_req_owner == ita_tbl_owner_e'(own)))));
        // Not in the cycle of the request it answers.
        assume (!(f_req && (f_req_owner == ita_tbl_owner_e'(own)) && i_tbl_rsp[own].valid
                  && (i_tbl_rsp[own].tag == o_tbl_req.tag)));
        f_one_outstanding :
        assert (!(f_req && (f_req_owner == ita_tbl_owner_e'(own)) && f_out_r[own]));
        f_stale_outstanding : assert (!stale_r[own] || f_out_r[own]);
        f_stale_tag : assert (!stale_r[own] || (stale_tag_r[own] == f_tag_r[own]));
        // Outstanding only at a stale owner or at the owner of the access that has sent.
        f_out_where :
        assert (!f_out_r[own] || stale_r[own]
                || ((state_r == ENG_WAIT) && !held_r && (owner_r == ita_tbl_owner_e'(own))));
      end
    end
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_start || (state_r == ENG_IDLE));
      assume (!(i_start && i_start_local && i_start_fast));
      // The register file ends operations above TBL_OP_SEARCH itself.
      assume (!(i_start && !i_start_local && (i_start_req.op == TBL_OP_ABORT)));
      f_out_state :
      assert (!((state_r == ENG_WAIT) && !o_tbl_req.valid)
              || (f_out_r[owner_r] == (stale_r[owner_r] || !held_r)));
      f_own_tag :
      assert (!((state_r == ENG_WAIT) && !held_r && !o_tbl_req.valid)
                          || (f_tag_r[owner_r] == req_r.tag));
      f_held_waiting : assert (!held_r || (state_r == ENG_WAIT));
      f_wait_owner :
      assert (!(state_r == ENG_WAIT) || ((owner_r == tbl_owner(
          req_r.table_id
      )) && (req_r.op != TBL_OP_ABORT)));
      f_req_waiting : assert (!f_req || (state_r == ENG_WAIT));
    end
  end
`endif

endmodule
