// ita_parser: header parser of Itasca-ESW (Ethernet, 2 VLAN, 2 MPLS, IPv4/IPv6, 2 IPv6
// extension headers, TCP/UDP), the chain of per-protocol stages of the reference parser design
// ("Design Methodology of Configurable High Performance Packet Parser for FPGA", III.B-C).
// Input buffer (fall-through, registered ready) -> issue (packet tracking) -> nine stages
// (ita_parse_stage, two packets per slot, optional register per REG_MASK bit) -> result queue.
// Every bus word also goes to the pass-through buffer when it is taken.
// Latency: ita_parse_latency(REG_MASK) cycles from the input handshake of the packet's last
// parse word to o_result_valid, whatever the headers; a stall of the chain or result
// back-pressure add their cycles. Throughput: one word per cycle, shared words included.
// Handshakes: i_bus valid/ready (o_bus_ready registered); o_bus valid/ready, registered, in
// order, unchanged; o_result valid/ready, one per packet in bus order. i_result_ready low
// fills the result queue, then stops the chain and the input; i_bus_ready low stops taking
// input words while the chain keeps finishing the packets inside it.
module ita_parser #(
    parameter  ita_pkg::ita_cfg_t CFG      = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter  int unsigned       REG_MASK = CFG.parser_reg_mask,
    localparam int unsigned       CW       = ita_pkg::ita_core_bits(CFG)
) (
    // Clock and reset
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // Core packet bus in (from the ingress aggregator), valid/ready
    input  logic                                i_bus_valid,
    output logic                                o_bus_ready,
    input  logic                       [CW-1:0] i_bus_data,
    input  ita_pkg::ita_bus_side_t              i_bus_side,
    // Core packet bus out (pass-through, unchanged, in order) to the buffer manager
    output logic                                o_bus_valid,
    input  logic                                i_bus_ready,
    output logic                       [CW-1:0] o_bus_data,
    output ita_pkg::ita_bus_side_t              o_bus_side,
    // Parse results, one per packet in bus order, valid/ready
    output logic                                o_result_valid,
    input  logic                                i_result_ready,
    output ita_pkg::ita_parse_result_t          o_result
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned SIDE_W = $bits(ita_bus_side_t);
  localparam int unsigned BUS_W = CW + SIDE_W;

  // ------------------------------------------------------------------------------------------
  // Input buffer: registered ready towards the aggregator, no latency while empty
  // ------------------------------------------------------------------------------------------

  logic                      in_valid;
  logic                      in_take;
  logic          [   CW-1:0] in_data;
  ita_bus_side_t             in_side;
  logic          [BUS_W-1:0] in_word;

  ita_parse_in_buf #(
      .WIDTH(BUS_W)
  ) u_in_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_bus_valid),
      .o_ready(o_bus_ready),
      .i_data ({i_bus_side, i_bus_data}),
      .o_valid(in_valid),
      .i_ready(in_take),
      .o_data (in_word)
  );

  always_comb begin
    in_data = in_word[CW-1:0];
    in_side = ita_bus_side_t'(in_word[BUS_W-1:CW]);
  end

  // ------------------------------------------------------------------------------------------
  // Pass-through buffer: every word as it is taken
  // ------------------------------------------------------------------------------------------

  logic             fwd_room;
  logic [BUS_W-1:0] fwd_word;

  ita_skid_buffer #(
      .WIDTH(BUS_W)
  ) u_fwd_buf (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_take),
      .o_ready(fwd_room),
      .i_data (in_word),
      .o_valid(o_bus_valid),
      .i_ready(i_bus_ready),
      .o_data (fwd_word)
  );

  always_comb begin
    o_bus_data = fwd_word[CW-1:0];
    o_bus_side = ita_bus_side_t'(fwd_word[BUS_W-1:CW]);
  end

  // ------------------------------------------------------------------------------------------
  // Issue
  // ------------------------------------------------------------------------------------------

  logic advance;  // the chain moves one slot (the result queue has room)
  logic [CW-1:0] stage_data[PARSE_STAGES+1];
  ita_parse_slot_t stage_slot[PARSE_STAGES+1];
  ita_parse_hdr_t stage_hdr[PARSE_STAGES];  // each stage's link_a header bytes

  ita_parse_issue #(
      .CFG(CFG)
  ) u_issue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_in_valid(in_valid),
      .o_in_take (in_take),
      .i_in_data (in_data),
      .i_in_side (in_side),
      .i_fwd_room(fwd_room),
      .i_advance (advance),
      .o_data    (stage_data[0]),
      .o_slot    (stage_slot[0])
  );

  // ------------------------------------------------------------------------------------------
  // Stage chain, in ita_parse_stage_e order
  // ------------------------------------------------------------------------------------------

  for (genvar s = 0; s < PARSE_STAGES; s++) begin : g_stage
    ita_parse_stage #(
        .CFG        (CFG),
        .STAGE      (ita_parse_stage_e'(s)),
        .REG        (ita_parse_out_reg(REG_MASK, ita_parse_stage_e'(s))),
        .EXTRACT_REG(ita_parse_extract_reg(REG_MASK, ita_parse_stage_e'(s))),
        .LATE_POS   (ita_parse_late_pos(REG_MASK, ita_parse_stage_e'(s)))
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(advance),
        .i_data   (stage_data[s]),
        .i_slot   (stage_slot[s]),
        .o_data   (stage_data[s+1]),
        .o_slot   (stage_slot[s+1]),
        .o_hdr_a  (stage_hdr[s])
    );
  end

  // Only STAGE_L3's header bytes are read: by the IPv4 checksum beside the chain.
  /* verilator lint_off UNUSEDSIGNAL */
  ita_parse_hdr_t unused_hdr[PARSE_STAGES];
  /* verilator lint_on UNUSEDSIGNAL */
  always_comb begin
    for (int unsigned s = 0; s < PARSE_STAGES; s++) unused_hdr[s] = stage_hdr[s];
  end

  logic cksum_ok;  // in step with the slot leaving the last stage

  ita_parse_cksum #(
      .REG_MASK(REG_MASK)
  ) u_cksum (
      .i_clk    (i_clk),
      .i_advance(advance),
      .i_hdr    (stage_hdr[STAGE_L3]),
      .o_sum_ok (cksum_ok)
  );

  // ------------------------------------------------------------------------------------------
  // Result queue
  // ------------------------------------------------------------------------------------------

  // After the last stage only the finished packet's flags and fields are read; the data word
  // and the second packet's link end here.
  /* verilator lint_off UNUSEDSIGNAL */
  ita_parse_slot_t            end_slot;
  logic              [CW-1:0] end_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       end_push;
  ita_parse_result_t          end_result;

  always_comb begin
    end_slot                  = stage_slot[PARSE_STAGES];
    end_data                  = stage_data[PARSE_STAGES];
    end_push                  = end_slot.link_a.valid && end_slot.link_a.last;
    // The checksum applies to a parsed IPv4 header only.
    end_result                = end_slot.fields_a;
    end_result.ipv4_cksum_bad = end_slot.fields_a.presence[PRES_IPV4] && !cksum_ok;
  end

  ita_parse_result_queue #(
      .DEPTH(ita_parse_queue_depth(CFG.core_bytes))
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_advance     (advance),
      .i_push        (end_push),
      .i_result      (end_result),
      .o_result_valid(o_result_valid),
      .i_result_ready(i_result_ready),
      .o_result      (o_result)
  );

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if ((REG_MASK >> PARSE_STAGES) != 0) begin : g_check_mask
    $error("%m: REG_MASK 0x%0h has bits above stage %0d", REG_MASK, PARSE_STAGES - 1);
  end
  for (genvar s = 0; s < PARSE_STAGES; s++) begin : g_check_place
    if (ita_parse_place_conflict(ita_parse_stage_e'(s))) begin : g_conflict
      $error("%m: two boundary registers placed inside stage %0d", s);
    end
  end
  if (ita_parse_reg_place(
          ita_parse_stage_e'(PARSE_STAGES - 1)
      ) == REG_AFTER_NEXT_EXTRACTOR) begin : g_check_last_place
    $error("%m: the last stage's register cannot follow a next stage");
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Input handshake (checked on the aggregator): valid held, word stable until taken.
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_bus_valid && !o_bus_ready |=> i_bus_valid && $stable(
      i_bus_data
  ) && $stable(
      i_bus_side
  ))
  else $error("%m: input word withdrawn or changed before it was taken");

  // Pass-through handshake: valid held, word stable until taken.
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_bus_valid && !i_bus_ready |=> o_bus_valid && $stable(
      o_bus_data
  ) && $stable(
      o_bus_side
  ))
  else $error("%m: output word withdrawn or changed before it was taken");

  // Result handshake: valid held, result stable until taken.
  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ))
  else $error("%m: result withdrawn or changed before it was taken");

`endif

endmodule
