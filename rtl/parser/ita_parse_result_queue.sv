// ita_parse_result_queue: output queue of the parser's results.
// Finished results enter from the chain end in packet order (at most one per slot). An empty
// queue offers the result in the cycle it leaves the chain (fall-through), and stores it only
// when the consumer does not take it then; otherwise results are offered from the queue head.
// Every result thus has the same latency from its packet's last parse word, whatever its
// headers, lane and length, while the consumer keeps up. When the queue would be full the
// chain and the issue stop (o_advance low, registered); they move again when the consumer
// takes a result.
// Latency: none while empty (the chain end's result through a 2:1 select). Handshakes:
// o_result valid/ready.
module ita_parse_result_queue #(
    parameter int unsigned DEPTH = ita_parse_pkg::PARSE_QUEUE_DEPTH
) (
    // Clock and reset
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // Chain
    output logic                       o_advance,       // registered: chain and issue may move
    input  logic                       i_push,          // a result leaves the chain (o_advance)
    input  ita_pkg::ita_parse_result_t i_result,
    // Results
    output logic                       o_result_valid,
    input  logic                       i_result_ready,
    output ita_pkg::ita_parse_result_t o_result
);

  import ita_pkg::*;

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  ita_parse_result_t               entry_r                                            [DEPTH];
  logic              [  PTR_W-1:0] wr_ptr_r;
  logic              [  PTR_W-1:0] rd_ptr_r;
  logic              [COUNT_W-1:0] count_r;
  logic              [COUNT_W-1:0] count_nxt;
  logic                            freeze_r;
  logic                            push;
  logic                            pop;
  logic                            empty;  // nothing stored: the chain end is offered
  logic                            store;  // the pushed result enters an entry
  logic                            take;  // the head entry leaves

  function automatic logic [PTR_W-1:0] ptr_inc(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    o_advance      = !freeze_r;
    empty          = (count_r == '0);
    push           = i_push && o_advance;
    o_result_valid = !empty || push;
    o_result       = empty ? i_result : entry_r[rd_ptr_r];
    pop            = o_result_valid && i_result_ready;
    store          = push && !(empty && i_result_ready);
    take           = pop && !empty;
    count_nxt      = count_r + COUNT_W'(store) - COUNT_W'(take);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      freeze_r <= 1'b0;
    end else begin
      if (store) wr_ptr_r <= ptr_inc(wr_ptr_r);
      if (take) rd_ptr_r <= ptr_inc(rd_ptr_r);
      count_r  <= count_nxt;
      // Stop the chain before a result could find the queue full: a register, so that the
      // advance tree into every stage starts at a flop.
      freeze_r <= (count_nxt == COUNT_W'(DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (store) entry_r[wr_ptr_r] <= i_result;
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (DEPTH < 2) begin : g_check_depth
    $error("%m: queue depth %0d below two", DEPTH);
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> (count_r < COUNT_W'(DEPTH)))
  else $error("%m: result pushed into a full queue");
  // The chain stops exactly while the queue is full (freeze_r is a copy for the fan-out).
  a_freeze_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) freeze_r == (count_r == COUNT_W'(DEPTH)))
  else $error("%m: chain stop flag and queue count disagree");
  // Result handshake: valid held with stable data until taken.
  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ))
  else $error("%m: result withdrawn or changed before it was taken");
`endif

endmodule
