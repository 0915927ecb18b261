// ita_em_probe: passive monitor bound into ita_exact_match (request and response ports named in
// the interfaces chapter): reports every lookup request to ita_env_pkg::ita_probe with the
// testbench's core-cycle number, and, for the read-after-write check of cpu_write_race, the
// destination lookups of one watched key (ita_probe::race_key, set by the test) with their
// request cycle and the destination port and hit of their response (responses come in request
// order). Drives nothing.
`timescale 1ps / 1ps
module ita_em_probe (
    input logic                 clk,        // core clock
    input logic                 rst_n,      // core reset, synchronized
    input logic                 req_valid,  // lookup request (one per cycle at most)
    input ita_pkg::ita_em_req_t req,        // its keys
    input logic                 rsp_valid,  // lookup response, in request order
    input ita_pkg::ita_em_rsp_t rsp         // its result
);
  longint pend_cycle[$];  // requests waiting for their response: cycle, -1 if not watched
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      pend_cycle.delete();
    end else begin
      if (rsp_valid === 1'b1 && pend_cycle.size() > 0) begin
        longint c;
        c = pend_cycle.pop_front();
        if (c >= 0) ita_env_pkg::ita_probe::race_lookup(c, rsp.dst_hit, int'(rsp.dst_port));
      end
      if (req_valid === 1'b1) begin
        ita_env_pkg::ita_probe::em_request(ita_tb_top.core_cycle);
        if (ita_env_pkg::ita_probe::race_watch && req.dst_key == ita_env_pkg::ita_probe::race_key)
          pend_cycle.push_back(ita_tb_top.core_cycle);
        else pend_cycle.push_back(-1);
      end
    end
  end
endmodule
