// ita_obs_bus_probe: passive monitor bound into ita_parser (core bus input, interfaces chapter
// "Core packet bus"): reports the testbench core cycle of every accepted word that starts a
// packet, with the packet's tag, to ita_env_pkg::ita_obs_probe (the tracer's aggregator stage).
// Drives nothing.
`timescale 1ps / 1ps
module ita_obs_bus_probe (
    input logic                   clk,        // core clock
    input logic                   rst_n,      // core reset, synchronized
    input logic                   bus_valid,  // bus word valid
    input logic                   bus_ready,  // bus word taken
    input ita_pkg::ita_bus_side_t bus_side    // bus sideband
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && bus_valid === 1'b1 && bus_ready === 1'b1 && bus_side.sop === 1'b1) begin
      ita_env_pkg::ita_obs_probe::bus_sop(ita_tb_top.core_cycle, bus_side.sop_tag);
    end
  end
endmodule
