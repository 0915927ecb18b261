// ita_lpm_update_range: entry ranges of the route-table update sequencer (ita_lpm_update): the
// index through a new node's entries as they are written (from the base the sequencer adds),
// the range of an internal prefix's entries (its base and its last index), read and rewritten
// in batches of RANGE_BATCH entries (the batch's reads back to back, their words buffered,
// then the writes of those that change), the probe of shorter slots that finds a delete's
// replacement, and the range entry as the insert or the delete leaves it. A pass over the range
// rewrites its entries in place, or writes them into the other bank; a copy pass reads the whole
// node and writes every entry into the spare node, the range's entries changed.
// Latency: the registers follow the state that sets them by one cycle; o_range_word and
// o_range_update are combinational from them and the buffered word.
// Handshakes: i_rd_issue, i_rvalid and i_wr_advance are one-cycle pulses of the sequencer.
module ita_lpm_update_range
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,          // assertions only
    input  ita_lpm_seq_st_e                   i_state,
    input  logic                              i_advance,        // a new node's write issued
    input  logic                              i_rd_issue,       // a range read issued
    input  logic                              i_collect,        // range reads in flight
    input  logic                              i_rvalid,         // a read's data, i_rdata
    input  ita_lpm_entry_t                    i_rdata,
    input  logic                              i_wr_advance,     // the batch's next word
    input  logic                              i_whole_start,    // the pass covers the node
    input  logic                              i_back_start,     // the second pass: the range
    input  logic                              i_copy,           // every entry is written
    // the request and the walk
    input  ita_tbl_op_e                       i_op,
    input  logic            [  LPM_LEN_W-1:0] i_len,
    input  logic            [   LPM_NH_W-1:0] i_nh,
    input  logic            [LPM_LEVEL_W-1:0] i_lvl,
    input  logic            [LPM_LEVEL_W-1:0] i_child_lvl,
    input  logic            [  LPM_IDX_W-1:0] i_chunk,          // the key's index in the node
    input  ita_lpm_slot_t                     i_slot,           // the shorter slot read
    // the range
    output logic            [  LPM_IDX_W-1:0] o_idx,            // index from the range's base
    output logic            [  LPM_IDX_W-1:0] o_rd_entry,       // entry the next read takes
    output logic            [  LPM_IDX_W-1:0] o_wr_entry,       // entry of the buffered word
    output logic                              o_rd_batch_last,  // the batch's last read
    output logic                              o_wr_batch_last,  // the batch's last word
    output logic                              o_last_batch,     // the range's last batch
    output logic            [  LPM_LEN_W-1:0] o_rep_len,        // the shorter slot to probe
    output logic                              o_rep_more,       // a shorter slot is left
    output logic                              o_range_one,      // the range is one entry
    output logic                              o_range_update,   // the buffered word is written
    output ita_lpm_entry_t                    o_range_word
);

  localparam int unsigned IDX_W = LPM_IDX_W;
  // Entries read back to back before their writes: with a read's three cycles to its data,
  // the port does the batch's reads, waits once and does its writes.
  localparam int unsigned RANGE_BATCH = 4;
  localparam int unsigned BATCH_W = $clog2(RANGE_BATCH);

  typedef logic [BATCH_W-1:0] batch_idx_t;

  logic [IDX_W-1:0] base_r;
  logic [IDX_W-1:0] base_nxt;
  logic [IDX_W-1:0] idx_r;
  logic [IDX_W-1:0] idx_nxt;
  logic [IDX_W-1:0] last_r;
  logic [IDX_W-1:0] last_nxt;
  logic [LPM_LEN_W-1:0] rep_len_r;  // slot length being probed, then the replacement's
  logic [LPM_LEN_W-1:0] rep_len_nxt;
  logic rep_valid_r;
  logic rep_valid_nxt;
  logic [LPM_NH_W-1:0] rep_nh_r;
  logic [LPM_NH_W-1:0] rep_nh_nxt;
  // The prefix's range: its first entry and its size less one (a pass may cover more).
  logic [IDX_W-1:0] pfx_base_r;
  logic [IDX_W-1:0] pfx_last_r;
  logic in_range;  // the buffered word's entry lies in the prefix's range
  logic rx_in_range;  // the entry of the word returning now does

  // The batch: reads issued, words returned, the word being written, the buffered words.
  batch_idx_t rd_j_r;
  batch_idx_t rx_j_r;
  batch_idx_t wr_j_r;
  batch_idx_t batch_last;  // the batch's last index
  logic [IDX_W-1:0] left;  // entries of the range after idx_r, less one
  ita_lpm_entry_t batch_word_r[RANGE_BATCH];
  logic [RANGE_BATCH-1:0] batch_in_r;  // each buffered word's entry is in the prefix's range
  ita_lpm_entry_t cur_word;  // the buffered word at wr_j_r
  logic batch_start;  // the next batch starts at the next edge

  assign left = last_r - idx_r;
  assign batch_last      = (left < IDX_W'(RANGE_BATCH - 1)) ? batch_idx_t'(left) :
      batch_idx_t'(RANGE_BATCH - 1);
  assign o_idx = idx_r;
  assign o_rd_entry = base_r | (idx_r + IDX_W'(rd_j_r));
  assign o_wr_entry = base_r | (idx_r + IDX_W'(wr_j_r));
  assign o_rd_batch_last = (rd_j_r == batch_last);
  assign o_wr_batch_last = (wr_j_r == batch_last);
  assign o_last_batch = (left <= IDX_W'(RANGE_BATCH - 1));
  assign cur_word = batch_word_r[wr_j_r];
  assign batch_start = (i_state == ST_SLOT) || i_whole_start || i_back_start ||
      (i_wr_advance && o_wr_batch_last && !o_last_batch);
  assign o_range_one = (pfx_last_r == '0);
  // Decided as each word returns and kept beside it, off the path of the write's word.
  assign rx_in_range = ((base_r | (idx_r + IDX_W'(rx_j_r))) & ~pfx_last_r) == pfx_base_r;
  assign o_rep_len = rep_len_r;
  assign o_rep_more = 32'(rep_len_r) > lpm_lvl_low(CFG, V6, i_lvl);

  always_comb begin
    base_nxt      = base_r;
    idx_nxt       = idx_r;
    last_nxt      = last_r;
    rep_len_nxt   = rep_len_r;
    rep_valid_nxt = rep_valid_r;
    rep_nh_nxt    = rep_nh_r;
    unique case (i_state)
      // A new node's entries, from index 0 to the last of its stride.
      ST_ENTRY: begin
        base_nxt = '0;
        idx_nxt  = '0;
        last_nxt = IDX_W'((1 << lpm_lvl_stride(CFG, V6, i_child_lvl)) - 1);
      end
      ST_NODE_FILL: if ((idx_r != last_r) && i_advance) idx_nxt = idx_r + 1'b1;
      // The entries of the prefix's range; a delete probes the shorter slots from len - 1.
      ST_SLOT: begin
        last_nxt      = (IDX_W'(1) << (lpm_lvl_end(CFG, V6, i_lvl) - 32'(i_len))) - 1'b1;
        base_nxt      = i_chunk & ~last_nxt;
        idx_nxt       = '0;
        rep_len_nxt   = i_len - 1'b1;
        rep_valid_nxt = 1'b0;
      end
      ST_REPLACE_RD: begin
        if (i_slot.valid) begin
          rep_valid_nxt = 1'b1;
          rep_nh_nxt    = i_slot.nh;
        end else begin
          rep_len_nxt = rep_len_r - 1'b1;
        end
      end
      ST_RANGE_WR:  if (batch_start) idx_nxt = idx_r + IDX_W'(RANGE_BATCH);
      default:      ;
    endcase
    // A copy reads the whole node from its first entry; the second pass the range again.
    if (i_whole_start) begin
      base_nxt = '0;
      last_nxt = lpm_node_last(CFG, V6, i_lvl);
    end
    if (i_back_start) begin
      base_nxt = pfx_base_r;
      idx_nxt  = '0;
      last_nxt = pfx_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_state == ST_SLOT) begin
      pfx_base_r <= base_nxt;
      pfx_last_r <= last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    base_r      <= base_nxt;
    idx_r       <= idx_nxt;
    last_r      <= last_nxt;
    rep_len_r   <= rep_len_nxt;
    rep_valid_r <= rep_valid_nxt;
    rep_nh_r    <= rep_nh_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (batch_start) begin
      rd_j_r <= '0;
      rx_j_r <= '0;
      wr_j_r <= '0;
    end else begin
      if (i_rd_issue) rd_j_r <= rd_j_r + 1'b1;
      if (i_collect && i_rvalid) rx_j_r <= rx_j_r + 1'b1;
      if (i_wr_advance) wr_j_r <= wr_j_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_collect && i_rvalid) begin
      batch_word_r[rx_j_r] <= i_rdata;
      batch_in_r[rx_j_r]   <= rx_in_range;
    end
  end

  assign in_range = batch_in_r[wr_j_r];

  // A range entry takes the inserted prefix when nothing longer covers it; a delete hands the
  // deleted prefix's entries to the replacement. A copy writes the other entries as read.
  logic           take;  // the entry takes the change
  ita_lpm_entry_t changed;

  always_comb begin
    changed = cur_word;
    if (i_op == TBL_OP_INSERT) begin
      take              = !cur_word.res_valid || (cur_word.res_len <= i_len);
      changed.res_valid = 1'b1;
      changed.res_len   = i_len;
      changed.res_nh    = i_nh;
    end else begin
      take              = cur_word.res_valid && (cur_word.res_len == i_len);
      changed.res_valid = rep_valid_r;
      changed.res_len   = rep_valid_r ? rep_len_r : '0;
      changed.res_nh    = rep_valid_r ? rep_nh_r : '0;
    end
  end

  assign o_range_update = i_copy || (in_range && take);
  assign o_range_word   = (in_range && take) ? changed : cur_word;

`ifndef SYNTHESIS
  // A range never runs past its last index, and a replacement is shorter than the prefix.
  property p_range_bound;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_state == ST_RANGE_WR || i_state == ST_NODE_FILL) |-> (idx_r <= last_r) &&
        ((i_state != ST_RANGE_WR) || (wr_j_r <= batch_last));
  endproperty
  property p_batch_bound;
    @(posedge i_clk) disable iff (!i_rst_n) (i_state == ST_RANGE_RD) |-> (rd_j_r <= batch_last);
  endproperty
  a_range_bound :
  assert property (p_range_bound)
  else $error("%m: range index %0d past its last %0d", idx_r, last_r);
  a_batch_bound :
  assert property (p_batch_bound)
  else $error("%m: range read %0d past the batch's last %0d", rd_j_r, batch_last);

  // The batch's words are all back before its writes start.
  property p_batch_complete;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_state == ST_RANGE_WR) |-> (rx_j_r == batch_idx_t'(batch_last + 1'b1));
  endproperty
  a_batch_complete :
  assert property (p_batch_complete)
  else $error("%m: range write before the batch's reads returned");

  property p_rep_shorter;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_state == ST_RANGE_WR && i_op == TBL_OP_DELETE && rep_valid_r) |->
        (rep_len_r < i_len);
  endproperty
  a_rep_shorter :
  assert property (p_rep_shorter)
  else $error("%m: delete's replacement of length %0d not shorter than %0d", rep_len_r, i_len);

  // A pass that is not a copy stays inside the prefix's range.
  property p_pass_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) (i_state == ST_RANGE_WR && !i_copy) |-> in_range;
  endproperty
  a_pass_in_range :
  assert property (p_pass_in_range)
  else $error("%m: range write at entry %0d outside the prefix's range", o_wr_entry);
`endif

endmodule
