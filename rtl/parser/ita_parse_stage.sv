// ita_parse_stage: one stage of the parser chain (one protocol), with its optional register.
// Every stage has this interface: the data word and the slot (per packet: the word's packet
// offset as lane and word index, the header offset and type, the result fields so far) in;
// the word and the slot with the next header's offset and type and this stage's fields out.
// A packet whose header type is not this stage's passes unchanged (internal bypass), so the
// chain latency does not depend on the headers present. The extractor serves the packet that
// owns the stage in the slot (a stage with one possible header offset has one lane-selected
// extractor per packet instead); header bytes of earlier words of the same packet are kept in a
// capture register, so headers may span words. Two decoders serve the two packets a shared
// word may carry (see ita_parse_slot_t).
// Latency: one cycle with REG = 1, none with REG = 0. No handshake: the slot moves when
// i_advance is high, the stage holds otherwise.
module ita_parse_stage #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_ETH,
    parameter bit REG = 1'b1,  // register at this stage's output
    localparam int unsigned CW = ita_pkg::ita_core_bits(CFG)
) (
    // Clock, reset and chain movement
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,  // the chain moves one slot this cycle
    // Slot in
    input logic [CW-1:0] i_data,  // data word
    input ita_parse_pkg::ita_parse_slot_t i_slot,  // packets of the word, this header
    // Slot out
    output logic [CW-1:0] o_data,  // data word
    output ita_parse_pkg::ita_parse_slot_t o_slot  // packets of the word, next header
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  // ------------------------------------------------------------------------------------------
  // Extraction for the packet that owns this stage in the slot
  // ------------------------------------------------------------------------------------------

  // A stage whose header has one possible offset (ETH, VLAN0, VLAN1) selects by the start lane
  // alone; it has one such extractor per packet of the slot, so that the byte selects do not
  // wait for the issue logic's owner decision (they are in the parser's first cycle, behind
  // the input buffer). Every other stage has one extractor, given to the packet that owns the
  // stage in the slot.
  localparam bit LANE_ONLY = ita_parse_set_count(ita_stage_offsets(STAGE)) == 1;

  logic                 owner_b;
  ita_parse_hdr_t       word_bytes_a;  // header bytes for the link_a packet
  ita_parse_byte_mask_t word_present_a;  // header byte i of the link_a packet is in this word
  ita_parse_hdr_t       word_bytes_b;  // header bytes for the link_b packet

  assign owner_b = i_slot.owner_b[STAGE];

  if (LANE_ONLY) begin : g_extract_two
    // The link_b packet starts in this word: its bytes here are at word index 0.
    /* verilator lint_off UNUSEDSIGNAL */
    ita_parse_byte_mask_t word_present_b;
    /* verilator lint_on UNUSEDSIGNAL */

    ita_parse_getbyte #(
        .CFG  (CFG),
        .STAGE(STAGE)
    ) u_getbyte_a (
        .i_data    (i_data),
        .i_lane    (i_slot.link_a.lane),
        .i_word_idx(i_slot.link_a.word_idx),
        .i_hdr_bpos(i_slot.link_a.hdr_bpos),
        .o_bytes   (word_bytes_a),
        .o_present (word_present_a)
    );

    ita_parse_getbyte #(
        .CFG  (CFG),
        .STAGE(STAGE)
    ) u_getbyte_b (
        .i_data    (i_data),
        .i_lane    (i_slot.link_b.lane),
        .i_word_idx(i_slot.link_b.word_idx),
        .i_hdr_bpos(i_slot.link_b.hdr_bpos),
        .o_bytes   (word_bytes_b),
        .o_present (word_present_b)
    );
  end else begin : g_extract_one
    logic                 [    LANE_W-1:0] owner_lane;
    logic                 [WORD_IDX_W-1:0] owner_word_idx;
    logic                 [    BPOS_W-1:0] owner_bpos;
    ita_parse_hdr_t                        word_bytes;
    ita_parse_byte_mask_t                  word_present;

    always_comb begin
      owner_lane     = owner_b ? i_slot.link_b.lane : i_slot.link_a.lane;
      owner_word_idx = owner_b ? i_slot.link_b.word_idx : i_slot.link_a.word_idx;
      owner_bpos     = owner_b ? i_slot.link_b.hdr_bpos : i_slot.link_a.hdr_bpos;
    end

    ita_parse_getbyte #(
        .CFG  (CFG),
        .STAGE(STAGE)
    ) u_getbyte (
        .i_data    (i_data),
        .i_lane    (owner_lane),
        .i_word_idx(owner_word_idx),
        .i_hdr_bpos(owner_bpos),
        .o_bytes   (word_bytes),
        .o_present (word_present)
    );

    assign word_bytes_a   = word_bytes;
    assign word_present_a = word_present;
    assign word_bytes_b   = word_bytes;
  end

  // ------------------------------------------------------------------------------------------
  // Capture register: header bytes of the last packet of the slot seen so far
  // ------------------------------------------------------------------------------------------

  // The link_a packet takes a byte from this word when it owns the stage and the byte is in
  // the word, otherwise from the capture register (filled by its earlier words). A byte not
  // yet seen is don't care: the packet's result is taken only from its last slot, when every
  // byte within the frame and the parse depth has been seen, and a byte captured while the
  // header position was still unknown is overwritten when its own word passes.
  ita_parse_hdr_t capture_r;
  ita_parse_hdr_t capture_nxt;
  ita_parse_hdr_t bytes_a;
  ita_parse_hdr_t bytes_b;

  always_comb begin
    for (int unsigned b = 0; b < HDR_BYTES_MAX; b++) begin
      bytes_a[b] = (!owner_b && word_present_a[b]) ? word_bytes_a[b] : capture_r[b];
    end
    // A link_b packet starts in this word: it has no earlier bytes.
    bytes_b     = word_bytes_b;
    capture_nxt = i_slot.link_b.valid ? bytes_b : bytes_a;
  end

  // A slot with a link_b packet always has a link_a packet.
  always_ff @(posedge i_clk) begin
    if (i_advance && i_slot.link_a.valid) capture_r <= capture_nxt;
  end

  // ------------------------------------------------------------------------------------------
  // Decoders
  // ------------------------------------------------------------------------------------------

  ita_parse_link_t   link_a_nxt;
  ita_parse_link_t   link_b_nxt;
  ita_parse_result_t fields_a_nxt;
  // The link_b packet's fields are rebuilt from the capture registers in its next slot (it
  // always has one: it starts after another packet's end, so fewer than FRAME_MIN_BYTES of it
  // are in this word); only its link is used here.
  /* verilator lint_off UNUSEDSIGNAL */
  ita_parse_result_t fields_b_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  if (STAGE == STAGE_ETH) begin : g_eth
    ita_parse_eth #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_eth #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end else if (STAGE inside {STAGE_VLAN0, STAGE_VLAN1}) begin : g_vlan
    ita_parse_vlan #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_vlan #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end else if (STAGE inside {STAGE_MPLS0, STAGE_MPLS1}) begin : g_mpls
    ita_parse_mpls #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_mpls #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end else if (STAGE == STAGE_L3) begin : g_l3
    ita_parse_l3 #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_l3 #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end else if (STAGE inside {STAGE_EXT0, STAGE_EXT1}) begin : g_ext
    ita_parse_ext #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_ext #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end else begin : g_l4
    ita_parse_l4 #(
        .STAGE(STAGE)
    ) u_decode_a (
        .i_link  (i_slot.link_a),
        .i_hdr   (bytes_a),
        .i_fields(i_slot.fields_a),
        .o_link  (link_a_nxt),
        .o_fields(fields_a_nxt)
    );
    ita_parse_l4 #(
        .STAGE(STAGE)
    ) u_decode_b (
        .i_link  (i_slot.link_b),
        .i_hdr   (bytes_b),
        .i_fields('0),
        .o_link  (link_b_nxt),
        .o_fields(fields_b_unused)
    );
  end

  ita_parse_slot_t slot_nxt;

  always_comb begin
    slot_nxt.owner_b  = i_slot.owner_b;
    slot_nxt.link_a   = link_a_nxt;
    slot_nxt.link_b   = link_b_nxt;
    slot_nxt.fields_a = fields_a_nxt;
  end

  // ------------------------------------------------------------------------------------------
  // Optional stage register
  // ------------------------------------------------------------------------------------------

  if (REG) begin : g_reg
    logic                     valid_a_r;
    logic                     valid_b_r;
    logic            [CW-1:0] data_r;
    ita_parse_slot_t          slot_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_a_r <= 1'b0;
        valid_b_r <= 1'b0;
      end else if (i_advance) begin
        valid_a_r <= slot_nxt.link_a.valid;
        valid_b_r <= slot_nxt.link_b.valid;
      end
    end

    // Written on every move, with or without a packet: the enable is the registered advance
    // alone, so the slot's valid flags (decided late in the cycle by the issue logic) do not
    // fan out to the data and slot flops. The reset flags mask the copy until a packet is in.
    always_ff @(posedge i_clk) begin
      if (i_advance) begin
        data_r <= i_data;
        slot_r <= slot_nxt;
      end
    end

    always_comb begin
      o_data              = data_r;
      o_slot              = slot_r;
      o_slot.link_a.valid = valid_a_r && slot_r.link_a.valid;
      o_slot.link_b.valid = valid_b_r && slot_r.link_b.valid;
    end
  end else begin : g_bypass
    always_comb begin
      o_data = i_data;
      o_slot = slot_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (ita_parse_set_count(ita_stage_offsets(STAGE)) == 0) begin : g_check_offsets
    $error("%m: stage %0d has no possible header offset", STAGE);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam ita_offset_set_t OFFSETS = ita_stage_offsets(STAGE);

  // Header types this stage decodes.
  function automatic logic stage_type(ita_hdr_e hdr_type);
    unique case (STAGE)
      STAGE_ETH:                return hdr_type == HDR_ETH;
      STAGE_VLAN0, STAGE_VLAN1: return hdr_type == HDR_VLAN;
      STAGE_MPLS0, STAGE_MPLS1: return hdr_type == HDR_MPLS;
      STAGE_L3:                 return hdr_type inside {HDR_IPV4, HDR_IPV6};
      STAGE_EXT0, STAGE_EXT1:   return hdr_type == HDR_IPV6_EXT;
      default:                  return hdr_type inside {HDR_TCP, HDR_UDP};
    endcase
  endfunction

  // A packet in this slot with an own header whose smallest part fits the parse depth must
  // be at an offset that ita_stage_offsets lists: otherwise its extractors would miss it.
  // Checked in the packet's last slot, where every earlier header has been seen.
  a_offset_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && i_slot.link_a.valid && i_slot.link_a.last
    && stage_type(
      i_slot.link_a.hdr_type
  ) && (i_slot.link_a.hdr_offset < ita_offset_t'(PARSE_DEPTH_BYTES - 7)) |->
      OFFSETS[i_slot.link_a.hdr_offset[6:0]])
  else $error("%m: header offset %0d not among the stage's offsets", i_slot.link_a.hdr_offset);

  // A shared word's second packet never owns a stage without being there.
  a_owner_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && i_slot.link_a.valid && owner_b |-> i_slot.link_b.valid)
  else $error("%m: stage owned by an absent packet");

  // A slot with a second packet has a first one.
  a_link_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot.link_b.valid |-> i_slot.link_a.valid)
  else $error("%m: link_b packet without a link_a packet");

  // The chain only moves forward: a stage never announces a header of an earlier stage.
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot.link_a.valid && stage_type(
      i_slot.link_a.hdr_type
  ) |-> !stage_type(
      link_a_nxt.hdr_type
  ) || (STAGE inside {STAGE_VLAN0, STAGE_MPLS0, STAGE_EXT0}))
  else $error("%m: stage announced its own header type again");

  // The stage register holds its slot while the chain stands.
  if (REG) begin : g_reg_checks
    a_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
        o_slot.link_a.valid
    ) && $stable(
        o_slot.link_b.valid
    ))
    else $error("%m: stage register changed while the chain stood");
  end
`endif

endmodule
