// ita_lb_choice: the member choice of a load-balancing group (load-balancing chapter, "ECMP",
// member choice; the same rule for link aggregation): the bucket's member when it is enabled,
// otherwise the first enabled member after it in the order member + 1, member + 2, ... modulo
// MEMBERS (failover), and empty when no member is enabled.
// Latency: combinational (a rotation, a priority encoder and an add of log2(MEMBERS) bits).
// Handshakes: none.
module ita_lb_choice #(
    parameter  int unsigned MEMBERS  = 16,
    localparam int unsigned MEMBER_W = $clog2(MEMBERS)
) (
    input  logic [ MEMBERS-1:0] i_enabled,  // members that may be chosen
    input  logic [MEMBER_W-1:0] i_member,   // the bucket's member
    output logic [MEMBER_W-1:0] o_member,   // the chosen member (meaningless when empty)
    output logic                o_empty     // no member enabled
);

  if (MEMBERS < 2 || (MEMBERS & (MEMBERS - 1)) != 0) begin : g_check_members
    $error("%m: %0d members: a power of two of at least 2 required", MEMBERS);
  end

  logic [ MEMBERS-1:0] after;  // enabled, rotated so that bit i is member i_member + 1 + i
  logic [MEMBER_W-1:0] next_ofs;  // first set bit of after

  always_comb begin
    for (int unsigned i = 0; i < MEMBERS; i++) begin
      after[i] = i_enabled[MEMBER_W'(32'(i_member)+1+i)];
    end
  end

  // Priority encoder: the lowest set bit wins.
  always_comb begin
    next_ofs = '0;
    for (int i = MEMBERS - 1; i >= 0; i--) begin
      if (after[i]) next_ofs = MEMBER_W'(i);
    end
  end

  assign o_member = i_enabled[i_member] ? i_member : MEMBER_W'(i_member + 1'b1 + next_ofs);
  assign o_empty  = (i_enabled == '0);

endmodule
