// ita_queue_probe: passive monitor bound into ita_queue_manager (o_q_nonempty and o_q_cells,
// interfaces chapter "Queues: dequeue"): copies the non-empty flag of every queue and the count
// of free copy descriptors into ita_env_pkg::ita_queue_occ at each core-clock edge, and the
// number of queues whose cell occupancy is not zero (the leak check compares it with its reset
// value). Drives nothing.
`timescale 1ps / 1ps
module ita_queue_probe #(
    parameter int unsigned NQ    = 72,  // queues of the configuration
    parameter int unsigned QPP   = 8,   // queues per port
    parameter int unsigned OCC_W = 18   // cell occupancy width
) (
    input logic             clk,             // core clock
    input logic             rst_n,           // core reset, synchronized
    input logic [   NQ-1:0] q_nonempty,      // a queue holds a packet not yet dequeued
    input logic [OCC_W-1:0] q_cells   [NQ],  // cells charged to each queue
    input logic [     31:0] cd_free          // free copy descriptors
);
  initial ita_env_pkg::ita_queue_occ::qpp = QPP;
  always @(posedge clk) begin
    int unsigned held;
    held = 0;
    for (int unsigned q = 0; q < NQ; q++) begin
      ita_env_pkg::ita_queue_occ::update(q, rst_n === 1'b1 && q_nonempty[q] === 1'b1);
      if (rst_n === 1'b1 && q_cells[q] !== '0) held++;
    end
    ita_env_pkg::ita_queue_occ::copy_descs_free      = cd_free;
    ita_env_pkg::ita_queue_occ::queues_holding_cells = held;
  end
endmodule
