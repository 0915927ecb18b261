// ita_clock_gate_tb: self-checking test of ita_clock_gate (behavioural model, or the ASAP7
// cell's simulation model with ITA_USE_ASAP7_MACROS). The enable and the test enable change at
// random times in both clock phases. The model expects a gated pulse for a clock cycle iff
// i_en or i_test_en is high at the rising edge that starts it; every rising edge of o_clk must
// coincide with a rising edge of i_clk and every pulse must last the whole high phase.
module ita_clock_gate_tb #(
    parameter int unsigned PERIOD_PS  = 1600,
    parameter int unsigned NUM_CYCLES = 20000
);
  import ita_cc_tb_pkg::*;

  logic         clk;
  logic         en;
  logic         test_en;
  logic         gclk;

  ita_tb_report report;
  int unsigned  expected_pulses;
  int unsigned  pulses;
  bit           expect_high;

  ita_clock_gate dut (
      .i_clk    (clk),
      .i_en     (en),
      .i_test_en(test_en),
      .o_clk    (gclk)
  );

  initial begin
    clk = 1'b0;
    forever #(PERIOD_PS / 2) clk = !clk;
  end

  // Sampled just after the edge: the enable in force at the edge.
  always @(posedge clk) begin
    expect_high = en || test_en;
    if (expect_high) begin
      expected_pulses++;
    end
  end

  always @(posedge gclk) begin
    pulses++;
    report.check(($time % 64'(PERIOD_PS)) == 64'(PERIOD_PS / 2),
                 "o_clk rose away from a clock edge");
  end

  always @(negedge gclk) begin
    report.check(clk == 1'b0, "o_clk fell before the clock");
  end

  // In the middle of the high phase the gated clock must match the enable of the edge.
  always @(posedge clk) begin
    #(PERIOD_PS / 4);
    report.check(gclk == expect_high, $sformatf("o_clk %b, expected %b", gclk, expect_high));
  end

  initial begin
    report          = new("ita_clock_gate");
    expected_pulses = 0;
    pulses          = 0;
    en              = 1'b0;
    test_en         = 1'b0;
    @(posedge clk);
    #1;
    pulses          = 0;
    expected_pulses = 0;
    for (int unsigned i = 0; i < NUM_CYCLES; i++) begin
      // Change somewhere in the cycle but never exactly at an edge.
      repeat ($urandom_range(PERIOD_PS / 2 - 10, 10)) #1;
      en      = ($urandom_range(1) == 1);
      test_en = ($urandom_range(9) == 0);
      @(posedge clk);
      #1;
    end
    #(PERIOD_PS);
    report.check(pulses == expected_pulses, $sformatf(
                 "%0d gated pulses, expected %0d", pulses, expected_pulses));
    report.finish();
  end

  initial begin
    repeat (NUM_CYCLES + 1000) @(posedge clk);
    report.fail("watchdog");
    report.finish();
  end

endmodule
