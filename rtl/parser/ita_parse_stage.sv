// ita_parse_stage: one stage of the parser chain (one protocol), with its optional register.
// Every stage has this interface: the data word and the slot (per packet: the word's packet
// offset as lane and word index, the header offset and type, the result fields so far) in;
// the word and the slot with the next header's offset and type and this stage's fields out.
// A packet whose header type is not this stage's passes unchanged (internal bypass), so the
// chain latency does not depend on the headers present. Each of the slot's two packets has
// its own extractor, fixed-part checks and decoder, so a shared word never waits; header
// bytes of earlier words of a packet are kept in a capture register, so headers may span
// words.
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

  localparam int unsigned PKT_A = 0;  // the packet whose bytes come first in the word
  localparam int unsigned PKT_B = 1;  // a packet starting after it in a shared word
  localparam int unsigned SLOT_PKTS = 2;

  ita_parse_link_t   link_in   [SLOT_PKTS];
  ita_parse_link_t   link_out  [SLOT_PKTS];
  ita_parse_result_t fields_in [SLOT_PKTS];
  ita_parse_result_t fields_out[SLOT_PKTS];
  ita_parse_hdr_t    word_bytes[SLOT_PKTS];  // header bytes as found in this word
  ita_parse_hdr_t    hdr_bytes [SLOT_PKTS];  // header bytes after the capture select

  // The link_b packet's fields are rebuilt from the capture registers in its next slot (it
  // always has one: it starts after another packet's end, so fewer than FRAME_MIN_BYTES of it
  // are in this word); it starts from no fields and only its link is used here.
  always_comb begin
    link_in[PKT_A]   = i_slot.link_a;
    link_in[PKT_B]   = i_slot.link_b;
    fields_in[PKT_A] = i_slot.fields_a;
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
    capture_nxt      = i_slot.link_b.valid ? hdr_bytes[PKT_B] : hdr_bytes[PKT_A];
  end

  // A slot with a link_b packet always has a link_a packet.
  always_ff @(posedge i_clk) begin
    if (i_advance && i_slot.link_a.valid) capture_r <= capture_nxt;
  end

  // ------------------------------------------------------------------------------------------
  // Per packet of the slot: extractor, fixed-part checks, decoder
  // ------------------------------------------------------------------------------------------

  for (genvar pkt = 0; pkt < SLOT_PKTS; pkt++) begin : g_pkt
    ita_parse_byte_mask_t present;
    ita_parse_link_t      dec_link;
    ita_parse_result_t    dec_fields;
    logic                 own_type;
    logic                 truncated;
    logic                 too_deep;

    ita_parse_getbyte #(
        .CFG  (CFG),
        .STAGE(STAGE)
    ) u_getbyte (
        .i_data    (i_data),
        .i_lane    (link_in[pkt].lane),
        .i_word_idx(link_in[pkt].word_idx),
        .i_hdr_bpos(link_in[pkt].hdr_bpos),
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

    if (STAGE == STAGE_ETH) begin : g_eth
      ita_parse_eth #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_VLAN0, STAGE_VLAN1}) begin : g_vlan
      ita_parse_vlan #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_MPLS0, STAGE_MPLS1}) begin : g_mpls
      ita_parse_mpls #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE == STAGE_L3) begin : g_l3
      ita_parse_l3 #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else if (STAGE inside {STAGE_EXT0, STAGE_EXT1}) begin : g_ext
      ita_parse_ext #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end else begin : g_l4
      ita_parse_l4 #(
          .STAGE(STAGE)
      ) u_decode (
          .i_link  (link_in[pkt]),
          .i_hdr   (hdr_bytes[pkt]),
          .i_fields(fields_in[pkt]),
          .o_link  (dec_link),
          .o_fields(dec_fields)
      );
    end

    // The two checks every header starts with, on its fixed part: within the frame, then
    // within the parse depth. The decoder's result is used only when both pass.
    always_comb begin
      own_type = ita_parse_stage_has(STAGE, link_in[pkt].hdr_type);
      truncated = ita_parse_beyond(
        link_in[pkt].hdr_offset,
        ita_parse_fixed_bytes(
          link_in[pkt].hdr_type
        ),
        CALC_W'(link_in[pkt].frame_len)
      );
      too_deep = ita_parse_beyond(
        link_in[pkt].hdr_offset,
        ita_parse_fixed_bytes(
          link_in[pkt].hdr_type
        ),
        CALC_W'(PARSE_DEPTH_BYTES)
      );
      link_out[pkt] = dec_link;
      fields_out[pkt] = dec_fields;
      if (own_type && (truncated || too_deep)) begin
        fields_out[pkt] =
            ita_parse_malformed(fields_in[pkt], truncated ? MAL_TRUNCATED : MAL_PARSE_DEPTH);
        link_out[pkt] = link_in[pkt];
        link_out[pkt].hdr_type = HDR_NONE;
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

  // The chain only moves forward: a stage never announces a header of an earlier stage.
  a_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_slot.link_a.valid && ita_parse_stage_has(
      STAGE, i_slot.link_a.hdr_type
  ) |-> !ita_parse_stage_has(
      STAGE, link_out[PKT_A].hdr_type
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
