// ita_parse_cksum: IPv4 header checksum of the parser, verified beside the stage chain.
// Takes the link_a packet's L3 header bytes from STAGE_L3 (as its decoder saw them) and gives,
// in step with the slot leaving the last stage, whether the one's-complement sum of the
// header's IHL * 2 16-bit words is 0xFFFF (RFC 791). The work is split over the stage
// boundaries after STAGE_L3: the words beyond IHL masked in the L3 cycle, the sums of the two
// halves of the words in the EXT0 cycle, their sum, the end-around fold and the compare in the
// EXT1 cycle;
// each boundary has a register exactly where REG_MASK places one in the chain, moving with
// i_advance, so the flag meets its own slot. The sum is meaningful for a packet whose IPv4
// header was parsed in its last slot; the parser applies it to those only.
// Latency: the chain's, from STAGE_L3 to the chain end. No handshake.
module ita_parse_cksum #(
    parameter int unsigned REG_MASK = ita_pkg::PARSER_REG_MASK_EDGE
) (
    // Clock and chain movement
    input  logic                          i_clk,
    input  logic                          i_advance,  // the chain moves one slot this cycle
    // STAGE_L3: header bytes of the link_a packet
    input  ita_parse_pkg::ita_parse_hdr_t i_hdr,
    // Chain end: the header's checksum is correct
    output logic                          o_sum_ok
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned WORDS = IPV4_MAX_BYTES / 2;  // 16-bit words of the longest header
  localparam int unsigned SUM_W = 16 + $clog2(WORDS);  // no overflow of the plain sum
  localparam int unsigned HALF_WORDS = WORDS / 2;
  localparam int unsigned HALF_W = 16 + $clog2(HALF_WORDS);  // no overflow of a half's sum
  localparam int unsigned FOLD_W = 17;

  function automatic bit reg_after(ita_parse_stage_e stage);
    return ((REG_MASK >> stage) & 1) != 0;
  endfunction

  typedef logic [WORDS-1:0][15:0] ita_cksum_words_t;

  // ------------------------------------------------------------------------------------------
  // STAGE_L3 cycle: the header's words, those past IHL * 4 bytes zero
  // ------------------------------------------------------------------------------------------

  logic             [3:0] ihl;
  ita_cksum_words_t       words_l3;
  ita_cksum_words_t       words;

  always_comb begin
    ihl = i_hdr[0][3:0];
    for (int unsigned w = 0; w < WORDS; w++) begin
      words_l3[w] = (w < 2 * 32'(ihl)) ? {i_hdr[2*w], i_hdr[2*w+1]} : 16'd0;
    end
  end

  ita_parse_opt_reg #(
      .WIDTH($bits(ita_cksum_words_t)),
      .REG  (reg_after(STAGE_L3))
  ) u_reg_l3 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_data   (words_l3),
      .o_data   (words)
  );

  // ------------------------------------------------------------------------------------------
  // STAGE_EXT0 cycle: the plain sums of the two halves of the words (two multi-operand adders
  // of 15 words each: a carry-save tree and one carry chain; one tree of 30 words is a level
  // deeper than the cycle holds in Lab-min)
  // ------------------------------------------------------------------------------------------

  logic [1:0][HALF_W-1:0] half_ext0;
  logic [1:0][HALF_W-1:0] half;

  always_comb begin
    half_ext0 = '0;
    for (int unsigned w = 0; w < HALF_WORDS; w++) begin
      half_ext0[0] = half_ext0[0] + HALF_W'(words[w]);
      half_ext0[1] = half_ext0[1] + HALF_W'(words[HALF_WORDS+w]);
    end
  end

  ita_parse_opt_reg #(
      .WIDTH(2 * HALF_W),
      .REG  (reg_after(STAGE_EXT0))
  ) u_reg_ext0 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_data   (half_ext0),
      .o_data   (half)
  );

  // ------------------------------------------------------------------------------------------
  // STAGE_EXT1 cycle: the plain sum of the halves, then one end-around fold. The fold is at most
  // 0xFFFF + 0x1F; its own carry is set only with low bits of at most 0x1E, so the
  // one's-complement sum is 0xFFFF exactly when the fold is 0x0FFFF, and no second fold is
  // needed.
  // ------------------------------------------------------------------------------------------

  logic [ SUM_W-1:0] sum;
  logic [FOLD_W-1:0] fold;
  logic              ok_ext1;
  logic              ok_l4;
  logic              ok_end;

  always_comb begin
    sum     = SUM_W'(half[0]) + SUM_W'(half[1]);
    fold    = FOLD_W'(sum[15:0]) + FOLD_W'(sum[SUM_W-1:16]);
    ok_ext1 = (fold == FOLD_W'(16'hFFFF));
  end

  ita_parse_opt_reg #(
      .WIDTH(1),
      .REG  (reg_after(STAGE_EXT1))
  ) u_reg_ext1 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_data   (ok_ext1),
      .o_data   (ok_l4)
  );

  // STAGE_L4 cycle: nothing left; the flag follows the last stage's register.
  ita_parse_opt_reg #(
      .WIDTH(1),
      .REG  (reg_after(STAGE_L4))
  ) u_reg_l4 (
      .i_clk    (i_clk),
      .i_advance(i_advance),
      .i_data   (ok_l4),
      .o_data   (ok_end)
  );

  assign o_sum_ok = ok_end;

  // Only the IPv4 header's bytes are read (the IPv4 maximum is the extractor's width).
  if (HDR_BYTES_MAX != IPV4_MAX_BYTES) begin : g_check_width
    $error("%m: header width %0d is not the IPv4 maximum", HDR_BYTES_MAX);
  end
  if (2 * HALF_WORDS != WORDS) begin : g_check_halves
    $error("%m: %0d words do not split into two halves", WORDS);
  end

endmodule
