// ita_parse_issue: forms the parser chain's slots from the core bus words.
// Tracks the open packet (start lane, length, word index), gives each word's packets their
// links (link_a: the packet whose bytes come first; link_b: a packet starting after it in a
// shared word) and, for a shared word, the owner of every stage. When both packets of a
// shared word have bytes in the offset range of one stage, the word is issued twice: first
// for the ending packet (the input word is not taken), then for the starting packet.
// Latency: none (the slot enters the first stage in the cycle the word is taken). Handshakes:
// the input word is taken with o_in_take (valid/ready from the input buffer); it is pushed
// into the pass-through buffer in the same cycle (i_fwd_room, registered). Slots are issued
// only while i_advance is high; a word is issued only when the pass-through has room.
module ita_parse_issue #(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW  = ita_pkg::ita_core_bits(CFG)
) (
    // Clock and reset
    input logic i_clk,
    input logic i_rst_n,
    // Head of the input buffer
    input logic i_in_valid,  // a bus word is available
    output logic o_in_take,  // the word is taken (last issue)
    input logic [CW-1:0] i_in_data,  // its data
    input ita_pkg::ita_bus_side_t i_in_side,  // its sideband
    // Pass-through buffer
    input logic i_fwd_room,  // the buffer takes a word this cycle
    // Chain
    input logic i_advance,  // the chain moves one slot this cycle
    output logic [CW-1:0] o_data,  // data word of the slot
    output ita_parse_pkg::ita_parse_slot_t o_slot,  // packets of the slot
    output logic o_sop_issued  // a packet's sop slot was issued
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned CB = CFG.core_bytes;
  localparam int unsigned CB_LOG2 = $clog2(CB);

  // ------------------------------------------------------------------------------------------
  // Open packet: started in an earlier word, not yet ended
  // ------------------------------------------------------------------------------------------

  logic open_r;  // control: a packet is open
  logic pass1_done_r;  // control: the held word's first issue is done
  logic [LANE_W-1:0] cur_lane_r;
  ita_len_t cur_len_r;
  logic [WORD_IDX_W-1:0] cur_idx_r;  // index of the packet's next word
  logic [WORD_IDX_W-1:0] cur_last_idx_r;  // index of its last word within the parse depth
  ita_port_t cur_port_r;
  ita_inject_meta_t cur_inject_r;
  logic [CALC_W-1:0] tail_start_r;  // packet offset of byte 0 of its next word
  ita_parse_stage_mask_t need_a_r;  // its next word may have bytes of stage s

  // ------------------------------------------------------------------------------------------
  // The word's packets
  // ------------------------------------------------------------------------------------------

  logic shared;  // tail of the open packet, then a new packet
  logic [CALC_W-1:0] tail_new;  // packet offset of word 1 of a packet starting here
  logic [CALC_W-1:0] tail_cont;  // packet offset of the open packet's word after this one
  logic [CALC_W-1:0] head_bytes;  // bytes of the new packet in this word
  logic [CALC_W-1:0] new_last_bpos;  // byte position of the new packet's last parse byte
  logic [WORD_IDX_W-1:0] new_last_idx;
  ita_parse_stage_mask_t need_a;  // the open packet may have bytes of stage s here
  ita_parse_stage_mask_t need_b;  // the new packet may have bytes of stage s here
  logic collide;  // both may have bytes of one stage

  always_comb begin
    shared     = open_r && i_in_side.sop;
    tail_new   = CALC_W'(CB) - (CALC_W'(i_in_side.sop_lane) << 3);
    tail_cont  = tail_start_r + CALC_W'(CB);
    head_bytes = CALC_W'(CB) - (CALC_W'(i_in_side.sop_lane) << 3);
    // Last byte within the parse depth: min(len, PARSE_DEPTH_BYTES) - 1.
    if (CALC_W'(i_in_side.sop_len) > CALC_W'(PARSE_DEPTH_BYTES)) begin
      new_last_bpos = (CALC_W'(i_in_side.sop_lane) << 3) + CALC_W'(PARSE_DEPTH_BYTES - 1);
    end else begin
      new_last_bpos = (CALC_W'(i_in_side.sop_lane) << 3) + CALC_W'(i_in_side.sop_len) - 1'b1;
    end
    new_last_idx = WORD_IDX_W'(new_last_bpos >> CB_LOG2);
  end

  // Same-stage collision: the open packet's tail [tail_start, len) and the new packet's head
  // [0, head_bytes) both meet the packet-offset range of one stage's bytes. The open packet's
  // flags (need_a) are registers, computed when its previous word was taken for both ways the
  // packet can go on (it starts in the taken word, or it continues), so that no subtract or
  // wide compare lies between the input word and the collision decision.
  ita_parse_stage_mask_t need_new;  // need_a of word 1 of a packet starting in this word
  ita_parse_stage_mask_t need_cont;  // need_a of the open packet's word after this one

  for (genvar s = 0; s < PARSE_STAGES; s++) begin : g_need
    localparam logic [CALC_W-1:0] RANGE_LO = CALC_W'(ita_parse_range_lo(ita_parse_stage_e'(s)));
    localparam logic [CALC_W-1:0] RANGE_HI = CALC_W'(ita_parse_range_hi(ita_parse_stage_e'(s)));
    assign need_new[s]  = (tail_new < RANGE_HI) && (CALC_W'(i_in_side.sop_len) > RANGE_LO);
    assign need_cont[s] = (tail_cont < RANGE_HI) && (CALC_W'(cur_len_r) > RANGE_LO);
    assign need_b[s]    = (head_bytes > RANGE_LO);
  end

  assign need_a  = need_a_r;

  assign collide = shared && ((need_a & need_b) != '0);

  // ------------------------------------------------------------------------------------------
  // Issue
  // ------------------------------------------------------------------------------------------

  logic first_pass;  // first of two issues of a colliding shared word: for the ending packet
  logic issue;

  always_comb begin
    first_pass   = collide && !pass1_done_r;
    issue        = i_in_valid && i_advance && (first_pass || i_fwd_room);
    o_in_take    = issue && !first_pass;
    o_sop_issued = o_in_take && i_in_side.sop;
  end

  // ------------------------------------------------------------------------------------------
  // Slot
  // ------------------------------------------------------------------------------------------

  ita_parse_link_t   cont_link;  // the open packet
  ita_parse_link_t   new_link;  // the packet starting in this word
  ita_parse_result_t cont_fields;
  ita_parse_result_t new_fields;
  logic              a_is_cont;  // link_a is the open packet

  always_comb begin
    cont_link             = '0;
    cont_link.valid       = 1'b1;
    cont_link.sop         = 1'b0;
    cont_link.last        = (cur_idx_r == cur_last_idx_r);
    cont_link.lane        = cur_lane_r;
    cont_link.word_idx    = cur_idx_r;
    cont_link.frame_len   = cur_len_r;
    cont_link.hdr_type    = HDR_ETH;
    cont_link.hdr_offset  = '0;
    cont_link.hdr_bpos    = BPOS_W'(cur_lane_r) << 3;
    cont_link.hdr_code    = '0;

    new_link              = '0;
    new_link.valid        = 1'b1;
    new_link.sop          = 1'b1;
    new_link.last         = (new_last_idx == '0);
    new_link.lane         = i_in_side.sop_lane;
    new_link.word_idx     = '0;
    new_link.frame_len    = i_in_side.sop_len;
    new_link.hdr_type     = HDR_ETH;
    new_link.hdr_offset   = '0;
    new_link.hdr_bpos     = BPOS_W'(i_in_side.sop_lane) << 3;
    new_link.hdr_code     = '0;

    cont_fields           = '0;
    cont_fields.src_port  = cur_port_r;
    cont_fields.frame_len = cur_len_r;
    cont_fields.inject    = cur_inject_r;

    new_fields            = '0;
    new_fields.src_port   = i_in_side.sop_port;
    new_fields.frame_len  = i_in_side.sop_len;
    new_fields.inject     = i_in_side.sop_inject;
  end

  always_comb begin
    // The second issue of a colliding word carries the new packet alone (pass1_done_r is set
    // only while a colliding word waits for its second issue).
    a_is_cont           = open_r && !pass1_done_r;
    o_data              = i_in_data;
    // Only the valid flags and the owners depend on the issue decision: the links and fields
    // are selected by registers alone, so the stages' decoders start without waiting for the
    // collision rule. A slot whose valid flags are low is ignored by every stage.
    o_slot              = '0;
    o_slot.link_a       = a_is_cont ? cont_link : new_link;
    o_slot.fields_a     = a_is_cont ? cont_fields : new_fields;
    o_slot.link_a.valid = issue && (a_is_cont || i_in_side.sop);
    o_slot.link_b       = new_link;
    o_slot.link_b.valid = issue && a_is_cont && shared && !collide;
    if (issue && a_is_cont && shared && !collide) o_slot.owner_b = ~need_a;
  end

  // ------------------------------------------------------------------------------------------
  // Packet tracking
  // ------------------------------------------------------------------------------------------

  logic open_nxt;
  logic pass1_done_nxt;
  logic start_open;  // the word starts a packet that continues into the next word

  always_comb begin
    start_open = i_in_side.sop && !(i_in_side.eop && !open_r);
    open_nxt   = open_r;
    if (o_in_take) begin
      if (start_open) begin
        open_nxt = 1'b1;
      end else if (i_in_side.eop) begin
        open_nxt = 1'b0;
      end
    end
    pass1_done_nxt = pass1_done_r;
    if (o_in_take) begin
      pass1_done_nxt = 1'b0;
    end else if (issue && first_pass) begin
      pass1_done_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r       <= 1'b0;
      pass1_done_r <= 1'b0;
    end else begin
      open_r       <= open_nxt;
      pass1_done_r <= pass1_done_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_in_take) begin
      if (start_open) begin
        cur_lane_r     <= i_in_side.sop_lane;
        cur_len_r      <= i_in_side.sop_len;
        cur_idx_r      <= WORD_IDX_W'(1);
        cur_last_idx_r <= new_last_idx;
        cur_port_r     <= i_in_side.sop_port;
        cur_inject_r   <= i_in_side.sop_inject;
        tail_start_r   <= tail_new;
        need_a_r       <= need_new;
      end else begin
        if (cur_idx_r != WORD_IDX_W'(WORD_IDX_MAX)) cur_idx_r <= cur_idx_r + 1'b1;
        // No wrap: the last word of a FRAME_MAX_BYTES frame at 16 bytes is below 2^CALC_W.
        tail_start_r <= tail_cont;
        need_a_r     <= need_cont;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every word belongs to a packet: the open one or one that starts in it.
  a_word_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> open_r || i_in_side.sop)
  else $error("%m: bus word outside any packet");

  // A word that starts a packet while one is open ends the open one before the new start.
  a_shared_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && shared |-> i_in_side.eop
                             && (CALC_W'(i_in_side.eop_byte) < (CALC_W'(i_in_side.sop_lane) << 3)))
  else $error("%m: packet starts before the open packet ended");

  // A word that starts a packet and ends one without an open packet holds the whole packet.
  a_whole_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && !open_r && i_in_side.sop && i_in_side.eop
    |-> (CALC_W'(i_in_side.eop_byte) >= (CALC_W'(i_in_side.sop_lane) << 3)))
  else $error("%m: packet ends before it starts");

  // Lane and byte indices stay inside the core word.
  a_lane_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && i_in_side.sop |-> (32'(i_in_side.sop_lane) < ita_num_lanes(
      CFG
  )))
  else $error("%m: sop lane outside the core word");
  a_byte_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && i_in_side.eop |-> (32'(i_in_side.eop_byte) < CB))
  else $error("%m: eop byte outside the core word");

  // Frames on the core bus are at least FRAME_MIN_BYTES long.
  a_len_min :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_in_valid && i_in_side.sop |-> (32'(i_in_side.sop_len) >= FRAME_MIN_BYTES))
  else $error("%m: frame shorter than FRAME_MIN_BYTES");

  // The first issue of a colliding word is followed by the second with the same word.
  a_hold_same_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && first_pass |=> i_in_valid && collide && pass1_done_r
                            && $stable(
      i_in_data
  ) && $stable(
      i_in_side
  ))
  else $error("%m: held word changed between its two issues");

  // A shared word issued once has no stage both packets may use.
  a_owner_unique :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    issue && shared && !collide |-> ((need_a & need_b) == '0))
  else $error("%m: stage shared by two packets of one slot");
`endif

endmodule
