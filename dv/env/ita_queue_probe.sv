// ita_queue_probe: passive monitor bound into ita_queue_manager (o_q_nonempty, interfaces
// chapter "Queues: dequeue"): copies the non-empty flag of every queue and the count of free
// copy descriptors into ita_env_pkg::ita_queue_occ at each core-clock edge. Drives nothing.
`timescale 1ps / 1ps
module ita_queue_probe #(
    parameter int unsigned NQ  = 72,  // queues of the configuration
    parameter int unsigned QPP = 8    // queues per port
) (
    input logic          clk,         // core clock
    input logic          rst_n,       // core reset, synchronized
    input logic [NQ-1:0] q_nonempty,  // a queue holds a packet not yet dequeued
    input logic [  31:0] cd_free      // free copy descriptors
);
  initial ita_env_pkg::ita_queue_occ::qpp = QPP;
  always @(posedge clk) begin
    for (int unsigned q = 0; q < NQ; q++) begin
      ita_env_pkg::ita_queue_occ::update(q, rst_n === 1'b1 && q_nonempty[q] === 1'b1);
    end
    ita_env_pkg::ita_queue_occ::copy_descs_free = cd_free;
  end
endmodule
