// ita_queue_probe: passive monitor bound into ita_queue_manager (o_q_nonempty and o_q_cells,
// interfaces chapter "Queues: dequeue"): copies the non-empty flag of every queue, the count
// of free copy descriptors and the buffer manager's free-cell count (the unit's i_free_cells,
// the buffer manager's o_free_cells) into ita_env_pkg::ita_queue_occ at each core-clock edge,
// the number of queues whose cell occupancy is not zero (the leak check compares it with its
// reset value), and the last cycle with no free cell or no free copy descriptor. Drives
// nothing.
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
    input logic [     31:0] cd_free,         // free copy descriptors
    input logic [     31:0] free_cells       // free cells of the buffer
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
    ita_env_pkg::ita_queue_occ::free_cells           = free_cells;
    ita_env_pkg::ita_queue_occ::cells_seen           = 1'b1;
    if (rst_n === 1'b1 && (free_cells == 0 || cd_free == 0))
      ita_env_pkg::ita_queue_occ::last_exhausted_cycle = ita_tb_top.core_cycle;
  end
endmodule
