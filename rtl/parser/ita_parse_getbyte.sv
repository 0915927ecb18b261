// ita_parse_getbyte: field extractor of one parser stage.
// For every header byte the stage decodes (ita_parse_byte_mask), selects that byte from the
// data word among only the word positions it can occupy: ita_field_positions of the stage's
// possible header offsets (ita_stage_offsets) and any 8-byte start lane. Header byte i is at
// byte position hdr_bpos + i from byte 0 of the packet's sop word; it is in the current word
// when (hdr_bpos + i) / core_bytes equals the word index, at byte (hdr_bpos + i) % core_bytes.
// The position of byte 0 in the word is decoded once into a one-hot start; byte i's select at
// word byte p is the start bit of p - i, so no byte adds its index to the position before its
// multiplexer. A stage whose header has one possible offset derives the position from the
// lane alone. LATE_POS: the position follows the previous stage's add in the same cycle.
// Combinational; no handshake.
module ita_parse_getbyte #(
    parameter  ita_pkg::ita_cfg_t         CFG      = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter  ita_pkg::ita_parse_stage_e STAGE    = ita_pkg::STAGE_ETH,
    parameter  bit                        LATE_POS = 1'b0,
    localparam int unsigned               CW       = ita_pkg::ita_core_bits(CFG)
) (
    // Data word and the position of the header in the packet's words
    input logic [CW-1:0] i_data,  // current core word
    input logic [ita_pkg::LANE_W-1:0] i_lane,  // packet start lane
    input logic [ita_parse_pkg::WORD_IDX_W-1:0] i_word_idx,  // word index within the packet
    input logic [ita_parse_pkg::BPOS_W-1:0] i_hdr_bpos,  // header byte position
    // Extracted header bytes
    output ita_parse_pkg::ita_parse_hdr_t o_bytes,  // header byte i (zero if unused)
    output ita_parse_pkg::ita_parse_byte_mask_t o_present  // header byte i is in this word
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned CB = CFG.core_bytes;
  localparam int unsigned CB_LOG2 = $clog2(CB);
  localparam int unsigned WORD_CMP_W = BPOS_W - CB_LOG2 + 1;
  localparam ita_offset_set_t OFFSETS = ita_stage_offsets(STAGE);
  localparam ita_parse_byte_mask_t NEED = ita_parse_byte_mask(STAGE);
  localparam bit SINGLE_OFFSET = ita_parse_set_count(OFFSETS) == 1;
  localparam int unsigned FIRST_OFFSET = ita_parse_set_min(OFFSETS);

  // Word positions header byte 0 can occupy; header byte i's are these plus i.
  localparam ita_pos_mask_t STARTS = ita_field_positions(CB, OFFSETS, 0);
  // Words from header byte 0's word to the word of a later header byte: i / core_bytes, plus
  // one where i % core_bytes carries past the word's end.
  localparam int unsigned WORD_STEPS = (HDR_BYTES_MAX - 1) / CB + 2;

  // Byte position of header byte 0. With one possible offset the header, when present, is at
  // that offset, so the position needs no adder behind the previous stage.
  logic [    BPOS_W-1:0] base;
  logic [        CB-1:0] start_at;  // header byte 0 is at word byte p (possible starts only)
  logic [WORD_STEPS-1:0] word_at;  // bit k: header byte 0's word plus k is the current word

  always_comb begin
    if (SINGLE_OFFSET) begin
      base = (BPOS_W'(i_lane) << 3) + BPOS_W'(FIRST_OFFSET);
    end else begin
      base = i_hdr_bpos;
    end
    for (int unsigned pos = 0; pos < CB; pos++) begin
      start_at[pos] = STARTS[pos] && (base[CB_LOG2-1:0] == CB_LOG2'(pos));
    end
    // The word step k is added on the side that arrives first: to a position from a register,
    // and taken off the word index (a register) when the position follows the previous
    // stage's add in the same cycle, so that the late position meets one equality.
    for (int unsigned k = 0; k < WORD_STEPS; k++) begin
      if (LATE_POS) begin
        word_at[k] = WORD_CMP_W'(base[BPOS_W-1:CB_LOG2]) ==
            (WORD_CMP_W'(i_word_idx) - WORD_CMP_W'(k));
      end else begin
        word_at[k] = (WORD_CMP_W'(base[BPOS_W-1:CB_LOG2]) + WORD_CMP_W'(k)) ==
            WORD_CMP_W'(i_word_idx);
      end
    end
  end

  for (genvar b = 0; b < HDR_BYTES_MAX; b++) begin : g_byte
    if (NEED[b]) begin : g_used
      localparam ita_pos_mask_t POSITIONS = ita_field_positions(CB, OFFSETS, b);
      localparam int unsigned WORD_STEP = b / CB;
      localparam int unsigned POS_STEP = b % CB;
      logic       carry;  // the byte lies one word further than WORD_STEP
      logic [7:0] value;

      // AND-OR multiplexer over the possible positions only, selected by the start bit that
      // puts header byte b at each.
      always_comb begin
        carry = 1'b0;
        for (int unsigned pos = 0; pos < CB; pos++) begin
          if ((POS_STEP != 0) && (pos + POS_STEP >= CB)) carry = carry | start_at[pos];
        end
        value = '0;
        for (int unsigned pos = 0; pos < CB; pos++) begin
          if (POSITIONS[pos] && start_at[(pos+CB-POS_STEP)%CB]) value = value | i_data[8*pos+:8];
        end
      end

      assign o_bytes[b]   = value;
      assign o_present[b] = carry ? word_at[WORD_STEP+1] : word_at[WORD_STEP];
    end else begin : g_unused
      assign o_bytes[b]   = '0;
      assign o_present[b] = 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (!(CB inside {16, 32, 64})) begin : g_check_width
    $error("%m: core width of %0d bytes is not supported", CB);
  end

endmodule
