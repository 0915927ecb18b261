// ita_em_probe: passive monitor bound into ita_exact_match (request port named in the
// interfaces chapter): reports every lookup request to ita_env_pkg::ita_probe with the
// testbench's core-cycle number. Drives nothing.
`timescale 1ps / 1ps
module ita_em_probe (
    input logic clk,       // core clock
    input logic rst_n,     // core reset, synchronized
    input logic req_valid  // lookup request (valid only, one per cycle at most)
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && req_valid === 1'b1) begin
      ita_env_pkg::ita_probe::em_request(ita_tb_top.core_cycle);
    end
  end
endmodule
