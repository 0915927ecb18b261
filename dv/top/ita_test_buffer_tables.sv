// ita_test_buffer_tables: the buffer manager's tables through AXI4-Lite (buffer manager
// chapter, "Table access"). Idle after reset: every row of both banks free, TBL_FREE_LIST
// entry k of a bank is row k (never-used rows in order) and the entry at the free count is not
// live, the status words give the free rows of each bank and a zero write-stall count; cell
// chunks and cell links of free cells written and read back; an index past the table answers
// TBL_ERR_RANGE and an unsupported op TBL_ERR_OP (a read of the free list's return word
// too). Then random unicast traffic runs while the
// free lists, their status words, cells and links are read (every access answered TBL_OK);
// after the drain both banks hold every row once (all entries of Lab-min, a sample of
// Edge-switch), the status words add up to FREE_CELLS and the stall count never went down.
// Everything else is checked by the scoreboard.
class ita_test_buffer_tables extends ita_test_base;
  int unsigned frames_per_port;
  int unsigned rows;
  int unsigned num_cells;

  function new(ita_env env, int unsigned frames_per_port);
    super.new("buffer_tables", env);
    this.frames_per_port = frames_per_port;
    num_cells            = env.cfg.buffer_bytes / ita_pkg::CELL_BYTES;
    rows                 = num_cells / 2;
  endfunction

  // One read; the status must be TBL_OK.
  task automatic tbl_rd(ita_pkg::ita_table_e t, int unsigned index, output logic [127:0] rdata);
    logic                     [ 1:0] resp;
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] ri;
    env.regs.tbl(t, ita_pkg::TBL_OP_READ, 24'(index), '0, 0, 4, 1'b0, resp, st, ri, rdata);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("table %s read of %0d: %s", t.name(), index, st.name()));
  endtask

  task automatic tbl_wr(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] wdata);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ri;
    logic                     [127:0] rdata;
    env.regs.tbl(t, ita_pkg::TBL_OP_WRITE, 24'(index), wdata, 4, 0, 1'b0, resp, st, ri, rdata);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("table %s write of %0d: %s", t.name(), index, st.name()));
  endtask

  task automatic expect_status(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned index,
                               ita_pkg::ita_tbl_status_e exp_st);
    logic                     [  1:0] resp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ri;
    logic                     [127:0] rdata;
    env.regs.tbl(t, op, 24'(index), '0, 0, 0, 1'b0, resp, st, ri, rdata);
    if (st != exp_st)
      ita_log::error($sformatf(
                     "table %s op %s index %0d: %s, expected %s",
                     t.name(),
                     op.name(),
                     index,
                     st.name(),
                     exp_st.name()
                     ));
  endtask

  // Free rows of bank b and the write-stall count (TBL_FREE_LIST status words).
  task automatic status(output int unsigned free0, output int unsigned free1,
                        output longint unsigned stalls);
    logic [127:0] d;
    tbl_rd(ita_pkg::TBL_FREE_LIST, num_cells + 0, d);
    free0 = d[31:0];
    tbl_rd(ita_pkg::TBL_FREE_LIST, num_cells + 1, d);
    free1 = d[31:0];
    tbl_rd(ita_pkg::TBL_FREE_LIST, num_cells + 2, d);
    stalls = d[31:0];
  endtask

  // Entries 0 .. n-1 of bank b's free list: live, distinct and within the bank.
  task automatic check_entries(int unsigned b, int unsigned n, int unsigned count, string when);
    bit           seen[int unsigned];
    logic [127:0] d;
    for (int unsigned k = 0; k < n; k++) begin
      tbl_rd(ita_pkg::TBL_FREE_LIST, b * rows + k, d);
      if (!d[32]) ita_log::error($sformatf("%s: bank %0d entry %0d not live", when, b, k));
      if (d[31:0] >= rows)
        ita_log::error($sformatf("%s: bank %0d entry %0d is row %0d", when, b, k, d[31:0]));
      if (seen.exists(d[31:0]))
        ita_log::error($sformatf("%s: bank %0d row %0d listed twice", when, b, d[31:0]));
      seen[d[31:0]] = 1'b1;
    end
    if (count < rows) begin
      tbl_rd(ita_pkg::TBL_FREE_LIST, b * rows + count, d);
      if (d[32])
        ita_log::error($sformatf("%s: bank %0d entry %0d live past the count", when, b, count));
    end
  endtask

  task automatic idle_checks();
    int unsigned             f0;
    int unsigned             f1;
    longint unsigned         st;
    logic            [127:0] d;
    logic            [127:0] w;
    status(f0, f1, st);
    if (f0 != rows || f1 != rows || st != 0)
      ita_log::error($sformatf(
                     "after reset: free rows %0d / %0d, stalls %0d; expected %0d / %0d, 0",
                     f0,
                     f1,
                     st,
                     rows,
                     rows
                     ));
    // Out of reset the never-used rows are handed out in order: entry k is row k.
    for (int unsigned b = 0; b < 2; b++) begin
      int unsigned ks[$];
      ks = '{0, 1, 2, rows / 2, rows - 1};
      foreach (ks[i]) begin
        tbl_rd(ita_pkg::TBL_FREE_LIST, b * rows + ks[i], d);
        if (!d[32] || d[31:0] != ks[i])
          ita_log::error(
              $sformatf(
              "after reset: bank %0d entry %0d = row %0d (live %0d)", b, ks[i], d[31:0], d[32]));
      end
    end
    // Cells and links of free cells: written, read back.
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned cell_i;
      cell_i = $urandom_range(num_cells - 1);
      for (int unsigned c = 0; c < 4; c++) begin
        w = {$urandom, $urandom, $urandom, $urandom};
        tbl_wr(ita_pkg::TBL_BUFFER_CELL, cell_i * 4 + c, w);
        tbl_rd(ita_pkg::TBL_BUFFER_CELL, cell_i * 4 + c, d);
        if (d != w)
          ita_log::error($sformatf("cell %0d chunk %0d: read %032x, wrote %032x", cell_i, c, d, w));
      end
      w = 128'($urandom_range(num_cells - 1));
      tbl_wr(ita_pkg::TBL_CELL_LINK, cell_i, w);
      tbl_rd(ita_pkg::TBL_CELL_LINK, cell_i, d);
      if (d != w) ita_log::error($sformatf("link of cell %0d: read %0d, wrote %0d", cell_i, d, w));
    end
    // NUM_CELLS + 3 is the return word (written only), the table ends after it.
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, num_cells + 3, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, num_cells + 4,
                  ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, 0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_CELL_LINK, ita_pkg::TBL_OP_READ, num_cells, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_BUFFER_CELL, ita_pkg::TBL_OP_INSERT, 0, ita_pkg::TBL_ERR_OP);
  endtask

  virtual task body();
    int unsigned             f0;
    int unsigned             f1;
    longint unsigned         st;
    longint unsigned         st_prev;
    logic            [127:0] d;
    logic            [ 31:0] fc;
    int unsigned             n_reads;
    idle_checks();
    env.install_stations(4, 2);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err = 3;
    end
    foreach (env.ports[p]) begin
      env.ports[p].drv.pace_wire  = 1'b1;
      env.ports[p].sink.ready_pct = 70;
    end
    foreach (env.ports[p]) env.send_random(p, frames_per_port);
    // Reads while traffic runs: every access is answered.
    st_prev = 0;
    n_reads = 0;
    while (env.drivers_pending() > 0) begin
      status(f0, f1, st);
      if (st < st_prev)
        ita_log::error($sformatf("stall count went down: %0d after %0d", st, st_prev));
      st_prev = st;
      tbl_rd(ita_pkg::TBL_FREE_LIST, $urandom_range(1) * rows + $urandom_range(rows - 1), d);
      tbl_rd(ita_pkg::TBL_BUFFER_CELL, $urandom_range(4 * num_cells - 1), d);
      tbl_rd(ita_pkg::TBL_CELL_LINK, $urandom_range(num_cells - 1), d);
      n_reads += 6;
    end
    env.drain();
    env.check_counters(1'b0, 1'b1);
    status(f0, f1, st);
    env.regs.rd(A_FREE_CELLS, fc);
    if (f0 + f1 != num_cells || fc != num_cells)
      ita_log::error(
          $sformatf(
          "after the drain: free rows %0d + %0d, FREE_CELLS %0d of %0d", f0, f1, fc, num_cells));
    // Every row once in its bank's list: all entries in Lab-min, a sample in Edge-switch.
    for (int unsigned b = 0; b < 2; b++) begin
      check_entries(b, (rows <= 256) ? rows : 64, (b == 0) ? f0 : f1, "after the drain");
    end
    ita_log::info(
        $sformatf(
        "%0d table reads under traffic, write stalls %0d, free rows %0d / %0d", n_reads, st, f0, f1
        ));
    if (env.sb.n_matched == 0) ita_log::error("no frame was delivered");
  endtask
endclass
