// ita_buffer_free_list: free list of the rows of one packet-buffer bank.
// Out of reset every row is free without any RAM initialisation: a counter hands out the rows
// never used since reset (0, 1, ... ROWS-1) first; returned rows go into an ita_fifo_sync of
// ROWS entries (an ita_ram_1r1w when larger than the flop limit) and are handed out after the
// counter is exhausted.
// Handshakes: o_valid/o_row show the next free row (registers); i_pop (only with o_valid)
// takes it. i_push/i_push_row return a row; the caller never returns a row that is free
// (checked by the buffer manager's ownership assertion). One push and one pop per cycle.
// o_count and o_zero are registered and count a row from the cycle after its push until the
// cycle after its pop. A returned row may take up to three cycles to show on o_valid.
module ita_buffer_free_list #(
    parameter  int unsigned ROWS    = 8192,
    localparam int unsigned ROW_W   = $clog2(ROWS),
    localparam int unsigned COUNT_W = $clog2(ROWS + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    // returned rows
    input  logic               i_push,
    input  logic [  ROW_W-1:0] i_push_row,
    // allocation
    output logic               o_valid,
    output logic [  ROW_W-1:0] o_row,
    input  logic               i_pop,
    // free rows of the bank
    output logic [COUNT_W-1:0] o_count,
    output logic               o_zero
);

  if (ROWS < 2 || (ROWS & (ROWS - 1)) != 0) begin : g_check_rows
    $error("%m: ROWS (%0d) must be a power of two of at least 2", ROWS);
  end

  // ------------------------------------------------------------------------------------------
  // Rows never used since reset
  // ------------------------------------------------------------------------------------------

  logic [COUNT_W-1:0] fresh_r;  // next never-used row; ROWS when all were used
  logic               fresh_left_r;  // fresh_r < ROWS
  logic               fresh_pop;
  logic [COUNT_W-1:0] fresh_nxt;

  assign fresh_pop = i_pop && fresh_left_r;
  assign fresh_nxt = fresh_r + COUNT_W'(fresh_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r      <= '0;
      fresh_left_r <= 1'b1;
    end else begin
      fresh_r      <= fresh_nxt;
      fresh_left_r <= (fresh_nxt != COUNT_W'(ROWS));
    end
  end

  // ------------------------------------------------------------------------------------------
  // Returned rows
  // ------------------------------------------------------------------------------------------

  logic               fifo_full;
  logic               fifo_valid;
  logic [  ROW_W-1:0] fifo_row;
  logic               fifo_pop;
  logic               unused_fifo_almost_full;
  logic               unused_fifo_empty;
  logic [COUNT_W-1:0] unused_fifo_count;

  assign fifo_pop = i_pop && !fresh_left_r;

  ita_fifo_sync #(
      .WIDTH(ROW_W),
      .DEPTH(ROWS)
  ) u_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_push),
      .i_data       (i_push_row),
      .o_full       (fifo_full),
      .o_almost_full(unused_fifo_almost_full),
      .o_valid      (fifo_valid),
      .o_data       (fifo_row),
      .i_pop        (fifo_pop),
      .o_empty      (unused_fifo_empty),
      .o_count      (unused_fifo_count)
  );

  // The never-used rows go first: the FIFO output is looked at only once they are gone.
  assign o_valid = fresh_left_r || fifo_valid;
  assign o_row   = fresh_left_r ? fresh_r[ROW_W-1:0] : fifo_row;

  // ------------------------------------------------------------------------------------------
  // Free-row count
  // ------------------------------------------------------------------------------------------

  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;

  always_comb begin
    count_nxt = count_r;
    if (i_push && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (i_pop && !i_push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= COUNT_W'(ROWS);
      o_zero  <= 1'b0;
    end else begin
      count_r <= count_nxt;
      o_zero  <= (count_nxt == '0);
    end
  end

  assign o_count = count_r;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid;
  endproperty
  a_pop_valid :
  assert property (p_pop_valid)
  else $error("%m: pop of an empty free list");

  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> !fifo_full && (count_r != COUNT_W'(ROWS) || i_pop);
  endproperty
  a_push_room :
  assert property (p_push_room)
  else $error("%m: row returned to a full free list");

  property p_count_range;
    @(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(ROWS);
  endproperty
  a_count_range :
  assert property (p_count_range)
  else $error("%m: free count %0d above ROWS", count_r);

  // A visible free row is counted.
  property p_valid_counted;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> (count_r != '0);
  endproperty
  a_valid_counted :
  assert property (p_valid_counted)
  else $error("%m: free row shown with a zero count");
`endif

endmodule
