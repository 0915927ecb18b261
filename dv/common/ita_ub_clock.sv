// ita_ub_clock: free-running clock of a unit testbench: low until PHASE_PS, then a half period
// of HALF_PS picoseconds.
module ita_ub_clock #(
    parameter int unsigned HALF_PS  = 800,
    parameter int unsigned PHASE_PS = 0
) (
    output logic o_clk
);
  initial begin
    o_clk = 1'b0;
    #(PHASE_PS);
    forever #(HALF_PS) o_clk = !o_clk;
  end
endmodule
