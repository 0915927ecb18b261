// ita_parser_checker: simulation model of the header parser's port-level rules, bound into
// every ita_parser instance (dv/parser/ita_parser_bind.sv). Checks that every forwarded word
// equals the word taken from the input, in order; that the n-th result belongs to the n-th
// packet taken (port, length and tag); and the constant latency of the header parser
// chapter's "Register mask and latency": a result is offered exactly
// ita_parse_latency(REG_MASK) cycles after its packet's last parse word was issued, unless the
// chain stood or a result waited for the consumer in between, or an older result was still
// queued when it entered the queue (each adds its cycles).
// Passive: drives nothing.
module ita_parser_checker #(
    parameter  ita_pkg::ita_cfg_t CFG      = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter  int unsigned       REG_MASK = CFG.parser_reg_mask,
    localparam int unsigned       CW       = ita_pkg::ita_core_bits(CFG),
    localparam int unsigned       BUS_W    = CW + $bits(ita_pkg::ita_bus_side_t)
) (
    input logic                                       i_clk,
    input logic                                       i_rst_n,
    // Input word taken by the issue logic
    input logic                                       i_in_take,
    input logic                           [BUS_W-1:0] i_in_word,
    // Pass-through output
    input logic                                       i_fwd_valid,
    input logic                                       i_fwd_ready,
    input logic                           [BUS_W-1:0] i_fwd_word,
    // Chain entry
    input logic                                       i_advance,
    input ita_parse_pkg::ita_parse_slot_t             i_issue_slot,
    // Results
    input logic                                       i_result_valid,
    input logic                                       i_result_ready,
    input ita_pkg::ita_parse_result_t                 i_result
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned LATENCY = ita_parse_latency(REG_MASK);

  typedef struct {
    int unsigned     port;
    int unsigned     len;
    int unsigned     tag;
    bit              last_seen;   // the packet's last parse word has been issued
    longint unsigned last_cycle;  // ... in this cycle
    bit              clean;       // nothing delayed its result since then
  } pkt_rec_t;

  /* verilator lint_off BLKSEQ */
  logic            [BUS_W-1:0] word_q                                                      [$];
  pkt_rec_t                    pkt_q                                                       [$];
  longint unsigned             cycle;
  bit                          offered;  // the head result was offered in an earlier cycle
  ita_bus_side_t               in_side;
  pkt_rec_t                    rec;
  bit                          found;

  assign in_side = ita_bus_side_t'(i_in_word[BUS_W-1:CW]);

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_q.delete();
      pkt_q.delete();
      cycle   = 0;
      offered = 1'b0;
    end else begin
      // Pass-through order and contents.
      if (i_in_take) word_q.push_back(i_in_word);
      if (i_fwd_valid && i_fwd_ready) begin
        assert (word_q.size() != 0 && word_q[0] == i_fwd_word)
        else $error("%m: forwarded word differs from the taken word");
        if (word_q.size() != 0) void'(word_q.pop_front());
      end
      // A chain that stands or a result that waits delays every finished packet behind it.
      if (!i_advance || (i_result_valid && !i_result_ready)) begin
        foreach (pkt_q[k]) pkt_q[k].clean = 1'b0;
      end
      // Packets in bus order; the last parse words are issued in the same order.
      if (i_in_take && in_side.sop) begin
        rec.port       = 32'(in_side.sop_port);
        rec.len        = 32'(in_side.sop_len);
        rec.tag        = 32'(in_side.sop_tag);
        rec.last_seen  = 1'b0;
        rec.clean      = 1'b1;
        rec.last_cycle = 0;
        pkt_q.push_back(rec);
      end
      if (i_advance && i_issue_slot.link_a.valid && i_issue_slot.link_a.last) begin
        found = 1'b0;
        foreach (pkt_q[k]) begin
          if (!found && !pkt_q[k].last_seen) begin
            pkt_q[k].last_seen  = 1'b1;
            pkt_q[k].last_cycle = cycle;
            found               = 1'b1;
          end
        end
        assert (found)
        else $error("%m: last parse word of no packet");
      end
      // Offer: constant latency of a clean packet.
      if (i_result_valid && !offered) begin
        assert (pkt_q.size() != 0 && pkt_q[0].last_seen)
        else $error("%m: result offered before its packet's last parse word");
        if (pkt_q.size() != 0 && pkt_q[0].last_seen && pkt_q[0].clean) begin
          assert (cycle - pkt_q[0].last_cycle == longint'(LATENCY))
          else
            $error(
                "%m: latency %0d from the last parse word, expected %0d",
                cycle - pkt_q[0].last_cycle,
                LATENCY
            );
        end
      end
      // A result leaves the chain LATENCY cycles after its last parse word and is offered then
      // only if no older result is still in the queue at the start of that cycle (checked
      // before this cycle's pop); otherwise it waits in the queue (a backlog of earlier waits).
      foreach (pkt_q[k]) begin
        if (k != 0 && pkt_q[k].last_seen && (cycle - pkt_q[k].last_cycle == longint'(LATENCY)))
          pkt_q[k].clean = 1'b0;
      end
      offered = i_result_valid && !i_result_ready;
      // Result order: the n-th result belongs to the n-th packet taken.
      if (i_result_valid && i_result_ready) begin
        assert (pkt_q.size() != 0 && pkt_q[0].port == 32'(i_result.src_port)
                && pkt_q[0].len == 32'(i_result.frame_len) && pkt_q[0].tag == 32'(i_result.tag))
        else $error("%m: result out of packet order");
        if (pkt_q.size() != 0) void'(pkt_q.pop_front());
      end
      cycle++;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
