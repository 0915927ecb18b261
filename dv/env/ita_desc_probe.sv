// ita_desc_probe: passive monitor bound into ita_queue_desc_free (the queue manager's copy
// descriptor free list): counts the descriptors taken (i_alloc) less those given back (i_free)
// since the last core reset into ita_env_pkg::ita_queue_occ, the environment's own count of
// copy descriptors in use; a release with none in use is counted as an error there. The
// count is the testbench's, from the list's handshakes, not the list's internal state.
// Drives nothing.
`timescale 1ps / 1ps
module ita_desc_probe (
    input logic clk,       // core clock
    input logic rst_n,     // core reset, synchronized
    input logic alloc,     // a descriptor taken
    input logic free_desc  // a descriptor given back
);
  always @(posedge clk) begin
    if (rst_n !== 1'b1) ita_env_pkg::ita_queue_occ::desc_reset();
    else ita_env_pkg::ita_queue_occ::desc_event(alloc === 1'b1, free_desc === 1'b1);
  end
endmodule
