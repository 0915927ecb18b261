// ita_rep_probe: passive monitor bound into ita_replicator (ports named in the multicast
// replicator chapter, "Ports"): reports every hand-off it takes (the packet's bus tag) and
// every copy it sends (first flag, the copy count N, queue, mirror flag) to
// ita_env_pkg::ita_rep_obs. Drives nothing.
`timescale 1ps / 1ps
module ita_rep_probe (
    input logic                   clk,        // core clock
    input logic                   rst_n,      // core reset, synchronized
    input logic                   rep_valid,  // hand-off valid
    input logic                   rep_ready,  // hand-off taken
    input ita_pkg::ita_rep_req_t  rep,        // hand-off
    input logic                   cpy_valid,  // copy valid
    input logic                   cpy_ready,  // copy taken
    input ita_pkg::ita_copy_req_t cpy         // copy
);
  // From random initial state the units run before the first reset: only what follows it is
  // reported.
  bit reset_seen = 1'b0;
  initial ita_env_pkg::ita_rep_obs::bound = 1'b1;
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_n === 1'b1 && rep_valid === 1'b1 && rep_ready === 1'b1) begin
      ita_env_pkg::ita_rep_obs::handoff(rep.tag);
    end
    if (reset_seen && rst_n === 1'b1 && cpy_valid === 1'b1 && cpy_ready === 1'b1) begin
      ita_env_pkg::ita_rep_obs::copy(cpy.first, int'(cpy.copies), int'(cpy.qid), cpy.mirror);
    end
  end
endmodule
