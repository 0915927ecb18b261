// ita_reset_sync: reset synchronizer; makes an active-low reset synchronous to i_clk.
// i_rst_n may assert and deassert at any time (asynchronously to i_clk). It passes through an
// ita_sync_2ff (stages sync_meta_r and sync_out_r), so o_rst_n asserts two to three edges after
// i_rst_n falls and deasserts two to three edges after it rises, always at an i_clk edge.
// Assertion is also synchronized, not asynchronous: every register of the design resets
// synchronously, so the clock runs during reset anyway, and a synchronous assertion keeps the
// reset tree a plain data path for timing. The cost is that i_rst_n must stay low for at least
// two i_clk cycles; any pulse the first stage samples still gives o_rst_n at least one full
// low cycle, which resets every synchronous register of the domain. The synchronizer itself
// has no reset: two edges after power-up with i_rst_n low, o_rst_n is low.
// Latency: two i_clk edges (three when the input changes in the instant of an edge, where the
// capture edge is undetermined). No handshake.
module ita_reset_sync (
    input  logic i_clk,    // destination clock
    input  logic i_rst_n,  // reset, active low, asynchronous to i_clk
    output logic o_rst_n   // reset, active low, synchronous to i_clk
);

  ita_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_data (i_rst_n),
      .o_data (o_rst_n)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The input is asynchronous: a change in the same instant as a clock edge may be captured at
  // that edge or at the next one, and the assertion sampling of such a change is just as
  // undetermined. The properties therefore allow either edge: a change of o_rst_n follows an
  // input level seen one or two edges earlier, and an input seen at the same level for three
  // edges in a row fixes o_rst_n to that level. They assume that a level lasting less than one
  // clock period never starts exactly at a clock edge.
  // Edges seen since the start of simulation: the properties look three edges back.
  int unsigned sim_edges;

  initial begin
    sim_edges = 0;
  end

  always @(posedge i_clk) begin
    if (sim_edges < 4) begin
      sim_edges <= sim_edges + 1;
    end
  end

  property p_release_follows_input;
    @(posedge i_clk) disable iff (sim_edges < 4) $rose(
        o_rst_n
    ) |-> $past(
        i_rst_n, 1
    ) || $past(
        i_rst_n, 2
    );
  endproperty
  a_release_follows_input :
  assert property (p_release_follows_input)
  else $error("%m: reset released without a high input sample one or two edges earlier");

  property p_assert_follows_input;
    @(posedge i_clk) disable iff (sim_edges < 4) $fell(
        o_rst_n
    ) |-> !$past(
        i_rst_n, 1
    ) || !$past(
        i_rst_n, 2
    );
  endproperty
  a_assert_follows_input :
  assert property (p_assert_follows_input)
  else $error("%m: reset asserted without a low input sample one or two edges earlier");

  // Latency bound: a level held for three samples is on the output two edges after the first.
  property p_stable_input_passes;
    @(posedge i_clk) disable iff (sim_edges < 4) ($past(
        i_rst_n, 3
    ) == $past(
        i_rst_n, 2
    )) && ($past(
        i_rst_n, 2
    ) == $past(
        i_rst_n, 1
    )) |-> (o_rst_n == $past(
        i_rst_n, 2
    ));
  endproperty
  a_stable_input_passes :
  assert property (p_stable_input_passes)
  else $error("%m: input stable for three edges but not on the output two edges later");
`endif

endmodule
