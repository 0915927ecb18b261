// ita_res_acl_merge: applies the ternary ACL's result to each decision before the decision
// register of the FIFO (action resolver chapter, rule 11; ACL chapter, "Priority rules").
// The ACL gives one result per parse result, in packet order, at the bridged merge (cycle E);
// decisions leave the bridged merge or the routed merge in the same order. Results wait here
// in a small flop FIFO until their decision passes; with the FIFO empty a decision that exits
// at the bridged merge takes the result of the same cycle. A hit changes only a decision of
// rules 5 and 6: deny drops (DROP_ACL_DENY), trap traps (TRAP_ACL; an earlier trap keeps its
// reason), and a forward takes the profile's queue, mirror copy and DSCP rewrite.
// Latency: combinational from i_push to o_push. Handshakes: i_acl_valid one per packet,
// i_push one per packet (both always taken).
module ita_res_acl_merge
  import ita_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter int unsigned DEPTH = 32  // at least the packets between the two merges, plus 1
) (
    input  logic            i_clk,
    input  logic            i_rst_n,
    // ACL results, one per packet in order (cycle E)
    input  logic            i_acl_valid,
    input  ita_acl_result_t i_acl,
    // decisions from the bridged or routed merge, in packet order
    input  logic            i_push,
    input  ita_decision_t   i_dec,
    output logic            o_push,
    output ita_decision_t   o_dec
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;

  if (!ita_is_pow2(DEPTH)) begin : g_check_depth
    $error("%m: DEPTH (%0d) must be a power of two", DEPTH);
  end

  ita_acl_result_t [DEPTH-1:0] mem_r;
  logic            [PTR_W-1:0] wr_ptr_r;
  logic            [PTR_W-1:0] rd_ptr_r;
  logic            [  PTR_W:0] count_r;
  logic                        empty;
  logic                        bypass;
  logic                        fifo_push;
  logic                        fifo_pop;
  ita_acl_result_t             acl;

  // ------------------------------------------------------------------------------------------
  // Result FIFO
  // ------------------------------------------------------------------------------------------

  assign empty     = (count_r == '0);
  assign bypass    = i_push && empty;
  assign fifo_push = i_acl_valid && !bypass;
  assign fifo_pop  = i_push && !empty;
  assign acl       = empty ? i_acl : mem_r[rd_ptr_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
    end else begin
      if (fifo_push) wr_ptr_r <= wr_ptr_r + 1'b1;
      if (fifo_pop) rd_ptr_r <= rd_ptr_r + 1'b1;
      count_r <= count_r + (PTR_W + 1)'(fifo_push) - (PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      mem_r[wr_ptr_r] <= i_acl;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Merge
  // ------------------------------------------------------------------------------------------

  logic early_rule;  // decided by rules 1 to 4 (bypasses are never looked up)
  logic applies;

  assign early_rule = (i_dec.action == ACT_DROP)
                   && ((i_dec.drop_reason == DROP_INJECT_INVALID)
                    || (i_dec.drop_reason == DROP_PORT_DISABLED)
                    || (i_dec.drop_reason == DROP_RX_ERROR)
                    || (i_dec.drop_reason == DROP_MALFORMED)
                    || (i_dec.drop_reason == DROP_SMAC_INVALID));
  assign applies = acl.hit && !early_rule;

  always_comb begin : p_merge
    o_dec = i_dec;
    if (applies && (acl.action.kind == ACL_DENY)) begin
      o_dec.action      = ACT_DROP;
      o_dec.drop_reason = DROP_ACL_DENY;
      o_dec.trap_reason = TRAP_NONE;
      o_dec.dst_port    = '0;
      o_dec.queue_id    = '0;
    end else if (applies && (acl.action.kind == ACL_TRAP) && (i_dec.action != ACT_TRAP)) begin
      o_dec.action      = ACT_TRAP;
      o_dec.drop_reason = DROP_NONE;
      o_dec.trap_reason = TRAP_ACL;
      o_dec.dst_port    = ita_port_t'(CPU_PORT);
      o_dec.queue_id    = '0;
    end else if (applies && (i_dec.action == ACT_FORWARD)) begin
      if (acl.action.queue_set) begin
        o_dec.queue_id = acl.action.egress_queue & ita_queue_t'(QPP - 1);
      end
      // The DSCP rewrite goes with the packet to the packet editor (its rule 7).
      o_dec.edit.dscp.set  = acl.action.dscp_set;
      o_dec.edit.dscp.dscp = acl.action.dscp_set ? acl.action.dscp : '0;
      if (acl.action.mirror && acl.mirror_ok && !i_dec.mirror) begin
        o_dec.mirror      = 1'b1;
        o_dec.mirror_port = acl.mirror_port;
        if (32'(acl.mirror_port) == CPU_PORT) o_dec.trap_reason = TRAP_MIRROR;
      end
    end
    // A drop or a trap made here carries no copy and no routed edit.
    if (applies && (o_dec.action != ACT_FORWARD) && (i_dec.action == ACT_FORWARD)) begin
      o_dec.mcast           = 1'b0;
      o_dec.mcast_group     = '0;
      o_dec.flood           = 1'b0;
      o_dec.mirror          = 1'b0;
      o_dec.mirror_port     = '0;
      o_dec.edit.l3_routed  = 1'b0;
      o_dec.edit.nexthop    = '0;
      o_dec.edit.vlan_op    = VLAN_OP_NONE;
      o_dec.edit.vlan_vid   = '0;
      o_dec.edit.mpls_op    = MPLS_OP_NONE;
      o_dec.edit.mpls_label = '0;
    end
    if (applies && (i_dec.action == ACT_TRAP) && (o_dec.action == ACT_DROP)) begin
      o_dec.mirror      = 1'b0;
      o_dec.mirror_port = '0;
    end
  end

  assign o_push = i_push;

  // The rule index is for the counters and the trace, not for the decision.
  logic unused_rule;
  assign unused_rule = ^acl.rule;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every decision meets the result of its own packet.
  property p_same_packet;
    @(posedge i_clk) disable iff (!i_rst_n) i_push |-> (!empty || i_acl_valid)
                                               && (acl.tag == i_dec.tag);
  endproperty
  a_same_packet :
  assert property (p_same_packet);

  property p_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n) fifo_push |-> (count_r < (PTR_W + 1)'(DEPTH));
  endproperty
  a_no_overflow :
  assert property (p_no_overflow);
`endif

endmodule
