// ita_lpm_update_reclaim: reclamation of the route-table update sequencer (ita_lpm_update).
// A node that the sequencer has merged into its parent entry (the write of that entry granted)
// is recorded here, at most one per level, and a drain count starts; the nodes return to their
// levels' free lists (ita_lpm_alloc) only when the sequencer releases them after the drain, by
// which time every lookup that could still have read a pointer to one of them has left the
// pipeline.
// Latency: the drain counts lpm_latency + 2 cycles from the last i_pend_set; o_free_push is
// combinational from i_release.
// Handshakes: i_release only with o_drain_done; i_pend_set once per merged node.
module ita_lpm_update_reclaim
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    parameter  bit          V6  = 1'b0,
    localparam int unsigned K   = lpm_levels(CFG, V6)
) (
    input logic i_clk,
    input logic i_rst_n,
    // from the sequencer
    input logic [K-1:0] i_pend_set,  // node i_node of the level is merged into its parent
    input logic [LPM_PTR_W-1:0] i_node,
    input logic i_release,  // free the pending nodes
    output logic o_pending,  // a node waits for its drain
    output logic o_drain_done,
    // to the node allocation
    output logic [K-1:0] o_free_push,
    output logic [K-1:0][LPM_PTR_W-1:0] o_free_node
);

  // Cycles after the last merge by which every lookup then in flight has left the pipeline.
  localparam int unsigned DRAIN_CYCLES = lpm_latency(CFG) + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);

  logic [      K-1:0] pend_free_r;
  logic [DRAIN_W-1:0] drain_r;

  assign o_pending    = |pend_free_r;
  assign o_drain_done = (drain_r == '0);
  assign o_free_push  = i_release ? pend_free_r : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_free_r <= '0;
      drain_r     <= '0;
    end else begin
      pend_free_r <= (pend_free_r & ~o_free_push) | i_pend_set;
      if (|i_pend_set) begin
        drain_r <= DRAIN_W'(DRAIN_CYCLES);
      end else if (!o_drain_done) begin
        drain_r <= drain_r - 1'b1;
      end
    end
  end

  for (genvar k = 0; k < K; k++) begin : g_pend_node
    always_ff @(posedge i_clk) begin
      if (i_pend_set[k]) o_free_node[k] <= i_node;
    end
  end

`ifndef SYNTHESIS
  // A node is handed back only after its drain.
  property p_free_after_drain;
    @(posedge i_clk) disable iff (!i_rst_n) i_release |-> o_drain_done;
  endproperty
  a_free_after_drain :
  assert property (p_free_after_drain)
  else $error("%m: node freed before the lookups that could read it have left");

  // At most one node per level waits for the drain.
  property p_one_per_level;
    @(posedge i_clk) disable iff (!i_rst_n) (i_pend_set & pend_free_r & ~o_free_push) == '0;
  endproperty
  a_one_per_level :
  assert property (p_one_per_level)
  else $error("%m: a second node of one level merged before the first was freed");
`endif

endmodule
