// ita_parse_issue: forms the parser chain's slots from the core bus words.
// Tracks the open packet (start lane, length, word index, sideband fields) and gives each
// word's packets their links: link_a for the packet whose bytes come first, link_b for a
// packet starting after it in a shared word. Every word is issued once: every stage serves
// both packets of a slot, so no word is held.
// Latency: none (the slot enters the first stage in the cycle the word is taken). Handshakes:
// the input word is taken with o_in_take (valid/ready from the input buffer); it is pushed
// into the pass-through buffer in the same cycle (i_fwd_room, registered). A word is taken
// only while i_advance is high and the pass-through has room.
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
    output ita_parse_pkg::ita_parse_slot_t o_slot  // packets of the slot
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned CB = CFG.core_bytes;
  localparam int unsigned CB_LOG2 = $clog2(CB);

  // ------------------------------------------------------------------------------------------
  // Open packet: started in an earlier word, not yet ended
  // ------------------------------------------------------------------------------------------

  logic open_r;  // control: a packet is open
  logic [LANE_W-1:0] cur_lane_r;
  ita_len_t cur_len_r;
  logic [WORD_IDX_W-1:0] cur_idx_r;  // index of the packet's next word
  logic [WORD_IDX_W-1:0] cur_last_idx_r;  // index of its last word within the parse depth
  ita_port_t cur_port_r;
  ita_inject_meta_t cur_inject_r;
  ita_pkt_tag_t cur_tag_r;
  logic cur_err_r;

  // ------------------------------------------------------------------------------------------
  // The word's packets
  // ------------------------------------------------------------------------------------------

  logic shared;  // tail of the open packet, then a new packet
  logic [CALC_W-1:0] new_last_bpos;  // byte position of the new packet's last parse byte
  logic [WORD_IDX_W-1:0] new_last_idx;
  logic issue;

  always_comb begin
    shared = open_r && i_in_side.sop;
    // Last byte within the parse depth: min(len, PARSE_DEPTH_BYTES) - 1.
    if (CALC_W'(i_in_side.sop_len) > CALC_W'(PARSE_DEPTH_BYTES)) begin
      new_last_bpos = (CALC_W'(i_in_side.sop_lane) << 3) + CALC_W'(PARSE_DEPTH_BYTES - 1);
    end else begin
      new_last_bpos = (CALC_W'(i_in_side.sop_lane) << 3) + CALC_W'(i_in_side.sop_len) - 1'b1;
    end
    new_last_idx = WORD_IDX_W'(new_last_bpos >> CB_LOG2);
    issue        = i_in_valid && i_advance && i_fwd_room;
    o_in_take    = issue;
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
    cont_fields.tag       = cur_tag_r;
    cont_fields.rx_error  = cur_err_r;

    new_fields            = '0;
    new_fields.src_port   = i_in_side.sop_port;
    new_fields.frame_len  = i_in_side.sop_len;
    new_fields.inject     = i_in_side.sop_inject;
    new_fields.tag        = i_in_side.sop_tag;
    new_fields.rx_error   = i_in_side.sop_err;
  end

  // The links and fields are selected by registers and the sideband alone; only the valid
  // flags depend on the handshake. A slot whose valid flags are low is ignored by every stage.
  always_comb begin
    a_is_cont           = open_r;
    o_data              = i_in_data;
    o_slot              = '0;
    o_slot.link_a       = a_is_cont ? cont_link : new_link;
    o_slot.fields_a     = a_is_cont ? cont_fields : new_fields;
    o_slot.link_a.valid = issue && (a_is_cont || i_in_side.sop);
    o_slot.link_b       = new_link;
    o_slot.link_b.valid = issue && shared;
    // sop of link_b: a packet starts after the open one in this word, whatever the handshake
    // (the stages select their extractor by it; the valid flag is decided later in the cycle).
    o_slot.link_b.sop   = shared;
  end

  // The end-of-packet error mark is the buffer manager's; the result carries sop_err.
  logic unused_eop_err;
  assign unused_eop_err = i_in_side.eop_err;

  // ------------------------------------------------------------------------------------------
  // Packet tracking
  // ------------------------------------------------------------------------------------------

  logic open_nxt;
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
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r <= 1'b0;
    end else begin
      open_r <= open_nxt;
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
        cur_tag_r      <= i_in_side.sop_tag;
        cur_err_r      <= i_in_side.sop_err;
      end else if (cur_idx_r != WORD_IDX_W'(WORD_IDX_MAX)) begin
        cur_idx_r <= cur_idx_r + 1'b1;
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

`endif

endmodule
