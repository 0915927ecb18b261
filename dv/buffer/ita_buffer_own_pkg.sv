// ita_buffer_own_pkg: the testbench's record of stored packets whose cell count software has
// rewritten through the queue manager's tables (a queue entry's cell count, queue manager
// chapter, "Table access"). A test that rewrites a count enters the packet's head cell and the
// new count here; the bound checker ita_buffer_own_chk then expects the packet's dones and
// releases with that count, and the cells past it stay allocated (leaked) until a table return
// gives them back.
package ita_buffer_own_pkg;

  class ita_buffer_own_adj;
    static int unsigned cells[int unsigned];  // head cell -> cell count given by software
  endclass

endpackage
