// ita_lpm_update: update sequencer of one route table (TBL_ROUTE_V4 or TBL_ROUTE_V6).
// Serves INSERT, DELETE and SEARCH by prefix and READ of a raw entry, one at a time, as the
// prefix-match chapter's "Update sequencer" describes: a walk from the root, leaves pushed down
// into new nodes that become visible with one write of their parent entry, internal prefixes
// recorded in slots and expanded into their entries' results, node counts, and reclamation of
// empty nodes, whose return to the free lists waits until every lookup that could still read
// them has left the pipeline. Each memory access is one operation on o_mem_op, held until
// i_mem_grant; a read's data comes with the i_mem_rvalid pulse. This module is the walk's
// state machine; request capture (ita_lpm_update_req), the memory port (ita_lpm_update_mem),
// the push-down and entry words (ita_lpm_update_node) and the drain (ita_lpm_update_reclaim)
// are its submodules.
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

  localparam int unsigned K = lpm_levels(CFG, V6);
  localparam int unsigned W = lpm_width(V6);
  localparam int unsigned SHORT = lpm_short_bits(CFG);
  localparam int unsigned NEXT_HOPS = CFG.next_hops;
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
  // Node allocation: per level a count of never-used nodes and a FIFO of freed ones
  // ------------------------------------------------------------------------------------------

  logic  [K-1:0] alloc_avail;
  logic  [K-1:0] alloc_take;
  node_t [K-1:0] alloc_node;
  logic  [K-1:0] free_push;
  node_t [K-1:0] free_node;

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
  logic pend_any;  // an unlinked node waits for the drain
  logic drain_done;

  // Result.
  ita_tbl_status_e status_r;
  logic [TBL_DATA_W-1:0] rdata_r;
  logic [COUNT_W-1:0] installed_r;
  logic default_valid_r;
  logic [LPM_NH_W-1:0] default_nh_r;

  // Memory port.
  logic mem_idle;  // no operation in flight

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
  logic                             push_load;  // take a node for the leaf pushed down
  logic            [     IDX_W-1:0] rng_base_nxt;
  logic            [     IDX_W-1:0] rng_idx_nxt;
  logic            [     IDX_W-1:0] rng_last_nxt;
  logic                             count_up_nxt;
  len_t                             rep_len_nxt;
  logic                             rep_valid_nxt;
  logic            [  LPM_NH_W-1:0] rep_nh_nxt;
  logic            [         K-1:0] pend_set;
  logic                             release_nodes;  // the drain has ended: free the nodes
  logic                             take;  // the sequencer starts the pending request

  // Decoded request and the walk's current view.
  logic                             pend;  // a request waits
  logic            [TBL_DATA_W-1:0] req_wdata;
  level_t                           read_level;
  logic            [LPM_ADDR_W-1:0] read_addr;
  logic                             read_ok;
  logic                             internal;  // the prefix is internal to the current node
  logic                             has_count;  // the current level keeps node counts
  logic                             leaf_same;  // the entry read holds this prefix as a leaf
  logic                             q_internal;  // the pushed-down prefix is internal to the
                                                 // new node
  level_t                           child_lvl;
  ita_lpm_entry_t                   fill_word;
  ita_lpm_entry_t                   leaf_word;
  ita_lpm_entry_t                   range_word;
  logic                             range_update;
  logic                             range_last;
  st_e                              finish;  // state after an internal prefix's range

  assign internal = lpm_is_short(CFG, V6, lvl_r) || (32'(len_r) <= lpm_lvl_end(CFG, V6, lvl_r));
  assign has_count = !lpm_is_short(CFG, V6, lvl_r) && (lvl_r != '0);
  assign leaf_same = (word_r.link_len == len_r) && (word_r.link_tail == lpm_key_tail(
      CFG, V6, key_r, lvl_r
  ));
  assign child_lvl = lvl_r + 1'b1;

  assign range_last = (rng_idx_r == rng_last_r);
  assign finish = (op_r == TBL_OP_DELETE) ? ST_RECLAIM : ST_RESP;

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
    mem_op_nxt        = o_mem_op;
    take              = 1'b0;
    resp              = 1'b0;
    status_nxt        = status_r;
    rdata_nxt         = rdata_r;
    installed_nxt     = installed_r;
    default_valid_nxt = default_valid_r;
    default_nh_nxt    = default_nh_r;
    push_load         = 1'b0;
    alloc_take        = '0;
    rng_base_nxt      = rng_base_r;
    rng_idx_nxt       = rng_idx_r;
    rng_last_nxt      = rng_last_r;
    count_up_nxt      = count_up_r;
    rep_len_nxt       = rep_len_r;
    rep_valid_nxt     = rep_valid_r;
    rep_nh_nxt        = rep_nh_r;
    pend_set          = '0;
    release_nodes     = 1'b0;

    unique case (state_r)
      // Waits for the clear sweep of every memory.
      ST_INIT: begin
        if (i_ready) state_nxt = ST_IDLE;
      end

      // Waits for a request of this table.
      ST_IDLE: begin
        if (pend) begin
          take      = 1'b1;
          state_nxt = ST_DECODE;
        end
      end

      // Malformed requests and the default route are answered here; others start the walk.
      ST_DECODE: begin
        rdata_nxt = req_wdata;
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
        if (mem_idle) state_nxt = ret_r;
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
            push_load = 1'b1;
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
        state_nxt = pend_any ? ST_DRAIN : ST_RESP;
        if (has_count && count_r == '0) begin
          pend_set[lvl_idx_t'(lvl_r)] = 1'b1;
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
          release_nodes = 1'b1;
          state_nxt     = ST_RESP;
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
      installed_r     <= '0;
      default_valid_r <= 1'b0;
      o_tbl_rsp       <= '0;
    end else begin
      state_r         <= state_nxt;
      installed_r     <= installed_nxt;
      default_valid_r <= default_valid_nxt;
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
    if (state_r == ST_COUNT_WR) begin
      count_r <= count_up_r ? count_rd_r + 1'b1 : count_rd_r - 1'b1;
    end
    if (par_we) begin
      par_node_r[lvl_idx_t'(lvl_nxt)] <= node_r;
      par_addr_r[lvl_idx_t'(lvl_nxt)] <= cur_addr_r;
      par_word_r[lvl_idx_t'(lvl_nxt)] <= par_word_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Request capture, memory port, push-down and entry words, reclamation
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
      .o_wdata     (req_wdata),
      .o_read_level(read_level),
      .o_read_addr (read_addr),
      .o_read_ok   (read_ok),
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
      .i_op        (mem_op_nxt),
      .o_idle      (mem_idle),
      .o_mem_valid (o_mem_valid),
      .o_mem_op    (o_mem_op),
      .i_mem_grant (i_mem_grant),
      .i_mem_rvalid(i_mem_rvalid),
      .i_mem_rdata (i_mem_rdata),
      .o_word      (word_r),
      .o_slot      (slot_r),
      .o_count     (count_rd_r)
  );

  ita_lpm_update_node #(
      .CFG(CFG),
      .V6 (V6)
  ) u_node (
      .i_clk         (i_clk),
      .i_op          (op_r),
      .i_key         (key_r),
      .i_len         (len_r),
      .i_nh          (nh_r),
      .i_lvl         (lvl_r),
      .i_child_lvl   (child_lvl),
      .i_word        (word_r),
      .i_load        (push_load),
      .i_alloc_node  (alloc_node[lvl_idx_t'(child_lvl)]),
      .o_q_key       (q_key_r),
      .o_q_len       (q_len_r),
      .o_q_nh        (q_nh_r),
      .o_new_node    (new_node_r),
      .o_q_internal  (q_internal),
      .i_idx         (rng_idx_r),
      .o_fill_word   (fill_word),
      .o_leaf_word   (leaf_word),
      .i_rep_valid   (rep_valid_r),
      .i_rep_len     (rep_len_r),
      .i_rep_nh      (rep_nh_r),
      .o_range_update(range_update),
      .o_range_word  (range_word)
  );

  ita_lpm_update_reclaim #(
      .CFG(CFG),
      .V6 (V6)
  ) u_reclaim (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_pend_set  (pend_set),
      .i_node      (node_r),
      .i_release   (release_nodes),
      .o_pending   (pend_any),
      .o_drain_done(drain_done),
      .o_free_push (free_push),
      .o_free_node (free_node)
  );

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
`endif

endmodule
