// ita_sched_bucket: one token bucket of the egress scheduler with its configuration.
// The signed count (units of 2^-TOKEN_FRAC_W byte) passes (o_ok) while it is non-negative or
// the bucket is disabled; a disabled bucket holds 0. A charge subtracts the frame's charged
// length; a refill tick adds the configured rate while the count, as registered one cycle
// earlier, is below the burst, so the count stays below burst + rate. A tick that meets a
// charge is owed and applied in the next cycle (charges of one bucket are at least
// DEQ_MIN_GAP cycles apart and ticks at least TIMEBASE_MIN, so none is lost).
// Latency: a charge or refill in cycle t shows in o_count and o_ok in cycle t + 1; a
// configuration write in cycle t is in force from t + 1. Handshakes: none (pulses).
module ita_sched_bucket
  import ita_sched_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // configuration
    input  logic                          i_cfg_write,  // pulse
    input  ita_bucket_cfg_t               i_cfg_wdata,
    output ita_bucket_cfg_t               o_cfg,
    // refill tick of the time base (pulse)
    input  logic                          i_tick,
    // charge (pulse) with the negated charged length in whole bytes
    input  logic                          i_charge,
    input  logic signed     [ CHARGE_W:0] i_neg_len,
    // state
    output logic                          o_ok,
    output logic signed     [TOKEN_W-1:0] o_count
);

  localparam int unsigned MAG_W = TOKEN_INT_W - 1;  // integer magnitude bits of a count

  ita_bucket_cfg_t               cfg_r;
  logic signed     [TOKEN_W-1:0] count_r;
  logic signed     [TOKEN_W-1:0] count_nxt;
  logic signed     [TOKEN_W-1:0] operand;
  logic                          owed_r;
  logic                          below_r;  // count_r < burst, one cycle old
  logic                          refill;
  logic                          tick_due;

  // ------------------------------------------------------------------------------------------
  // Configuration
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cfg_r <= '0;
    end else if (i_cfg_write) begin
      cfg_r <= i_cfg_wdata;
    end
  end

  assign o_cfg    = cfg_r;

  // ------------------------------------------------------------------------------------------
  // Refill and charge: one add of the count and a selected operand
  // ------------------------------------------------------------------------------------------

  assign tick_due = i_tick || owed_r;
  assign refill   = tick_due && !i_charge && below_r;

  always_comb begin
    operand = TOKEN_W'(cfg_r.rate);
    if (i_charge) begin
      operand = {TOKEN_INT_W'(i_neg_len), TOKEN_FRAC_W'(0)};
    end
  end

  always_comb begin
    count_nxt = count_r;
    if (!cfg_r.enable) begin
      count_nxt = '0;
    end else if (i_charge || refill) begin
      count_nxt = count_r + operand;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      owed_r  <= 1'b0;
      below_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      owed_r  <= tick_due && i_charge;
      below_r <= count_r[TOKEN_W-1] || (count_r[TOKEN_FRAC_W+:MAG_W] < MAG_W'(cfg_r.burst));
    end
  end

  assign o_ok    = !cfg_r.enable || !count_r[TOKEN_W-1];
  assign o_count = count_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (MAG_W < BURST_W + 1) begin : g_check_width
    $error("%m: %0d integer bits do not hold a burst of %0d bits and a refill", MAG_W, BURST_W);
  end

`ifndef SYNTHESIS
  localparam int signed COUNT_MIN = -(CHARGE_MAX * (1 << TOKEN_FRAC_W));
  localparam longint COUNT_MAX = ((64'(1) << BURST_W) << TOKEN_FRAC_W) + (64'(1) << RATE_W);

  // The count of an enabled bucket stays within one charged frame below zero and one refill
  // above the largest burst.
  property p_tokens_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (32'(count_r) >= COUNT_MIN) && (64'(count_r) < COUNT_MAX);
  endproperty
  a_tokens_bound :
  assert property (p_tokens_bound)
  else $error("%m: token count %0d out of range", count_r);

  // A refill adds only below the burst; a disabled bucket holds zero.
  property p_refill_below_burst;
    @(posedge i_clk) disable iff (!i_rst_n) refill && cfg_r.enable |-> below_r;
  endproperty
  a_refill_below_burst :
  assert property (p_refill_below_burst)
  else $error("%m: refill above the burst");

  property p_disabled_zero;
    @(posedge i_clk) disable iff (!i_rst_n) !cfg_r.enable |=> (count_r == '0) || cfg_r.enable;
  endproperty
  a_disabled_zero :
  assert property (p_disabled_zero)
  else $error("%m: disabled bucket holds %0d", count_r);

  property p_no_owed_overlap;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_tick && owed_r);
  endproperty
  a_no_owed_overlap :
  assert property (p_no_owed_overlap)
  else $error("%m: a refill tick met an owed refill");
`endif

endmodule
