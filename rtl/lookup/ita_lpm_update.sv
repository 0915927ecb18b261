// ita_lpm_update: update sequencer of one route table (TBL_ROUTE_V4 or TBL_ROUTE_V6).
// Serves INSERT, DELETE and SEARCH by prefix and READ of a raw entry, one at a time, as the
// prefix-match chapter's "Update sequencer" describes: a walk from the root, leaves pushed down
// into new nodes that become visible with one write of their parent entry, internal prefixes
// recorded in slots and expanded into their entries' results, node counts, and reclamation of
// empty nodes, whose return to the free lists waits until every lookup that could still read
// them has left the pipeline. Each memory access is one operation on o_mem_op, held until
// i_mem_grant; a read's data comes with the i_mem_rvalid pulse.
// Latency: malformed requests are answered two cycles after the request; others after their
// walk (at least a few tens of cycles, see the chapter's cycle budget).
// Handshakes: i_tbl_req/o_tbl_rsp pulses, one access outstanding; o_mem_valid/i_mem_grant
// request held until granted. The default route is a register (o_default_*).
module ita_lpm_update
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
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
    input  logic                           i_mem_rvalid,
    input  ita_lpm_entry_t                 i_mem_rdata,
    // default route, to the lookup pipeline
    output logic                           o_default_valid,
    output logic            [LPM_NH_W-1:0] o_default_nh
);

  localparam ita_table_e TABLE = V6 ? TBL_ROUTE_V6 : TBL_ROUTE_V4;
  localparam int unsigned K = lpm_levels(CFG, V6);
  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned SHORT = lpm_short_bits(CFG);
  localparam int unsigned TAIL_W = lpm_tail_w(CFG, V6);
  localparam int unsigned NEXT_HOPS = CFG.next_hops;
  localparam int unsigned DRAIN_CYCLES = lpm_latency(CFG) + 2;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES + 1);
  localparam int unsigned COUNT_W = 16;  // prefixes installed, answered as the result index
  localparam int unsigned IDX_W = LPM_IDX_W;

  localparam int unsigned LVL_IW = $clog2(K);  // index of the per-level arrays

  typedef logic [LPM_LEVEL_W-1:0] level_t;
  typedef logic [LVL_IW-1:0] lvl_idx_t;
  typedef logic [LPM_PTR_W-1:0] node_t;
  typedef logic [LPM_LEN_W-1:0] len_t;
  typedef logic [LPM_KEY_W-1:0] key_t;

  if (K > LPM_MAX_LEVELS || K < 2) begin : g_check_levels
    $error("%m: %0d levels outside 2..%0d", K, LPM_MAX_LEVELS);
  end
  if (!lpm_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: prefix counts beyond the level plans");
  end

  // ------------------------------------------------------------------------------------------
  // Request capture (held while busy or sweeping)
  // ------------------------------------------------------------------------------------------

  logic         pend_r;
  ita_tbl_req_t req_r;
  logic         take;  // the sequencer starts the pending request this cycle

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pend_r <= 1'b0;
    end else if (i_tbl_req.valid && (i_tbl_req.table_id == TABLE)) begin
      pend_r <= 1'b1;
    end else if (take) begin
      pend_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tbl_req.valid && (i_tbl_req.table_id == TABLE)) begin
      req_r <= i_tbl_req;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Node allocation: per level a count of never-used nodes and a FIFO of freed ones
  // ------------------------------------------------------------------------------------------

  logic  [K-1:0] alloc_avail;
  logic  [K-1:0] alloc_take;
  node_t [K-1:0] alloc_node;
  logic  [K-1:0] free_push;
  node_t [K-1:0] free_node;

  // The request's valid and table are decoded at its capture; the rest of wdata is reserved.
  // Level 0 (the root) is never allocated or freed.
  logic          unused_req;
  assign unused_req = ^{req_r.valid, req_r.table_id, alloc_take[0], free_node[0]};

  ita_lpm_alloc #(
      .CFG(CFG),
      .V6 (V6)
  ) u_alloc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_avail    (alloc_avail),
      .o_node     (alloc_node),
      .i_take     (alloc_take),
      .i_free_push(free_push),
      .i_free_node(free_node)
  );

  // ------------------------------------------------------------------------------------------
  // Sequencer state
  // ------------------------------------------------------------------------------------------

  typedef enum logic [4:0] {
    ST_INIT       = 5'd0,   // waits for the clear sweep
    ST_IDLE       = 5'd1,   // waits for a request
    ST_DECODE     = 5'd2,   // checks the request, answers malformed ones
    ST_STEP       = 5'd3,   // decides the next access of the walk
    ST_MEM        = 5'd4,   // waits for the memory operation, then goes to ret_r
    ST_ENTRY      = 5'd5,   // the walk's entry word has been read
    ST_NODE_FILL  = 5'd6,   // writes the entries of a new node
    ST_NODE_SLOT  = 5'd7,   // writes the pushed-down prefix's slot in the new node
    ST_NODE_COUNT = 5'd8,   // writes the new node's count
    ST_NODE_LINK  = 5'd9,   // writes the parent entry's pointer to the new node
    ST_SLOT       = 5'd10,  // the target slot has been read
    ST_REPLACE    = 5'd11,  // reads the next shorter slot for a delete's replacement
    ST_REPLACE_RD = 5'd12,  // a shorter slot has been read
    ST_RANGE_RD   = 5'd13,  // reads the next entry of an internal prefix's range
    ST_RANGE_WR   = 5'd14,  // updates that entry's result
    ST_COUNT_RD   = 5'd15,  // reads a node's count
    ST_COUNT_WR   = 5'd16,  // writes it back, changed by one
    ST_RECLAIM    = 5'd17,  // unlinks an empty node from its parent
    ST_DRAIN      = 5'd18,  // waits for the lookups that may still read unlinked nodes
    ST_RESP       = 5'd19   // answers the request
  } st_e;

  st_e state_r;
  st_e state_nxt;
  st_e ret_r;  // state after the memory operation
  st_e ret_nxt;
  st_e after_count_r;  // state after a count update
  st_e after_count_nxt;

  // Request fields.
  ita_tbl_op_e op_r;
  logic [TBL_TAG_W-1:0] tag_r;
  key_t key_r;  // masked to len_r
  len_t len_r;
  logic [LPM_NH_W-1:0] nh_r;
  logic [TBL_INDEX_W-1:0] index_r;

  // Walk.
  level_t lvl_r;
  node_t node_r;
  node_t par_node_r[K];  // parent node of the node at level k
  logic [LPM_ADDR_W-1:0] par_addr_r[K];  // parent entry's address
  ita_lpm_entry_t par_word_r[K];  // parent entry as last written or read
  ita_lpm_entry_t word_r;  // last entry read
  ita_lpm_slot_t slot_r;  // last slot read
  logic [LPM_CNT_W-1:0] count_r;  // count after the last update
  logic count_up_r;  // the count update adds (else subtracts) one

  // Pushed-down leaf and the new node.
  key_t q_key_r;
  len_t q_len_r;
  logic [LPM_NH_W-1:0] q_nh_r;
  node_t new_node_r;

  // Range of an internal prefix, and a delete's replacement.
  logic [IDX_W-1:0] rng_base_r;
  logic [IDX_W-1:0] rng_idx_r;
  logic [IDX_W-1:0] rng_last_r;
  len_t rep_len_r;  // slot length being probed, then the replacement's
  logic rep_valid_r;
  logic [LPM_NH_W-1:0] rep_nh_r;

  // Reclamation: at most one node per level waits for the drain.
  logic [K-1:0] pend_free_r;
  node_t pend_node_r[K];
  logic [DRAIN_W-1:0] drain_r;

  // Result.
  ita_tbl_status_e status_r;
  logic [TBL_DATA_W-1:0] rdata_r;
  logic [COUNT_W-1:0] installed_r;
  logic default_valid_r;
  logic [LPM_NH_W-1:0] default_nh_r;

  // Memory operation register.
  logic mem_valid_r;
  ita_lpm_mem_op_t mem_op_r;
  logic mem_wait_rd_r;  // the operation is a read still to return

  assign o_mem_valid     = mem_valid_r;
  assign o_mem_op        = mem_op_r;
  assign o_default_valid = default_valid_r;
  assign o_default_nh    = default_nh_r;

  // ------------------------------------------------------------------------------------------
  // Next state
  // ------------------------------------------------------------------------------------------

  // Next values of the registers the states change.
  level_t                           lvl_nxt;
  node_t                            node_nxt;
  logic            [LPM_ADDR_W-1:0] cur_addr_r;  // entry or slot of the walk's last access
  logic            [LPM_ADDR_W-1:0] cur_addr_nxt;
  logic                             par_we;  // record the parent of level lvl_nxt
  ita_lpm_entry_t                   par_word_nxt;
  logic            [ LPM_CNT_W-1:0] count_rd_r;  // count as read
  logic                             mem_issue;
  ita_lpm_mem_op_t                  mem_op_nxt;
  logic                             resp;  // answer in this cycle's edge
  ita_tbl_status_e                  status_nxt;
  logic            [TBL_DATA_W-1:0] rdata_nxt;
  logic            [   COUNT_W-1:0] installed_nxt;
  logic                             default_valid_nxt;
  logic            [  LPM_NH_W-1:0] default_nh_nxt;
  logic                             q_load;
  logic            [     IDX_W-1:0] rng_base_nxt;
  logic            [     IDX_W-1:0] rng_idx_nxt;
  logic            [     IDX_W-1:0] rng_last_nxt;
  logic                             count_up_nxt;
  len_t                             rep_len_nxt;
  logic                             rep_valid_nxt;
  logic            [  LPM_NH_W-1:0] rep_nh_nxt;
  logic                             new_node_load;
  logic            [         K-1:0] pend_set;
  logic            [   DRAIN_W-1:0] drain_nxt;
  logic                             drain_done;

  // Decoded request and the walk's current view.
  key_t                             req_key;
  len_t                             req_len;
  logic            [  LPM_NH_W-1:0] req_nh;
  level_t                           read_level;
  logic            [LPM_ADDR_W-1:0] read_addr;
  logic                             read_ok;
  logic                             internal;  // the prefix is internal to the current node
  logic                             has_count;  // the current level keeps node counts
  logic                             leaf_same;  // the entry read holds this prefix as a leaf
  logic                             q_internal;  // the pushed-down prefix is internal to the
                                                 // new node
  logic            [     IDX_W-1:0] q_chunk;
  logic            [     IDX_W-1:0] fill_shift;
  level_t                           child_lvl;
  ita_lpm_entry_t                   fill_word;
  ita_lpm_entry_t                   leaf_word;
  ita_lpm_entry_t                   range_word;
  logic                             range_update;
  logic                             range_last;
  st_e                              finish;  // state after an internal prefix's range

  assign req_key = key_t'(req_r.wdata[TBL_ROUTE_KEY_LSB+:LPM_KEY_W]) & key_t'((65'd1 << W) - 1);
  assign req_len = req_r.wdata[TBL_ROUTE_LEN_LSB+:LPM_LEN_W];
  assign req_nh = req_r.wdata[TBL_ROUTE_NH_LSB+:LPM_NH_W];
  assign read_level = level_t'(req_r.index[TBL_ROUTE_LEVEL_LSB+:TBL_ROUTE_LEVEL_W]);
  assign read_addr = req_r.index[LPM_ADDR_W-1:0];
  assign internal = lpm_is_short(CFG, V6, lvl_r) || (32'(len_r) <= lpm_lvl_end(CFG, V6, lvl_r));
  assign has_count = !lpm_is_short(CFG, V6, lvl_r) && (lvl_r != '0);
  assign leaf_same = (word_r.link_len == len_r) && (word_r.link_tail == lpm_key_tail(
      CFG, V6, key_r
  ));
  assign child_lvl = lvl_r + 1'b1;
  assign q_internal = 32'(q_len_r) <= lpm_lvl_end(CFG, V6, child_lvl);
  assign q_chunk = lpm_key_chunk(CFG, V6, q_key_r, child_lvl);
  assign fill_shift = IDX_W'(lpm_lvl_end(CFG, V6, child_lvl) - 32'(q_len_r));
  assign drain_done = (drain_r == '0);

  // A raw READ names an existing level and address.
  always_comb begin
    read_ok = lpm_is_short(CFG, V6, read_level) && (32'(read_addr) < (1 << SHORT));
    for (int unsigned k = 0; k < K; k++) begin
      if (32'(read_level) == k) begin
        read_ok = 32'(read_addr) < (1 << (lpm_node_log2(CFG, V6, k) + lpm_stride(CFG, V6, k)));
      end
    end
  end

  // Entry of the new node at index rng_idx_r: the pushed-down prefix's result (internal) or
  // its leaf; everything else empty.
  always_comb begin
    fill_word = '0;
    if (q_internal) begin
      if ((rng_idx_r >> fill_shift) == (q_chunk >> fill_shift)) begin
        fill_word.res_valid = 1'b1;
        fill_word.res_len   = q_len_r;
        fill_word.res_nh    = q_nh_r;
      end
    end else if (rng_idx_r == q_chunk) begin
      fill_word.link      = LINK_LEAF;
      fill_word.link_len  = q_len_r;
      fill_word.link_ref  = q_nh_r;
      fill_word.link_tail = lpm_key_tail(CFG, V6, q_key_r);
    end
  end

  // The entry read with this prefix as its leaf (result fields kept).
  always_comb begin
    leaf_word           = word_r;
    leaf_word.link      = LINK_LEAF;
    leaf_word.link_len  = len_r;
    leaf_word.link_ref  = nh_r;
    leaf_word.link_tail = lpm_key_tail(CFG, V6, key_r);
  end

  // A range entry takes the inserted prefix when nothing longer covers it; a delete hands the
  // deleted prefix's entries to the replacement.
  always_comb begin
    range_word = word_r;
    if (op_r == TBL_OP_INSERT) begin
      range_update         = !word_r.res_valid || (word_r.res_len <= len_r);
      range_word.res_valid = 1'b1;
      range_word.res_len   = len_r;
      range_word.res_nh    = nh_r;
    end else begin
      range_update         = word_r.res_valid && (word_r.res_len == len_r);
      range_word.res_valid = rep_valid_r;
      range_word.res_len   = rep_valid_r ? rep_len_r : '0;
      range_word.res_nh    = rep_valid_r ? rep_nh_r : '0;
    end
  end

  assign range_last = (rng_idx_r == rng_last_r);
  assign finish     = (op_r == TBL_OP_DELETE) ? ST_RECLAIM : ST_RESP;

  always_comb begin
    state_nxt         = state_r;
    ret_nxt           = ret_r;
    after_count_nxt   = after_count_r;
    lvl_nxt           = lvl_r;
    node_nxt          = node_r;
    cur_addr_nxt      = cur_addr_r;
    par_we            = 1'b0;
    par_word_nxt      = word_r;
    mem_issue         = 1'b0;
    mem_op_nxt        = mem_op_r;
    take              = 1'b0;
    resp              = 1'b0;
    status_nxt        = status_r;
    rdata_nxt         = rdata_r;
    installed_nxt     = installed_r;
    default_valid_nxt = default_valid_r;
    default_nh_nxt    = default_nh_r;
    q_load            = 1'b0;
    new_node_load     = 1'b0;
    alloc_take        = '0;
    rng_base_nxt      = rng_base_r;
    rng_idx_nxt       = rng_idx_r;
    rng_last_nxt      = rng_last_r;
    count_up_nxt      = count_up_r;
    rep_len_nxt       = rep_len_r;
    rep_valid_nxt     = rep_valid_r;
    rep_nh_nxt        = rep_nh_r;
    pend_set          = '0;
    free_push         = '0;
    drain_nxt         = drain_done ? drain_r : drain_r - 1'b1;

    unique case (state_r)
      // Waits for the clear sweep of every memory.
      ST_INIT: begin
        if (i_ready) state_nxt = ST_IDLE;
      end

      // Waits for a request of this table.
      ST_IDLE: begin
        if (pend_r) begin
          take      = 1'b1;
          state_nxt = ST_DECODE;
        end
      end

      // Malformed requests and the default route are answered here; others start the walk.
      ST_DECODE: begin
        rdata_nxt = req_r.wdata;
        state_nxt = ST_RESP;
        if (op_r == TBL_OP_READ) begin
          status_nxt = read_ok ? TBL_OK : TBL_ERR_RANGE;
          if (read_ok) begin
            mem_issue  = 1'b1;
            mem_op_nxt = lpm_mem_op(SPACE_ENTRY, read_level, 1'b0, read_addr, '0);
            ret_nxt    = ST_RESP;
            state_nxt  = ST_MEM;
          end
        end else if (!(op_r inside {TBL_OP_INSERT, TBL_OP_DELETE, TBL_OP_SEARCH})) begin
          status_nxt = TBL_ERR_OP;
        end else if (32'(len_r) > W || (op_r == TBL_OP_INSERT && 32'(nh_r) >= NEXT_HOPS)) begin
          status_nxt = TBL_ERR_RANGE;
        end else if (len_r == '0) begin
          status_nxt = TBL_OK;
          unique case (op_r)
            TBL_OP_INSERT: begin
              default_valid_nxt = 1'b1;
              default_nh_nxt    = nh_r;
              if (!default_valid_r) installed_nxt = installed_r + 1'b1;
            end
            TBL_OP_DELETE: begin
              default_valid_nxt = 1'b0;
              if (default_valid_r) installed_nxt = installed_r - 1'b1;
              else status_nxt = TBL_ERR_MISS;
            end
            default: begin
              rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = default_nh_r;
              if (!default_valid_r) status_nxt = TBL_ERR_MISS;
            end
          endcase
        end else begin
          lvl_nxt   = (32'(len_r) <= SHORT) ? level_t'(LPM_LEVEL_SHORT) : '0;
          node_nxt  = '0;
          state_nxt = ST_STEP;
        end
      end

      // One step of the walk: the target slot, or the entry on the key's path.
      ST_STEP: begin
        mem_issue = 1'b1;
        state_nxt = ST_MEM;
        if (internal) begin
          cur_addr_nxt = lpm_slot_addr(CFG, V6, lvl_r, node_r, key_r, len_r);
          mem_op_nxt   = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b0, cur_addr_nxt, '0);
          ret_nxt      = ST_SLOT;
        end else begin
          cur_addr_nxt =
              lpm_entry_addr(CFG, V6, lvl_r, node_r, lpm_key_chunk(CFG, V6, key_r, lvl_r));
          mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b0, cur_addr_nxt, '0);
          ret_nxt = ST_ENTRY;
        end
      end

      // Waits for the memory operation; a read's data is captured at its return.
      ST_MEM: begin
        if (!mem_valid_r && !mem_wait_rd_r) state_nxt = ret_r;
      end

      // The walk's entry: follow a child, place or find a leaf, or push a leaf down.
      ST_ENTRY: begin
        state_nxt  = ST_RESP;
        status_nxt = TBL_ERR_MISS;
        if (word_r.link == LINK_CHILD) begin
          par_we    = 1'b1;
          lvl_nxt   = child_lvl;
          node_nxt  = node_t'(word_r.link_ref);
          state_nxt = ST_STEP;
        end else if (op_r == TBL_OP_INSERT && (word_r.link == LINK_EMPTY || leaf_same)) begin
          status_nxt = TBL_OK;
          mem_issue  = 1'b1;
          mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, cur_addr_r, leaf_word);
          state_nxt  = ST_MEM;
          ret_nxt    = ST_RESP;
          if (word_r.link == LINK_EMPTY) begin
            installed_nxt   = installed_r + 1'b1;
            count_up_nxt    = 1'b1;
            after_count_nxt = ST_RESP;
            if (has_count) ret_nxt = ST_COUNT_RD;
          end
        end else if (op_r == TBL_OP_INSERT && word_r.link == LINK_LEAF) begin
          status_nxt = TBL_ERR_FULL;
          if (alloc_avail[lvl_idx_t'(child_lvl)]) begin
            alloc_take[lvl_idx_t'(child_lvl)] = 1'b1;
            new_node_load = 1'b1;
            q_load = 1'b1;
            rng_idx_nxt = '0;
            rng_last_nxt = IDX_W'((1 << lpm_lvl_stride(CFG, V6, child_lvl)) - 1);
            state_nxt = ST_NODE_FILL;
          end
        end else if (word_r.link == LINK_LEAF && leaf_same) begin
          status_nxt                            = TBL_OK;
          rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = word_r.link_ref;
          if (op_r == TBL_OP_DELETE) begin
            installed_nxt = installed_r - 1'b1;
            mem_issue = 1'b1;
            mem_op_nxt = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, cur_addr_r, lpm_unlinked(word_r));
            state_nxt = ST_MEM;
            count_up_nxt = 1'b0;
            after_count_nxt = ST_RECLAIM;
            ret_nxt = has_count ? ST_COUNT_RD : ST_RESP;
          end
        end
      end

      // The new node's entries, one write each; the pushed-down prefix in its place.
      ST_NODE_FILL: begin
        mem_issue = 1'b1;
        mem_op_nxt = lpm_mem_op(
          SPACE_ENTRY,
          child_lvl,
          1'b1,
          lpm_entry_addr(
            CFG, V6, child_lvl, new_node_r, rng_idx_r
          ),
          fill_word
        );
        state_nxt = ST_MEM;
        if (range_last) begin
          ret_nxt = q_internal ? ST_NODE_SLOT : ST_NODE_COUNT;
        end else begin
          ret_nxt     = ST_NODE_FILL;
          rng_idx_nxt = rng_idx_r + 1'b1;
        end
      end

      ST_NODE_SLOT: begin
        mem_issue = 1'b1;
        mem_op_nxt = lpm_mem_op(
          SPACE_SLOT,
          child_lvl,
          1'b1,
          lpm_slot_addr(
            CFG, V6, child_lvl, new_node_r, q_key_r, q_len_r
          ),
          lpm_slot_word(
            1'b1, q_nh_r)
        );
        state_nxt = ST_MEM;
        ret_nxt = ST_NODE_COUNT;
      end

      ST_NODE_COUNT: begin
        mem_issue = 1'b1;
        mem_op_nxt = lpm_mem_op(SPACE_COUNT, child_lvl, 1'b1, LPM_ADDR_W'(new_node_r),
                                lpm_count_word(LPM_CNT_W'(1)));
        state_nxt = ST_MEM;
        ret_nxt = ST_NODE_LINK;
      end

      // The pointer swap: the parent entry's leaf becomes the pointer to the new node; the
      // walk goes on in the new node.
      ST_NODE_LINK: begin
        par_word_nxt          = lpm_unlinked(word_r);
        par_word_nxt.link     = LINK_CHILD;
        par_word_nxt.link_ref = LPM_NH_W'(new_node_r);
        par_we                = 1'b1;
        mem_issue             = 1'b1;
        mem_op_nxt            = lpm_mem_op(SPACE_ENTRY, lvl_r, 1'b1, cur_addr_r, par_word_nxt);
        lvl_nxt               = child_lvl;
        node_nxt              = new_node_r;
        state_nxt             = ST_MEM;
        ret_nxt               = ST_STEP;
      end

      // The target slot of an internal prefix.
      ST_SLOT: begin
        rng_base_nxt = lpm_key_chunk(CFG, V6, key_r, lvl_r)
            & ~((IDX_W'(1) << (lpm_lvl_end(CFG, V6, lvl_r) - 32'(len_r))) - 1'b1);
        rng_idx_nxt = '0;
        rng_last_nxt = (IDX_W'(1) << (lpm_lvl_end(CFG, V6, lvl_r) - 32'(len_r))) - 1'b1;
        state_nxt = ST_RESP;
        status_nxt = TBL_ERR_MISS;
        if (op_r == TBL_OP_SEARCH) begin
          if (slot_r.valid) begin
            status_nxt                            = TBL_OK;
            rdata_nxt[TBL_ROUTE_NH_LSB+:LPM_NH_W] = slot_r.nh;
          end
        end else if (op_r == TBL_OP_INSERT) begin
          status_nxt = TBL_OK;
          mem_issue = 1'b1;
          mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b1, cur_addr_r, lpm_slot_word(1'b1, nh_r));
          state_nxt = ST_MEM;
          ret_nxt = ST_RANGE_RD;
          count_up_nxt = 1'b1;
          after_count_nxt = ST_RANGE_RD;
          if (!slot_r.valid) begin
            installed_nxt = installed_r + 1'b1;
            if (has_count) ret_nxt = ST_COUNT_RD;
          end
        end else if (slot_r.valid) begin
          status_nxt = TBL_OK;
          installed_nxt = installed_r - 1'b1;
          mem_issue = 1'b1;
          mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b1, cur_addr_r, lpm_slot_word(1'b0, '0));
          state_nxt = ST_MEM;
          count_up_nxt = 1'b0;
          after_count_nxt = ST_REPLACE;
          ret_nxt = has_count ? ST_COUNT_RD : ST_REPLACE;
          rep_len_nxt = len_r - 1'b1;
          rep_valid_nxt = 1'b0;
        end
      end

      // A delete's replacement: the longest valid shorter slot of the node that covers it.
      ST_REPLACE: begin
        state_nxt = ST_RANGE_RD;
        if (32'(rep_len_r) > lpm_lvl_low(CFG, V6, lvl_r)) begin
          mem_issue = 1'b1;
          mem_op_nxt = lpm_mem_op(SPACE_SLOT, lvl_r, 1'b0,
                                  lpm_slot_addr(CFG, V6, lvl_r, node_r, key_r, rep_len_r), '0);
          state_nxt = ST_MEM;
          ret_nxt = ST_REPLACE_RD;
        end
      end

      ST_REPLACE_RD: begin
        if (slot_r.valid) begin
          rep_valid_nxt = 1'b1;
          rep_nh_nxt    = slot_r.nh;
          state_nxt     = ST_RANGE_RD;
        end else begin
          rep_len_nxt = rep_len_r - 1'b1;
          state_nxt   = ST_REPLACE;
        end
      end

      // The entries of the prefix's range, read and rewritten one by one.
      ST_RANGE_RD: begin
        mem_issue = 1'b1;
        mem_op_nxt = lpm_mem_op(
          SPACE_ENTRY,
          lvl_r,
          1'b0,
          lpm_entry_addr(
            CFG, V6, lvl_r, node_r, rng_base_r | rng_idx_r
          ),
          '0
        );
        state_nxt = ST_MEM;
        ret_nxt = ST_RANGE_WR;
      end

      // After the last entry an insert is done; a delete may have left its node empty.
      ST_RANGE_WR: begin
        rng_idx_nxt = rng_idx_r + 1'b1;
        state_nxt   = range_last ? finish : ST_RANGE_RD;
        if (range_update) begin
          mem_issue = 1'b1;
          mem_op_nxt = lpm_mem_op(
            SPACE_ENTRY,
            lvl_r,
            1'b1,
            lpm_entry_addr(
              CFG, V6, lvl_r, node_r, rng_base_r | rng_idx_r
            ),
            range_word
          );
          state_nxt = ST_MEM;
          ret_nxt = range_last ? finish : ST_RANGE_RD;
        end
      end

      // Read-modify-write of the current node's count.
      ST_COUNT_RD: begin
        mem_issue  = 1'b1;
        mem_op_nxt = lpm_mem_op(SPACE_COUNT, lvl_r, 1'b0, LPM_ADDR_W'(node_r), '0);
        state_nxt  = ST_MEM;
        ret_nxt    = ST_COUNT_WR;
      end

      ST_COUNT_WR: begin
        mem_issue = 1'b1;
        mem_op_nxt = lpm_mem_op(
          SPACE_COUNT,
          lvl_r,
          1'b1,
          LPM_ADDR_W'(node_r),
          lpm_count_word(
            count_up_r ? count_rd_r + 1'b1 : count_rd_r - 1'b1)
        );
        state_nxt = ST_MEM;
        ret_nxt = after_count_r;
      end

      // An empty node below the root is unlinked from its parent entry; the parent's count
      // falls by one and may empty it in turn.
      ST_RECLAIM: begin
        state_nxt = (|pend_free_r) ? ST_DRAIN : ST_RESP;
        if (has_count && count_r == '0) begin
          pend_set[lvl_idx_t'(lvl_r)] = 1'b1;
          drain_nxt = DRAIN_W'(DRAIN_CYCLES);
          mem_issue = 1'b1;
          mem_op_nxt = lpm_mem_op(
            SPACE_ENTRY,
            lvl_r - 1'b1,
            1'b1,
            par_addr_r[lvl_idx_t'(lvl_r)],
            lpm_unlinked(
              par_word_r[lvl_idx_t'(lvl_r)])
          );
          lvl_nxt = lvl_r - 1'b1;
          node_nxt = par_node_r[lvl_idx_t'(lvl_r)];
          count_up_nxt = 1'b0;
          after_count_nxt = ST_RECLAIM;
          state_nxt = ST_MEM;
          ret_nxt = (lvl_r == level_t'(1)) ? ST_DRAIN : ST_COUNT_RD;
        end
      end

      // Every lookup that read a pointer to an unlinked node leaves the pipeline before the
      // node returns to its free list.
      ST_DRAIN: begin
        if (drain_done) begin
          free_push = pend_free_r;
          state_nxt = ST_RESP;
        end
      end

      ST_RESP: begin
        resp      = 1'b1;
        state_nxt = ST_IDLE;
      end

      default: state_nxt = ST_INIT;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r         <= ST_INIT;
      mem_valid_r     <= 1'b0;
      mem_wait_rd_r   <= 1'b0;
      installed_r     <= '0;
      default_valid_r <= 1'b0;
      pend_free_r     <= '0;
      drain_r         <= '0;
      o_tbl_rsp       <= '0;
    end else begin
      state_r         <= state_nxt;
      installed_r     <= installed_nxt;
      default_valid_r <= default_valid_nxt;
      drain_r         <= drain_nxt;
      pend_free_r     <= (pend_free_r & ~free_push) | pend_set;
      if (mem_issue) begin
        mem_valid_r   <= 1'b1;
        mem_wait_rd_r <= !mem_op_nxt.we;
      end else begin
        if (i_mem_grant) mem_valid_r <= 1'b0;
        if (i_mem_rvalid) mem_wait_rd_r <= 1'b0;
      end
      o_tbl_rsp.valid <= resp;
      if (resp) begin
        o_tbl_rsp.tag <= tag_r;
        o_tbl_rsp.status <= status_r;
        o_tbl_rsp.index <= (op_r == TBL_OP_READ) ? index_r : TBL_INDEX_W'(installed_r);
        o_tbl_rsp.rdata  <= (op_r == TBL_OP_READ && status_r == TBL_OK) ?
            TBL_DATA_W'(word_r) : rdata_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    ret_r         <= ret_nxt;
    after_count_r <= after_count_nxt;
    lvl_r         <= lvl_nxt;
    node_r        <= node_nxt;
    cur_addr_r    <= cur_addr_nxt;
    status_r      <= status_nxt;
    rdata_r       <= rdata_nxt;
    default_nh_r  <= default_nh_nxt;
    rng_base_r    <= rng_base_nxt;
    rng_idx_r     <= rng_idx_nxt;
    rng_last_r    <= rng_last_nxt;
    count_up_r    <= count_up_nxt;
    rep_len_r     <= rep_len_nxt;
    rep_valid_r   <= rep_valid_nxt;
    rep_nh_r      <= rep_nh_nxt;
    if (mem_issue) mem_op_r <= mem_op_nxt;
    if (take) begin
      op_r    <= req_r.op;
      tag_r   <= req_r.tag;
      key_r   <= lpm_key_mask(CFG, V6, req_key, req_len);
      len_r   <= req_len;
      nh_r    <= req_nh;
      index_r <= req_r.index;
    end
    if (i_mem_rvalid) begin
      word_r     <= i_mem_rdata;
      slot_r     <= ita_lpm_slot_t'(i_mem_rdata.link_tail[LPM_SLOT_W-1:0]);
      count_rd_r <= i_mem_rdata.link_tail[LPM_CNT_W-1:0];
    end
    if (state_r == ST_COUNT_WR) begin
      count_r <= count_up_r ? count_rd_r + 1'b1 : count_rd_r - 1'b1;
    end
    if (q_load) begin
      q_key_r <= {key_r[LPM_KEY_W-1:TAIL_W], word_r.link_tail[LPM_TAIL_MAX-1-:TAIL_W]};
      q_len_r <= word_r.link_len;
      q_nh_r  <= word_r.link_ref;
    end
    if (new_node_load) new_node_r <= alloc_node[lvl_idx_t'(child_lvl)];
    if (par_we) begin
      par_node_r[lvl_idx_t'(lvl_nxt)] <= node_r;
      par_addr_r[lvl_idx_t'(lvl_nxt)] <= cur_addr_r;
      par_word_r[lvl_idx_t'(lvl_nxt)] <= par_word_nxt;
    end
    for (int unsigned k = 0; k < K; k++) begin
      if (pend_set[k]) pend_node_r[k] <= node_r;
    end
  end

  for (genvar k = 0; k < K; k++) begin : g_free_node
    assign free_node[k] = pend_node_r[k];
  end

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

  // A count never falls below zero.
  property p_count_positive;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == ST_COUNT_WR && !count_up_r) |-> (count_rd_r != '0);
  endproperty
  a_count_positive :
  assert property (p_count_positive)
  else $error("%m: node count below zero");

  // One operation at a time on the memory port.
  property p_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) mem_issue |-> !mem_valid_r && !mem_wait_rd_r;
  endproperty
  a_one_op :
  assert property (p_one_op)
  else $error("%m: memory operation issued while one is in flight");

  // A free node is handed out only after its drain.
  property p_free_after_drain;
    @(posedge i_clk) disable iff (!i_rst_n) (|free_push) |-> drain_done;
  endproperty
  a_free_after_drain :
  assert property (p_free_after_drain)
  else $error("%m: node freed before the lookups that could read it have left");
`endif

endmodule
