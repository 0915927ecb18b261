// ita_lpm_update_reclaim: reclamation of the route-table update sequencer (ita_lpm_update).
// A node that the sequencer has merged into its parent entry (the write of that entry granted)
// is recorded here, at most one per level, with the range of its entries that still hold the
// merged prefix, and a drain count starts. After the drain, by which time every lookup that
// could still have read a pointer to one of them has left the pipeline, the sequencer clears
// those entries and releases the nodes to their levels' free lists (ita_lpm_alloc): a free
// node's entries are all empty.
// Latency: the drain counts lpm_latency + 2 cycles from the last i_pend_set; o_free_push and
// the next clear write (o_clr_*) are combinational from the registers and i_release.
// Handshakes: i_release only with o_drain_done; i_pend_set once per merged node; i_clr_issue
// only after i_clr_start.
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
    input logic [LPM_IDX_W-1:0] i_clear_base,  // its entries that hold the merged prefix
    input logic [LPM_IDX_W-1:0] i_clear_last,
    input logic i_release,  // free the pending nodes
    output logic o_pending,  // a node waits for its drain
    output logic o_drain_done,
    // the clear after the drain, lowest level first: the next entry write
    input logic i_clr_start,  // the drain is running: the clear starts from the first entry
    input logic i_clr_issue,  // the clear write of o_clr_* is issued
    output logic [$clog2(K)-1:0] o_clr_lvl,
    output logic [LPM_PTR_W-1:0] o_clr_node,
    output logic [LPM_IDX_W-1:0] o_clr_entry,
    output logic o_clr_final,  // the last entry of its level
    output logic o_clr_more,  // another level is left to clear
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

  logic [K-1:0][LPM_IDX_W-1:0] clr_base_r;  // per level: the pending node's entries to clear
  logic [K-1:0][LPM_IDX_W-1:0] clr_last_r;

  for (genvar k = 0; k < K; k++) begin : g_pend_node
    always_ff @(posedge i_clk) begin
      if (i_pend_set[k]) begin
        o_free_node[k] <= i_node;
        clr_base_r[k]  <= i_clear_base;
        clr_last_r[k]  <= i_clear_last;
      end
    end
  end

  // The clear: the levels with a pending node, lowest first, each from its range's base.
  logic [        K-1:0] clr_todo_r;  // levels whose pending node still has entries to clear
  logic [LPM_IDX_W-1:0] clr_idx_r;  // index from the level's clear base

  always_comb begin
    o_clr_lvl = '0;
    for (int k = K - 1; k >= 0; k--) begin
      if (clr_todo_r[k]) o_clr_lvl = $clog2(K)'(k);
    end
  end

  assign o_clr_node  = o_free_node[o_clr_lvl];
  assign o_clr_entry = clr_base_r[o_clr_lvl] | clr_idx_r;
  assign o_clr_final = (clr_idx_r == clr_last_r[o_clr_lvl]);
  assign o_clr_more  = (clr_todo_r & ~(K'(1) << o_clr_lvl)) != '0;

  always_ff @(posedge i_clk) begin
    if (i_clr_start) begin
      clr_todo_r <= pend_free_r;
      clr_idx_r  <= '0;
    end else if (i_clr_issue) begin
      if (o_clr_final) begin
        clr_todo_r[o_clr_lvl] <= 1'b0;
        clr_idx_r             <= '0;
      end else begin
        clr_idx_r <= clr_idx_r + 1'b1;
      end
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
