// ita_parse_in_buf: input buffer of the parser: two entries, registered ready, fall-through.
// While the buffer is empty an arriving word is offered at the output in the same cycle, so
// the buffer adds no latency; a word that the parser does not take is stored. o_ready is a
// register, high while at most one entry is held after the cycle, so a word offered while
// ready is always stored and the aggregator never sees a combinational path from the parser.
// Handshakes: valid/ready on both sides (AXI4-Stream rules).
module ita_parse_in_buf #(
    parameter int unsigned WIDTH = 8
) (
    // Clock and reset
    input  logic             i_clk,
    input  logic             i_rst_n,
    // Write side (from the bus)
    input  logic             i_valid,
    output logic             o_ready,  // registered
    input  logic [WIDTH-1:0] i_data,
    // Read side (to the issue)
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  localparam int unsigned DEPTH = 2;

  logic [WIDTH-1:0] entry_r                                            [DEPTH];
  logic             wr_ptr_r;
  logic             rd_ptr_r;
  logic [      1:0] count_r;
  logic             ready_r;

  logic             stored;  // a stored entry is offered at the output
  logic             accept;  // the arriving word is handed over
  logic             write;  // the arriving word is stored
  logic             read;  // the output takes a stored entry
  logic [      1:0] count_nxt;

  always_comb begin
    stored    = (count_r != '0);
    accept    = i_valid && ready_r;
    o_valid   = stored || accept;
    o_data    = stored ? entry_r[rd_ptr_r] : i_data;
    o_ready   = ready_r;
    read      = stored && i_ready;
    // A word taken at the output in its own cycle is not stored.
    write     = accept && (stored || !i_ready);
    count_nxt = count_r + {1'b0, write} - {1'b0, read};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= 1'b0;
      rd_ptr_r <= 1'b0;
      count_r  <= '0;
      ready_r  <= 1'b0;
    end else begin
      if (write) wr_ptr_r <= !wr_ptr_r;
      if (read) rd_ptr_r <= !rd_ptr_r;
      count_r <= count_nxt;
      ready_r <= (count_nxt < 2'(DEPTH));
    end
  end

  always_ff @(posedge i_clk) begin
    if (write) entry_r[wr_ptr_r] <= i_data;
  end

  // ------------------------------------------------------------------------------------------
  // Elaboration checks
  // ------------------------------------------------------------------------------------------

  if (WIDTH < 1) begin : g_check_width
    $error("%m: WIDTH must be at least 1");
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) write |-> (count_r < 2'(DEPTH)) || read)
  else $error("%m: write into a full buffer");
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= 2'(DEPTH))
  else $error("%m: buffer count out of range");
  // The aggregator holds a refused word.
  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ))
  else $error("%m: input word withdrawn or changed before it was taken");
  // A stored word stays offered until taken.
  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    stored && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("%m: stored word withdrawn or changed before it was taken");
  // Ready is high whenever at most one entry is held (from the second cycle out of reset).
  a_ready_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (count_r < 2'(DEPTH)) && $past(
      i_rst_n
  ) |-> o_ready)
  else $error("%m: ready low with room");
`endif

endmodule
