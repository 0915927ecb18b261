// ita_clock_gate: technology wrapper of an integrated clock gate.
// o_clk pulses with i_clk in the cycles where i_en (or i_test_en, for scan) was high at the
// rising edge that starts the cycle; the enable is captured while i_clk is low, so o_clk has no
// glitch. With ITA_USE_ASAP7_MACROS the ASAP7 cell ICGx1_ASAP7_75t_R is instantiated (CLK, ENA,
// SE, GCLK); otherwise a behavioural latch-and-AND model stands in for simulation.
// Latency: none. No handshake.
module ita_clock_gate (
    input  logic i_clk,
    input  logic i_en,       // clock enable for the next cycle
    input  logic i_test_en,  // scan enable, forces the clock on
    output logic o_clk       // gated clock
);

`ifdef ITA_USE_ASAP7_MACROS
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (i_clk),
      .ENA (i_en),
      .SE  (i_test_en),
      .GCLK(o_clk)
  );
`else
  logic en_latch;

  // Transparent while the clock is low: the enable settles before the rising edge.
  always_latch begin
    if (!i_clk) begin
      en_latch = i_en || i_test_en;
    end
  end

  assign o_clk = i_clk && en_latch;
`endif

endmodule
