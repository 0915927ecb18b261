// ita_lpm_update: update sequencer of one route table (TBL_ROUTE_V4 or TBL_ROUTE_V6).
// Serves INSERT, DELETE and SEARCH by prefix and READ of a raw entry, one at a time, as the
// prefix-match chapter's "Update sequencer" and "Update rule" describe: a walk from the root,
// leaves pushed down into new nodes that become visible with one write of their parent entry,
// internal prefixes recorded in slots and expanded into their entries' results (a range of two
// or more entries committed by one swap: a copy in the level's spare node and a parent-entry
// write, or a write of the other bank and a flip of the live bank), each node's contents
// record, and the merge of a node left with one prefix into its parent entry, whose entries are
// cleared and which returns to the free list only after the drain (a free node is empty).
// Each memory access is one operation on o_mem_op, held until i_mem_grant, the next one at its
// grant; a read's data comes with the i_mem_rvalid pulse. This module is the walk's state
// machine; its submodules are ita_lpm_update_seq (sequence of states, issue, abort), _req
// (request), _mem (memory port), _result (status, response), _range (entry ranges), _node
// (push-down and merge words), _reclaim (drain and release) and _swap (the range's commit).
// TBL_OP_ABORT: a walk that has not yet read its target entry or slot is dropped (a held read
// withdrawn, a granted one awaited) and answered TBL_OK; an access past that point runs to its
// end and its response answers the abort (the chapter's "Table access").
// Latency: malformed requests are answered two cycles after the request; others after their
// walk (at least a few tens of cycles, see the chapter's cycle budget).
// Handshakes: i_tbl_req/o_tbl_rsp pulses, one access outstanding; o_mem_valid/i_mem_grant.
module ita_lpm_update
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    parameter  bit          V6  = 1'b0,
    localparam int unsigned K   = lpm_levels(CFG, V6)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_ready,          // the clear sweep has finished
    // table access
    input  ita_tbl_req_t                   i_tbl_req,
    output ita_tbl_rsp_t                   o_tbl_rsp,
    // memory operations on the levels
    output logic                           o_mem_valid,
    output ita_lpm_mem_op_t                o_mem_op,
    input  logic                           i_mem_grant,
    input  logic                           i_mem_follow,     // the next may follow the grant
    input  logic                           i_mem_rvalid,
    input  ita_lpm_entry_t                 i_mem_rdata,
    // default route, to the lookup pipeline
    output logic                           o_default_valid,
    output logic            [LPM_NH_W-1:0] o_default_nh,
    // live bank of the root and the short table, spare nodes lookups may read
    output logic                           o_live,
    output logic            [       K-1:0] o_spare_busy
);

  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned SHORT = lpm_short_bits(CFG);
  localparam int unsigned NEXT_HOPS = CFG.next_hops;
  localparam int unsigned IDX_W = LPM_IDX_W;

  localparam int unsigned LVL_IW = $clog2(K);  // index of the per-level arrays

  typedef logic [LPM_LEVEL_W-1:0] level_t;
  typedef logic [LVL_IW-1:0] lvl_idx_t;
  typedef logic [LPM_PTR_W-1:0] node_t;
  typedef logic [LPM_LEN_W-1:0] len_t;
  typedef logic [LPM_KEY_W-1:0] key_t;
  typedef logic [LPM_ADDR_W-1:0] addr_t;

  if (K > LPM_MAX_LEVELS || K < 2) begin : g_check_levels
    $error("%m: %0d levels outside 2..%0d", K, LPM_MAX_LEVELS);
  end
  if (!lpm_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: prefix counts beyond the level plans");
  end

  // ------------------------------------------------------------------------------------------
  // Node allocation: per level a count of never-used nodes and a FIFO of freed ones
  // ------------------------------------------------------------------------------------------

  logic  [K-1:0]                 alloc_avail;
  logic  [K-1:0]                 alloc_take;
  node_t [K-1:0]                 alloc_node;
  logic  [K-1:0]                 free_push;
  node_t [K-1:0]                 free_node;
  logic  [K-1:0][LPM_FREE_W-1:0] free_count;  // free nodes of each level

  ita_lpm_alloc #(
      .CFG(CFG),
      .V6 (V6)
  ) u_alloc (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .o_avail     (alloc_avail),
      .o_node      (alloc_node),
      .i_take      (alloc_take),
      .i_free_push (free_push),
      .i_free_node (free_node),
      .o_free_count(free_count)
  );

  // ------------------------------------------------------------------------------------------
  // Sequencer state
  // ------------------------------------------------------------------------------------------


  ita_lpm_seq_st_e state_r;
  ita_lpm_seq_st_e ret_r;  // state after the memory operation

  // Request fields.
  ita_tbl_op_e op_r;
  logic [TBL_TAG_W-1:0] tag_r;
  key_t key_r;  // masked to len_r
  len_t len_r;
  logic [LPM_NH_W-1:0] nh_r;
  logic [TBL_INDEX_W-1:0] index_r;
  logic pend;  // a request waits
  logic [TBL_DATA_W-1:0] req_wdata;
  level_t read_level;
  addr_t read_addr;
  logic read_ok;
  logic read_free;

  // Walk.
  level_t lvl_r;
  level_t lvl_nxt;
  node_t node_r;
  node_t node_nxt;
  addr_t cur_addr_r;  // entry or slot of the walk's last access
  addr_t cur_addr_nxt;
  node_t par_node_r[K];  // parent node of the node at level k
  addr_t par_addr_r[K];  // parent entry's address
  ita_lpm_entry_t par_word_r[K];  // parent entry as last written or read
  logic par_we;  // record the parent of level lvl_nxt
  ita_lpm_entry_t par_word_nxt;
  ita_lpm_entry_t word_r;  // last entry read
  ita_lpm_slot_t slot_r;  // last slot read

  // Node contents.
  ita_lpm_count_t count_rd_r;  // as read
  ita_lpm_count_t count_new;  // as written back
  ita_lpm_count_t count_r;  // after the last update
  ita_lpm_cnt_op_t cnt_op_r;  // the change of the pending update
  ita_lpm_cnt_op_t cnt_op_nxt;

  // Pushed-down leaf, the new node and the merge.
  key_t q_key_r;
  len_t q_len_r;
  logic [LPM_NH_W-1:0] q_nh_r;
  node_t new_node_r;
  logic q_internal;  // the pushed-down prefix is internal to the new node
  logic push_load;  // take a node for the leaf pushed down
  ita_lpm_count_t new_count;
  ita_lpm_entry_t fill_word;
  ita_lpm_entry_t leaf_word;
  ita_lpm_entry_t merge_word;

  // Range of a new node or an internal prefix, and a delete's replacement.
  logic [IDX_W-1:0] rng_idx;  // index from the range's base
  logic [IDX_W-1:0] rng_rd_entry;  // entry index in the node of the batch's next read
  logic [IDX_W-1:0] rng_wr_entry;  // and of its buffered word
  logic rng_rd_batch_last;
  logic rng_wr_batch_last;
  logic range_last;  // the range's last batch
  logic range_wr_go;  // the buffered word is written (or needs no write) in this cycle
  addr_t range_rd_addr;
  addr_t range_wr_addr;
  len_t rep_len;  // the shorter slot a delete probes for its replacement
  logic rep_more;  // a shorter slot is left to probe
  ita_lpm_entry_t range_word;
  logic range_update;

  // Reclamation: the merged nodes' entries that hold their prefix, cleared after the drain.
  logic [K-1:0] pend_set;
  logic pend_any;  // a merged node waits for the drain
  logic drain_done;
  logic release_nodes;  // the drain has ended and the entries are clear: free the nodes
  logic [IDX_W-1:0] merge_clr_base;  // the merged node's entries holding its prefix
  logic [IDX_W-1:0] merge_clr_last;
  lvl_idx_t clr_lvl;  // the level of the next clear write
  node_t clr_node;  // its node and entry
  logic [IDX_W-1:0] clr_entry;
  logic clr_final;  // the clear write of this cycle is the last of its level
  logic clr_more;  // another level is left to clear

  // New node fill: the entries holding the pushed-down prefix only (a free node is empty).
  logic [IDX_W-1:0] fill_base;
  logic [IDX_W-1:0] fill_last;
  logic [IDX_W-1:0] fill_idx;
  logic fill_final;  // the fill write of this cycle is the new node's last
  logic fill_advance;  // a fill write is issued in this cycle

  // Memory port.
  logic mem_idle;  // no operation in flight
  logic mem_can_issue;  // idle, or a held write granted now: the next operation may follow
  logic mem_issue;
  ita_lpm_mem_op_t mem_op_nxt;

  logic take;  // the sequencer starts the pending request

  // Commit of a range (ita_lpm_update_swap).
  ita_lpm_pass_e pass;
  logic range_go;  // ST_RANGE_GO starts a pass over the range
  logic merge_skip;  // ST_RANGE_GO: a delete that leaves the node with one prefix merges it
  logic whole_start;
  logic back_start;
  logic range_one;  // the prefix's range is one entry
  node_t rd_node;  // node or bank the pass reads
  node_t wr_node;  // and writes
  ita_lpm_entry_t swap_word;
  logic swap_drain_done;
  logic live;
  logic skip_r;  // the range was not rewritten: the merged node is cleared whole
  logic skip_nxt;
  logic top;  // the walk is at the root or the short table

  // Abort.
  logic abort_pend;  // the control unit has aborted the access in progress
  logic abort_rsp;  // answer an abort without the sequencer
  logic [TBL_TAG_W-1:0] abort_tag;
  logic busy;  // an access is in progress
  logic abort_go;  // drop the walk now

  // ------------------------------------------------------------------------------------------
  // Decoded request and the walk's current view
  // ------------------------------------------------------------------------------------------

  logic dec_op_ok;  // INSERT, DELETE or SEARCH
  logic dec_range_ok;  // length and next hop in range
  logic internal;  // the prefix is internal to the current node
  logic has_count;  // the current level keeps contents records
  logic leaf_same;  // the entry read holds this prefix as a leaf
  level_t child_lvl;
  level_t parent_lvl;
  logic [IDX_W-1:0] chunk;  // the key's entry index in the current node
  logic [LPM_SLOT_IDX_W-1:0] slot_idx;  // the prefix's slot index (levels 1 and up)
  logic ent_descend;  // ST_ENTRY: a child link to follow
  logic ent_place;  // the insert's leaf goes into this entry
  logic ent_push;  // another prefix's leaf is in the way
  logic ent_push_ok;  // and a node of the child level is free
  logic ent_found;  // the entry holds this prefix as a leaf
  logic merge_leaf;  // the node holds one leaf and nothing else
  logic merge_slot;  // the node holds one slot and nothing else
  addr_t fill_addr;  // the new node's entry being written
  addr_t q_slot_addr;  // the pushed-down prefix's slot in the new node
  addr_t rep_slot_addr;  // the shorter slot a delete probes
  addr_t one_slot_addr;  // the one slot of a node to merge
  addr_t one_leaf_addr;  // the one leaf entry of a node to merge
  ita_lpm_entry_t link_word;  // the parent entry pointing to the new node

  assign dec_op_ok = op_r inside {TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_SEARCH};
  assign dec_range_ok = (32'(len_r) <= W) && !(op_r == TBL_OP_INSERT && 32'(nh_r) >= NEXT_HOPS);
  assign internal = lpm_is_short(CFG, V6, lvl_r) || (32'(len_r) <= lpm_lvl_end(CFG, V6, lvl_r));
  assign has_count = !lpm_is_short(CFG, V6, lvl_r) && (lvl_r != '0);
  assign leaf_same = (word_r.link_len == len_r) && (word_r.link_tail == lpm_key_tail(
      CFG, V6, key_r, lvl_r
  ));
  assign child_lvl = lvl_r + 1'b1;
  assign parent_lvl = lvl_r - 1'b1;
  assign chunk = lpm_key_chunk(CFG, V6, key_r, lvl_r);
  assign slot_idx = LPM_SLOT_IDX_W'(lpm_slot_idx(CFG, V6, lvl_r, key_r, len_r));
  assign range_rd_addr = lpm_entry_addr(CFG, V6, lvl_r, rd_node, rng_rd_entry);
  assign range_wr_addr = lpm_entry_addr(CFG, V6, lvl_r, wr_node, rng_wr_entry);
  assign top = lpm_is_top(CFG, V6, lvl_r);
  assign merge_skip = (op_r == TBL_OP_DELETE) && (merge_leaf || merge_slot);
  assign range_go = (state_r == ST_RANGE_GO) && !merge_skip;
  assign range_wr_go = !range_update || mem_can_issue;
  assign fill_idx = fill_base | rng_idx;
  assign fill_final = (rng_idx == fill_last);
  assign fill_addr = lpm_entry_addr(CFG, V6, child_lvl, new_node_r, fill_idx);
  assign fill_advance = (state_r == ST_NODE_FILL) && mem_can_issue;
  assign q_slot_addr = lpm_slot_addr(CFG, V6, child_lvl, new_node_r, q_key_r, q_len_r);
  assign rep_slot_addr = lpm_slot_addr(CFG, V6, lvl_r, node_r, key_r, rep_len);
  assign one_slot_addr = slot_at(lvl_r, node_r, count_r.slot_xor);
  assign one_leaf_addr = lpm_entry_addr(CFG, V6, lvl_r, node_r, IDX_W'(count_r.leaf_xor));

  assign ent_descend = (word_r.link == LINK_CHILD);
  assign ent_place = (op_r == TBL_OP_INSERT) &&
      ((word_r.link == LINK_EMPTY) || (word_r.link == LINK_LEAF && leaf_same));
  assign ent_push = (op_r == TBL_OP_INSERT) && (word_r.link == LINK_LEAF) && !leaf_same;
  assign ent_push_ok = ent_push && alloc_avail[lvl_idx_t'(child_lvl)];
  assign ent_found = (word_r.link == LINK_LEAF) && leaf_same;

  assign merge_leaf = has_count && (count_r.children == '0) && (count_r.slots == '0) &&
      (count_r.leaves == LPM_NUM_W'(1));
  assign merge_slot = has_count && (count_r.children == '0) &&
      (count_r.slots == LPM_NUM_W'(1)) && (count_r.leaves == '0);

  always_comb begin
    link_word          = lpm_unlinked(word_r);
    link_word.link     = LINK_CHILD;
    link_word.link_ref = LPM_NH_W'(new_node_r);
  end

  // The live bank as the node of the root and the short table (their walk's node is 0).
  function automatic node_t live_at(level_t lvl);
    return node_t'(live && lpm_is_top(CFG, V6, lvl));
  endfunction

  // Slot address {node, slot index}.
  function automatic addr_t slot_at(level_t lvl, node_t node, logic [LPM_SLOT_IDX_W-1:0] idx);
    return (lpm_entry_addr(CFG, V6, lvl, node, '0) << 1) | addr_t'(idx);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Next state: the sequence of states, the memory port's issue, the abort (ita_lpm_update_seq)
  // ------------------------------------------------------------------------------------------

  ita_lpm_update_seq u_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_ready          (i_ready),
      .i_pend           (pend),
      .i_op             (op_r),
      .i_len            (len_r),
      .i_read_ok        (read_ok),
      .i_read_free      (read_free),
      .i_op_ok          (dec_op_ok),
      .i_range_ok       (dec_range_ok),
      .i_abort          (abort_pend),
      .o_take           (take),
      .o_busy           (busy),
      .i_lvl            (lvl_r),
      .i_top            (top),
      .i_internal       (internal),
      .i_has_count      (has_count),
      .i_word_link      (word_r.link),
      .i_slot_valid     (slot_r.valid),
      .i_ent_descend    (ent_descend),
      .i_ent_place      (ent_place),
      .i_ent_push       (ent_push),
      .i_ent_push_ok    (ent_push_ok),
      .i_ent_found      (ent_found),
      .i_merge_leaf     (merge_leaf),
      .i_merge_slot     (merge_slot),
      .i_merge_skip     (merge_skip),
      .i_q_internal     (q_internal),
      .i_fill_final     (fill_final),
      .i_rep_more       (rep_more),
      .i_rd_batch_last  (rng_rd_batch_last),
      .i_wr_batch_last  (rng_wr_batch_last),
      .i_range_last     (range_last),
      .i_range_wr_go    (range_wr_go),
      .i_range_update   (range_update),
      .i_pass           (pass),
      .i_swap_drain_done(swap_drain_done),
      .i_pend_any       (pend_any),
      .i_drain_done     (drain_done),
      .i_clr_final      (clr_final),
      .i_clr_more       (clr_more),
      .i_mem_idle       (mem_idle),
      .i_mem_can_issue  (mem_can_issue),
      .i_mem_we         (mem_op_nxt.we),
      .i_write_held     (o_mem_valid && o_mem_op.we),
      .o_mem_issue      (mem_issue),
      .o_abort_go       (abort_go),
      .o_state          (state_r),
      .o_ret            (ret_r)
  );

  assign release_nodes = (state_r == ST_CLEAR) && mem_can_issue && clr_final && !clr_more;


  // ------------------------------------------------------------------------------------------
  // Next state: the memory operation of each state that leads to ST_MEM
  // ------------------------------------------------------------------------------------------

  always_comb begin
    mem_op_nxt = o_mem_op;
    unique case (state_r)
      ST_DECODE:
      mem_op_nxt = lpm_mem_op(
        SPACE_ENTRY,
        read_level,
        1'b0,
        read_addr | lpm_entry_addr(
          CFG, V6, read_level, live_at(read_level), '0
        ),
        '0
      );
      ST_STEP:
      mem_op_nxt = lpm_mem_op(internal ? SPACE_SLOT : SPACE_ENTRY, lvl_r, 1'b0, cur_addr_nxt, '0);
      ST_ENTRY:
      mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, cur_addr_r,
                              ent_place ? leaf_word : lpm_unlinked(word_r));
      ST_NODE_FILL: mem_op_nxt = lpm_mem_op(SPACE_ENTRY, child_lvl, 1'b1, fill_addr, fill_word);
      ST_NODE_SLOT:
      mem_op_nxt =
          lpm_mem_op(SPACE_SLOT, child_lvl, 1'b1, q_slot_addr, lpm_slot_word(1'b1, q_nh_r));
      ST_NODE_COUNT:
      mem_op_nxt =
          lpm_mem_op(SPACE_COUNT, child_lvl, 1'b1, addr_t'(new_node_r), lpm_count_word(new_count));
      ST_NODE_LINK: mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, cur_addr_r, link_word);
      ST_SLOT:
      mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b1, cur_addr_r,
                              lpm_slot_word(op_r == TBL_OP_INSERT, nh_r));
      ST_REPLACE: mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b0, rep_slot_addr, '0);
      ST_RANGE_RD: mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b0, range_rd_addr, '0);
      ST_RANGE_WR: mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, range_wr_addr, range_word);
      ST_SWAP:
      mem_op_nxt =
          lpm_mem_op(SPACE_ENTRY, parent_lvl, 1'b1, par_addr_r[lvl_idx_t'(lvl_r)], swap_word);
      ST_COUNT_RD: mem_op_nxt = lpm_mem_op(SPACE_COUNT, lvl_r, 1'b0, addr_t'(node_r), '0);
      ST_COUNT_WR:
      mem_op_nxt = lpm_mem_op(SPACE_COUNT, lvl_r, 1'b1, addr_t'(node_r), lpm_count_word(count_new));
      ST_CHECK:
      mem_op_nxt = merge_slot ? lpm_mem_op(SPACE_SLOT, lvl_r, 1'b0, one_slot_addr, '0) :
          lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b0, one_leaf_addr, '0);
      ST_MERGE:
      mem_op_nxt =
          lpm_mem_op(SPACE_ENTRY, parent_lvl, 1'b1, par_addr_r[lvl_idx_t'(lvl_r)], merge_word);
      ST_MERGE_CLR:
      mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b1, one_slot_addr, lpm_slot_word(1'b0, '0));
      ST_CLEAR:
      mem_op_nxt = lpm_mem_op(
        SPACE_ENTRY,
        level_t'(clr_lvl),
        1'b1,
        lpm_entry_addr(
          CFG, V6, level_t'(clr_lvl), clr_node, clr_entry
        ),
        '0
      );
      default: ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Next state: the walk's position
  // ------------------------------------------------------------------------------------------

  always_comb begin
    lvl_nxt      = lvl_r;
    node_nxt     = node_r;
    cur_addr_nxt = cur_addr_r;
    par_we       = 1'b0;
    par_word_nxt = word_r;
    unique case (state_r)
      ST_DECODE: begin
        lvl_nxt  = (32'(len_r) <= SHORT) ? level_t'(LPM_LEVEL_SHORT) : '0;
        node_nxt = '0;
      end
      ST_STEP: begin
        cur_addr_nxt = internal ? lpm_slot_addr(CFG, V6, lvl_r, node_r, key_r, len_r) :
            lpm_entry_addr(CFG, V6, lvl_r, node_r | live_at(lvl_r), chunk);
      end
      ST_ENTRY: begin
        if (ent_descend) begin
          par_we   = 1'b1;
          lvl_nxt  = child_lvl;
          node_nxt = node_t'(word_r.link_ref);
        end
      end
      // The pointer swap: the walk goes on in the new node.
      ST_NODE_LINK: begin
        par_we       = 1'b1;
        par_word_nxt = link_word;
        lvl_nxt      = child_lvl;
        node_nxt     = new_node_r;
      end
      ST_MERGE_UP: begin
        lvl_nxt  = parent_lvl;
        node_nxt = par_node_r[lvl_idx_t'(lvl_r)];
      end
      default: ;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Next state: contents changes, node allocation and release
  // ------------------------------------------------------------------------------------------

  always_comb begin
    cnt_op_nxt = cnt_op_r;
    alloc_take = '0;
    push_load  = 1'b0;
    pend_set   = '0;
    unique case (state_r)
      ST_ENTRY: begin
        cnt_op_nxt = lpm_cnt_op(CNT_KEEP, CNT_KEEP, CNT_KEEP, '0);
        if (ent_place && word_r.link == LINK_EMPTY) begin
          cnt_op_nxt = lpm_cnt_op(CNT_KEEP, CNT_KEEP, CNT_INC, LPM_SLOT_IDX_W'(chunk));
        end else if (ent_push_ok) begin
          alloc_take[lvl_idx_t'(child_lvl)] = 1'b1;
          push_load = 1'b1;
          cnt_op_nxt = lpm_cnt_op(CNT_KEEP, CNT_INC, CNT_DEC, LPM_SLOT_IDX_W'(chunk));
        end else if (ent_found && op_r == TBL_OP_DELETE) begin
          cnt_op_nxt = lpm_cnt_op(CNT_KEEP, CNT_KEEP, CNT_DEC, LPM_SLOT_IDX_W'(chunk));
        end
      end
      ST_SLOT: begin
        cnt_op_nxt =
            lpm_cnt_op((op_r == TBL_OP_INSERT) ? CNT_INC : CNT_DEC, CNT_KEEP, CNT_KEEP, slot_idx);
      end
      ST_MERGE_UP: begin
        pend_set[lvl_idx_t'(lvl_r)] = 1'b1;
        cnt_op_nxt = lpm_cnt_op(CNT_KEEP, CNT_DEC, CNT_INC,
                                LPM_SLOT_IDX_W'(lpm_key_chunk(CFG, V6, key_r, parent_lvl)));
      end
      default: ;
    endcase
  end

  assign count_new = lpm_count_apply(count_rd_r, cnt_op_r);

  // A merge that leaves the deleted prefix's range unwritten clears its whole node after the
  // drain; the nodes merged above it only their one prefix's entries.
  always_comb begin
    skip_nxt = skip_r;
    if (state_r == ST_DECODE || state_r == ST_MERGE_UP) skip_nxt = 1'b0;
    if (state_r == ST_RANGE_GO && merge_skip) skip_nxt = 1'b1;
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skip_r <= 1'b0;
    end else begin
      skip_r <= skip_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    lvl_r      <= lvl_nxt;
    node_r     <= node_nxt;
    cur_addr_r <= cur_addr_nxt;
    cnt_op_r   <= cnt_op_nxt;
    if (state_r == ST_COUNT_WR) begin
      count_r <= count_new;
    end
    if (par_we) begin
      par_node_r[lvl_idx_t'(lvl_nxt)] <= node_r;
      par_addr_r[lvl_idx_t'(lvl_nxt)] <= cur_addr_r;
      par_word_r[lvl_idx_t'(lvl_nxt)] <= par_word_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request capture, memory port, result, ranges, push-down and merge words, reclamation
  // ------------------------------------------------------------------------------------------

  ita_lpm_update_req #(
      .CFG(CFG),
      .V6 (V6)
  ) u_req (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_tbl_req   (i_tbl_req),
      .o_pend      (pend),
      .i_take      (take),
      .i_busy      (busy),
      .i_done      (state_r == ST_RESP),
      .o_abort     (abort_pend),
      .o_abort_rsp (abort_rsp),
      .o_abort_tag (abort_tag),
      .o_wdata     (req_wdata),
      .o_read_level(read_level),
      .o_read_addr (read_addr),
      .o_read_ok   (read_ok),
      .o_read_free (read_free),
      .o_op        (op_r),
      .o_tag       (tag_r),
      .o_key       (key_r),
      .o_len       (len_r),
      .o_nh        (nh_r),
      .o_index     (index_r)
  );

  ita_lpm_update_mem u_mem (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_issue     (mem_issue),
      .i_withdraw  (abort_go),
      .i_op        (mem_op_nxt),
      .o_idle      (mem_idle),
      .o_can_issue (mem_can_issue),
      .o_mem_valid (o_mem_valid),
      .o_mem_op    (o_mem_op),
      .i_mem_grant (i_mem_grant),
      .i_mem_follow(i_mem_follow),
      .i_mem_rvalid(i_mem_rvalid),
      .i_mem_rdata (i_mem_rdata),
      .o_word      (word_r),
      .o_slot      (slot_r),
      .o_count     (count_rd_r)
  );

  ita_lpm_update_result u_result (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state_r),
      .i_op           (op_r),
      .i_tag          (tag_r),
      .i_abort        (abort_pend),
      .i_abort_rsp    (abort_rsp),
      .i_abort_tag    (abort_tag),
      .i_len          (len_r),
      .i_nh           (nh_r),
      .i_index        (index_r),
      .i_wdata        (req_wdata),
      .i_read_ok      (read_ok),
      .i_read_free    (read_free),
      .i_free_count   (free_count[lvl_idx_t'(read_addr)]),
      .i_op_ok        (dec_op_ok),
      .i_range_ok     (dec_range_ok),
      .i_ent_descend  (ent_descend),
      .i_ent_place    (ent_place),
      .i_ent_push     (ent_push),
      .i_ent_found    (ent_found),
      .i_word         (word_r),
      .i_slot         (slot_r),
      .o_tbl_rsp      (o_tbl_rsp),
      .o_default_valid(o_default_valid),
      .o_default_nh   (o_default_nh)
  );

  ita_lpm_update_range #(
      .CFG(CFG),
      .V6 (V6)
  ) u_range (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_state        (state_r),
      .i_advance      (fill_advance),
      .i_rd_issue     ((state_r == ST_RANGE_RD) && mem_can_issue),
      .i_collect      ((state_r == ST_RANGE_RD) || (state_r == ST_MEM && ret_r == ST_RANGE_WR)),
      .i_rvalid       (i_mem_rvalid),
      .i_rdata        (i_mem_rdata),
      .i_wr_advance   ((state_r == ST_RANGE_WR) && range_wr_go),
      .i_whole_start  (whole_start),
      .i_back_start   (back_start),
      .i_copy         (pass == PASS_COPY),
      .i_op           (op_r),
      .i_len          (len_r),
      .i_nh           (nh_r),
      .i_lvl          (lvl_r),
      .i_child_lvl    (child_lvl),
      .i_chunk        (chunk),
      .i_slot         (slot_r),
      .o_idx          (rng_idx),
      .o_rd_entry     (rng_rd_entry),
      .o_wr_entry     (rng_wr_entry),
      .o_rd_batch_last(rng_rd_batch_last),
      .o_wr_batch_last(rng_wr_batch_last),
      .o_last_batch   (range_last),
      .o_rep_len      (rep_len),
      .o_rep_more     (rep_more),
      .o_range_one    (range_one),
      .o_range_update (range_update),
      .o_range_word   (range_word)
  );

  ita_lpm_update_node #(
      .CFG(CFG),
      .V6 (V6)
  ) u_node (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_key       (key_r),
      .i_len       (len_r),
      .i_nh        (nh_r),
      .i_lvl       (lvl_r),
      .i_child_lvl (child_lvl),
      .i_word      (word_r),
      .i_load      (push_load),
      .i_alloc_node(alloc_node[lvl_idx_t'(child_lvl)]),
      .o_q_key     (q_key_r),
      .o_q_len     (q_len_r),
      .o_q_nh      (q_nh_r),
      .o_new_node  (new_node_r),
      .o_q_internal(q_internal),
      .i_idx       (fill_idx),
      .o_fill_word (fill_word),
      .o_fill_base (fill_base),
      .o_fill_last (fill_last),
      .o_leaf_word (leaf_word),
      .o_new_count (new_count),
      .i_merge     (state_r == ST_MERGE),
      .i_merge_slot(merge_slot),
      .i_merge_idx (merge_slot ? count_r.slot_xor : LPM_SLOT_IDX_W'(count_r.leaf_xor)),
      .i_slot      (slot_r),
      .i_par_word  (par_word_r[lvl_idx_t'(lvl_r)]),
      .o_merge_word(merge_word),
      .o_clear_base(merge_clr_base),
      .o_clear_last(merge_clr_last)
  );

  ita_lpm_update_reclaim #(
      .CFG(CFG),
      .V6 (V6)
  ) u_reclaim (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pend_set  (pend_set),
      .i_node      (node_r),
      .i_clear_base(skip_r ? '0 : merge_clr_base),
      .i_clear_last(skip_r ? lpm_node_last(CFG, V6, lvl_r) : merge_clr_last),
      .i_release   (release_nodes),
      .o_pending   (pend_any),
      .o_drain_done(drain_done),
      .i_clr_start (state_r == ST_DRAIN),
      .i_clr_issue ((state_r == ST_CLEAR) && mem_can_issue),
      .o_clr_lvl   (clr_lvl),
      .o_clr_node  (clr_node),
      .o_clr_entry (clr_entry),
      .o_clr_final (clr_final),
      .o_clr_more  (clr_more),
      .o_free_push (free_push),
      .o_free_node (free_node)
  );

  ita_lpm_update_swap #(
      .CFG(CFG),
      .V6 (V6)
  ) u_swap (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_state      (state_r),
      .i_go         (range_go),
      .i_lvl        (lvl_r),
      .i_node       (node_r),
      .i_range_one  (range_one),
      .i_par_word   (par_word_r[lvl_idx_t'(lvl_r)]),
      .o_pass       (pass),
      .o_whole_start(whole_start),
      .o_back_start (back_start),
      .o_rd_node    (rd_node),
      .o_wr_node    (wr_node),
      .o_swap_word  (swap_word),
      .o_drain_done (swap_drain_done),
      .o_live       (live),
      .o_spare_busy (o_spare_busy)
  );

  assign o_live = live;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A child link never leaves the last level.
  property p_child_in_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_ENTRY && word_r.link == LINK_CHILD) |-> (32'(lvl_r) + 1 < K);
  endproperty
  a_child_in_range :
  assert property (p_child_in_range)
  else $error("%m: child link at the last level");

  // No number of a node's contents falls below zero.
  property p_count_positive;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_COUNT_WR) |->
        !(cnt_op_r.slot == CNT_DEC && count_rd_r.slots == '0) &&
        !(cnt_op_r.child == CNT_DEC && count_rd_r.children == '0) &&
        !(cnt_op_r.leaf == CNT_DEC && count_rd_r.leaves == '0);
  endproperty
  a_count_positive :
  assert property (p_count_positive)
  else $error("%m: node contents below zero");

  // A node below the root never becomes empty: while it holds one slot or one leaf alone it
  // is merged into its parent, so no change leaves it with nothing.
  property p_never_empty;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_CHECK && has_count) |->
        (count_r.slots != '0 || count_r.children != '0 || count_r.leaves != '0);
  endproperty
  a_never_empty :
  assert property (p_never_empty)
  else $error("%m: a node of level %0d left empty", lvl_r);

  // A merge reads the one prefix the contents record names.
  property p_merge_found;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_MERGE) |->
        (merge_slot ? slot_r.valid : (word_r.link == LINK_LEAF));
  endproperty
  a_merge_found :
  assert property (p_merge_found)
  else $error("%m: merge found no prefix where the contents record names one");
`endif

endmodule
