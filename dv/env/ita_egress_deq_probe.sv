// ita_egress_deq_probe: passive recorder bound into ita_egress_dispatcher: the time of every
// dequeue descriptor (i_deq_valid) for the egress port ita_probe::watch_port, in arrival order,
// into ita_probe::watch_deq_t (egress_port_reset_tail). Drives nothing.
`timescale 1ps / 1ps
module ita_egress_deq_probe #(
    parameter int unsigned QPP = 8  // queues per port
) (
    input logic              clk,        // core clock
    input logic              rst_n,      // core reset, synchronized
    input logic              deq_valid,  // a descriptor arrives
    input ita_pkg::ita_qid_t deq_qid     // its queue
);
  always @(posedge clk) begin
    if (rst_n === 1'b1 && deq_valid === 1'b1 && ita_env_pkg::ita_probe::watch_port >= 0) begin
      if (int'(deq_qid) / int'(QPP) == ita_env_pkg::ita_probe::watch_port)
        ita_env_pkg::ita_probe::watch_deq_t.push_back($realtime);
    end
  end
endmodule
