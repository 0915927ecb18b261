// ita_parse_result_queue: output queue of the parser's results, with constant latency.
// Finished results enter from the chain end in packet order. A packet's result is offered
// (o_result_valid) when it is both finished and due: a token issued with the packet's sop
// slot runs through a delay line as long as the chain plus the later words of the parse depth
// (words - 1 + stage registers), so every result is offered the same number of cycles after
// its sop slot, whatever its headers, lane and length; a result finished late (its words were
// stalled) is offered as soon as it is finished. When the queue is full the chain and the
// issue stop (o_advance low, registered); the queue is deep enough that a full queue always
// holds a due result, so it drains whenever the consumer is ready.
// Latency: the result register adds one cycle. Handshakes: o_result valid/ready.
module ita_parse_result_queue #(
    parameter ita_pkg::ita_cfg_t CFG      = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter int unsigned       REG_MASK = CFG.parser_reg_mask
) (
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Chain
    output logic                       o_advance,       // registered: chain and issue may move
    input  logic                       i_token,         // a sop slot was issued (o_advance high)
    input  logic                       i_push,          // a result leaves the chain (o_advance)
    input  ita_pkg::ita_parse_result_t i_result,
    // Results
    output logic                       o_result_valid,
    input  logic                       i_result_ready,
    output ita_pkg::ita_parse_result_t o_result
);

  import ita_pkg::*;
  import ita_parse_pkg::*;

  localparam int unsigned DEPTH = ita_parse_queue_depth(CFG);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned TOKEN_DELAY = ita_parse_words(CFG) - 1 + ita_parse_reg_count(REG_MASK);
  localparam int unsigned DUE_MAX = TOKEN_DELAY + DEPTH + 1;
  localparam int unsigned DUE_W = $clog2(DUE_MAX + 1);

  // ------------------------------------------------------------------------------------------
  // Due tokens
  // ------------------------------------------------------------------------------------------

  logic [TOKEN_DELAY-1:0] token_r;  // token k: a sop slot issued k + 1 moves ago
  logic [      DUE_W-1:0] due_r;  // results due and not yet taken
  logic                   due_inc;
  logic                   pop;

  always_comb begin
    due_inc = o_advance && token_r[TOKEN_DELAY-1];
    pop     = o_result_valid && i_result_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_r <= '0;
      due_r   <= '0;
    end else begin
      if (o_advance) token_r <= TOKEN_DELAY'({token_r, i_token});
      due_r <= due_r + DUE_W'(due_inc) - DUE_W'(pop);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Queue
  // ------------------------------------------------------------------------------------------

  ita_parse_result_t               entry_r   [DEPTH];
  logic              [  PTR_W-1:0] wr_ptr_r;
  logic              [  PTR_W-1:0] rd_ptr_r;
  logic              [COUNT_W-1:0] count_r;
  logic              [COUNT_W-1:0] count_nxt;
  logic                            freeze_r;
  logic                            push;

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    o_advance      = !freeze_r;
    push           = i_push && o_advance;
    count_nxt      = count_r + COUNT_W'(push) - COUNT_W'(pop);
    o_result_valid = (count_r != '0) && (due_r != '0);
    o_result       = entry_r[rd_ptr_r];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      freeze_r <= 1'b0;
    end else begin
      if (push) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (pop) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r  <= count_nxt;
      // Stop the chain before a result could find the queue full.
      freeze_r <= (count_nxt == COUNT_W'(DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) entry_r[wr_ptr_r] <= i_result;
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (TOKEN_DELAY < 1) begin : g_check_delay
    $error("%m: token delay %0d below one", TOKEN_DELAY);
  end
  if (DEPTH < 2) begin : g_check_depth
    $error("%m: queue depth %0d below two", DEPTH);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> (count_r < COUNT_W'(DEPTH)))
  else $error("%m: result pushed into a full queue");
  a_due_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !(due_inc && !pop && (due_r == DUE_W'(DUE_MAX))) && !(pop && !due_inc && (due_r == '0)))
  else $error("%m: due count out of range");
  // A full queue holds a due result, so the chain is never stopped for good.
  a_full_drains :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freeze_r |-> (due_r != '0))
  else $error("%m: queue full of results that are not due");
  a_token_when_moving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_token |-> o_advance)
  else $error("%m: slot issued while the chain stood");
  // Result handshake: valid held with stable data until taken.
  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ))
  else $error("%m: result withdrawn or changed before it was taken");
`endif

endmodule
