// ita_parse_stage: one stage of the parser chain (one protocol), with its optional register.
// Every stage has this interface: the data word and the slot (per packet: the word's packet
// offset as lane and word index, the header offset and type, the result fields so far) in;
// the word and the slot with the next header's offset and type and this stage's fields out.
// A packet whose header type is not this stage's passes unchanged (internal bypass), so the
// chain latency does not depend on the headers present. Each of the slot's two packets has
// its own extractor, fixed-part checks and decoder, so a shared word never waits; header
// bytes of earlier words of a packet are kept in a capture register, so headers may span
// words.
// Latency: one cycle for each of REG (at the output) and EXTRACT_REG (between the extractors
// and the decoders: the capture register and the extractors see the stage input, the decoders
// the registered slot and header bytes), none without. No handshake: the slot moves when
// i_advance is high, the stage holds otherwise.
module ita_parse_stage #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter ita_pkg::ita_parse_stage_e STAGE = ita_pkg::STAGE_ETH,
    parameter bit REG = 1'b1,  // register at this stage's output
    parameter bit EXTRACT_REG = 1'b0,  // register between the extractors and the decoders
    parameter bit LATE_POS = 1'b0,  // the previous stage's decoder gives the position this cycle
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
    output ita_parse_pkg::ita_parse_slot_t o_slot,  // packets of the word, next header
    // The link_a packet's header bytes as its decoder saw them, before the stage register
    // (the IPv4 checksum of STAGE_L3 is verified beside the chain from them)
    output ita_parse_pkg::ita_parse_hdr_t o_hdr_a
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned PKT_A = 0;  // the packet whose bytes come first in the word
  localparam int unsigned PKT_B = 1;  // a packet starting after it in a shared word
  localparam int unsigned SLOT_PKTS = 2;

  ita_parse_link_t ext_link[SLOT_PKTS];  // the extractors' links (stage input)
  ita_parse_link_t link_in[SLOT_PKTS];  // the decoders' links
  ita_parse_link_t link_out[SLOT_PKTS];
  ita_parse_result_t fields_in[SLOT_PKTS];
  ita_parse_result_t fields_out[SLOT_PKTS];
  ita_parse_hdr_t word_bytes[SLOT_PKTS];  // header bytes as found in this word
  ita_parse_hdr_t hdr_bytes[SLOT_PKTS];  // header bytes after the capture select
  ita_parse_hdr_t dec_bytes[SLOT_PKTS];  // the decoders' header bytes
  ita_parse_slot_t dec_slot;  // the decoders' slot
  logic [CW-1:0] dec_data;  // the data word beside it

  // The link_b packet's fields are rebuilt from the capture registers in its next slot (it
  // always has one: it starts after another packet's end, so fewer than FRAME_MIN_BYTES of it
  // are in this word); it starts from no fields and only its link is used here.
  always_comb begin
    ext_link[PKT_A]  = i_slot.link_a;
    ext_link[PKT_B]  = i_slot.link_b;
    link_in[PKT_A]   = dec_slot.link_a;
    link_in[PKT_B]   = dec_slot.link_b;
    fields_in[PKT_A] = dec_slot.fields_a;
    fields_in[PKT_B] = '0;
  end

  // ------------------------------------------------------------------------------------------
  // Capture register: header bytes of the last packet of the slot seen so far
  // ------------------------------------------------------------------------------------------

  // The link_a packet takes a byte from this word when the byte is in the word, otherwise
  // from the capture register (filled by its earlier words). A byte not yet seen is don't
  // care: the packet's result is taken only from its last slot, when every byte within the
  // frame and the parse depth has been seen, and a byte captured while the header position was
  // still unknown is overwritten when its own word passes. A link_b packet starts in this
  // word: it has no earlier bytes, and it is the one that continues into the next slot.
  ita_parse_hdr_t       capture_r;
  ita_parse_hdr_t       capture_nxt;
  ita_parse_byte_mask_t present_a;  // header byte i of the link_a packet is in this word

  always_comb begin
    for (int unsigned b = 0; b < HDR_BYTES_MAX; b++) begin
      hdr_bytes[PKT_A][b] = present_a[b] ? word_bytes[PKT_A][b] : capture_r[b];
    end
    hdr_bytes[PKT_B] = word_bytes[PKT_B];
    // link_b's sop, not its valid: without the handshake neither link is valid and the
    // capture register keeps its bytes.
    capture_nxt      = i_slot.link_b.sop ? hdr_bytes[PKT_B] : hdr_bytes[PKT_A];
  end

  assign o_hdr_a = dec_bytes[PKT_A];

  // A slot with a link_b packet always has a link_a packet.
  always_ff @(posedge i_clk) begin
    if (i_advance && i_slot.link_a.valid) capture_r <= capture_nxt;
  end

  // ------------------------------------------------------------------------------------------
  // Extractors: one per packet where both packets of a shared word can hold this stage's
  // bytes, else one for the packet that can (ita_parse_two_extractors)
  // ------------------------------------------------------------------------------------------

  localparam bit TWO_EXTRACTORS = ita_parse_two_extractors(CFG, STAGE);
  localparam logic [MAX_LANES-1:0] B_LANES = ita_parse_shared_lanes(CFG, STAGE, 1'b1);
  localparam bit B_DECODER = ita_parse_b_decoder(CFG, STAGE);

  if (TWO_EXTRACTORS) begin : g_two_extractors
    for (genvar pkt = 0; pkt < SLOT_PKTS; pkt++) begin : g_pkt
      ita_parse_byte_mask_t present;

      ita_parse_getbyte #(
          .CFG     (CFG),
          .STAGE   (STAGE),
          .LATE_POS(LATE_POS)
      ) u_getbyte (
          .i_data    (i_data),
          .i_lane    (ext_link[pkt].lane),
          .i_word_idx(ext_link[pkt].word_idx),
          .i_hdr_bpos(ext_link[pkt].hdr_bpos),
          .o_bytes   (word_bytes[pkt]),
          .o_present (present)
      );

      if (pkt == PKT_A) begin : g_present
        assign present_a = present;
      end else begin : g_present_unused
        // A link_b packet's header bytes are all in its sop word or beyond it.
        logic unused_present;
        assign unused_present = ^present;
      end
    end
  end else begin : g_one_extractor
    // In a shared slot the extractor serves B where B can hold bytes of this stage at its lane;
    // A then holds none in this word (no two extractors needed) and takes every byte from the
    // capture register. Otherwise it serves A.
    logic                                  serve_b;
    logic                 [    LANE_W-1:0] sel_lane;
    logic                 [WORD_IDX_W-1:0] sel_word_idx;
    logic                 [    BPOS_W-1:0] sel_bpos;
    ita_parse_byte_mask_t                  present;

    // The select uses link_b's sop (a packet starts after A's end), not its valid flag, which
    // the issue logic decides late in the cycle from the input handshake; a slot that is not
    // issued is ignored by every stage.
    always_comb begin
      serve_b      = i_slot.link_b.sop && B_LANES[i_slot.link_b.lane];
      sel_lane     = serve_b ? ext_link[PKT_B].lane : ext_link[PKT_A].lane;
      sel_word_idx = serve_b ? ext_link[PKT_B].word_idx : ext_link[PKT_A].word_idx;
      sel_bpos     = serve_b ? ext_link[PKT_B].hdr_bpos : ext_link[PKT_A].hdr_bpos;
    end

    ita_parse_getbyte #(
        .CFG     (CFG),
        .STAGE   (STAGE),
        .LATE_POS(LATE_POS)
    ) u_getbyte (
        .i_data    (i_data),
        .i_lane    (sel_lane),
        .i_word_idx(sel_word_idx),
        .i_hdr_bpos(sel_bpos),
        .o_bytes   (word_bytes[PKT_A]),
        .o_present (present)
    );

    assign present_a         = serve_b ? '0 : present;
    assign word_bytes[PKT_B] = word_bytes[PKT_A];
  end

  // ------------------------------------------------------------------------------------------
  // Optional register between the extractors and the decoders
  // ------------------------------------------------------------------------------------------

  if (EXTRACT_REG) begin : g_extract_reg
    ita_parse_slot_reg #(
        .CW(CW)
    ) u_slot_reg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(i_advance),
        .i_data   (i_data),
        .i_slot   (i_slot),
        .o_data   (dec_data),
        .o_slot   (dec_slot)
    );

    // The header bytes of both packets beside the slot.
    for (genvar pkt = 0; pkt < SLOT_PKTS; pkt++) begin : g_bytes
      ita_parse_opt_reg #(
          .WIDTH($bits(ita_parse_hdr_t)),
          .REG  (1'b1)
      ) u_bytes_reg (
          .i_clk    (i_clk),
          .i_advance(i_advance),
          .i_data   (hdr_bytes[pkt]),
          .o_data   (dec_bytes[pkt])
      );
    end
  end else begin : g_extract_wire
    always_comb begin
      dec_data  = i_data;
      dec_slot  = i_slot;
      dec_bytes = hdr_bytes;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Per packet of the slot: fixed-part checks and decoder (B's only where a later stage's
  // extractor can use B's link, ita_parse_b_decoder)
  // ------------------------------------------------------------------------------------------

  // A stage whose header has one possible offset (ETH, VLAN0, VLAN1) gives its decoder that
  // offset as a constant: the header, when it is this stage's, is there, so no offset add of
  // the previous stage lies on the decoder's paths. Such a header's fixed part also always
  // lies within a frame of FRAME_MIN_BYTES, so its two checks are left out.
  localparam ita_offset_set_t OFFSET_SET = ita_stage_offsets(STAGE);
  localparam bit SINGLE_OFFSET = ita_parse_set_count(OFFSET_SET) == 1;
  localparam int unsigned FIRST_OFFSET = ita_parse_set_min(OFFSET_SET);
  localparam bit FIXED_CHECKS = !SINGLE_OFFSET || (FIRST_OFFSET + ita_parse_fixed_bytes(
      ita_parse_stage_hdr(STAGE)
  ) > FRAME_MIN_BYTES);
  // The fixed-part sizes of the stage's own header types are constants: the checks compare
  // the offset with the frame length and the depth once per type and the link's type selects
  // the result, so no size looked up from the type lies in front of the add and the compare
  // (a chained stage's type arrives late, from the previous stage's checks).
  localparam ita_hdr_e ALT_HDR = ita_parse_stage_hdr_alt(STAGE);
  localparam int unsigned MAIN_BYTES = ita_parse_fixed_bytes(ita_parse_stage_hdr(STAGE));
  localparam int unsigned ALT_BYTES = ita_parse_fixed_bytes(ALT_HDR);

  // The fixed-part checks of a link ({truncated, too deep}) and, at STAGE_L4, the room from the
  // header to the datagram's end (ip_end - offset, negative in its top bit) that the L4 length
  // checks compare with. Each needs the link alone, not the header bytes.
  localparam int unsigned CHK_W = 2 + CALC_W + 1;

  // A stage reads only the link fields its checks need.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [1:0] fixed_checks(ita_parse_link_t link);
    ita_parse_off_t offset;
    logic           alt;
    logic           truncated;
    logic           too_deep;
    offset    = SINGLE_OFFSET ? CALC_W'(FIRST_OFFSET) : link.hdr_offset;
    alt       = (link.hdr_type == ALT_HDR);
    truncated = 1'b0;
    too_deep  = 1'b0;
    if (FIXED_CHECKS) begin
      truncated = alt ? ita_parse_beyond(offset, ALT_BYTES, CALC_W'(link.frame_len)) :
          ita_parse_beyond(offset, MAIN_BYTES, CALC_W'(link.frame_len));
      too_deep = alt ? ita_parse_beyond(offset, ALT_BYTES, CALC_W'(PARSE_DEPTH_BYTES)) :
          ita_parse_beyond(offset, MAIN_BYTES, CALC_W'(PARSE_DEPTH_BYTES));
    end
    return {truncated, too_deep};
  endfunction

  function automatic logic [CALC_W:0] link_room(ita_parse_link_t link);
    logic [CALC_W:0] room;
    room = '0;
    if (STAGE == STAGE_L4) begin
      room = {1'b0, link.ip_end} - {1'b0, link.hdr_offset};
    end
    return room;
  endfunction

  function automatic logic [CHK_W-1:0] link_checks(ita_parse_link_t link);
    return {fixed_checks(link), link_room(link)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar pkt = 0; pkt < SLOT_PKTS; pkt++) begin : g_pkt
    ita_parse_link_t               dec_in;
    ita_parse_link_t               dec_link;
    ita_parse_result_t             dec_fields;
    logic                          own_type;
    logic                          truncated;
    logic                          too_deep;
    logic              [CHK_W-1:0] dec_checks;  // link_checks of the decoders' link

    // The fixed-part checks come from the decoders' link. A stage with a register before its
    // decoders computes the room from its input link, beside the extractors, and registers it
    // with the header bytes, so that the L4 length checks of the parser's last cycle, which
    // ends at the output port, start from it; the fixed-part checks stay after the register,
    // where the offset is a register (before it, they would follow EXT1's offset add).
    if (EXTRACT_REG) begin : g_checks_reg
      logic [CALC_W:0] room_r;
      ita_parse_opt_reg #(
          .WIDTH(CALC_W + 1),
          .REG  (1'b1)
      ) u_room_reg (
          .i_clk    (i_clk),
          .i_advance(i_advance),
          .i_data   (link_room(ext_link[pkt])),
          .o_data   (room_r)
      );
      assign dec_checks = {fixed_checks(link_in[pkt]), room_r};
    end else begin : g_checks_wire
      assign dec_checks = link_checks(link_in[pkt]);
    end

    always_comb begin
      dec_in = link_in[pkt];
      if (SINGLE_OFFSET) begin
        dec_in.hdr_offset = CALC_W'(FIRST_OFFSET);
        dec_in.hdr_bpos   = (BPOS_W'(link_in[pkt].lane) << 3) + BPOS_W'(FIRST_OFFSET);
      end
    end

    if ((pkt == PKT_B) && !B_DECODER) begin : g_no_decoder
      // B's headers of this stage and beyond are not in its sop word: its link goes on as it
      // came, and its next slot parses it as link_a.
      always_comb begin
        link_out[pkt]   = link_in[pkt];
        fields_out[pkt] = fields_in[pkt];
      end
      /* verilator lint_off UNUSEDSIGNAL */
      logic unused_dec;
      /* verilator lint_on UNUSEDSIGNAL */
      assign dec_link = '0;
      assign dec_fields = '0;
      assign own_type = 1'b0;
      assign truncated = 1'b0;
      assign too_deep = 1'b0;
      assign unused_dec = ^{dec_in, dec_link, dec_fields, own_type, truncated, too_deep,
                            dec_checks};
    end else if (STAGE == STAGE_ETH) begin : g_eth
      ita_parse_eth #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_VLAN0, STAGE_VLAN1}) begin : g_vlan
      ita_parse_vlan #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_MPLS0, STAGE_MPLS1}) begin : g_mpls
      ita_parse_mpls #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE == STAGE_L3) begin : g_l3
      ita_parse_l3 #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_EXT0, STAGE_EXT1}) begin : g_ext
      ita_parse_ext #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else begin : g_l4
      ita_parse_l4 #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (dec_in),
          .i_room  (dec_checks[CALC_W:0]),
          .i_hdr   (dec_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end

    // The two checks every header starts with, on its fixed part: within the frame (else
    // malformed), then within the parse depth (else the chain ends there, not malformed). The
    // decoder's result is used only when both pass.
    if ((pkt == PKT_A) || B_DECODER) begin : g_checks
      always_comb begin
        own_type        = ita_parse_stage_has(STAGE, link_in[pkt].hdr_type);
        truncated       = dec_checks[CHK_W-1];
        too_deep        = dec_checks[CHK_W-2];
        link_out[pkt]   = own_type ? dec_link : link_in[pkt];
        fields_out[pkt] = own_type ? dec_fields : fields_in[pkt];
        // A header that fails the checks ends the chain: only the type changes, so the next
        // stage's extractor position (offset and byte position of the decoder) does not wait
        // for the compares; nothing reads them after HDR_NONE.
        if (own_type && (truncated || too_deep)) begin
          fields_out[pkt] = truncated ? ita_parse_malformed(fields_in[pkt], MAL_TRUNCATED) :
              ita_parse_too_deep(fields_in[pkt]);
          link_out[pkt].hdr_type = HDR_NONE;
        end
        // The packet's position in the word never changes along the chain: these fields are
        // wires from the stage input, so no later stage's extractor waits for this decoder.
        link_out[pkt].valid     = link_in[pkt].valid;
        link_out[pkt].sop       = link_in[pkt].sop;
        link_out[pkt].last      = link_in[pkt].last;
        link_out[pkt].lane      = link_in[pkt].lane;
        link_out[pkt].word_idx  = link_in[pkt].word_idx;
        link_out[pkt].frame_len = link_in[pkt].frame_len;
      end
    end
  end

  // Only the link_a packet's fields go on; the link_b packet's are rebuilt in its next slot.
  /* verilator lint_off UNUSEDSIGNAL */
  ita_parse_result_t fields_b_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  ita_parse_slot_t   slot_nxt;

  always_comb begin
    fields_b_unused   = fields_out[PKT_B];
    slot_nxt.link_a   = link_out[PKT_A];
    slot_nxt.link_b   = link_out[PKT_B];
    slot_nxt.fields_a = fields_out[PKT_A];
    // The last stage's fields go to the result queue and out of the parser: the fields it does
    // not write come from its input (a register), not through the decode select.
    if (STAGE == STAGE_L4) begin
      slot_nxt.fields_a = ita_parse_l4_fields(fields_in[PKT_A], fields_out[PKT_A]);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Optional stage register
  // ------------------------------------------------------------------------------------------

  if (REG) begin : g_reg
    ita_parse_slot_reg #(
        .CW(CW)
    ) u_slot_reg (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(i_advance),
        .i_data   (dec_data),
        .i_slot   (slot_nxt),
        .o_data   (o_data),
        .o_slot   (o_slot)
    );
  end else begin : g_bypass
    always_comb begin
      o_data = dec_data;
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

  // A packet in this slot with an own header whose smallest part fits the parse depth must
  // be at an offset that ita_stage_offsets lists: otherwise its extractors would miss it.
  // Checked in the packet's last slot, where every earlier header has been seen.
  a_offset_listed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_advance && i_slot.link_a.valid && i_slot.link_a.last
    && ita_parse_stage_has(
      STAGE, i_slot.link_a.hdr_type
  ) && (i_slot.link_a.hdr_offset < ita_parse_off_t'(PARSE_DEPTH_BYTES - 7)) |->
      OFFSETS[i_slot.link_a.hdr_offset[6:0]])
  else $error("%m: header offset %0d not among the stage's offsets", i_slot.link_a.hdr_offset);

  // A slot with a second packet has a first one.
  a_link_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot.link_b.valid |-> i_slot.link_a.valid)
  else $error("%m: link_b packet without a link_a packet");

  // link_b's sop selects the extractor and the capture: in a slot with a packet it is set
  // exactly when link_b is valid.
  a_link_b_sop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot.link_a.valid |-> (i_slot.link_b.sop == i_slot.link_b.valid))
  else $error("%m: link_b sop and valid disagree in a slot with a packet");

  // The registered room is that of the registered link.
  if (EXTRACT_REG) begin : g_checks_reg_checks
    for (genvar pkt = 0; pkt < SLOT_PKTS; pkt++) begin : g_pkt_check
      a_checks_reg :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        link_in[pkt].valid |-> (g_pkt[pkt].dec_checks == link_checks(
          link_in[pkt]
      )))
      else $error("%m: registered room disagrees with the registered link");
    end
  end

  // The last stage writes no field but those that ita_parse_l4_fields takes from its result.
  if (STAGE == STAGE_L4) begin : g_l4_field_checks
    a_l4_fields :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      link_in[PKT_A].valid |-> (slot_nxt.fields_a == fields_out[PKT_A]))
    else $error("%m: the last stage changed a field outside its own");
  end

  // The chain only moves forward: a stage never announces a header of an earlier stage.
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    link_in[PKT_A].valid && ita_parse_stage_has(
      STAGE, link_in[PKT_A].hdr_type
  ) |-> !ita_parse_stage_has(
      STAGE, link_out[PKT_A].hdr_type
  ) || (STAGE inside {STAGE_VLAN0, STAGE_MPLS0, STAGE_EXT0}))
  else $error("%m: stage announced its own header type again");

  // The registered header bytes hold while the chain stands (the slot registers check their
  // own slot).
  if (EXTRACT_REG) begin : g_extract_reg_checks
    a_extract_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(o_hdr_a))
    else $error("%m: registered header bytes changed while the chain stood");
  end
`endif

endmodule
