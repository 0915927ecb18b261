// ita_ctrl_axil_rspq: in-order response queue of one direction (write or read, parameter
// WRITE) of the control unit's AXI4-Lite slave, control clock. Up to DEPTH accesses of the
// direction are in flight; each issued access (i_alloc) takes the next sequence tag and an
// entry at the tail. The core side answers the accesses of a direction in their order, so a
// response is taken only for the oldest pending entry (its tag and direction match); any other
// response is a late one and is dropped. Entries are sent on B or R from the head in order.
// Every pending entry ends SLVERR with zero data at once when i_abort is high (core side held
// in reset: its responses are gone) or when the oldest pending entry has waited
// CTRL_TIMEOUT_CYCLES (core clock stopped); an access allocated during i_abort ends SLVERR
// without a request. Pointers carry a wrap bit: tail (allocation), pend (oldest pending), head
// (oldest not yet sent); head <= pend <= tail.
// Latency: o_resp_valid the cycle after the response is taken. Handshakes: i_alloc only while
// !o_full; o_resp_valid held until i_resp_ready.
module ita_ctrl_axil_rspq
  import ita_ctrl_pkg::*;
#(
    parameter bit          WRITE = 1'b1,             // 1: write direction (B), 0: read (R)
    parameter int unsigned DEPTH = AXIL_OUTSTANDING  // accesses in flight, a power of two
) (
    input  logic                            i_clk,         // control clock
    input  logic                            i_rst_n,       // control reset, synchronous, active low
    // allocation of an issued access
    input  logic                            i_alloc,       // only while !o_full
    output ita_reg_tag_t                    o_tag,         // tag of the access allocated next
    output logic                            o_full,
    output logic                            o_pending,     // an access waits for the core side
    input  logic                            i_abort,       // every pending access ends SLVERR
    // responses from the response FIFO (always drained by the caller)
    input  logic                            i_rsp_valid,
    input  ita_reg_rsp_t                    i_rsp,
    // AXI4-Lite response channel (B or R)
    output logic                            o_resp_valid,
    input  logic                            i_resp_ready,
    output ita_axi_resp_e                   o_resp,
    output logic          [AXIL_DATA_W-1:0] o_rdata        // read direction only; zero for writes
);

  localparam int unsigned IDX_W = $clog2(DEPTH);
  localparam int unsigned PTR_W = IDX_W + 1;
  localparam int unsigned TIMER_W = $clog2(CTRL_TIMEOUT_CYCLES);

  logic         [  PTR_W-1:0] tail_r;
  logic         [  PTR_W-1:0] pend_r;
  logic         [  PTR_W-1:0] pend_nxt;
  logic         [  PTR_W-1:0] head_r;
  ita_reg_tag_t               tag_r;  // tag of the next allocation
  ita_reg_tag_t               pend_tag_r;  // tag of the oldest pending entry
  ita_reg_tag_t               pend_tag_nxt;
  logic         [  DEPTH-1:0] slverr_r;
  logic         [TIMER_W-1:0] timer_r;
  logic                       expired;
  logic                       flush;  // every pending entry ends SLVERR
  logic                       rsp_take;  // the oldest pending entry is answered
  logic                       send;  // B or R handshake

  // ------------------------------------------------------------------------------------------
  // Pointers and tags
  // ------------------------------------------------------------------------------------------

  assign o_pending = (pend_r != tail_r);
  assign o_full = ((tail_r - head_r) == PTR_W'(DEPTH));
  assign o_tag = tag_r;
  assign expired = o_pending && (timer_r == TIMER_W'(CTRL_TIMEOUT_CYCLES - 1));
  assign flush = i_abort || expired;
  assign rsp_take  = o_pending && !flush && i_rsp_valid && (i_rsp.write == WRITE)
                  && (i_rsp.tag == pend_tag_r);
  assign send = o_resp_valid && i_resp_ready;

  // A flush passes every allocated entry, this cycle's allocation included.
  always_comb begin
    pend_nxt     = pend_r;
    pend_tag_nxt = pend_tag_r;
    if (flush) begin
      pend_nxt     = tail_r + PTR_W'(i_alloc);
      pend_tag_nxt = tag_r + REG_TAG_W'(i_alloc);
    end else if (rsp_take) begin
      pend_nxt     = pend_r + PTR_W'(1);
      pend_tag_nxt = pend_tag_r + REG_TAG_W'(1);
    end
  end

  // The timer measures the wait of the oldest pending entry.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r     <= '0;
      pend_r     <= '0;
      head_r     <= '0;
      tag_r      <= '0;
      pend_tag_r <= '0;
      timer_r    <= '0;
    end else begin
      if (i_alloc) begin
        tail_r <= tail_r + PTR_W'(1);
        tag_r  <= tag_r + REG_TAG_W'(1);
      end
      pend_r     <= pend_nxt;
      pend_tag_r <= pend_tag_nxt;
      if (send) head_r <= head_r + PTR_W'(1);
      if (!o_pending || flush || rsp_take) timer_r <= '0;
      else timer_r <= timer_r + TIMER_W'(1);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Entries: response code and read data
  // ------------------------------------------------------------------------------------------

  // A flush marks every entry SLVERR: the entries before pend were already sent or hold their
  // final code, so only the pending ones (and this cycle's allocation) may change; the others
  // keep theirs.
  always_ff @(posedge i_clk) begin
    for (int unsigned i = 0; i < DEPTH; i++) begin
      logic [IDX_W-1:0] offset;
      offset = IDX_W'(i) - pend_r[IDX_W-1:0];
      if (flush && ({1'b0, offset} < (tail_r - pend_r) + PTR_W'(i_alloc))) begin
        slverr_r[i] <= 1'b1;
      end else if (rsp_take && (IDX_W'(i) == pend_r[IDX_W-1:0])) begin
        slverr_r[i] <= i_rsp.slverr;
      end
    end
  end

  // The entries have no reset value: with no response on offer the code is OKAY, so that the
  // response output is known out of reset.
  assign o_resp_valid = (head_r != pend_r);
  assign o_resp = (o_resp_valid && slverr_r[head_r[IDX_W-1:0]]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  if (WRITE) begin : g_no_data
    logic unused_rdata;
    assign unused_rdata = ^i_rsp.rdata;
    assign o_rdata      = '0;
  end else begin : g_data
    logic [DEPTH-1:0][AXIL_DATA_W-1:0] rdata_r;
    always_ff @(posedge i_clk) begin
      if (rsp_take) rdata_r[pend_r[IDX_W-1:0]] <= i_rsp.rdata;
    end
    assign o_rdata = slverr_r[head_r[IDX_W-1:0]] ? '0 : rdata_r[head_r[IDX_W-1:0]];
  end

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be a power of two, at least 2", DEPTH);
  end
  // A late response of a flushed access must not match a pending one: the tag outnumbers the
  // accesses in flight with room for the late ones still in the FIFOs.
  if ((1 << REG_TAG_W) < 2 * DEPTH + 2 * REG_FIFO_DEPTH) begin : g_check_tag
    $error("%m: REG_TAG_W (%0d) too small for %0d accesses in flight", REG_TAG_W, DEPTH);
  end
  if (CTRL_TIMEOUT_CYCLES < 2 || !ita_pkg::ita_is_pow2(CTRL_TIMEOUT_CYCLES)) begin : g_check_tmo
    $error("%m: CTRL_TIMEOUT_CYCLES (%0d) must be a power of two", CTRL_TIMEOUT_CYCLES);
  end

`ifndef SYNTHESIS
  property p_alloc_not_full;
    @(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !o_full;
  endproperty
  a_alloc_not_full :
  assert property (p_alloc_not_full)
  else $error("%m: access allocated into a full response queue");

  // head <= pend <= tail, and at most DEPTH entries.
  property p_ptr_order;
    @(posedge i_clk) disable iff (!i_rst_n)
      ((pend_r - head_r) <= (tail_r - head_r)) && ((tail_r - head_r) <= PTR_W'(DEPTH));
  endproperty
  a_ptr_order :
  assert property (p_ptr_order)
  else $error("%m: response queue pointers out of order");

  property p_resp_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
      o_resp_valid && !i_resp_ready |=> o_resp_valid && $stable(
        {o_resp, o_rdata}
    );
  endproperty
  a_resp_hold :
  assert property (p_resp_hold)
  else $error("%m: response withdrawn or changed while stalled");

  // The pending tag is the allocation tag less the pending entries.
  logic         [PTR_W-1:0] n_pending;
  ita_reg_tag_t             tag_gap;
  assign n_pending = tail_r - pend_r;
  assign tag_gap   = tag_r - pend_tag_r;
  property p_tag_order;
    @(posedge i_clk) disable iff (!i_rst_n) tag_gap == REG_TAG_W'(n_pending);
  endproperty
  a_tag_order :
  assert property (p_tag_order)
  else $error("%m: pending tag does not follow the allocations");
`endif

endmodule
