// ita_acl_direct: direct compare of a small ACL table (ACL chapter, "Direct compare"). R4 rows
// of 184-bit value and mask in flops and a valid bit per rule; in cycle P1 every row compares
// its value and mask with its key half (key bits 183:0; rows W .. R4-1 with the IPv6 key: bits
// 367:184), and the match bit of rule r is its valid bit AND its row's compare (IPv6 key: rows r
// and r + W, rules below W only). A rule is written in one cycle (i_we): row r, with the IPv6
// key also row r + W with the high halves; a lookup whose P1 is that cycle sees the old rule.
// The rule's profile index is passed on ACL_PROF_DELAY cycles after its rule write, when the
// lookups that compared the old rule have read their profile index (P4).
// Latency: o_match 1 cycle after i_key (P1 to P2); o_prof_we ACL_PROF_DELAY cycles after
// i_prof_we. Handshakes: none (i_we always taken, also in a cycle with a lookup).
module ita_acl_direct
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter  ita_cfg_t    CFG  = ITA_CFG_LAB_MIN,
    localparam int unsigned R4   = acl_rules4(CFG),
    localparam int unsigned RI_W = $clog2(R4)
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_ipv6,        // IPv6 key (quasi-static)
    // lookup, cycle P1
    input  logic                     i_key_valid,   // i_key holds a packet's key
    input  logic [   ACL_KEY6_W-1:0] i_key,         // IPv4 key in bits 183:0
    output logic [           R4-1:0] o_match,       // cycle P2
    // rule write
    input  logic                     i_we,
    input  logic [         RI_W-1:0] i_rule,
    input  logic                     i_valid,
    input  logic [   ACL_KEY6_W-1:0] i_value,       // IPv4 key: 183:0
    input  logic [   ACL_KEY6_W-1:0] i_mask,
    // profile index of the written rule, passed on after ACL_PROF_DELAY cycles
    input  logic                     i_prof_we,
    input  logic [         RI_W-1:0] i_prof_rule,
    input  logic [ACL_PROFILE_W-1:0] i_prof_index,
    output logic                     o_prof_we,
    output logic [         RI_W-1:0] o_prof_rule,
    output logic [ACL_PROFILE_W-1:0] o_prof_index
);

  localparam int unsigned W = R4 / 2;
  localparam int unsigned HALF_W = ACL_KEY4_W;

  if (R4 < 4 || !ita_is_pow2(R4) || R4 > ACL_DIRECT_MAX_RULES) begin : g_check_rules
    $error(
        "%m: %0d ACL rules: the direct compare takes a power of two from 4 to %0d",
        R4,
        ACL_DIRECT_MAX_RULES
    );
  end
  if (ACL_PROF_DELAY != 3) begin : g_check_delay
    $error("%m: the profile write must follow the rule write by the P1-to-P4 distance, 3");
  end

  // ------------------------------------------------------------------------------------------
  // Rule registers
  // ------------------------------------------------------------------------------------------

  logic [R4-1:0][HALF_W-1:0] value_r;
  logic [R4-1:0][HALF_W-1:0] mask_r;
  logic [R4-1:0]             valid_r;
  logic [R4-1:0]             row_we;
  logic [R4-1:0]             row_hi;  // the row takes the high halves (IPv6 key, rows W up)

  for (genvar j = 0; j < R4; j++) begin : g_row_we
    assign row_hi[j] = i_ipv6 && (j >= W);
    assign row_we[j] = i_we && (i_ipv6 ? (i_rule == RI_W'(j % W)) : (i_rule == RI_W'(j)));
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < R4; j++) begin
      if (row_we[j]) begin
        value_r[j] <= row_hi[j] ? i_value[ACL_KEY6_W-1:HALF_W] : i_value[HALF_W-1:0];
        mask_r[j]  <= row_hi[j] ? i_mask[ACL_KEY6_W-1:HALF_W] : i_mask[HALF_W-1:0];
      end
    end
  end

  // With the IPv6 key the row of the high half carries no rule: its valid bit is cleared, so
  // that every rule invalid leaves every valid bit clear in both modes.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      for (int unsigned j = 0; j < R4; j++) begin
        if (row_we[j]) begin
          valid_r[j] <= i_valid && !row_hi[j];
        end
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // P1: one masked compare per row, the rules' match bits
  // ------------------------------------------------------------------------------------------

  logic [R4-1:0] row_hit;
  logic [R4-1:0] match;

  for (genvar j = 0; j < R4; j++) begin : g_cmp
    logic [HALF_W-1:0] key_half;
    assign key_half   = row_hi[j] ? i_key[ACL_KEY6_W-1:HALF_W] : i_key[HALF_W-1:0];
    assign row_hit[j] = ((key_half ^ value_r[j]) & mask_r[j]) == '0;
  end

  for (genvar r = 0; r < R4; r++) begin : g_match
    if (r < W) begin : g_low
      assign match[r] = valid_r[r] && row_hit[r] && (!i_ipv6 || row_hit[r+W]);
    end else begin : g_high
      assign match[r] = !i_ipv6 && valid_r[r] && row_hit[r];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_key_valid) begin
      o_match <= match;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Profile index, ACL_PROF_DELAY cycles after the rule write
  // ------------------------------------------------------------------------------------------

  logic [ACL_PROF_DELAY-1:0]                    prof_we_r;
  logic [ACL_PROF_DELAY-1:0][         RI_W-1:0] prof_rule_r;
  logic [ACL_PROF_DELAY-1:0][ACL_PROFILE_W-1:0] prof_index_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_we_r <= '0;
    end else begin
      prof_we_r <= {prof_we_r[ACL_PROF_DELAY-2:0], i_prof_we};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_prof_we) begin
      prof_rule_r[0]  <= i_prof_rule;
      prof_index_r[0] <= i_prof_index;
    end
  end

  for (genvar d = 1; d < ACL_PROF_DELAY; d++) begin : g_prof_pipe
    always_ff @(posedge i_clk) begin
      if (prof_we_r[d-1]) begin
        prof_rule_r[d]  <= prof_rule_r[d-1];
        prof_index_r[d] <= prof_index_r[d-1];
      end
    end
  end

  assign o_prof_we    = prof_we_r[ACL_PROF_DELAY-1];
  assign o_prof_rule  = prof_rule_r[ACL_PROF_DELAY-1];
  assign o_prof_index = prof_index_r[ACL_PROF_DELAY-1];

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Old rule with old profile, new rule with new profile: every profile write is the one
  // requested with a rule write of the same rule ACL_PROF_DELAY cycles before.
  property p_prof_after_rule;
    @(posedge i_clk) disable iff (!i_rst_n) o_prof_we |-> ($past(
        i_we, ACL_PROF_DELAY
    ) && ($past(
        i_rule, ACL_PROF_DELAY
    ) == o_prof_rule));
  endproperty
  a_prof_after_rule :
  assert property (p_prof_after_rule);

  property p_prof_with_rule;
    @(posedge i_clk) disable iff (!i_rst_n) i_prof_we |-> i_we && (i_prof_rule == i_rule);
  endproperty
  a_prof_with_rule :
  assert property (p_prof_with_rule);

  // With the IPv6 key only the rules below W are written.
  property p_rule_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_we |-> (!i_ipv6 || (32'(i_rule) < W));
  endproperty
  a_rule_range :
  assert property (p_rule_range);
`endif

endmodule
