// ita_parser_probe: passive monitor bound into ita_parser (ports named in the interfaces
// chapter: the core bus input and the parse-result output). Reports every accepted bus word's
// sideband and data and every parse result taken (valid and ready) to ita_env_pkg::ita_probe
// with the testbench's core-cycle number, for the acceptance-rate, parse-latency and lane
// coverage figures and for the check of every packet's result against the model. Drives
// nothing.
`timescale 1ps / 1ps
module ita_parser_probe #(
    parameter int unsigned CW = 512  // core word width
) (
    input logic                                clk,           // core clock
    input logic                                rst_n,         // core reset, synchronized
    input logic                                bus_valid,     // bus word valid
    input logic                                bus_ready,     // bus word taken
    input logic                       [CW-1:0] bus_data,      // bus word
    input ita_pkg::ita_bus_side_t              bus_side,      // bus sideband
    input logic                                result_valid,  // parse result valid
    input logic                                result_ready,  // parse result taken
    input ita_pkg::ita_parse_result_t          result         // parse result
);
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (bus_valid === 1'b1 && bus_ready === 1'b1) begin
        ita_env_pkg::ita_probe::bus_word(ita_tb_top.core_cycle, bus_side);
        ita_env_pkg::ita_probe::bus_bytes(bus_side, (8 * ita_pkg::MAX_CORE_BYTES)'(bus_data));
      end else if (bus_valid === 1'b1) begin
        ita_env_pkg::ita_probe::bus_stall(ita_tb_top.core_cycle);
      end else begin
        ita_env_pkg::ita_probe::bus_idle(ita_tb_top.core_cycle);
      end
      if (result_valid === 1'b1 && result_ready === 1'b1) begin
        ita_env_pkg::ita_probe::result(ita_tb_top.core_cycle, result);
      end else if (result_valid === 1'b1) begin
        ita_env_pkg::ita_probe::result_stall(ita_tb_top.core_cycle);
      end
    end
  end
endmodule
