// ita_acl_probe: passive monitor bound into ita_action_resolver at its ternary ACL input (ACL
// chapter, "Lookup pipeline"): reports every ACL result (tag, matched rule or -1) and the
// cycles with a parse result offered and taken to ita_env_pkg::ita_probe. Drives nothing.
`timescale 1ps / 1ps
module ita_acl_probe (
    input logic                         clk,          // core clock
    input logic                         rst_n,        // core reset, synchronized
    input logic                         parse_valid,  // resolver input offered
    input logic                         parse_ready,
    input logic                         acl_valid,    // ACL result
    input ita_acl_pkg::ita_acl_result_t acl
);
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if (parse_valid === 1'b1) ita_env_pkg::ita_probe::acl_offered(parse_ready === 1'b1);
      if (acl_valid === 1'b1) begin
        ita_env_pkg::ita_probe::acl_result(int'(acl.tag), acl.hit ? int'(acl.rule) : -1);
      end
    end
  end
endmodule
