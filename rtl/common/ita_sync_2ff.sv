// ita_sync_2ff: two-flop synchronizer of level signals into the i_clk domain.
// The first stage is named sync_meta_r and the second sync_out_r in every instance, so that the
// timing constraints find each crossing by name (the path into sync_meta_r is a false path, or a
// max-delay path for Gray-coded buses; sync_meta_r to sync_out_r gets no logic).
// WIDTH > 1 only for buses whose bits may be sampled independently: Gray-coded counters (one
// bit changes per source update) or unrelated level flags. Multi-bit values that change
// several bits at once cross through a handshake with a held bus (see ita_async_fifo).
// Latency: o_data follows i_data two to three i_clk edges after the input settles.
// Reset: synchronous, active low, in the destination domain; both stages load RESET_VALUE.
// No handshake.
module ita_sync_2ff #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,    // destination clock
    input  logic             i_rst_n,  // destination-domain reset, synchronous, active low
    input  logic [WIDTH-1:0] i_data,   // asynchronous to i_clk
    output logic [WIDTH-1:0] o_data    // synchronized to i_clk
);

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  logic [WIDTH-1:0] sync_meta_r;
  logic [WIDTH-1:0] sync_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_meta_r <= RESET_VALUE;
      sync_out_r  <= RESET_VALUE;
    end else begin
      sync_meta_r <= i_data;
      sync_out_r  <= sync_meta_r;
    end
  end

  assign o_data = sync_out_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The output shows the reset value in the cycle after a reset cycle.
  property p_reset_value;
    @(posedge i_clk) !i_rst_n |=> (o_data == RESET_VALUE);
  endproperty
  a_reset_value :
  assert property (p_reset_value)
  else $error("%m: output is not the reset value after reset");
`endif

endmodule
