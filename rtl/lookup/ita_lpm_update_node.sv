// ita_lpm_update_node: leaf push-down and entry words of the route-table update sequencer
// (ita_lpm_update). Holds the leaf being pushed down (key, length, next hop) and the new node
// taken for it, and builds the entry words the sequencer writes: the new node's entry at the
// fill index (the pushed-down prefix's result or leaf, else empty), the walk's entry with the
// request's prefix as its leaf, and a range entry of an internal prefix as an insert or a
// delete (with its replacement) leaves it.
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
    input  logic                             i_clk,
    // the request and the walk
    input  ita_tbl_op_e                      i_op,
    input  logic           [  LPM_KEY_W-1:0] i_key,           // masked to i_len
    input  logic           [  LPM_LEN_W-1:0] i_len,
    input  logic           [   LPM_NH_W-1:0] i_nh,
    input  logic           [LPM_LEVEL_W-1:0] i_lvl,           // level of the walk's entry
    input  logic           [LPM_LEVEL_W-1:0] i_child_lvl,     // level of a new node
    input  ita_lpm_entry_t                   i_word,          // the last entry read
    // push-down: the leaf of i_word moves into the new node i_alloc_node
    input  logic                             i_load,
    input  logic           [  LPM_PTR_W-1:0] i_alloc_node,
    output logic           [  LPM_KEY_W-1:0] o_q_key,
    output logic           [  LPM_LEN_W-1:0] o_q_len,
    output logic           [   LPM_NH_W-1:0] o_q_nh,
    output logic           [  LPM_PTR_W-1:0] o_new_node,
    output logic                             o_q_internal,    // internal to the new node
    // new node's entry at i_idx
    input  logic           [  LPM_IDX_W-1:0] i_idx,
    output ita_lpm_entry_t                   o_fill_word,
    // the walk's entry with the request's prefix as its leaf
    output ita_lpm_entry_t                   o_leaf_word,
    // range entry of an internal prefix; a delete's replacement
    input  logic                             i_rep_valid,
    input  logic           [  LPM_LEN_W-1:0] i_rep_len,
    input  logic           [   LPM_NH_W-1:0] i_rep_nh,
    output logic                             o_range_update,  // i_word changes
    output ita_lpm_entry_t                   o_range_word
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

  // The entry read with this prefix as its leaf (result fields kept).
  always_comb begin
    o_leaf_word           = i_word;
    o_leaf_word.link      = LINK_LEAF;
    o_leaf_word.link_len  = i_len;
    o_leaf_word.link_ref  = i_nh;
    o_leaf_word.link_tail = lpm_key_tail(CFG, V6, i_key, i_lvl);
  end

  // A range entry takes the inserted prefix when nothing longer covers it; a delete hands the
  // deleted prefix's entries to the replacement.
  always_comb begin
    o_range_word = i_word;
    if (i_op == TBL_OP_INSERT) begin
      o_range_update         = !i_word.res_valid || (i_word.res_len <= i_len);
      o_range_word.res_valid = 1'b1;
      o_range_word.res_len   = i_len;
      o_range_word.res_nh    = i_nh;
    end else begin
      o_range_update         = i_word.res_valid && (i_word.res_len == i_len);
      o_range_word.res_valid = i_rep_valid;
      o_range_word.res_len   = i_rep_valid ? i_rep_len : '0;
      o_range_word.res_nh    = i_rep_valid ? i_rep_nh : '0;
    end
  end

endmodule
