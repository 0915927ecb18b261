// ita_lpm_pkg: constants, types and constant functions of the prefix-match engine.
// Holds the level plans of the two trie families (strides, node counts, short-table size) for
// both shipped configurations, the trie entry record, the route lookup request and response,
// the sequencer's memory-operation record and the table-access layout of the route tables.
// Key convention: a family's key is W bits (IPv4 32, IPv6 64: address bits 127:64); key position
// p (from 0, the first address bit) is key bit W - 1 - p.
// No logic, no latency, no handshake.
package ita_lpm_pkg;

  // ------------------------------------------------------------------------------------------
  // Widths
  // ------------------------------------------------------------------------------------------

  localparam int unsigned LPM_MAX_LEVELS = 14;
  localparam int unsigned LPM_KEY_W = 64;  // key container; IPv4 uses bits 31:0
  localparam int unsigned LPM_LEN_W = 7;  // prefix length 0..64
  localparam int unsigned LPM_NH_W = ita_pkg::NEXTHOP_W;
  // Node index within a level, with the bit above the widest pool's 11 bits: the spare node of
  // a level (its index is the level's node count) or, at the root and the short table, the bank.
  localparam int unsigned LPM_PTR_W = 12;
  localparam int unsigned LPM_TAIL_MAX = 56;  // leaf tail bits of the widest plan
  localparam int unsigned LPM_NODE_IDX_W = 8;  // entry index in a node below the root (stride 8)
  localparam int unsigned LPM_SLOT_IDX_W = LPM_NODE_IDX_W + 1;  // slot index in such a node
  localparam int unsigned LPM_NUM_W = 9;  // slots (at most 510), children or leaves of a node
  localparam int unsigned LPM_ADDR_W = 20;  // sequencer address of any level memory
  localparam int unsigned LPM_LEVEL_W = 4;  // level index, LPM_LEVEL_SHORT for the short table
  localparam int unsigned LPM_LEVEL_SHORT = 15;
  localparam int unsigned LPM_LEVEL_FREE = 14;  // READ of a level's free-node count
  localparam int unsigned LPM_FREE_W = 12;  // free nodes of a level (at most 2,048)
  localparam int unsigned LPM_IDX_W = 14;  // entry index within a node (stride up to 13)

  // Link of a trie entry.
  typedef enum logic [1:0] {
    LINK_EMPTY = 2'd0,
    LINK_CHILD = 2'd1,  // link_ref holds the child node's index at the next level
    LINK_LEAF  = 2'd2   // link_len, link_ref (next hop) and link_tail hold one prefix
  } ita_lpm_link_e;

  // Trie entry, most significant field first. The tail is right-aligned: tail bit j is key bit
  // j (key position W - 1 - j). A level k stores the fields above the tail and the low
  // lpm_tail_w(k) = W - e_k tail bits (the positions a leaf there compares; the positions before
  // e_k are the path to the entry); the bits it does not store read back as zero. A short-table
  // entry is the result part alone (the top LPM_RES_W bits).
  typedef struct packed {
    logic                    res_valid;  // an internal prefix of the node covers the entry
    logic [LPM_LEN_W-1:0]    res_len;    // its length
    logic [LPM_NH_W-1:0]     res_nh;     // its next hop
    ita_lpm_link_e           link;
    logic [LPM_LEN_W-1:0]    link_len;   // leaf: length
    logic [LPM_NH_W-1:0]     link_ref;   // leaf: next hop; child: node index (low bits)
    logic [LPM_TAIL_MAX-1:0] link_tail;  // leaf: key bits below position e_k, right-aligned
  } ita_lpm_entry_t;

  localparam int unsigned LPM_ENTRY_MAX_W = $bits(ita_lpm_entry_t);
  localparam int unsigned LPM_RES_W = 1 + LPM_LEN_W + LPM_NH_W;
  localparam int unsigned LPM_FIXED_W = LPM_ENTRY_MAX_W - LPM_TAIL_MAX;

  // Slot of an internal prefix (sequencer only).
  typedef struct packed {
    logic                valid;
    logic [LPM_NH_W-1:0] nh;
  } ita_lpm_slot_t;

  localparam int unsigned LPM_SLOT_W = $bits(ita_lpm_slot_t);

  // Contents of a node below the root (sequencer only): how many valid slots, child links and
  // leaf links it holds, and the XOR of the indices of its valid slots and of its leaf
  // entries. While a node holds one slot or one leaf alone, the XOR is that one's index: the
  // sequencer finds the prefix to merge into the parent entry without a search.
  typedef struct packed {
    logic [LPM_NUM_W-1:0]      slots;
    logic [LPM_SLOT_IDX_W-1:0] slot_xor;
    logic [LPM_NUM_W-1:0]      children;
    logic [LPM_NUM_W-1:0]      leaves;
    logic [LPM_NODE_IDX_W-1:0] leaf_xor;
  } ita_lpm_count_t;

  localparam int unsigned LPM_CNT_W = $bits(ita_lpm_count_t);

  // One change of a node's contents: each of slots, children and leaves kept, or one more or
  // one fewer; idx is the slot's or the leaf entry's index.
  typedef enum logic [1:0] {
    CNT_KEEP = 2'd0,
    CNT_INC  = 2'd1,
    CNT_DEC  = 2'd2
  } ita_lpm_cnt_chg_e;

  typedef struct packed {
    ita_lpm_cnt_chg_e          slot;
    ita_lpm_cnt_chg_e          child;
    ita_lpm_cnt_chg_e          leaf;
    logic [LPM_SLOT_IDX_W-1:0] idx;
  } ita_lpm_cnt_op_t;

  function automatic logic [LPM_NUM_W-1:0] lpm_num_step(logic [LPM_NUM_W-1:0] n,
                                                        ita_lpm_cnt_chg_e chg);
    unique case (chg)
      CNT_INC: return n + 1'b1;
      CNT_DEC: return n - 1'b1;
      default: return n;
    endcase
  endfunction

  function automatic ita_lpm_cnt_op_t lpm_cnt_op(ita_lpm_cnt_chg_e slot, ita_lpm_cnt_chg_e child,
                                                 ita_lpm_cnt_chg_e leaf,
                                                 logic [LPM_SLOT_IDX_W-1:0] idx);
    ita_lpm_cnt_op_t result;
    result.slot  = slot;
    result.child = child;
    result.leaf  = leaf;
    result.idx   = idx;
    return result;
  endfunction

  // A node's contents after one change.
  function automatic ita_lpm_count_t lpm_count_apply(ita_lpm_count_t count, ita_lpm_cnt_op_t op);
    ita_lpm_count_t result;
    result          = count;
    result.slots    = lpm_num_step(count.slots, op.slot);
    result.children = lpm_num_step(count.children, op.child);
    result.leaves   = lpm_num_step(count.leaves, op.leaf);
    if (op.slot != CNT_KEEP) result.slot_xor = count.slot_xor ^ op.idx;
    if (op.leaf != CNT_KEEP) result.leaf_xor = count.leaf_xor ^ op.idx[LPM_NODE_IDX_W-1:0];
    return result;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Route lookup (action resolver to prefix-match engine)
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic                 ipv6;  // key is IPv6 address bits 127:64, else IPv4 in bits 31:0
    logic [LPM_KEY_W-1:0] key;
  } ita_lpm_req_t;

  typedef struct packed {
    logic                hit;
    logic [LPM_NH_W-1:0] nexthop;
  } ita_lpm_rsp_t;

  // A lookup as it moves down the pipeline: the walk is alive while every entry on its path so
  // far had a child link; best is the longest match found so far.
  typedef struct packed {
    logic                 valid;
    logic                 alive;
    logic                 best_valid;
    logic [LPM_NH_W-1:0]  best_nh;
    logic [LPM_KEY_W-1:0] key;
  } ita_lpm_state_t;

  // ------------------------------------------------------------------------------------------
  // Update sequencer states (ita_lpm_update and its submodules)
  // ------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    ST_INIT       = 5'd0,   // waits for the clear sweep
    ST_IDLE       = 5'd1,   // waits for a request
    ST_DECODE     = 5'd2,   // checks the request, answers malformed ones
    ST_STEP       = 5'd3,   // reads the walk's next entry or the target slot
    ST_MEM        = 5'd4,   // waits for the memory operation, then goes to ret_r
    ST_ENTRY      = 5'd5,   // the walk's entry word has been read
    ST_NODE_FILL  = 5'd6,   // writes the entries of a new node
    ST_NODE_SLOT  = 5'd7,   // writes the pushed-down prefix's slot in the new node
    ST_NODE_COUNT = 5'd8,   // writes the new node's contents record
    ST_NODE_LINK  = 5'd9,   // writes the parent entry's pointer to the new node
    ST_SLOT       = 5'd10,  // the target slot has been read
    ST_REPLACE    = 5'd11,  // reads the next shorter slot for a delete's replacement
    ST_REPLACE_RD = 5'd12,  // a shorter slot has been read
    ST_RANGE_RD   = 5'd13,  // reads the next batch of an internal prefix's range entries
    ST_RANGE_WR   = 5'd14,  // updates the results of the batch's entries
    ST_COUNT_RD   = 5'd15,  // reads a node's contents record
    ST_COUNT_WR   = 5'd16,  // writes it back with one change
    ST_CHECK      = 5'd17,  // a node left with one slot or one leaf alone: read that prefix
    ST_MERGE      = 5'd18,  // writes the prefix as the leaf of the node's parent entry
    ST_MERGE_CLR  = 5'd19,  // clears the merged slot in the node
    ST_MERGE_UP   = 5'd20,  // the node waits for the drain; the walk goes up to the parent
    ST_DRAIN      = 5'd21,  // waits for the lookups that may still read merged nodes
    ST_RESP       = 5'd22,  // answers the request
    ST_CLEAR      = 5'd23,  // after the drain: clears the merged nodes' entries, frees them
    ST_RANGE_END  = 5'd24,  // waits for the range's last write
    ST_ABORT      = 5'd25,  // an aborted walk: waits for its reads in flight, then answers
    ST_RANGE_GO   = 5'd26,  // chooses how an internal prefix's range is changed (a pass)
    ST_SWAP       = 5'd27,  // writes the parent entry's pointer to the spare node or back
    ST_FLIP       = 5'd28,  // flips the live bank of the root and the short table
    ST_SWAP_WAIT  = 5'd29   // waits for the lookups that may still read the old node or bank
  } ita_lpm_seq_st_e;

  // A pass over entries of an internal prefix's range (the chapter's "Update rule").
  typedef enum logic [1:0] {
    PASS_IN_PLACE = 2'd0,  // a range of one entry: its read-modify-write is the commit
    PASS_COPY     = 2'd1,  // the whole node into the level's spare node, the change applied
    PASS_BANK     = 2'd2,  // the changed entries into the bank no lookup reads
    PASS_BACK     = 2'd3   // after the drain: the change into the node or bank left behind
  } ita_lpm_pass_e;

  // ------------------------------------------------------------------------------------------
  // Sequencer memory operations
  // ------------------------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SPACE_ENTRY = 2'd0,  // a level's entry memory (or the short table), shared with lookups
    SPACE_SLOT  = 2'd1,  // a level's slot memory (or the short table's)
    SPACE_COUNT = 2'd2   // a level's count memory (levels 1 and up)
  } ita_lpm_space_e;

  // One access of the sequencer; data is an entry, a slot (low bits) or a count (low bits).
  typedef struct packed {
    ita_lpm_space_e         space;
    logic [LPM_LEVEL_W-1:0] level;
    logic                   we;
    logic [LPM_ADDR_W-1:0]  addr;
    ita_lpm_entry_t         wdata;
  } ita_lpm_mem_op_t;

  // One memory operation of the sequencer.
  function automatic ita_lpm_mem_op_t lpm_mem_op(ita_lpm_space_e space, logic [LPM_LEVEL_W-1:0] lvl,
                                                 logic we, logic [LPM_ADDR_W-1:0] addr,
                                                 ita_lpm_entry_t wdata);
    ita_lpm_mem_op_t result;
    result.space = space;
    result.level = lvl;
    result.we    = we;
    result.addr  = addr;
    result.wdata = wdata;
    return result;
  endfunction

  // A slot or a count in the low bits of the operation's data.
  function automatic ita_lpm_entry_t lpm_slot_word(logic valid, logic [LPM_NH_W-1:0] nh);
    ita_lpm_entry_t result;
    result                           = '0;
    result.link_tail[LPM_SLOT_W-1:0] = {valid, nh};
    return result;
  endfunction

  function automatic ita_lpm_entry_t lpm_count_word(ita_lpm_count_t count);
    ita_lpm_entry_t result;
    result                          = '0;
    result.link_tail[LPM_CNT_W-1:0] = count;
    return result;
  endfunction

  // The entry with its link emptied (result fields kept).
  function automatic ita_lpm_entry_t lpm_unlinked(ita_lpm_entry_t word);
    ita_lpm_entry_t result;
    result           = word;
    result.link      = LINK_EMPTY;
    result.link_len  = '0;
    result.link_ref  = '0;
    result.link_tail = '0;
    return result;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Table access layout of TBL_ROUTE_V4 and TBL_ROUTE_V6 (wdata and rdata bit positions)
  // ------------------------------------------------------------------------------------------

  localparam int unsigned TBL_ROUTE_KEY_LSB = 0;  // [63:0] key
  localparam int unsigned TBL_ROUTE_LEN_LSB = 64;  // [70:64] length
  localparam int unsigned TBL_ROUTE_NH_LSB = 80;  // [91:80] next hop
  localparam int unsigned TBL_ROUTE_LEVEL_LSB = 20;  // READ index [23:20] level
  localparam int unsigned TBL_ROUTE_LEVEL_W = 4;

  // ------------------------------------------------------------------------------------------
  // Level plans
  // ------------------------------------------------------------------------------------------

  // The functions read only the record fields they need.
  /* verilator lint_off UNUSEDSIGNAL */

  // The small plan serves up to 32 IPv4 and 8 IPv6 prefixes (Lab-min), the large plan up to
  // 4,096 and 1,024 (Edge-switch): every level below the root holds N / 2 nodes of its family's
  // N prefixes, the chapter's worst-case bound ("Capacity bound").
  function automatic bit lpm_small(ita_pkg::ita_cfg_t cfg);
    return (cfg.ipv4_prefixes <= 32) && (cfg.ipv6_prefixes <= 8);
  endfunction

  function automatic int unsigned lpm_width(bit v6);
    return v6 ? 64 : 32;
  endfunction

  function automatic int unsigned lpm_short_bits(ita_pkg::ita_cfg_t cfg);
    return lpm_small(cfg) ? 4 : 8;
  endfunction

  function automatic int unsigned lpm_levels(ita_pkg::ita_cfg_t cfg, bit v6);
    if (v6) return lpm_small(cfg) ? 8 : 14;
    return lpm_small(cfg) ? 5 : 11;
  endfunction

  // Stride of level k (0 beyond the last level).
  function automatic int unsigned lpm_stride(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    int unsigned edge_v4[LPM_MAX_LEVELS] = '{12, 2, 2, 2, 2, 2, 2, 2, 2, 2, 2, 0, 0, 0};
    int unsigned edge_v6[LPM_MAX_LEVELS] = '{12, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4, 4};
    int unsigned lab_v4 [LPM_MAX_LEVELS] = '{8, 4, 4, 8, 8, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned lab_v6 [LPM_MAX_LEVELS] = '{8, 8, 8, 8, 8, 8, 8, 8, 0, 0, 0, 0, 0, 0};
    if (k >= LPM_MAX_LEVELS) return 0;
    if (lpm_small(cfg)) return v6 ? lab_v6[k] : lab_v4[k];
    return v6 ? edge_v6[k] : edge_v4[k];
  endfunction

  // log2 of the node count of level k (level 0 is the root alone).
  function automatic int unsigned lpm_node_log2(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    int unsigned edge_v4[LPM_MAX_LEVELS] = '{0, 11, 11, 11, 11, 11, 11, 11, 11, 11, 11, 0, 0, 0};
    int unsigned edge_v6[LPM_MAX_LEVELS] = '{0, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9, 9};
    int unsigned lab_v4 [LPM_MAX_LEVELS] = '{0, 4, 4, 4, 4, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    int unsigned lab_v6 [LPM_MAX_LEVELS] = '{0, 2, 2, 2, 2, 2, 2, 2, 0, 0, 0, 0, 0, 0};
    if (k >= LPM_MAX_LEVELS) return 0;
    if (lpm_small(cfg)) return v6 ? lab_v6[k] : lab_v4[k];
    return v6 ? edge_v6[k] : edge_v4[k];
  endfunction

  // The configuration's prefix counts fit the plan in any distribution: N / 2 nodes at every
  // level below the root.
  function automatic bit lpm_cfg_legal(ita_pkg::ita_cfg_t cfg);
    bit legal;
    legal = 1'b1;
    for (int unsigned k = 1; k < LPM_MAX_LEVELS; k++) begin
      if (k < lpm_levels(cfg, 1'b0) && (1 << lpm_node_log2(cfg, 1'b0, k)) < cfg.ipv4_prefixes / 2)
        legal = 1'b0;
      if (k < lpm_levels(cfg, 1'b1) && (1 << lpm_node_log2(cfg, 1'b1, k)) < cfg.ipv6_prefixes / 2)
        legal = 1'b0;
    end
    return legal;
  endfunction

  // First key position of level k (b_k); the end is lpm_begin(k) + lpm_stride(k).
  function automatic int unsigned lpm_begin(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    int unsigned begin_pos;
    begin_pos = 0;
    for (int unsigned j = 0; j < k && j < LPM_MAX_LEVELS; j++) begin
      begin_pos += lpm_stride(cfg, v6, j);
    end
    return begin_pos;
  endfunction

  // Lowest internal length of level k, exclusive (lo_k): the short table takes the root's.
  function automatic int unsigned lpm_low(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    return (k == 0) ? lpm_short_bits(cfg) : lpm_begin(cfg, v6, k);
  endfunction

  // Leaf tail bits stored at level k: the key positions [e_k, W) (none at the last level).
  function automatic int unsigned lpm_tail_w(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    return lpm_width(v6) - lpm_begin(cfg, v6, k) - lpm_stride(cfg, v6, k);
  endfunction

  // Stored bits of one entry of level k.
  function automatic int unsigned lpm_entry_w(ita_pkg::ita_cfg_t cfg, bit v6, int unsigned k);
    return LPM_FIXED_W + lpm_tail_w(cfg, v6, k);
  endfunction

  function automatic int unsigned lpm_max_levels(ita_pkg::ita_cfg_t cfg);
    return (lpm_levels(cfg, 1'b1) > lpm_levels(cfg, 1'b0)) ? lpm_levels(cfg, 1'b1) :
        lpm_levels(cfg, 1'b0);
  endfunction

  // Request to response of a lookup, in core cycles: two per level, the root's address
  // register, the last step's register and the output register.
  function automatic int unsigned lpm_latency(ita_pkg::ita_cfg_t cfg);
    return 2 * lpm_max_levels(cfg) + 3;
  endfunction

  // Cycles of the clear sweep after reset: the deepest memory of the family (a level's slot
  // memory has twice the entries of its entry memory).
  function automatic int unsigned lpm_init_cycles(ita_pkg::ita_cfg_t cfg, bit v6);
    int unsigned cycles;
    cycles = 1 << (lpm_short_bits(cfg) + 1);
    for (int unsigned k = 0; k < lpm_levels(cfg, v6); k++) begin
      if ((1 << (lpm_node_log2(cfg, v6, k) + lpm_stride(cfg, v6, k) + 1)) > cycles) begin
        cycles = 1 << (lpm_node_log2(cfg, v6, k) + lpm_stride(cfg, v6, k) + 1);
      end
    end
    return cycles;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Geometry of a level as the update sequencer sees it (level LPM_LEVEL_SHORT is the short
  // table, key positions [0, short bits)); the level is a signal, the plan constant
  // ------------------------------------------------------------------------------------------

  function automatic bit lpm_is_short(ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_LEVEL_W-1:0] lvl);
    return 32'(lvl) == LPM_LEVEL_SHORT;
  endfunction

  function automatic int unsigned lpm_lvl_begin(ita_pkg::ita_cfg_t cfg, bit v6,
                                                logic [LPM_LEVEL_W-1:0] lvl);
    return lpm_is_short(cfg, v6, lvl) ? 0 : lpm_begin(cfg, v6, 32'(lvl));
  endfunction

  function automatic int unsigned lpm_lvl_stride(ita_pkg::ita_cfg_t cfg, bit v6,
                                                 logic [LPM_LEVEL_W-1:0] lvl);
    return lpm_is_short(cfg, v6, lvl) ? lpm_short_bits(cfg) : lpm_stride(cfg, v6, 32'(lvl));
  endfunction

  function automatic int unsigned lpm_lvl_end(ita_pkg::ita_cfg_t cfg, bit v6,
                                              logic [LPM_LEVEL_W-1:0] lvl);
    return lpm_lvl_begin(cfg, v6, lvl) + lpm_lvl_stride(cfg, v6, lvl);
  endfunction

  // Lowest internal length, exclusive.
  function automatic int unsigned lpm_lvl_low(ita_pkg::ita_cfg_t cfg, bit v6,
                                              logic [LPM_LEVEL_W-1:0] lvl);
    return lpm_is_short(cfg, v6, lvl) ? 0 : lpm_low(cfg, v6, 32'(lvl));
  endfunction

  // Chunk of the key at a level: a multiplexer of the levels' constant slices.
  function automatic logic [LPM_IDX_W-1:0] lpm_key_chunk(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_KEY_W-1:0] key, logic [LPM_LEVEL_W-1:0] lvl);
    logic        [LPM_IDX_W-1:0] result;
    int unsigned                 w;
    w = lpm_width(v6);
    result =
        LPM_IDX_W'((key >> (w - lpm_short_bits(cfg))) & ((64'd1 << lpm_short_bits(cfg)) - 64'd1));
    for (int unsigned k = 0; k < lpm_levels(cfg, v6); k++) begin
      if (32'(lvl) == k) begin
        result = LPM_IDX_W'((key >> (w - lpm_begin(cfg, v6, k) - lpm_stride(cfg, v6, k))) &
                            ((64'd1 << lpm_stride(cfg, v6, k)) - 64'd1));
      end
    end
    return result;
  endfunction

  // Entry address {node, index}; at the root and the short table the node is the bank (the
  // second memory above the first), at a level below the root node 2^node_log2 is the spare.
  function automatic logic [LPM_ADDR_W-1:0] lpm_entry_addr(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_LEVEL_W-1:0] lvl, logic [LPM_PTR_W-1:0] node,
      logic [LPM_IDX_W-1:0] idx);
    logic [LPM_ADDR_W-1:0] result;
    result = (LPM_ADDR_W'(node) << lpm_short_bits(cfg)) | LPM_ADDR_W'(idx);
    for (int unsigned k = 0; k < lpm_levels(cfg, v6); k++) begin
      if (32'(lvl) == k) begin
        result = (LPM_ADDR_W'(node) << lpm_stride(cfg, v6, k)) | LPM_ADDR_W'(idx);
      end
    end
    return result;
  endfunction

  // The root or the short table: two banks, no parent entry.
  function automatic bit lpm_is_top(ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_LEVEL_W-1:0] lvl);
    return lpm_is_short(cfg, v6, lvl) || (lvl == '0);
  endfunction

  // The spare node of a level below the root: the index one past the pool.
  function automatic logic [LPM_PTR_W-1:0] lpm_spare_node(ita_pkg::ita_cfg_t cfg, bit v6,
                                                          logic [LPM_LEVEL_W-1:0] lvl);
    logic [LPM_PTR_W-1:0] result;
    result = '0;
    for (int unsigned k = 1; k < lpm_levels(cfg, v6); k++) begin
      if (32'(lvl) == k) result = LPM_PTR_W'(1) << lpm_node_log2(cfg, v6, k);
    end
    return result;
  endfunction

  // Last entry index of a node of a level (its stride's entries, less one).
  function automatic logic [LPM_IDX_W-1:0] lpm_node_last(ita_pkg::ita_cfg_t cfg, bit v6,
                                                         logic [LPM_LEVEL_W-1:0] lvl);
    return LPM_IDX_W'((1 << lpm_lvl_stride(cfg, v6, lvl)) - 1);
  endfunction

  // Slot index 2^(len - b) + key positions [b, len) of the internal prefix of length len on
  // the key's path.
  function automatic logic [LPM_IDX_W:0] lpm_slot_idx(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_LEVEL_W-1:0] lvl, logic [LPM_KEY_W-1:0] key,
      logic [LPM_LEN_W-1:0] len);
    int unsigned rel;
    rel = 32'(len) - lpm_lvl_begin(cfg, v6, lvl);
    return (LPM_IDX_W + 1)'((1 << rel) | (32'(lpm_key_chunk(
        cfg, v6, key, lvl
    )) >> (lpm_lvl_end(
        cfg, v6, lvl
    ) - 32'(len))));
  endfunction

  // Slot {node, slot index} of that prefix.
  function automatic logic [LPM_ADDR_W-1:0] lpm_slot_addr(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_LEVEL_W-1:0] lvl, logic [LPM_PTR_W-1:0] node,
      logic [LPM_KEY_W-1:0] key, logic [LPM_LEN_W-1:0] len);
    return (lpm_entry_addr(cfg, v6, lvl, node, '0) << 1) |
        LPM_ADDR_W'(lpm_slot_idx(cfg, v6, lvl, key, len));
  endfunction

  // Key with the positions from len on cleared.
  function automatic logic [LPM_KEY_W-1:0] lpm_key_mask(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_KEY_W-1:0] key, logic [LPM_LEN_W-1:0] len);
    logic [LPM_KEY_W-1:0] mask;
    mask = '0;
    for (int unsigned p = 0; p < lpm_width(v6); p++) begin
      mask[lpm_width(v6)-1-p] = (p < 32'(len));
    end
    return key & mask;
  endfunction

  // Mask of the tail bits a leaf stores at a level (the key bits below position e_k).
  function automatic logic [LPM_KEY_W-1:0] lpm_tail_mask(ita_pkg::ita_cfg_t cfg, bit v6,
                                                         logic [LPM_LEVEL_W-1:0] lvl);
    logic [LPM_KEY_W-1:0] result;
    result = '0;
    for (int unsigned k = 0; k < lpm_levels(cfg, v6); k++) begin
      if (32'(lvl) == k) result = (64'd1 << lpm_tail_w(cfg, v6, k)) - 64'd1;
    end
    return result;
  endfunction

  // Tail bits a leaf stores at a level.
  function automatic int unsigned lpm_lvl_tail_w(ita_pkg::ita_cfg_t cfg, bit v6,
                                                 logic [LPM_LEVEL_W-1:0] lvl);
    int unsigned result;
    result = 0;
    for (int unsigned k = 0; k < lpm_levels(cfg, v6); k++) begin
      if (32'(lvl) == k) result = lpm_tail_w(cfg, v6, k);
    end
    return result;
  endfunction

  // Leaf tail of a key at a level: key bits below position e_k, right-aligned.
  function automatic logic [LPM_TAIL_MAX-1:0] lpm_key_tail(
      ita_pkg::ita_cfg_t cfg, bit v6, logic [LPM_KEY_W-1:0] key, logic [LPM_LEVEL_W-1:0] lvl);
    return LPM_TAIL_MAX'(key & lpm_tail_mask(cfg, v6, lvl));
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

endpackage
