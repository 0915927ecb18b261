// ita_em_hash: bucket index of a 60-bit MAC/VLAN key, the low OUT_W bits of a CRC-32 with
// polynomial POLY (ita_em_pkg::em_crc: all-ones start, key bit 59 first, no reflection, no
// final inversion). The CRC is linear in the key, so every output bit is the XOR of a fixed
// set of key bits and a constant; both are computed at elaboration from ita_em_pkg::em_crc,
// and the logic is one XOR tree per output bit (at most 60 inputs, about six XOR2 levels).
// Latency: combinational. No handshake.
module ita_em_hash #(
    parameter logic        [31:0] POLY  = ita_em_pkg::EM_POLY_CRC32,
    parameter int unsigned        OUT_W = 11
) (
    // key in, bucket index out
    input  ita_pkg::ita_mac_key_t             i_key,
    output logic                  [OUT_W-1:0] o_hash
);

  if (OUT_W < 1 || OUT_W > 32) begin : g_check_out_w
    $error("%m: OUT_W (%0d) must be within 1..32", OUT_W);
  end

  for (genvar out_bit = 0; out_bit < OUT_W; out_bit++) begin : g_out_bit
    localparam logic [ita_em_pkg::EM_KEY_W-1:0] TAPS = ita_em_pkg::em_crc_taps(POLY, out_bit);
    localparam logic INVERT = ita_em_pkg::em_crc_invert(POLY, out_bit);
    assign o_hash[out_bit] = (^(i_key & TAPS)) ^ INVERT;
  end

endmodule
