// ita_acl_match: the ternary match of the ACL stage (ACL chapter, "Structure" and "Lookup
// pipeline"). Chunk memories (acl_direct(CFG) clear): the key is cut into NS chunks of CW bits;
// chunk memory s (2**CW entries of W rule bits, one ita_ram_1p) holds at entry v the rules whose
// value and mask accept v in that chunk (IPv4 key: memories 0 .. NC4-1 serve rules 0 .. W-1,
// NC4 .. NS-1 rules W .. 2W-1; IPv6 key: all NS memories serve rules 0 .. W-1); the update port
// does read-modify-writes of one entry in all memories in cycles without a lookup, and the rule
// under update is matched by its old value and mask until every entry is rewritten (override).
// Direct compare (acl_direct(CFG) set): ita_acl_direct compares every rule in P1 and takes a
// rule write (the update port's write) in one cycle. Stages: A key and addresses registered,
// P1 memory access or direct compare, P2 read data or match bits registered, P3 AND of the
// chunk vectors and priority encoder (lowest rule wins), P4 action profile. A lookup sees the
// old or the new rule. Latency: 5 cycles from i_valid (cycle A) to o_res_valid (A+5), one
// packet per cycle, in both structures. Handshakes: i_valid one per packet (always taken);
// o_up_grant the cycle the update request is taken.
module ita_acl_match
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter  ita_cfg_t    CFG  = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned R4   = acl_rules4(CFG),
    localparam int unsigned RI_W = $clog2(R4),
    localparam int unsigned CW   = acl_chunk_w(CFG)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // packets, cycle A
    input  logic                                i_valid,        // one per parse result
    input  logic                                i_lookup,       // with i_valid: look it up
    input  ita_pkt_tag_t                        i_tag,
    input  logic                                i_mirror_ok,
    input  ita_port_t                           i_mirror_port,
    input  ita_acl_key6_t                       i_key6,
    input  ita_acl_key4_t                       i_key4,
    input  logic                                i_ipv6,         // IPv6 key (quasi-static)
    // update port: one entry of every chunk memory per access
    input  logic                                i_up_req,
    input  logic                                i_up_we,        // write back / write the rule
    input  logic            [           CW-1:0] i_up_entry,
    output logic                                o_up_grant,
    input  logic                                i_up_clear,     // the read clears the entry
    input  logic            [         RI_W-1:0] i_up_rule,      // rule being rewritten
    input  logic                                i_up_valid,     // its new valid bit
    input  logic            [   ACL_KEY6_W-1:0] i_up_value,     // its new value (IPv4: 183:0)
    input  logic            [   ACL_KEY6_W-1:0] i_up_mask,
    // old rule, matched directly while i_ovr_active
    input  logic                                i_ovr_active,
    input  logic            [         RI_W-1:0] i_ovr_rule,
    input  logic                                i_ovr_valid,
    input  logic            [   ACL_KEY6_W-1:0] i_ovr_value,
    input  logic            [   ACL_KEY6_W-1:0] i_ovr_mask,
    input  logic            [ACL_PROFILE_W-1:0] i_ovr_profile,
    // profile index of a rule
    input  logic                                i_prof_we,
    input  logic            [         RI_W-1:0] i_prof_rule,
    input  logic            [ACL_PROFILE_W-1:0] i_prof_index,
    input  ita_acl_action_t [ ACL_PROFILES-1:0] i_profiles,
    // result, cycle A+5
    output logic                                o_res_valid,
    output ita_acl_result_t                     o_res
);

  localparam bit DIRECT = acl_direct(CFG);  // direct compare, no chunk memories
  localparam int unsigned W = R4 / 2;  // rule bits per chunk memory
  localparam int unsigned COL_W = $clog2(W);
  localparam int unsigned D = 1 << CW;  // entries per chunk memory
  localparam int unsigned NC4 = ACL_KEY4_W / CW;  // chunks of the IPv4 key
  localparam int unsigned NS = 2 * NC4;  // chunk memories, chunks of the IPv6 key

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (R4 < 4 || !ita_is_pow2(R4) || R4 > (1 << ACL_RULE_W)) begin : g_check_rules
    $error("%m: %0d ACL rules: a power of two from 4 to %0d is required", R4, 1 << ACL_RULE_W);
  end
  if (NC4 * CW != ACL_KEY4_W || 2 * ACL_KEY4_W != ACL_KEY6_W) begin : g_check_chunks
    $error("%m: chunk width %0d does not divide the %0d-bit key", CW, ACL_KEY4_W);
  end
  // Chunk memories only where they map to macros; a table whose chunk memories would be flops
  // takes the direct compare (ACL chapter, "Structure", threshold).
  if (!DIRECT && (D * W <= ita_ram_pkg::FLOP_MIN_MACRO_BITS)) begin : g_check_structure
    $error(
        "%m: %0d rules: chunk memories of %0d bits would be flops; direct compare expected",
        R4,
        D * W
    );
  end
  if (DIRECT && (R4 > ACL_DIRECT_MAX_RULES)) begin : g_check_direct
    $error("%m: %0d rules: the direct compare takes at most %0d", R4, ACL_DIRECT_MAX_RULES);
  end

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  logic                                                lookup_a;
  logic         [   ACL_KEY6_W-1:0]                    key_a;
  logic                                                ovr_active;  // never with DIRECT
  // P1
  logic                                                p1_valid_r;
  logic                                                p1_lookup_r;
  ita_pkt_tag_t                                        p1_tag_r;
  logic                                                p1_mirror_ok_r;
  ita_port_t                                           p1_mirror_port_r;
  logic         [   ACL_KEY6_W-1:0]                    p1_key_r;
  logic                                                p1_ovr_hit;
  // P2
  logic                                                p2_valid_r;
  logic                                                p2_lookup_r;
  ita_pkt_tag_t                                        p2_tag_r;
  logic                                                p2_mirror_ok_r;
  ita_port_t                                           p2_mirror_port_r;
  logic                                                p2_ovr_sel_r;
  logic         [         RI_W-1:0]                    p2_ovr_rule_r;
  logic                                                p2_ovr_hit_r;
  logic         [ACL_PROFILE_W-1:0]                    p2_ovr_prof_r;
  // P3
  logic                                                p3_valid_r;
  logic                                                p3_lookup_r;
  ita_pkt_tag_t                                        p3_tag_r;
  logic                                                p3_mirror_ok_r;
  ita_port_t                                           p3_mirror_port_r;
  logic                                                p3_ovr_sel_r;
  logic         [         RI_W-1:0]                    p3_ovr_rule_r;
  logic                                                p3_ovr_hit_r;
  logic         [ACL_PROFILE_W-1:0]                    p3_ovr_prof_r;
  logic         [           R4-1:0]                    struct_match;  // of the structure
  logic         [           R4-1:0]                    match;
  logic                                                p3_hit;
  logic         [         RI_W-1:0]                    p3_rule;
  // P4
  logic                                                p4_valid_r;
  logic                                                p4_hit_r;
  logic         [         RI_W-1:0]                    p4_rule_r;
  logic                                                p4_use_ovr_r;
  logic         [ACL_PROFILE_W-1:0]                    p4_ovr_prof_r;
  ita_pkt_tag_t                                        p4_tag_r;
  logic                                                p4_mirror_ok_r;
  ita_port_t                                           p4_mirror_port_r;
  logic         [ACL_PROFILE_W-1:0]                    p4_prof;
  // Profile index of every rule, and its write (direct compare: delayed by ita_acl_direct).
  logic         [           R4-1:0][ACL_PROFILE_W-1:0] prof_r;
  logic                                                prof_we;
  logic         [         RI_W-1:0]                    prof_rule;
  logic         [ACL_PROFILE_W-1:0]                    prof_index;

  // ------------------------------------------------------------------------------------------
  // Cycle A: key of the mode, registered for P1
  // ------------------------------------------------------------------------------------------

  assign lookup_a   = i_valid && i_lookup;
  assign key_a      = i_ipv6 ? ACL_KEY6_W'(i_key6) : ACL_KEY6_W'(i_key4);
  assign ovr_active = !DIRECT && i_ovr_active;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p1_valid_r  <= 1'b0;
      p1_lookup_r <= 1'b0;
    end else begin
      p1_valid_r  <= i_valid;
      p1_lookup_r <= lookup_a;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      p1_tag_r         <= i_tag;
      p1_mirror_ok_r   <= i_mirror_ok;
      p1_mirror_port_r <= i_mirror_port;
      p1_key_r         <= key_a;
    end
  end

  // The override state is sampled in the cycle of the memory access: a lookup that reads the
  // memories while the update port is still rewriting them takes the old rule's compare.
  assign p1_ovr_hit = !DIRECT && i_ovr_valid && (((p1_key_r ^ i_ovr_value) & i_ovr_mask) == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p2_valid_r  <= 1'b0;
      p2_lookup_r <= 1'b0;
    end else begin
      p2_valid_r  <= p1_valid_r;
      p2_lookup_r <= p1_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p1_valid_r) begin
      p2_tag_r         <= p1_tag_r;
      p2_mirror_ok_r   <= p1_mirror_ok_r;
      p2_mirror_port_r <= p1_mirror_port_r;
      p2_ovr_sel_r     <= ovr_active;
      p2_ovr_rule_r    <= i_ovr_rule;
      p2_ovr_hit_r     <= p1_ovr_hit;
      p2_ovr_prof_r    <= i_ovr_profile;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p3_valid_r  <= 1'b0;
      p3_lookup_r <= 1'b0;
    end else begin
      p3_valid_r  <= p2_valid_r;
      p3_lookup_r <= p2_lookup_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p2_valid_r) begin
      p3_tag_r         <= p2_tag_r;
      p3_mirror_ok_r   <= p2_mirror_ok_r;
      p3_mirror_port_r <= p2_mirror_port_r;
      p3_ovr_sel_r     <= p2_ovr_sel_r;
      p3_ovr_rule_r    <= p2_ovr_rule_r;
      p3_ovr_hit_r     <= p2_ovr_hit_r;
      p3_ovr_prof_r    <= p2_ovr_prof_r;
    end
  end

  if (!DIRECT) begin : g_chunks
    // ----------------------------------------------------------------------------------------
    // Chunk memories. Cycle A: chunk addresses of the mode's key, request registers
    // ----------------------------------------------------------------------------------------

    logic [NS-1:0][CW-1:0] addr_a;
    // Memory request registers (every macro pin from a register).
    logic                  req_en_r;
    logic                  req_we_r;
    logic [NS-1:0][CW-1:0] req_addr_r;
    logic [NS-1:0][ W-1:0] rdata;
    logic [NS-1:0][ W-1:0] vec_r;
    logic [NS-1:0][ W-1:0] vec_nxt;
    logic                  p1_uprd_r;
    logic [CW-1:0]         p1_entry_r;
    logic                  p2_uprd_r;
    logic [CW-1:0]         p2_entry_r;
    logic [   1:0][ W-1:0] half_match;

    assign o_up_grant = i_up_req && !lookup_a;  // a lookup always has the memories

    for (genvar s = 0; s < NS; s++) begin : g_addr
      assign addr_a[s] = i_ipv6 ? key_a[s*CW+:CW] : key_a[(s%NC4)*CW+:CW];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        req_en_r  <= 1'b0;
        p1_uprd_r <= 1'b0;
        p2_uprd_r <= 1'b0;
      end else begin
        req_en_r  <= lookup_a || o_up_grant;
        p1_uprd_r <= o_up_grant && !i_up_we;
        p2_uprd_r <= p1_uprd_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (lookup_a) begin
        req_we_r   <= 1'b0;
        req_addr_r <= addr_a;
      end else if (o_up_grant) begin
        req_we_r   <= i_up_we;
        req_addr_r <= {NS{i_up_entry}};
      end
    end

    always_ff @(posedge i_clk) begin
      if (o_up_grant) begin
        p1_entry_r <= i_up_entry;
      end
      if (p1_uprd_r) begin
        p2_entry_r <= p1_entry_r;
      end
    end

    // ----------------------------------------------------------------------------------------
    // P1: memory access
    // ----------------------------------------------------------------------------------------

    for (genvar s = 0; s < NS; s++) begin : g_mem
      ita_ram_1p #(
          .DEPTH   (D),
          .WIDTH   (W),
          .LATENCY (1),
          .REQ_PIPE(1'b0)
      ) u_chunk (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_en   (req_en_r),
          .i_we   (req_we_r),
          .i_addr (req_addr_r[s]),
          .i_wdata(vec_r[s]),
          .o_rdata(rdata[s])
      );
    end

    // ----------------------------------------------------------------------------------------
    // P2: read data registered; an update read gets the rule's new column before it is
    // written back from the same register
    // ----------------------------------------------------------------------------------------

    // Entry d with bit col replaced by b.
    function automatic logic [W-1:0] set_col(logic [W-1:0] d, logic [COL_W-1:0] col, logic b);
      logic [W-1:0] onehot;
      onehot = W'(1) << col;
      return (d & ~onehot) | ({W{b}} & onehot);
    endfunction

    for (genvar s = 0; s < NS; s++) begin : g_modify
      localparam int unsigned HALF = s / NC4;
      logic [CW-1:0] value_chunk;
      logic [CW-1:0] mask_chunk;
      logic          in_rule;
      logic          new_bit;
      assign value_chunk = i_ipv6 ? i_up_value[s*CW+:CW] : i_up_value[(s%NC4)*CW+:CW];
      assign mask_chunk = i_ipv6 ? i_up_mask[s*CW+:CW] : i_up_mask[(s%NC4)*CW+:CW];
      assign in_rule = i_ipv6 || (32'(i_up_rule[RI_W-1]) == HALF);
      assign new_bit = i_up_valid && (((p2_entry_r ^ value_chunk) & mask_chunk) == '0);
      assign vec_nxt[s] = (p2_uprd_r && i_up_clear) ? '0 : (p2_uprd_r && in_rule) ? set_col(
          rdata[s], i_up_rule[COL_W-1:0], new_bit
      ) : rdata[s];
    end

    always_ff @(posedge i_clk) begin
      if (p2_lookup_r || p2_uprd_r) begin
        vec_r <= vec_nxt;
      end
    end

    // ----------------------------------------------------------------------------------------
    // P3: AND of the chunk vectors
    // ----------------------------------------------------------------------------------------

    for (genvar h = 0; h < 2; h++) begin : g_half
      for (genvar c = 0; c < W; c++) begin : g_col
        logic [NC4-1:0] bits;
        for (genvar k = 0; k < NC4; k++) begin : g_bit
          assign bits[k] = vec_r[h*NC4+k][c];
        end
        assign half_match[h][c] = &bits;
      end
    end

    assign struct_match = i_ipv6 ? R4'(half_match[0] & half_match[1])
                                 : {half_match[1], half_match[0]};
    assign prof_we = i_prof_we;
    assign prof_rule = i_prof_rule;
    assign prof_index = i_prof_index;
  end else begin : g_direct
    // ----------------------------------------------------------------------------------------
    // Direct compare: P1 compare of every rule, P2 match bits, P3 register; the update port's
    // write is the one-cycle rule write, never refused
    // ----------------------------------------------------------------------------------------

    logic [R4-1:0] p2_match;
    logic [R4-1:0] p3_match_r;

    assign o_up_grant = i_up_req;

    ita_acl_direct #(
        .CFG(CFG)
    ) u_direct (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_ipv6      (i_ipv6),
        .i_key_valid (p1_valid_r),
        .i_key       (p1_key_r),
        .o_match     (p2_match),
        .i_we        (i_up_req && i_up_we),
        .i_rule      (i_up_rule),
        .i_valid     (i_up_valid),
        .i_value     (i_up_value),
        .i_mask      (i_up_mask),
        .i_prof_we   (i_prof_we),
        .i_prof_rule (i_prof_rule),
        .i_prof_index(i_prof_index),
        .o_prof_we   (prof_we),
        .o_prof_rule (prof_rule),
        .o_prof_index(prof_index)
    );

    always_ff @(posedge i_clk) begin
      if (p2_valid_r) begin
        p3_match_r <= p2_match;
      end
    end

    assign struct_match = p3_match_r;

    // The chunk loop's entry and clear, and the override's old rule, have no use here.
    logic unused_direct;
    assign unused_direct = ^{i_up_entry, i_up_clear, i_ovr_active, i_ovr_valid, i_ovr_value,
                             i_ovr_mask};
  end

  // ------------------------------------------------------------------------------------------
  // P3: override, priority encoder
  // ------------------------------------------------------------------------------------------

  always_comb begin : p_match
    match = struct_match;
    if (p3_ovr_sel_r) begin
      match[p3_ovr_rule_r] = p3_ovr_hit_r;
    end
    if (!p3_lookup_r) begin
      match = '0;
    end
  end

  ita_acl_prio #(
      .N(R4)
  ) u_prio (
      .i_req  (match),
      .o_any  (p3_hit),
      .o_index(p3_rule)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      p4_valid_r <= 1'b0;
    end else begin
      p4_valid_r <= p3_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p3_valid_r) begin
      p4_hit_r         <= p3_hit;
      p4_rule_r        <= p3_rule;
      p4_use_ovr_r     <= p3_ovr_sel_r && (p3_rule == p3_ovr_rule_r);
      p4_ovr_prof_r    <= p3_ovr_prof_r;
      p4_tag_r         <= p3_tag_r;
      p4_mirror_ok_r   <= p3_mirror_ok_r;
      p4_mirror_port_r <= p3_mirror_port_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // P4: action profile of the matched rule
  // ------------------------------------------------------------------------------------------

  // A profile index written at the end of an update serves the lookups that read the
  // memories after the override ended; those that read them before take the old index that
  // the override carried. Direct compare: the index arrives ACL_PROF_DELAY cycles after its
  // rule write, after the lookups that compared the old rule have read the old index.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_r <= '0;
    end else if (prof_we) begin
      prof_r[prof_rule] <= prof_index;
    end
  end

  assign p4_prof = p4_use_ovr_r ? p4_ovr_prof_r : prof_r[p4_rule_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_res_valid <= 1'b0;
    end else begin
      o_res_valid <= p4_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (p4_valid_r) begin
      o_res.tag         <= p4_tag_r;
      o_res.hit         <= p4_hit_r;
      o_res.rule        <= ACL_RULE_W'(p4_rule_r);
      o_res.action      <= p4_hit_r ? i_profiles[p4_prof] : '0;
      o_res.mirror_ok   <= p4_mirror_ok_r;
      o_res.mirror_port <= p4_mirror_port_r;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The update port never takes the chunk memories from a lookup.
  property p_grant_idle;
    @(posedge i_clk) disable iff (!i_rst_n) o_up_grant |-> (DIRECT || !lookup_a);
  endproperty
  a_grant_idle :
  assert property (p_grant_idle);

  // The rule under update is a rule of the key mode.
  property p_ovr_rule;
    @(posedge i_clk) disable iff (!i_rst_n) i_ovr_active |-> (!i_ipv6 || (32'(i_ovr_rule) < W));
  endproperty
  a_ovr_rule :
  assert property (p_ovr_rule);

  // The direct compare writes a rule in one cycle: no override.
  if (DIRECT) begin : g_direct_checks
    property p_no_ovr_direct;
      @(posedge i_clk) disable iff (!i_rst_n) !i_ovr_active;
    endproperty
    a_no_ovr_direct :
    assert property (p_no_ovr_direct);
  end

  // A miss carries rule 0; a result follows every packet by five cycles.
  property p_result;
    @(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##5 o_res_valid;
  endproperty
  a_result :
  assert property (p_result);

  property p_miss_rule;
    @(posedge i_clk) disable iff (!i_rst_n) (p4_valid_r && !p4_hit_r) |-> (p4_rule_r == '0);
  endproperty
  a_miss_rule :
  assert property (p_miss_rule);
`endif

endmodule
