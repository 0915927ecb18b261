// ita_lpm_update_seq: the sequence of states of a route table's update sequencer
// (ita_lpm_update), as the prefix-match chapter's "Update sequencer" describes it: the state,
// the state after the memory operation (ST_MEM returns to it once the port is idle) and the
// state after a contents update; the memory port's issue (the states that lead to ST_MEM and the
// runs of one operation per granted cycle); the abort (a walk dropped while it is still reading
// its way down) and the commit flag that ends that window. The sequencer's other next-state
// blocks (memory operation, walk position, contents changes) and its submodules stay in
// ita_lpm_update, which gives this module their decisions.
// Latency: the state register, one cycle from its inputs.
// Handshakes: none of its own (o_mem_issue starts an operation of ita_lpm_update_mem).
module ita_lpm_update_seq
  import ita_pkg::*;
  import ita_lpm_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ready,  // the clear sweep has finished
    // request (ita_lpm_update_req) and its decode
    input logic i_pend,  // a request waits
    input ita_tbl_op_e i_op,
    input logic [LPM_LEN_W-1:0] i_len,
    input logic i_read_ok,
    input logic i_read_free,
    input logic i_op_ok,  // INSERT, DELETE or SEARCH
    input logic i_range_ok,  // length and next hop in range
    input logic i_abort,  // the access has been aborted
    output logic o_take,  // start the pending request
    output logic o_busy,  // an access is in progress
    // the walk's view: level, entry and slot read, node contents
    input logic [LPM_LEVEL_W-1:0] i_lvl,
    input logic i_top,  // at the root or the short table
    input logic i_internal,  // prefix internal to the node
    input logic i_has_count,  // the level keeps contents records
    input ita_lpm_link_e i_word_link,  // link of the entry read
    input logic i_slot_valid,  // the slot read is valid
    input logic i_ent_descend,
    input logic i_ent_place,
    input logic i_ent_push,
    input logic i_ent_push_ok,
    input logic i_ent_found,
    input logic i_merge_leaf,
    input logic i_merge_slot,
    input logic i_merge_skip,
    // new node fill, ranges and their commit, reclamation
    input logic i_q_internal,
    input logic i_fill_final,
    input logic i_rep_more,
    input logic i_rd_batch_last,
    input logic i_wr_batch_last,
    input logic i_range_last,
    input logic i_range_wr_go,
    input logic i_range_update,
    input ita_lpm_pass_e i_pass,
    input logic i_swap_drain_done,
    input logic i_pend_any,
    input logic i_drain_done,
    input logic i_clr_final,
    input logic i_clr_more,
    // memory port (ita_lpm_update_mem)
    input logic i_mem_idle,
    input logic i_mem_can_issue,
    input logic i_mem_we,  // the next operation is a write
    input logic i_write_held,  // a write is held on the port
    output logic o_mem_issue,
    output logic o_abort_go,  // drop the walk now
    // state
    output ita_lpm_seq_st_e o_state,
    output ita_lpm_seq_st_e o_ret
);

  typedef logic [LPM_LEVEL_W-1:0] level_t;

  ita_lpm_seq_st_e state_r;
  ita_lpm_seq_st_e state_nxt;
  ita_lpm_seq_st_e ret_r;  // state after the memory operation
  ita_lpm_seq_st_e ret_nxt;
  ita_lpm_seq_st_e after_count_r;  // state after a contents update
  ita_lpm_seq_st_e after_count_nxt;
  ita_lpm_seq_st_e finish;  // state after an internal prefix's range
  logic busy;  // an access is in progress
  logic committed_r;  // the access has read its target or changed the table: it runs to its end
  logic committed_nxt;
  logic abort_go;  // drop the walk now
  logic take;  // the sequencer starts the pending request
  logic mem_issue;

  assign finish = (i_op == TBL_OP_DELETE) ? ST_CHECK : ST_RESP;

  // ------------------------------------------------------------------------------------------
  // Next state: the sequence of states
  // ------------------------------------------------------------------------------------------

  always_comb begin
    state_nxt       = state_r;
    ret_nxt         = ret_r;
    after_count_nxt = after_count_r;
    unique case (state_r)
      ST_INIT:       if (i_ready) state_nxt = ST_IDLE;
      ST_IDLE:       if (i_pend) state_nxt = ST_DECODE;
      // Malformed requests, READ and the default route are answered from here.
      ST_DECODE: begin
        state_nxt = ST_RESP;
        ret_nxt   = ST_RESP;
        if (i_op == TBL_OP_READ && i_read_ok && !i_read_free) state_nxt = ST_MEM;
        else if (i_op_ok && i_range_ok && i_len != '0) state_nxt = ST_STEP;
      end
      ST_STEP: begin
        state_nxt = ST_MEM;
        ret_nxt   = i_internal ? ST_SLOT : ST_ENTRY;
      end
      ST_MEM:        if (i_mem_idle) state_nxt = ret_r;
      // Follow a child, place or find a leaf, or push a leaf down; a push-down that finds no
      // free node ends the insert, and the nodes it built on the way are merged back.
      ST_ENTRY: begin
        state_nxt       = ST_RESP;
        after_count_nxt = ST_CHECK;
        if (i_ent_descend) begin
          state_nxt = ST_STEP;
        end else if (i_ent_place) begin
          state_nxt       = ST_MEM;
          ret_nxt         = (i_word_link == LINK_EMPTY && i_has_count) ? ST_COUNT_RD : ST_RESP;
          after_count_nxt = ST_RESP;
        end else if (i_ent_push_ok) begin
          state_nxt       = i_has_count ? ST_COUNT_RD : ST_NODE_FILL;
          after_count_nxt = ST_NODE_FILL;
        end else if (i_ent_push) begin
          state_nxt = i_has_count ? ST_COUNT_RD : ST_RESP;
        end else if (i_ent_found && i_op == TBL_OP_DELETE) begin
          state_nxt = ST_MEM;
          ret_nxt   = i_has_count ? ST_COUNT_RD : ST_RESP;
        end
      end
      // One write per granted cycle: the next is issued at the grant of the one before.
      ST_NODE_FILL: begin
        if (i_mem_can_issue && i_fill_final) begin
          state_nxt = ST_MEM;
          ret_nxt   = i_q_internal ? ST_NODE_SLOT : ST_NODE_COUNT;
        end
      end
      ST_NODE_SLOT: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_NODE_COUNT;
      end
      ST_NODE_COUNT: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_NODE_LINK;
      end
      ST_NODE_LINK: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_STEP;
      end
      ST_SLOT: begin
        state_nxt = ST_RESP;
        if (i_op == TBL_OP_INSERT) begin
          state_nxt       = ST_MEM;
          ret_nxt         = (!i_slot_valid && i_has_count) ? ST_COUNT_RD : ST_RANGE_GO;
          after_count_nxt = ST_RANGE_GO;
        end else if (i_op == TBL_OP_DELETE && i_slot_valid) begin
          state_nxt       = ST_MEM;
          ret_nxt         = i_has_count ? ST_COUNT_RD : ST_REPLACE;
          after_count_nxt = ST_REPLACE;
        end
      end
      ST_REPLACE: begin
        state_nxt = i_rep_more ? ST_MEM : ST_RANGE_GO;
        ret_nxt   = ST_REPLACE_RD;
      end
      ST_REPLACE_RD: state_nxt = i_slot_valid ? ST_RANGE_GO : ST_REPLACE;
      // A delete that leaves the node with one prefix alone merges it at once (the merge is the
      // commit) and leaves the range as it is; otherwise a pass over the range.
      ST_RANGE_GO:   state_nxt = i_merge_skip ? ST_CHECK : ST_RANGE_RD;
      // A batch of range entries: its reads back to back (each at the grant of the one
      // before), the wait for the last one's data, then the writes of the entries that change.
      ST_RANGE_RD: begin
        if (i_mem_can_issue && i_rd_batch_last) begin
          state_nxt = ST_MEM;
          ret_nxt   = ST_RANGE_WR;
        end
      end
      ST_RANGE_WR: begin
        if (i_range_wr_go && i_wr_batch_last) state_nxt = i_range_last ? ST_RANGE_END : ST_RANGE_RD;
      end
      // After a copy the swap to the spare node, after a bank pass the flip; after the second
      // pass below the root the swap back.
      ST_RANGE_END: begin
        if (i_mem_idle) begin
          unique case (i_pass)
            PASS_COPY: state_nxt = ST_SWAP;
            PASS_BANK: state_nxt = ST_FLIP;
            PASS_BACK: state_nxt = i_top ? finish : ST_SWAP;
            default:   state_nxt = finish;
          endcase
        end
      end
      ST_SWAP: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_SWAP_WAIT;
      end
      ST_FLIP:       state_nxt = ST_SWAP_WAIT;
      // The drain after a commit, then the second pass; the drain after the swap back ends it.
      ST_SWAP_WAIT: begin
        if (i_swap_drain_done) state_nxt = (i_pass == PASS_BACK) ? finish : ST_RANGE_RD;
      end
      ST_COUNT_RD: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_COUNT_WR;
      end
      ST_COUNT_WR: begin
        state_nxt = ST_MEM;
        ret_nxt   = after_count_r;
      end
      ST_CHECK: begin
        state_nxt = i_pend_any ? ST_DRAIN : ST_RESP;
        ret_nxt   = ST_MERGE;
        if (i_merge_leaf || i_merge_slot) state_nxt = ST_MEM;
      end
      ST_MERGE: begin
        state_nxt = ST_MEM;
        ret_nxt   = i_merge_slot ? ST_MERGE_CLR : ST_MERGE_UP;
      end
      ST_MERGE_CLR: begin
        state_nxt = ST_MEM;
        ret_nxt   = ST_MERGE_UP;
      end
      // The parent's contents change from a child to a leaf; a parent at the root keeps none.
      ST_MERGE_UP: begin
        state_nxt       = (i_lvl == level_t'(1)) ? ST_DRAIN : ST_COUNT_RD;
        after_count_nxt = ST_CHECK;
      end
      // Every lookup that read a pointer to a merged node leaves the pipeline before the node
      // returns to its free list.
      ST_DRAIN:      if (i_drain_done) state_nxt = ST_CLEAR;
      // The merged nodes' entries are cleared, one write per granted cycle, then the nodes go
      // to their free lists.
      ST_CLEAR: begin
        if (i_mem_can_issue && i_clr_final && !i_clr_more) begin
          state_nxt = ST_MEM;
          ret_nxt   = ST_RESP;
        end
      end
      ST_ABORT:      if (i_mem_idle) state_nxt = ST_RESP;
      ST_RESP:       state_nxt = ST_IDLE;
      default:       state_nxt = ST_INIT;
    endcase
    if (abort_go) state_nxt = ST_ABORT;
  end

  // An aborted walk is dropped only while it is still reading its way down: from its target's
  // read on (the entry or slot it acts on, a READ's word) the access has decided its result and
  // may have taken a node or changed a count, so it runs to its end.
  assign busy     = !(state_r inside {ST_IDLE, ST_INIT, ST_RESP});
  assign abort_go = i_abort && !committed_r && (state_r inside {ST_STEP, ST_MEM});

  always_comb begin
    committed_nxt = committed_r;
    if (state_r == ST_IDLE) begin
      committed_nxt = 1'b0;
    end else if (state_r inside {ST_ENTRY, ST_SLOT} && !(state_r == ST_ENTRY && i_ent_descend)) begin
      committed_nxt = 1'b1;
    end else if (mem_issue && i_mem_we) begin
      committed_nxt = 1'b1;
    end
  end

  assign take = (state_r == ST_IDLE) && i_pend;
  assign mem_issue     = (!abort_go && (state_nxt == ST_MEM) && (state_r != ST_MEM)) ||
      (((state_r == ST_NODE_FILL) || (state_r == ST_CLEAR)) && i_mem_can_issue) ||
      ((state_r == ST_RANGE_RD) && i_mem_can_issue) ||
      ((state_r == ST_RANGE_WR) && i_range_update && i_mem_can_issue);

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r       <= ST_INIT;
      ret_r         <= ST_INIT;
      after_count_r <= ST_INIT;
      committed_r   <= 1'b0;
    end else begin
      state_r       <= state_nxt;
      ret_r         <= ret_nxt;
      after_count_r <= after_count_nxt;
      committed_r   <= committed_nxt;
    end
  end

  assign o_take      = take;
  assign o_busy      = busy;
  assign o_mem_issue = mem_issue;
  assign o_abort_go  = abort_go;
  assign o_state     = state_r;
  assign o_ret       = ret_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // An aborted walk has issued no write.
  property p_abort_clean;
    @(posedge i_clk) disable iff (!i_rst_n) abort_go |-> !i_write_held && !committed_r;
  endproperty
  a_abort_clean :
  assert property (p_abort_clean)
  else $error("%m: abort after the access changed the table");
`endif

endmodule
