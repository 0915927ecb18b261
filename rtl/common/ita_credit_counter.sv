// ita_credit_counter: credit counter for credit-based flow control, MAX credits after reset.
// i_take uses one credit (only while o_available), i_return gives one back (only while fewer
// than MAX are held); both may happen in the same cycle, leaving the count unchanged. A credit
// returned in a cycle can be taken from the next cycle on.
// o_credits and o_available are registered.
// Latency: one cycle from i_take/i_return to o_credits. No handshake.
module ita_credit_counter #(
    parameter  int unsigned MAX     = 8,
    localparam int unsigned COUNT_W = $clog2(MAX + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // credit use and return
    input  logic               i_take,       // requires o_available
    input  logic               i_return,     // requires o_credits < MAX
    // state
    output logic               o_available,  // o_credits != 0
    output logic [COUNT_W-1:0] o_credits
);

  if (MAX < 1) begin : g_check_max
    $error("%m: MAX must be at least 1");
  end

  logic [COUNT_W-1:0] credits_r;
  logic [COUNT_W-1:0] credits_nxt;
  logic               available_r;

  always_comb begin
    credits_nxt = credits_r;
    if (i_return && !i_take) begin
      credits_nxt = credits_r + 1'b1;
    end else if (i_take && !i_return) begin
      credits_nxt = credits_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r   <= COUNT_W'(MAX);
      available_r <= 1'b1;
    end else begin
      credits_r   <= credits_nxt;
      available_r <= (credits_nxt != '0);
    end
  end

  assign o_credits   = credits_r;
  assign o_available = available_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_available;
  endproperty
  a_no_underflow :
  assert property (p_no_underflow)
  else $error("%m: credit taken with none available");

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) i_return |-> (o_credits != COUNT_W'(MAX));
  endproperty
  a_no_overflow :
  assert property (p_no_overflow)
  else $error("%m: credit returned with all %0d held", MAX);

  property p_available_flag;
    @(posedge i_clk) disable iff (!i_rst_n) o_available == (o_credits != '0);
  endproperty
  a_available_flag :
  assert property (p_available_flag)
  else $error("%m: o_available does not match the credit count %0d", o_credits);

  // The count is MAX minus the credits taken and not returned (held_r, counted here apart
  // from the design's own arithmetic).
  int unsigned held_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 0;
    end else begin
      held_r <= held_r + 32'(i_take) - 32'(i_return);
    end
  end

  property p_count_match;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(o_credits) + held_r == MAX;
  endproperty
  a_count_match :
  assert property (p_count_match)
  else $error("%m: %0d credits with %0d held, MAX %0d", o_credits, held_r, MAX);

  // The count can exceed MAX only where COUNT_W has codes above MAX (MAX + 1 not a power of
  // two); elsewhere the bound is the width itself and the comparison would be constant.
  if (MAX < (1 << COUNT_W) - 1) begin : g_range_check
    property p_count_range;
      @(posedge i_clk) disable iff (!i_rst_n) o_credits <= COUNT_W'(MAX);
    endproperty
    a_count_range :
    assert property (p_count_range)
    else $error("%m: credit count %0d above MAX %0d", o_credits, MAX);
  end
`endif

`ifdef FORMAL
  // One-expression forms for the SymbiYosys proof. The input rules are assumptions there:
  // reset in the first cycle, a take only while o_available, a return only below MAX.
  // f_held_r counts the credits taken and not returned, independently of the design.
  logic               f_started_r;
  logic [COUNT_W-1:0] f_held_r;

  initial f_started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    f_started_r <= 1'b1;
    if (!i_rst_n) begin
      f_held_r <= '0;
    end else begin
      f_held_r <= f_held_r + COUNT_W'(i_take) - COUNT_W'(i_return);
    end
  end

  always_comb begin
    if (!f_started_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!i_take || o_available);
      assume (!i_return || (o_credits != COUNT_W'(MAX)));
      f_count_range : assert (32'(o_credits) <= MAX);
      f_available_flag : assert (o_available == (o_credits != '0));
      f_count_match : assert (32'(o_credits) + 32'(f_held_r) == MAX);
    end
  end
`endif

endmodule
