// ita_lpm_update_swap: commit of an internal prefix's range for the route-table update
// sequencer (ita_lpm_update), the prefix-match chapter's "Update rule": the pass in progress
// and the node or bank its reads and its writes address, the parent entry's word for the swap
// to the spare node and back, the live bank of the root and the short table (flipped by a bank
// pass's commit), the levels whose spare node lookups may read (from the swap to it until the
// drain after the swap back), and the drain count after a swap or a flip.
// Latency: the registers follow the state that sets them by one cycle; o_drain_done rises in
// ST_SWAP_WAIT DRAIN_CYCLES cycles after its first cycle, which follows the swap's grant or the
// flip by at least one cycle.
// Handshakes: none; i_go and the ST_SWAP_WAIT exits are one-cycle events of the sequencer.
module ita_lpm_update_swap
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    parameter  bit          V6  = 1'b0,
    localparam int unsigned K   = lpm_levels(CFG, V6)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  ita_lpm_seq_st_e                   i_state,
    input  logic                              i_go,           // ST_RANGE_GO starts a pass
    // the walk
    input  logic            [LPM_LEVEL_W-1:0] i_lvl,          // level of the prefix's node
    input  logic            [  LPM_PTR_W-1:0] i_node,         // the node
    input  logic                              i_range_one,    // the range is one entry
    input  ita_lpm_entry_t                    i_par_word,     // its parent entry
    // the pass
    output ita_lpm_pass_e                     o_pass,
    output logic                              o_whole_start,  // a copy of the whole node
    output logic                              o_back_start,   // the second pass starts
    output logic            [  LPM_PTR_W-1:0] o_rd_node,      // node or bank the pass reads
    output logic            [  LPM_PTR_W-1:0] o_wr_node,      // and writes
    output ita_lpm_entry_t                    o_swap_word,    // the parent entry to write
    output logic                              o_drain_done,
    // to the lookups
    output logic                              o_live,         // the live bank
    output logic            [          K-1:0] o_spare_busy    // lookups may read the spare
);

  // Cycles after a swap or a flip by which every lookup then in flight has left the pipeline.
  localparam int unsigned DRAIN_CYCLES = lpm_latency(CFG) + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned LVL_IW = $clog2(K);

  typedef logic [LPM_PTR_W-1:0] node_t;

  ita_lpm_pass_e               pass_r;
  ita_lpm_pass_e               pass_nxt;
  node_t                       rd_node_r;
  node_t                       rd_node_nxt;
  node_t                       wr_node_r;
  node_t                       wr_node_nxt;
  logic                        live_r;
  logic          [      K-1:0] spare_busy_r;
  logic          [DRAIN_W-1:0] drain_r;
  logic                        top;  // the root or the short table: a bank pass
  node_t                       live_node;  // the live bank as a node index
  logic                        back_end;  // the drain after the swap back has ended

  assign top           = lpm_is_top(CFG, V6, i_lvl);
  assign live_node     = node_t'(live_r);
  assign o_drain_done  = (drain_r == '0);
  assign o_back_start  = (i_state == ST_SWAP_WAIT) && o_drain_done && (pass_r != PASS_BACK);
  assign back_end      = (i_state == ST_SWAP_WAIT) && o_drain_done && (pass_r == PASS_BACK);
  assign o_whole_start = i_go && !i_range_one && !top;
  assign o_pass        = pass_r;
  assign o_rd_node     = rd_node_r;
  assign o_wr_node     = wr_node_r;
  assign o_live        = live_r;
  assign o_spare_busy  = spare_busy_r;

  // The pass and its nodes: a range of one entry in place (at the root and the short table the
  // live bank, whose write goes to both banks), a longer one by a copy into the spare node or
  // a read-modify-write of the other bank; the second pass, after the drain, in the node or
  // bank left behind.
  always_comb begin
    pass_nxt    = pass_r;
    rd_node_nxt = rd_node_r;
    wr_node_nxt = wr_node_r;
    if (i_go) begin
      if (i_range_one) begin
        pass_nxt    = PASS_IN_PLACE;
        rd_node_nxt = top ? live_node : i_node;
        wr_node_nxt = top ? live_node : i_node;
      end else if (top) begin
        // Outside a range update the banks are equal: the pass reads the bank no lookup
        // reads, so none of its accesses waits for a lookup.
        pass_nxt    = PASS_BANK;
        rd_node_nxt = node_t'(!live_r);
        wr_node_nxt = node_t'(!live_r);
      end else begin
        pass_nxt    = PASS_COPY;
        rd_node_nxt = i_node;
        wr_node_nxt = lpm_spare_node(CFG, V6, i_lvl);
      end
    end else if (o_back_start) begin
      // The flip has made the bank written by the first pass live.
      pass_nxt    = PASS_BACK;
      rd_node_nxt = top ? node_t'(!live_r) : i_node;
      wr_node_nxt = top ? node_t'(!live_r) : i_node;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass_r <= PASS_IN_PLACE;
    end else begin
      pass_r <= pass_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_node_r <= rd_node_nxt;
    wr_node_r <= wr_node_nxt;
  end

  // The swap writes the parent entry with the pointer to the spare, then back to the node.
  always_comb begin
    o_swap_word = i_par_word;
    if (pass_r == PASS_COPY) o_swap_word.link_ref = LPM_NH_W'(lpm_spare_node(CFG, V6, i_lvl));
  end

  // The live bank flips at the commit of a bank pass. A level's spare node may be read by
  // lookups from the swap to it (set before that write's grant) until the drain after the swap
  // back has ended.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      live_r       <= 1'b0;
      spare_busy_r <= '0;
    end else begin
      if (i_state == ST_FLIP) live_r <= !live_r;
      if (i_state == ST_SWAP && pass_r == PASS_COPY) spare_busy_r[LVL_IW'(i_lvl)] <= 1'b1;
      if (back_end) spare_busy_r <= '0;
    end
  end

  // The drain counts down in ST_SWAP_WAIT and is loaded again in every other state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drain_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (i_state != ST_SWAP_WAIT) begin
      drain_r <= DRAIN_W'(DRAIN_CYCLES);
    end else if (!o_drain_done) begin
      drain_r <= drain_r - 1'b1;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The swap rewrites a pointer to the prefix's node, below the root.
  property p_swap_child;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_state == ST_SWAP) |-> !top && (i_par_word.link == LINK_CHILD) &&
        (node_t'(i_par_word.link_ref) == i_node) &&
        (pass_r == PASS_COPY || pass_r == PASS_BACK);
  endproperty
  a_swap_child :
  assert property (p_swap_child)
  else $error("%m: swap of a parent entry that does not point to node %0d", i_node);

  // Only a bank pass flips the live bank; one spare node at a time is linked.
  property p_flip_bank;
    @(posedge i_clk) disable iff (!i_rst_n) (i_state == ST_FLIP) |-> top && (pass_r == PASS_BANK);
  endproperty
  a_flip_bank :
  assert property (p_flip_bank)
  else $error("%m: flip outside a bank pass");

  property p_one_spare;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        spare_busy_r
    );
  endproperty
  a_one_spare :
  assert property (p_one_spare)
  else $error("%m: two spare nodes linked");
`endif

endmodule
