// ita_parse_slot_reg: a register of the parser's stage chain: the data word and the slot, moved
// whenever the chain moves (i_advance). The slot's valid flags are reset; the word and the rest
// of the slot are written on every move, with or without a packet, so that the slot's valid
// flags (decided late in the cycle by the issue logic) do not fan out to the data and slot
// flops as an enable; the reset flags mask the copy until a packet is in.
// Latency: one cycle. No handshake: the register holds while i_advance is low.
module ita_parse_slot_reg #(
    parameter int unsigned CW = 512  // data word bits
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_advance,  // the chain moves one slot this cycle
    input logic [CW-1:0] i_data,
    input ita_parse_pkg::ita_parse_slot_t i_slot,
    output logic [CW-1:0] o_data,
    output ita_parse_pkg::ita_parse_slot_t o_slot
);

  import ita_parse_pkg::*;

  logic                     valid_a_r;
  logic                     valid_b_r;
  logic            [CW-1:0] data_r;
  ita_parse_slot_t          slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_a_r <= 1'b0;
      valid_b_r <= 1'b0;
    end else if (i_advance) begin
      valid_a_r <= i_slot.link_a.valid;
      valid_b_r <= i_slot.link_b.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      data_r <= i_data;
      slot_r <= i_slot;
    end
  end

  always_comb begin
    o_data              = data_r;
    o_slot              = slot_r;
    o_slot.link_a.valid = valid_a_r && slot_r.link_a.valid;
    o_slot.link_b.valid = valid_b_r && slot_r.link_b.valid;
  end

  if (CW < 1) begin : g_check_width
    $error("%m: CW must be at least 1");
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(
      o_slot
  ) && $stable(
      o_data
  ))
  else $error("%m: chain register changed while the chain stood");
`endif

endmodule
