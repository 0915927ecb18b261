// ita_resolver_probe: passive monitor bound into ita_action_resolver (decision port named in
// the interfaces chapter): reports every decision taken by the queue manager to
// ita_env_pkg::ita_probe. Drives nothing.
`timescale 1ps / 1ps
module ita_resolver_probe (
    input logic                   clk,        // core clock
    input logic                   rst_n,      // core reset, synchronized
    input logic                   dec_valid,  // decision valid
    input logic                   dec_ready,  // decision taken
    input ita_pkg::ita_decision_t dec         // decision
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && dec_valid === 1'b1 && dec_ready === 1'b1) begin
      ita_env_pkg::ita_probe::decision(ita_tb_top.core_cycle, dec);
    end
  end
endmodule
