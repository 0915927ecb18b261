// ita_em_write_probe: passive monitor bound into ita_exact_match: reports the core cycle of
// every table write of the control sequencer, a row deposit into either sub-table's pending
// register or a CAM entry write (the "deposit" of the exact-match chapter, "Idle-slot writes
// and read-after-write forwarding"), to ita_env_pkg::ita_probe. Drives nothing.
`timescale 1ps / 1ps
module ita_em_write_probe #(
    parameter int unsigned SUBS = 2  // sub-tables
) (
    input logic            clk,        // core clock
    input logic            rst_n,      // core reset, synchronized
    input logic [SUBS-1:0] dep_valid,  // row deposits
    input logic            cam_write   // CAM entry write
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && (|dep_valid === 1'b1 || cam_write === 1'b1)) begin
      ita_env_pkg::ita_probe::em_write(ita_tb_top.core_cycle);
    end
  end
endmodule
