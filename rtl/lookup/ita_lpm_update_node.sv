// ita_lpm_update_node: leaf push-down, merge and entry words of the route-table update
// sequencer (ita_lpm_update). Holds the leaf being pushed down (key, length, next hop) and the
// new node taken for it, and builds the words the sequencer writes: the new node's entries that
// hold the pushed-down prefix (its result range, or its leaf; a free node's other entries are
// empty already) and its contents record, the walk's entry with the request's prefix as its
// leaf, and the parent entry that takes the one prefix of a node merged into it (a leaf, or a
// slot's prefix as a leaf), with the merged node's entries that hold it (cleared after the
// drain).
// Latency: the leaf and node registers load at the edge of i_load; the words are
// combinational from the sequencer's registers.
// Handshakes: none; i_load only with the child level's node available.
module ita_lpm_update_node
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,       // assertions only
    // the request and the walk
    input  logic           [     LPM_KEY_W-1:0] i_key,         // masked to i_len
    input  logic           [     LPM_LEN_W-1:0] i_len,
    input  logic           [      LPM_NH_W-1:0] i_nh,
    input  logic           [   LPM_LEVEL_W-1:0] i_lvl,         // level of the walk's entry
    input  logic           [   LPM_LEVEL_W-1:0] i_child_lvl,   // level of a new node
    input  ita_lpm_entry_t                      i_word,        // the last entry read
    // push-down: the leaf of i_word moves into the new node i_alloc_node
    input  logic                                i_load,
    input  logic           [     LPM_PTR_W-1:0] i_alloc_node,
    output logic           [     LPM_KEY_W-1:0] o_q_key,
    output logic           [     LPM_LEN_W-1:0] o_q_len,
    output logic           [      LPM_NH_W-1:0] o_q_nh,
    output logic           [     LPM_PTR_W-1:0] o_new_node,
    output logic                                o_q_internal,  // internal to the new node
    // new node's entry at i_idx
    input  logic           [     LPM_IDX_W-1:0] i_idx,
    output ita_lpm_entry_t                      o_fill_word,
    output logic           [     LPM_IDX_W-1:0] o_fill_base,   // first entry holding it
    output logic           [     LPM_IDX_W-1:0] o_fill_last,   // entries holding it, less one
    // the walk's entry with the request's prefix as its leaf
    output ita_lpm_entry_t                      o_leaf_word,
    // the new node's contents record
    output ita_lpm_count_t                      o_new_count,
    // merge of the node of level i_lvl into its parent entry i_par_word
    input  logic                                i_merge,       // o_merge_word written now
    input  logic                                i_merge_slot,  // the prefix is slot i_slot
    input  logic           [LPM_SLOT_IDX_W-1:0] i_merge_idx,   // its slot or entry index
    input  ita_lpm_slot_t                       i_slot,
    input  ita_lpm_entry_t                      i_par_word,
    output ita_lpm_entry_t                      o_merge_word,
    output logic           [     LPM_IDX_W-1:0] o_clear_base,  // the node's entries holding it
    output logic           [     LPM_IDX_W-1:0] o_clear_last
);

  localparam int unsigned IDX_W = LPM_IDX_W;

  logic [LPM_LEVEL_W-1:0] q_lvl_r;  // the new node's level
  logic [      IDX_W-1:0] q_chunk;
  logic [      IDX_W-1:0] fill_shift;

  // The new node's level is the walk's child level from the push-down until the pointer swap,
  // the span in which these are used; its own copy keeps the walk's level off the fill path.
  assign o_q_internal = 32'(o_q_len) <= lpm_lvl_end(CFG, V6, q_lvl_r);
  assign q_chunk      = lpm_key_chunk(CFG, V6, o_q_key, q_lvl_r);
  assign fill_shift   = IDX_W'(lpm_lvl_end(CFG, V6, q_lvl_r) - 32'(o_q_len));

  // The pushed-down leaf takes the key positions before the walk's level end from the
  // request's key, which reached the same entry, and the rest from the leaf's tail.
  logic [LPM_KEY_W-1:0] walk_tail_mask;

  assign walk_tail_mask = lpm_tail_mask(CFG, V6, i_lvl);

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      o_q_key    <= (i_key & ~walk_tail_mask) | (LPM_KEY_W'(i_word.link_tail) & walk_tail_mask);
      o_q_len    <= i_word.link_len;
      o_q_nh     <= i_word.link_ref;
      o_new_node <= i_alloc_node;
      q_lvl_r    <= i_child_lvl;
    end
  end

  // The new node's entries that hold the pushed-down prefix: its range of 2^fill_shift entries
  // (internal), or its leaf entry.
  assign o_fill_base = o_q_internal ? (q_chunk & ~((IDX_W'(1) << fill_shift) - 1'b1)) : q_chunk;
  assign o_fill_last = o_q_internal ? ((IDX_W'(1) << fill_shift) - 1'b1) : '0;

  // Entry of the new node at index i_idx: the pushed-down prefix's result (internal) or its
  // leaf; everything else empty.
  always_comb begin
    o_fill_word = '0;
    if (o_q_internal) begin
      if ((i_idx >> fill_shift) == (q_chunk >> fill_shift)) begin
        o_fill_word.res_valid = 1'b1;
        o_fill_word.res_len   = o_q_len;
        o_fill_word.res_nh    = o_q_nh;
      end
    end else if (i_idx == q_chunk) begin
      o_fill_word.link      = LINK_LEAF;
      o_fill_word.link_len  = o_q_len;
      o_fill_word.link_ref  = o_q_nh;
      o_fill_word.link_tail = lpm_key_tail(CFG, V6, o_q_key, q_lvl_r);
    end
  end

  // Contents of the new node: the pushed-down prefix, as a slot or as a leaf.
  logic [LPM_SLOT_IDX_W-1:0] q_slot;  // a new node is below the root: its slots have 9 bits

  assign q_slot = LPM_SLOT_IDX_W'(lpm_slot_idx(CFG, V6, q_lvl_r, o_q_key, o_q_len));

  always_comb begin
    o_new_count = '0;
    if (o_q_internal) begin
      o_new_count.slots    = LPM_NUM_W'(1);
      o_new_count.slot_xor = q_slot;
    end else begin
      o_new_count.leaves   = LPM_NUM_W'(1);
      o_new_count.leaf_xor = q_chunk[LPM_NODE_IDX_W-1:0];
    end
  end

  // The entry read with this prefix as its leaf (result fields kept).
  always_comb begin
    o_leaf_word           = i_word;
    o_leaf_word.link      = LINK_LEAF;
    o_leaf_word.link_len  = i_len;
    o_leaf_word.link_ref  = i_nh;
    o_leaf_word.link_tail = lpm_key_tail(CFG, V6, i_key, i_lvl);
  end

  // Merge: the node's one prefix becomes the leaf of its parent entry (result fields kept). A
  // leaf keeps its length, next hop and tail, and gains the key positions of the node's chunk
  // (its entry index); a slot 2^r + v of the node is the prefix of length b + r whose chunk
  // starts with the r bits of v.
  logic        [LPM_LEN_W-1:0] merge_rel;
  logic        [LPM_IDX_W-1:0] merge_chunk;
  int unsigned                 merge_stride;

  assign merge_stride = lpm_lvl_stride(CFG, V6, i_lvl);

  always_comb begin
    merge_rel = '0;
    for (int unsigned r = 1; r < LPM_SLOT_IDX_W; r++) begin
      if (i_merge_idx[r]) merge_rel = LPM_LEN_W'(r);
    end
  end

  always_comb begin
    o_merge_word      = i_par_word;
    o_merge_word.link = LINK_LEAF;
    o_clear_last      = '0;
    if (i_merge_slot) begin
      merge_chunk           = LPM_IDX_W'((32'(i_merge_idx) ^ (1 << merge_rel)) <<
                                         (merge_stride - 32'(merge_rel)));
      o_clear_last = LPM_IDX_W'((1 << (merge_stride - 32'(merge_rel))) - 1);
      o_merge_word.link_len = LPM_LEN_W'(lpm_lvl_begin(CFG, V6, i_lvl)) + merge_rel;
      o_merge_word.link_ref = i_slot.nh;
      o_merge_word.link_tail = LPM_TAIL_MAX'(merge_chunk) << lpm_lvl_tail_w(CFG, V6, i_lvl);
    end else begin
      merge_chunk = LPM_IDX_W'(i_merge_idx);
      o_merge_word.link_len = i_word.link_len;
      o_merge_word.link_ref = i_word.link_ref;
      o_merge_word.link_tail = i_word.link_tail |
          (LPM_TAIL_MAX'(merge_chunk) << lpm_lvl_tail_w(CFG, V6, i_lvl));
    end
  end

  assign o_clear_base = merge_chunk;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Only a leaf is pushed down.
  property p_push_leaf;
    @(posedge i_clk) disable iff (!i_rst_n) i_load |-> (i_word.link == LINK_LEAF);
  endproperty
  a_push_leaf :
  assert property (p_push_leaf)
  else $error("%m: push-down of an entry that holds no leaf");

  // A merge moves a leaf or a valid slot, and the prefix is longer than the parent level ends.
  property p_merge_prefix;
    @(posedge i_clk) disable iff (!i_rst_n) i_merge |->
        (i_merge_slot ? (i_slot.valid && merge_rel != '0) : (i_word.link == LINK_LEAF)) &&
        (32'(o_merge_word.link_len) > lpm_lvl_begin(
        CFG, V6, i_lvl
    ));
  endproperty
  a_merge_prefix :
  assert property (p_merge_prefix)
  else $error("%m: merge of no prefix, or of one not longer than the parent level");

  // The pushed-down prefix is longer than the parent level ends.
  property p_push_length;
    @(posedge i_clk) disable iff (!i_rst_n) i_load |=> (32'(o_q_len) > lpm_lvl_begin(
        CFG, V6, q_lvl_r
    ));
  endproperty
  a_push_length :
  assert property (p_push_length)
  else $error("%m: pushed-down prefix of length %0d not below its new node", o_q_len);
`endif

endmodule
