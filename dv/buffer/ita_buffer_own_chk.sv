// ita_buffer_own_chk: checker bound into ita_buffer_manager from the testbench (it drives
// nothing). Cell ownership: a map of every cell, set when the allocator pops the cell's row
// from its bank's free list and cleared when the cell is pushed back; a cell is allocated only
// when free and returned only when allocated, and the allocated cells plus the two banks' free
// counts always make the whole buffer, so no cell is lost or duplicated. Bank choice (buffer
// manager chapter, "Bank choice rule"): in a cycle where both banks can take the write (not
// blocked, a free row shown), the cell goes to the bank with more free rows by the comparison
// of the two free counts registered one cycle earlier (bank 1 when its count is larger).
// Packet life, on the unit's ports (interfaces chapter, "Reference counts"): a stored record
// names a head cell that no live packet holds; a reference set names a stored packet that has
// had none, with its cell count; a done or a release names a packet with copies left, with
// its cell count (the count software gave it, when a test rewrote it: ita_buffer_own_pkg), and
// comes at the earliest in the cycle after its reference set. A free list's push of a table
// return (ret_push) is a return like the walker's: only of an allocated cell.
// Measured for the testbench: cycles with an allocation, with both banks possible, the
// preference checks passed, and the largest difference between the banks' free counts.
module ita_buffer_own_chk #(
    parameter int unsigned NUM_CELLS  = 16384,  // cells of the buffer
    parameter int unsigned ROW_W      = 13,     // row bits of one bank
    parameter int unsigned FREE_CNT_W = 14      // width of one bank's free count
) (
    input logic clk,  // core clock
    input logic rst_n,  // synchronized core reset
    input logic [1:0] pop,  // free-list pop of each bank (a cell allocated)
    input logic [ROW_W-1:0] pop_row0,  // row shown by bank 0's free list
    input logic [ROW_W-1:0] pop_row1,  // row shown by bank 1's free list
    input logic [1:0] row_shown,  // each bank's free list shows a row
    input logic [1:0] blocked,  // bank read or held this cycle
    input logic push,  // a cell returned to its free list
    input logic [ROW_W:0] push_cell,  // the returned cell (bank in bit 0)
    input logic [1:0] ret_push,  // a table return pushed into bank b's free list
    input logic [ROW_W-1:0] ret_row0,  // its row, bank 0
    input logic [ROW_W-1:0] ret_row1,  // its row, bank 1
    input logic [FREE_CNT_W-1:0] free_count0,  // bank 0's free count (registered)
    input logic [FREE_CNT_W-1:0] free_count1,  // bank 1's free count (registered)
    input logic stored,  // stored record taken (o_pkt_valid, i_pkt_ready)
    input ita_pkg::ita_pkt_stored_t pkt,  // the record
    input logic refset_take,  // reference set taken
    input ita_pkg::ita_refset_t refset,  // the reference set
    input logic done,  // one copy read its last cell
    input ita_pkg::ita_tx_done_t done_pkt,  // its packet
    input logic rel,  // one reference released without transmission (taken)
    input ita_pkg::ita_tx_done_t rel_pkt  // its packet
);
  bit              owned               [NUM_CELLS];
  int unsigned     n_owned = 0;
  longint unsigned n_alloc = 0;
  longint unsigned n_both_possible = 0;
  longint unsigned n_pref_checked = 0;
  int unsigned     max_imbalance = 0;
  int unsigned     n_errors = 0;
  bit              pref_r = 1'b0;
  // Packet life by head cell: 1 stored, waiting for its reference set; 2 referenced.
  byte unsigned    life                [int unsigned];
  int unsigned     life_cells          [int unsigned];
  int unsigned     life_left           [int unsigned];
  longint unsigned n_decrements = 0;

  function automatic void report(string msg);
    n_errors++;
    if (n_errors <= 20) $error("%m: %s", msg);
  endfunction

  function automatic void decrement(ita_pkg::ita_tx_done_t d, string what);
    int unsigned h;
    int unsigned cells;
    h = int'(d.head_cell);
    if (!life.exists(h) || life[h] != 2) begin
      report($sformatf("%s for head cell %0d, which holds no referenced packet", what, h));
      return;
    end
    cells = life_cells[h];
    if (ita_buffer_own_pkg::ita_buffer_own_adj::cells.exists(h)) begin
      cells = ita_buffer_own_pkg::ita_buffer_own_adj::cells[h];
    end
    if (cells != int'(d.cell_count)) begin
      report($sformatf(
             "%s for head cell %0d with %0d cells, the packet has %0d", what, h, d.cell_count, cells
             ));
    end
    n_decrements++;
    life_left[h]--;
    if (life_left[h] == 0) begin
      life.delete(h);
      ita_buffer_own_pkg::ita_buffer_own_adj::cells.delete(h);
    end
  endfunction

  // The checks start after the first reset: from a random initial state the synchronized reset
  // may read high for the first edges, before the asserted reset input has passed the
  // synchronizer.
  bit reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
  end

  // Packet life at each edge: decrements first (they must find a reference set of an earlier
  // cycle), then the record, then a reference set (which may come with its record).
  always @(posedge clk) begin
    if (rst_n !== 1'b1 || !reset_seen) begin
      life.delete();
    end else begin
      if (done === 1'b1) decrement(done_pkt, "done");
      if (rel === 1'b1) decrement(rel_pkt, "release");
      if (stored === 1'b1 && pkt.aborted !== 1'b1) begin
        int unsigned h;
        h = int'(pkt.head_cell);
        if (life.exists(h)) report($sformatf("record for head cell %0d, held by a live packet", h));
        life[h]       = 1;
        life_cells[h] = int'(pkt.cell_count);
      end
      if (refset_take === 1'b1) begin
        int unsigned h;
        h = int'(refset.head_cell);
        if (!life.exists(h) || life[h] != 1) begin
          report($sformatf("reference set for head cell %0d, not a stored packet waiting for one", h
                 ));
        end else if (life_cells[h] != int'(refset.cell_count)) begin
          report($sformatf(
                 "reference set for head cell %0d with %0d cells, the record has %0d",
                 h,
                 refset.cell_count,
                 life_cells[h]
                 ));
        end else if (refset.copies == '0) begin
          life.delete(h);
        end else begin
          life[h]      = 2;
          life_left[h] = int'(refset.copies);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || !reset_seen) begin
      foreach (owned[c]) owned[c] = 1'b0;
      n_owned = 0;
      pref_r  = 1'b0;
    end else begin
      int unsigned imb;
      // Conservation, before this cycle's pops and pushes: the counts are registers that count
      // a row from the cycle after its push or pop, like the map.
      if (n_owned + free_count0 + free_count1 != NUM_CELLS) begin
        report(
            $sformatf(
            "%0d cells owned + %0d + %0d free != %0d", n_owned, free_count0, free_count1, NUM_CELLS
            ));
      end
      // Allocation and its bank.
      if (pop == 2'b11) report("both banks popped in one cycle");
      for (int b = 0; b < 2; b++) begin
        if (pop[b]) begin
          int unsigned c;
          c = ((b == 0) ? int'(pop_row0) : int'(pop_row1)) * 2 + b;
          if (!row_shown[b]) report($sformatf("bank %0d popped without a row shown", b));
          if (owned[c]) report($sformatf("cell %0d allocated while owned", c));
          owned[c] = 1'b1;
          n_owned++;
          n_alloc++;
          if (row_shown == 2'b11 && blocked == 2'b00) begin
            n_both_possible++;
            if (b != int'(pref_r)) begin
              report($sformatf(
                     "cell written to bank %0d with both banks possible; free counts one cycle earlier prefer bank %0d",
                     b,
                     pref_r
                     ));
            end else begin
              n_pref_checked++;
            end
          end
          if (blocked[b]) report($sformatf("cell allocated in blocked bank %0d", b));
        end
      end
      // Returns: the walker's, and table returns pushed by the free lists.
      if (push) begin
        if (!owned[push_cell]) report($sformatf("cell %0d returned while free", push_cell));
        owned[push_cell] = 1'b0;
        n_owned--;
      end
      for (int b = 0; b < 2; b++) begin
        if (ret_push[b]) begin
          int unsigned c;
          c = ((b == 0) ? int'(ret_row0) : int'(ret_row1)) * 2 + b;
          if (!owned[c]) report($sformatf("cell %0d returned through the table while free", c));
          owned[c] = 1'b0;
          n_owned--;
        end
      end
      imb = (free_count0 > free_count1) ? free_count0 - free_count1 : free_count1 - free_count0;
      if (imb > max_imbalance) max_imbalance = imb;
      pref_r = (free_count1 > free_count0);
    end
  end
endmodule
