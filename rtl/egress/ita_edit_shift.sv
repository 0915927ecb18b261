// ita_edit_shift: multi-stage byte rotator of the packet editor.
// Rotates a word of BYTES bytes towards higher byte positions by i_amount bytes (byte b moves
// to (b + i_amount) mod BYTES; byte 0 in bits 7:0). Amounts are multiples of STEP bytes: one
// stage per amount bit from log2(STEP) up, each a 2-to-1 multiplexer level (log2(BYTES / STEP)
// stages: four at 64 bytes, two at 16).
// Latency: combinational (the caller registers the result). Handshakes: none.
module ita_edit_shift #(
    parameter  int unsigned BYTES = 64,
    parameter  int unsigned STEP  = 4,
    localparam int unsigned AMT_W = $clog2(BYTES)
) (
    input  logic [BYTES*8-1:0] i_word,
    input  logic [  AMT_W-1:0] i_amount,  // bits below log2(STEP) are ignored
    output logic [BYTES*8-1:0] o_word
);

  localparam int unsigned W = BYTES * 8;
  localparam int unsigned LO = $clog2(STEP);
  localparam int unsigned STAGES = AMT_W - LO;

  if (BYTES < 2 * STEP || (1 << AMT_W) != BYTES || (1 << LO) != STEP) begin : g_check
    $error("%m: %0d bytes in steps of %0d not supported", BYTES, STEP);
  end

  logic [STAGES:0][W-1:0] stage;

  assign stage[0] = i_word;

  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    localparam int unsigned SH = 8 * (STEP << s);  // bits moved by this stage
    logic [W-1:0] rotated;

    assign rotated    = {stage[s][W-SH-1:0], stage[s][W-1:W-SH]};
    assign stage[s+1] = i_amount[LO+s] ? rotated : stage[s];
  end

  assign o_word = stage[STAGES];

  logic unused_amount;
  assign unused_amount = ^i_amount[LO-1:0];

endmodule
