// ita_parser: header parser of Itasca-ESW (Ethernet, 2 VLAN, 2 MPLS, IPv4/IPv6, 2 IPv6
// extension headers, TCP/UDP), the chain of per-protocol stages of the reference parser design
// ("Design Methodology of Configurable High Performance Packet Parser for FPGA", III.B-C).
// Input buffer (fall-through, registered ready) -> issue (packet tracking, same-stage collision
// hold) -> nine stages (ita_parse_stage, optional register per REG_MASK bit) -> result queue
// (constant latency). Every bus word also goes to the pass-through buffer when it is taken.
// Latency: ita_parse_latency(CFG, REG_MASK) cycles from the sop word's input handshake to
// o_result_valid, whatever the headers; a collision hold, a stall of the packet's words or
// result back-pressure add their cycles. Throughput: one packet per cycle.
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
  logic sop_issued;
  logic [CW-1:0] stage_data[PARSE_STAGES+1];
  ita_parse_slot_t stage_slot[PARSE_STAGES+1];

  ita_parse_issue #(
      .CFG(CFG)
  ) u_issue (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_in_valid  (in_valid),
      .o_in_take   (in_take),
      .i_in_data   (in_data),
      .i_in_side   (in_side),
      .i_fwd_room  (fwd_room),
      .i_advance   (advance),
      .o_data      (stage_data[0]),
      .o_slot      (stage_slot[0]),
      .o_sop_issued(sop_issued)
  );

  // ------------------------------------------------------------------------------------------
  // Stage chain, in ita_parse_stage_e order
  // ------------------------------------------------------------------------------------------

  for (genvar s = 0; s < PARSE_STAGES; s++) begin : g_stage
    ita_parse_stage #(
        .CFG  (CFG),
        .STAGE(ita_parse_stage_e'(s)),
        .REG  (((REG_MASK >> s) & 1) != 0)
    ) u_stage (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_advance(advance),
        .i_data   (stage_data[s]),
        .i_slot   (stage_slot[s]),
        .o_data   (stage_data[s+1]),
        .o_slot   (stage_slot[s+1])
    );
  end

  // ------------------------------------------------------------------------------------------
  // Result queue
  // ------------------------------------------------------------------------------------------

  // After the last stage only the finished packet's flags and fields are read; the data word,
  // the second packet's link and the owners end here.
  /* verilator lint_off UNUSEDSIGNAL */
  ita_parse_slot_t          end_slot;
  logic            [CW-1:0] end_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     end_push;

  always_comb begin
    end_slot = stage_slot[PARSE_STAGES];
    end_data = stage_data[PARSE_STAGES];
    end_push = end_slot.link_a.valid && end_slot.link_a.last;
  end

  ita_parse_result_queue #(
      .CFG     (CFG),
      .REG_MASK(REG_MASK)
  ) u_queue (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_advance     (advance),
      .i_token       (sop_issued),
      .i_push        (end_push),
      .i_result      (end_slot.fields_a),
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

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  localparam int unsigned LATENCY = ita_parse_latency(CFG, REG_MASK);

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

  // Simulation model of the port-level rules: a word is forwarded only after it was taken,
  // unchanged and in order; one result per sop, in bus order; and constant latency. A packet
  // stays clean while every move of the chain from its sop slot to its last slot issues one of
  // its words, and while the chain and the results never stop; a clean packet's result must be
  // finished when its token falls due and offered exactly LATENCY cycles after its sop slot.
  typedef struct {
    longint unsigned issued;  // cycle of the sop slot
    bit              clean;
    int unsigned     port;
    int unsigned     len;
  } pkt_rec_t;

  /* verilator lint_off BLKSEQ */
  logic            [BUS_W-1:0] word_q                                                           [$];
  pkt_rec_t                    pkt_q                                                            [$];
  longint unsigned             cycle;
  longint unsigned             n_popped;
  longint unsigned             n_pushed;
  longint unsigned             n_due;
  bit                          pending;  // a packet's sop slot is issued, its last slot not yet
  bit                          offered;  // the head result was offered in an earlier cycle
  pkt_rec_t                    rec;
  int                          due_idx;
  bit                          due_clean;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_q.delete();
      pkt_q.delete();
      cycle    = 0;
      n_popped = 0;
      n_pushed = 0;
      n_due    = 0;
      pending  = 1'b0;
      offered  = 1'b0;
    end else begin
      // Pass-through order and contents.
      if (in_take) word_q.push_back(in_word);
      if (o_bus_valid && i_bus_ready) begin
        assert (word_q.size() != 0 && word_q[0] == fwd_word)
        else $error("%m: forwarded word differs from the taken word");
        if (word_q.size() != 0) void'(word_q.pop_front());
      end
      // Stalls of the packet being issued, then its slot.
      if (advance && pending && !(stage_slot[0].link_a.valid && !stage_slot[0].link_a.sop)
          && pkt_q.size() != 0) begin
        pkt_q[pkt_q.size()-1].clean = 1'b0;
      end
      if (sop_issued) begin
        rec.issued = cycle;
        rec.clean  = 1'b1;
        rec.port   = 32'(in_side.sop_port);
        rec.len    = 32'(in_side.sop_len);
        pkt_q.push_back(rec);
      end
      if (advance && stage_slot[0].link_b.valid) begin
        pending = 1'b1;
      end else if (advance && stage_slot[0].link_a.valid) begin
        pending = !stage_slot[0].link_a.last;
      end
      // Anything that stops the chain or the results delays every packet inside.
      if (!advance || (o_result_valid && !i_result_ready)) begin
        foreach (pkt_q[k]) pkt_q[k].clean = 1'b0;
      end
      // A clean packet's result is finished when its token falls due.
      if (advance && end_push) n_pushed++;
      if (u_queue.due_inc) begin
        due_idx   = int'(n_due - n_popped);
        due_clean = (due_idx < pkt_q.size()) && pkt_q[due_idx].clean;
        assert (n_pushed > n_due || !due_clean)
        else $error("%m: result of an unstalled packet not finished when due");
        // Older results still waiting to be taken delay this one's offer.
        if (due_clean && (n_due > n_popped + ((o_result_valid && i_result_ready) ? 1 : 0))) begin
          pkt_q[due_idx].clean = 1'b0;
        end
        n_due++;
      end
      // Offer: constant latency of a clean packet.
      if (o_result_valid && !offered && pkt_q.size() != 0) begin
        assert (!pkt_q[0].clean || (cycle - pkt_q[0].issued == longint'(LATENCY)))
        else $error("%m: latency %0d, expected %0d", cycle - pkt_q[0].issued, LATENCY);
      end
      offered = o_result_valid && !i_result_ready;
      // Result order: the n-th result belongs to the n-th packet taken.
      if (o_result_valid && i_result_ready) begin
        assert (pkt_q.size() != 0 && pkt_q[0].port == 32'(o_result.src_port)
                && pkt_q[0].len == 32'(o_result.frame_len))
        else $error("%m: result out of packet order");
        if (pkt_q.size() != 0) void'(pkt_q.pop_front());
        n_popped++;
      end
      cycle++;
    end
  end
  /* verilator lint_on BLKSEQ */
`endif

endmodule
