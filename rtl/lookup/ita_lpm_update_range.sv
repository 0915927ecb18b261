// ita_lpm_update_range: entry ranges of the route-table update sequencer (ita_lpm_update): the
// index through a new node's entries as they are written, the range of an internal prefix's
// entries (its base and its last index) as they are read and rewritten, the probe of shorter
// slots that finds a delete's replacement, and the range entry as the insert or the delete
// leaves it.
// Latency: the registers follow the state that sets them by one cycle; o_range_word and
// o_range_update are combinational from them and the entry read (i_word).
// Handshakes: none.
module ita_lpm_update_range
  import ita_pkg::*;
  import ita_lpm_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH,
    parameter bit       V6  = 1'b0
) (
    input  logic                              i_clk,
    input  ita_lpm_seq_st_e                   i_state,
    // the request and the walk
    input  ita_tbl_op_e                       i_op,
    input  logic            [  LPM_LEN_W-1:0] i_len,
    input  logic            [   LPM_NH_W-1:0] i_nh,
    input  logic            [LPM_LEVEL_W-1:0] i_lvl,
    input  logic            [LPM_LEVEL_W-1:0] i_child_lvl,
    input  logic            [  LPM_IDX_W-1:0] i_chunk,         // the key's index in the node
    input  ita_lpm_entry_t                    i_word,          // the range entry read
    input  ita_lpm_slot_t                     i_slot,          // the shorter slot read
    // the range
    output logic            [  LPM_IDX_W-1:0] o_idx,           // index from the range's base
    output logic            [  LPM_IDX_W-1:0] o_entry,         // entry index: base | index
    output logic                              o_last,          // o_idx is the range's last
    output logic            [  LPM_LEN_W-1:0] o_rep_len,       // the shorter slot to probe
    output logic                              o_rep_more,      // a shorter slot is left
    output logic                              o_range_update,  // i_word changes
    output ita_lpm_entry_t                    o_range_word
);

  localparam int unsigned IDX_W = LPM_IDX_W;

  logic [    IDX_W-1:0] base_r;
  logic [    IDX_W-1:0] base_nxt;
  logic [    IDX_W-1:0] idx_r;
  logic [    IDX_W-1:0] idx_nxt;
  logic [    IDX_W-1:0] last_r;
  logic [    IDX_W-1:0] last_nxt;
  logic [LPM_LEN_W-1:0] rep_len_r;  // slot length being probed, then the replacement's
  logic [LPM_LEN_W-1:0] rep_len_nxt;
  logic                 rep_valid_r;
  logic                 rep_valid_nxt;
  logic [ LPM_NH_W-1:0] rep_nh_r;
  logic [ LPM_NH_W-1:0] rep_nh_nxt;

  assign o_idx      = idx_r;
  assign o_entry    = base_r | idx_r;
  assign o_last     = (idx_r == last_r);
  assign o_rep_len  = rep_len_r;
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
      ST_NODE_FILL: if (!o_last) idx_nxt = idx_r + 1'b1;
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
      ST_RANGE_WR:  idx_nxt = idx_r + 1'b1;
      default:      ;
    endcase
  end

  always_ff @(posedge i_clk) begin
    base_r      <= base_nxt;
    idx_r       <= idx_nxt;
    last_r      <= last_nxt;
    rep_len_r   <= rep_len_nxt;
    rep_valid_r <= rep_valid_nxt;
    rep_nh_r    <= rep_nh_nxt;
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
      o_range_word.res_valid = rep_valid_r;
      o_range_word.res_len   = rep_valid_r ? rep_len_r : '0;
      o_range_word.res_nh    = rep_valid_r ? rep_nh_r : '0;
    end
  end

`ifndef SYNTHESIS
  // A range never runs past its last index, and a replacement is shorter than the prefix.
  property p_range_bound;
    @(posedge i_clk) (i_state == ST_RANGE_WR || i_state == ST_NODE_FILL) |-> (idx_r <= last_r);
  endproperty
  a_range_bound :
  assert property (p_range_bound)
  else $error("%m: range index %0d past its last %0d", idx_r, last_r);

  property p_rep_shorter;
    @(posedge i_clk) (i_state == ST_RANGE_WR && i_op == TBL_OP_DELETE && rep_valid_r) |->
        (rep_len_r < i_len);
  endproperty
  a_rep_shorter :
  assert property (p_rep_shorter)
  else $error("%m: delete's replacement of length %0d not shorter than %0d", rep_len_r, i_len);
`endif

endmodule
