// ita_pause_probe: passive checker bound into ita_egress_dispatcher (egress dispatcher chapter,
// "Pause": the port's pause level crosses into the core clock through a two-register
// synchronizer and stops new grants for the port). At each core-clock edge it counts, per
// port, the edges for which i_tx_pause has been high, and reports through ita_log an error
// for a dequeue request (o_deq_valid, o_deq_qid) of a queue of a port whose pause has been
// high for more than LAG edges. LAG = 6 covers the synchronizer's two registers, the
// scheduler's grant register and the dequeue register (4 edges), with two edges of margin for
// the phase of the port clock. Drives nothing.
`timescale 1ps / 1ps
module ita_pause_probe #(
    parameter int unsigned NA  = 9,  // egress ports, CPU port included
    parameter int unsigned QPP = 8,  // queues per port
    parameter int unsigned LAG = 6   // core-clock edges a grant may follow pause
) (
    input logic                       clk,        // core clock
    input logic                       rst_n,      // core reset, synchronized
    input logic              [NA-1:0] pause,      // pause levels, port clocks
    input logic                       deq_valid,  // dequeue request
    input ita_pkg::ita_qid_t          deq_qid
);
  int unsigned high_edges[NA];

  always @(posedge clk) begin
    int unsigned port;
    port = int'(deq_qid) / QPP;
    if (rst_n === 1'b1 && deq_valid === 1'b1 && port < NA && high_edges[port] > LAG) begin
      ita_env_pkg::ita_log::error(
          $sformatf(
          "dequeue of queue %0d, port %0d paused %0d cycles", int'(deq_qid), port, high_edges[port]
          ));
    end
    for (int unsigned p = 0; p < NA; p++) begin
      high_edges[p] = (pause[p] === 1'b1) ? high_edges[p] + 1 : 0;
    end
  end
endmodule
