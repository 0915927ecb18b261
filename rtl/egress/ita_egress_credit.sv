// ita_egress_credit: egress FIFO credit of one port of the egress dispatcher (core clock).
// Counts the slots issued to the packet editor for the port and not yet ended (i_slot_done),
// and grants a credit while the port's egress FIFO has more free entries than slots in flight,
// or while its entries are dropped (FIFO in reset, or the editor discarding the frame). The
// editor ends each slot with at most one FIFO entry, written no earlier than the slot's end,
// so the free count (conservative, registered in the FIFO) drops by at most the slots ended
// the cycle before; with that rule the slots in flight never exceed the free entries outside
// a drop interval.
// Latency: o_credit is combinational from the count register and i_free; the count follows
// i_pick and i_slot_done one cycle later. Handshakes: i_pick only with o_credit; i_slot_done
// only for a slot in flight.
module ita_egress_credit #(
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned CTX_DEPTH = 8,  // slots the reader can hold in flight
    localparam int unsigned FREE_W = $clog2(FIFO_DEPTH) + 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    // slots: issued (requires o_credit) and ended by the editor
    input  logic              i_pick,
    input  logic              i_slot_done,
    // egress FIFO state
    input  logic [FREE_W-1:0] i_free,       // free entries, conservative
    input  logic              i_drop,       // FIFO in reset or frame discarded: no entry kept
    // credit and count
    output logic              o_credit,
    output logic [FREE_W-1:0] o_inflight
);

  if (FIFO_DEPTH < 1 || CTX_DEPTH >= (1 << FREE_W)) begin : g_check_depth
    $error("%m: CTX_DEPTH %0d does not fit the count of a FIFO of %0d", CTX_DEPTH, FIFO_DEPTH);
  end

  logic [FREE_W-1:0] inflight_r;

  assign o_credit   = i_drop || (i_free > inflight_r);
  assign o_inflight = inflight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inflight_r <= '0;
    end else if (i_pick && !i_slot_done) begin
      inflight_r <= inflight_r + 1'b1;
    end else if (i_slot_done && !i_pick) begin
      inflight_r <= inflight_r - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Drop intervals: from a cycle with i_drop until no slot of that time is in flight (a slot
  // issued without credit may end after the interval). Outside them the credit rule holds.
  logic drop_seen_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_seen_r <= 1'b0;
    end else if (i_drop) begin
      drop_seen_r <= 1'b1;
    end else if (inflight_r + FREE_W'(i_pick) - FREE_W'(i_slot_done) == '0) begin
      drop_seen_r <= 1'b0;
    end
  end

  property p_pick_credit;
    @(posedge i_clk) disable iff (!i_rst_n) i_pick |-> o_credit;
  endproperty
  a_pick_credit :
  assert property (p_pick_credit)
  else $error("%m: slot issued without credit");

  property p_done_inflight;
    @(posedge i_clk) disable iff (!i_rst_n) i_slot_done |-> (inflight_r != '0);
  endproperty
  a_done_inflight :
  assert property (p_done_inflight)
  else $error("%m: slot ended with none in flight");

  property p_inflight_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (32'(inflight_r) <= CTX_DEPTH) && (drop_seen_r || i_drop || (inflight_r <= i_free));
  endproperty
  a_inflight_bound :
  assert property (p_inflight_bound)
  else $error("%m: %0d slots in flight for %0d free entries", inflight_r, i_free);
`endif

`ifdef FORMAL
  // One-expression forms for the SymbiYosys proof. Assumptions (the reader's and the FIFO's
  // rules): reset in the first cycle; a pick only with credit and below CTX_DEPTH; a slot end
  // only for a slot in flight; the free count at most FIFO_DEPTH, and, out of a drop cycle,
  // lower than the cycle before by at most the slots ended then.
  logic              f_started_r;
  logic              f_past_drop_r;
  logic              f_past_done_r;
  logic [FREE_W-1:0] f_past_free_r;
  logic [FREE_W-1:0] f_count_r;  // picks minus slot ends, counted apart from the design
  logic              f_drop_seen_r;  // drop interval, as drop_seen_r above

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r   <= 1'b1;
    f_past_drop_r <= i_drop || !i_rst_n;
    f_past_done_r <= i_slot_done;
    f_past_free_r <= i_free;
    if (!i_rst_n) begin
      f_count_r     <= '0;
      f_drop_seen_r <= 1'b0;
    end else begin
      f_count_r <= f_count_r + FREE_W'(i_pick) - FREE_W'(i_slot_done);
      if (i_drop) begin
        f_drop_seen_r <= 1'b1;
      end else if (f_count_r + FREE_W'(i_pick) - FREE_W'(i_slot_done) == '0) begin
        f_drop_seen_r <= 1'b0;
      end
    end
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_pick || (o_credit && (32'(inflight_r) < CTX_DEPTH)));
      assume (!i_slot_done || (inflight_r != '0));
      assume (32'(i_free) <= FIFO_DEPTH);
      if (f_started_r && !f_past_drop_r && !i_drop) begin
        assume (32'(i_free) + 32'(f_past_done_r) >= 32'(f_past_free_r));
      end
      f_count_match : assert (inflight_r == f_count_r);
      f_ctx_bound : assert (32'(inflight_r) <= CTX_DEPTH);
      f_credit_bound : assert (f_drop_seen_r || i_drop || (inflight_r <= i_free));
    end
  end
`endif

endmodule
