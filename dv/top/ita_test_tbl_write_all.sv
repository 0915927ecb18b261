// ita_test_tbl_write_all: every table that the register description lists as writable, written
// through the indirect table access (TBL_INDEX, TBL_WDATA0..3, TBL_CMD) and read back, with no
// traffic (register reference, "Table data layouts"; control unit chapter, "Indirect table
// access"; each owner's chapter for its layout, operations and status codes). For each table:
// the first and last index of each of its index ranges and RANDOM_INDICES random ones, written
// with legal contents (every field the layout defines, in its legal range, the first entry at
// each field's largest value, the others random; reserved bits zero), all of them before the
// first is read back through TBL_RDATA0..3, every one of the 128 bits compared;
// fields that the owner's chapter says read differently follow its rule (VLAN port bits past
// the CPU port read zero, scheduler fields of another entry kind read zero and the token count
// lies within its bucket, a watermark read restarts it, a MAC hit bit reads hit and valid and
// clears, a counter byte-only write keeps the frame counter, the ACL rule as the ACL model
// holds it); an index at the table's size (of each range) answers TBL_ERR_RANGE, an operation
// the table does not serve TBL_ERR_OP, and so does a WRITE of each read-only table
// (TBL_SNAPSHOT, TBL_CAPTURE, TBL_TRACE, TBL_ACL_COUNTER, a snapshot histogram bin, TBL_FREE_LIST
// entries and status words, the route tables). The route tables, written by INSERT, are read
// back by SEARCH and emptied by DELETE. Tables and state that the test changes are put back
// (ports, queue counts and pointers, MAC entries, counters, bins), so the leak check holds.
class ita_test_tbl_write_all extends ita_test_base;
  localparam int unsigned RANDOM_INDICES = 3;
  localparam int unsigned ROUTES = 5;  // routes inserted per family

  int unsigned na;  // ports with the CPU port
  int unsigned nq;  // queues
  int unsigned nc;  // buffer cells
  int unsigned ncd;  // copy descriptors
  int unsigned n_written[string];  // entries written and read back, per table
  int unsigned n_refused[string];  // range and operation refusals checked, per table
  ita_pkg::ita_table_e pend_table;  // the entries written and not yet read back (put)
  bit max_entry = 1'b0;  // the entry being made takes every field's largest legal value
  bit wd_known = 1'b0;  // last_index and last_wd are in TBL_INDEX and TBL_WDATA0..3
  int unsigned last_index;
  logic [127:0] last_wd;
  logic [127:0] pend_exp[int unsigned];

  function new(ita_env env);
    super.new("tbl_write_all", env);
    na              = env.np + 1;
    nq              = ita_pkg::ita_num_queues(env.cfg);
    nc              = ita_pkg::ita_num_cells(env.cfg);
    ncd             = ita_pkg::ita_num_copy_descs(env.cfg);
    max_core_cycles = 2000000;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Access helpers
  // ------------------------------------------------------------------------------------------

  // Random field values; with max_entry set (the first entry written of each table or range)
  // every field takes its largest legal value instead, so that each bit a field can hold is
  // written as a one at least once.
  function automatic int unsigned rv(int unsigned lo, int unsigned hi);
    return max_entry ? hi : $urandom_range(hi, lo);
  endfunction

  function automatic int unsigned ru();
    return max_entry ? 32'hFFFF_FFFF : $urandom;
  endfunction

  function automatic logic [63:0] r64();
    return {ru(), ru()};
  endfunction

  function automatic logic [127:0] r128();
    return {ru(), ru(), ru(), ru()};
  endfunction

  // One access, all four data words read back. TBL_INDEX and TBL_WDATA0..3 keep their values
  // between accesses (register reference), so only the words that differ from the last ones
  // written are written again (wd_known: the test wrote them all since the last access made
  // by other code).
  task automatic acc(input ita_pkg::ita_table_e t, input ita_pkg::ita_tbl_op_e op,
                     input int unsigned index, input logic [127:0] wd,
                     output ita_pkg::ita_tbl_status_e st, output logic [127:0] rd,
                     output logic [23:0] ri);
    logic [1:0] resp;
    if (!wd_known || index != last_index) env.regs.wr(A_TBL_INDEX, 32'(index));
    for (int unsigned i = 0; i < 4; i++) begin
      if (!wd_known || wd[32*i+:32] != last_wd[32*i+:32])
        env.regs.wr(A_TBL_WDATA0 + 16'(4 * i), wd[32*i+:32]);
    end
    wd_known   = 1'b1;
    last_index = index;
    last_wd    = wd;
    env.regs.tbl_issue(t, op, 24'(index), 4, resp, st, ri, rd);
  endtask

  task automatic expect_status(ita_pkg::ita_table_e t, ita_pkg::ita_tbl_op_e op, int unsigned index,
                               logic [127:0] wd, ita_pkg::ita_tbl_status_e exp);
    ita_pkg::ita_tbl_status_e         st;
    logic                     [127:0] rd;
    logic                     [ 23:0] ri;
    acc(t, op, index, wd, st, rd, ri);
    if (st != exp)
      ita_log::error(
          $sformatf(
          "%s %s index 0x%06x: %s, expected %s", t.name(), op.name(), index, st.name(), exp.name()
          ));
    n_refused[t.name()]++;
  endtask

  // An access that must answer TBL_OK; its answer's data.
  task automatic ok(input ita_pkg::ita_table_e t, input ita_pkg::ita_tbl_op_e op,
                    input int unsigned index, input logic [127:0] wd, output logic [127:0] rd);
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] ri;
    acc(t, op, index, wd, st, rd, ri);
    if (st != ita_pkg::TBL_OK)
      ita_log::error($sformatf(
                     "%s %s index 0x%06x data %032x: %s", t.name(), op.name(), index, wd, st.name()
                     ));
  endtask

  // A READ that must answer TBL_OK with exp (all 128 bits).
  task automatic expect_read(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] exp,
                             string what = "");
    logic [127:0] rd;
    ok(t, ita_pkg::TBL_OP_READ, index, '0, rd);
    if (rd !== exp)
      ita_log::error($sformatf(
                     "%s index 0x%06x%s reads %032x, expected %032x", t.name(), index, what, rd, exp
                     ));
  endtask

  // WRITE of wd, then READ: the entry must read exp.
  task automatic write_read(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] wd,
                            logic [127:0] exp);
    logic [127:0] rd;
    ok(t, ita_pkg::TBL_OP_WRITE, index, wd, rd);
    expect_read(t, index, exp);
    n_written[t.name()]++;
  endtask

  // WRITE of wd whose read-back exp verify() checks once every entry of the table has been
  // written: a write that lands on another entry, or a read of another entry, is then seen.
  task automatic put(ita_pkg::ita_table_e t, int unsigned index, logic [127:0] wd,
                     logic [127:0] exp);
    logic [127:0] rd;
    ok(t, ita_pkg::TBL_OP_WRITE, index, wd, rd);
    pend_table      = t;
    pend_exp[index] = exp;
    max_entry       = 1'b0;
  endtask

  task automatic verify();
    foreach (pend_exp[i]) begin
      expect_read(pend_table, i, pend_exp[i]);
      n_written[pend_table.name()]++;
    end
    pend_exp.delete();
  endtask

  // The indices of a range base .. base + size - 1 that the test writes: the first, the last
  // and RANDOM_INDICES others, each once.
  function automatic void pick(int unsigned base, int unsigned size, ref int unsigned idx[$]);
    int unsigned seen[int unsigned];
    idx.delete();
    idx.push_back(base);
    seen[0] = 1;
    if (size > 1) begin
      idx.push_back(base + size - 1);
      seen[size-1] = 1;
    end
    for (int unsigned i = 0; i < RANDOM_INDICES && seen.size() < size; i++) begin
      int unsigned k;
      do k = $urandom_range(0, size - 1); while (seen.exists(k));
      seen[k] = 1;
      idx.push_back(base + k);
    end
  endfunction

  // The out-of-range index of a range, and an operation the table does not serve.
  // (TBL_MAC serves every operation: check_op 0.)
  task automatic refusals(ita_pkg::ita_table_e t, int unsigned end_index, bit check_op = 1'b1);
    expect_status(t, ita_pkg::TBL_OP_READ, end_index, '0, ita_pkg::TBL_ERR_RANGE);
    expect_status(t, ita_pkg::TBL_OP_WRITE, end_index, '0, ita_pkg::TBL_ERR_RANGE);
    if (check_op) expect_status(t, ita_pkg::TBL_OP_INSERT, 0, '0, ita_pkg::TBL_ERR_OP);
  endtask

  // Waits until a status register's bits under mask are all set.
  task automatic wait_bits(logic [15:0] addr, logic [31:0] mask, string what);
    logic [31:0] v;
    for (int i = 0; i < 400; i++) begin
      env.regs.rd(addr, v);
      if ((v & mask) == mask) return;
      cycles(200);
    end
    ita_log::error($sformatf("%s not ready: 0x%08x", what, v));
  endtask

  // An entry of ita_entry_t (copy bit on top of w bits): a packet entry below nc or a copy
  // entry below ncd.
  function automatic logic [14:0] rand_entry();
    bit copy;
    copy = rv(0, 1);
    return {copy, 14'(copy ? rv(0, ncd - 1) : rv(0, nc - 1))};
  endfunction

  // ita_qlink_t: entry, head cell, cell count (1 to 24).
  function automatic logic [33:0] rand_qlink();
    return {rand_entry(), 14'(rv(0, nc - 1)), 5'(rv(1, 24))};
  endfunction

  // ------------------------------------------------------------------------------------------
  // Tables
  // ------------------------------------------------------------------------------------------

  // TBL_PORT_CFG: index the port; the reset configuration written back at the end.
  task automatic t_port_cfg();
    int unsigned idx[$];
    pick(0, na, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = '0;
      w[0]      = rv(0, 1);  // learn_enable
      w[12:1]   = 12'(ru());  // default_vid
      w[13]     = rv(0, 1);  // enable
      w[14]     = rv(0, 1);  // move_trap
      w[30:15]  = 16'(ru());  // learn_limit
      put(ita_pkg::TBL_PORT_CFG, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_PORT_CFG, na);
    for (int unsigned p = 0; p < na; p++) begin
      logic [127:0] rd;
      ok(ita_pkg::TBL_PORT_CFG, ita_pkg::TBL_OP_WRITE, p, 128'({16'hFFFF, 1'b0, 1'b1, 12'd1, 1'b0}),
         rd);
    end
  endtask

  // TBL_MAC (raw entries by index) and TBL_MAC_HIT: a WRITE of a valid entry sets the place's
  // hit bit; a hit READ answers hit and valid and clears it; a hit WRITE sets or clears it.
  task automatic t_mac();
    int unsigned         idx  [$];
    int unsigned         size;
    logic        [127:0] rd;
    size = env.cfg.mac_entries + env.cfg.mac_cam_entries;
    pick(0, size, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = '0;
      w[3:0]    = 4'(rv(0, na - 1));  // port
      w[51:4]   = 48'(r64());  // MAC
      w[63:52]  = 12'(ru());  // VID
      w[64]     = rv(0, 1);  // static
      w[65]     = 1'b1;  // valid
      w[66]     = rv(0, 1);  // mcast
      w[76:67]  = 10'(ru());  // group
      w[77]     = rv(0, 1);  // mirror
      put(ita_pkg::TBL_MAC, idx[i], w, w);
    end
    verify();
    foreach (idx[i]) begin
      expect_read(ita_pkg::TBL_MAC_HIT, idx[i], 128'd1, " (after the write)");
      expect_read(ita_pkg::TBL_MAC_HIT, idx[i], 128'd0, " (after a read)");
      ok(ita_pkg::TBL_MAC_HIT, ita_pkg::TBL_OP_WRITE, idx[i], 128'd1, rd);
      expect_read(ita_pkg::TBL_MAC_HIT, idx[i], 128'd1, " (after a write of 1)");
      ok(ita_pkg::TBL_MAC_HIT, ita_pkg::TBL_OP_WRITE, idx[i], 128'd0, rd);
      expect_read(ita_pkg::TBL_MAC_HIT, idx[i], 128'd0, " (after a write of 0)");
      n_written["TBL_MAC_HIT"]++;
      // Put back empty; the hit bit of a place without a valid entry reads 0.
      write_read(ita_pkg::TBL_MAC, idx[i], '0, '0);
      ok(ita_pkg::TBL_MAC_HIT, ita_pkg::TBL_OP_WRITE, idx[i], 128'd1, rd);
      expect_read(ita_pkg::TBL_MAC_HIT, idx[i], 128'd0, " (entry not valid)");
    end
    // A valid entry whose port is past the CPU port is refused.
    expect_status(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_WRITE, 0, 128'(1) << 65 | 128'(na),
                  ita_pkg::TBL_ERR_RANGE);
    expect_read(ita_pkg::TBL_MAC, 0, '0, " (after a refused write)");
    refusals(ita_pkg::TBL_MAC, size, 1'b0);
    refusals(ita_pkg::TBL_MAC_HIT, size);
  endtask

  // TBL_BUFFER_CELL (16 bytes, index cell * 4 + chunk), TBL_CELL_LINK (index the cell) and the
  // read-only TBL_FREE_LIST.
  task automatic t_buffer();
    int unsigned        idx[$];
    logic        [31:0] v;
    pick(0, 4 * nc, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = r128();
      put(ita_pkg::TBL_BUFFER_CELL, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_BUFFER_CELL, 4 * nc);
    pick(0, nc, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = 128'(rv(0, nc - 1));
      put(ita_pkg::TBL_CELL_LINK, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_CELL_LINK, nc);
    // Entries and status words are read only; a free cell's return is refused.
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, 0, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, nc - 1, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, nc, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_WRITE, nc + 3, 128'(rv(0, nc - 1)),
                  ita_pkg::TBL_ERR_FULL);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, nc + 3, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_FREE_LIST, ita_pkg::TBL_OP_READ, nc + 4, '0, ita_pkg::TBL_ERR_RANGE);
    env.regs.rd(A_FREE_CELLS, v);
    if (v[15:0] != nc) ita_log::error($sformatf("FREE_CELLS %0d after the writes, not %0d", v, nc));
  endtask

  // TBL_QUEUE of stopped queues: the pointer view (256 + qid) written, read and put back, the
  // counts of the queue view written and read, ADM_USED_CELLS following the cell count, then
  // zero again. A running queue's write is refused with TBL_ERR_BUSY.
  task automatic t_queue();
    int unsigned        idx[$];
    logic        [31:0] v;
    pick(0, nq, idx);
    foreach (idx[i]) begin
      int unsigned         q;
      logic        [127:0] orig;
      logic        [127:0] w;
      logic        [127:0] rd;
      int unsigned         pk;
      int unsigned         by;
      int unsigned         ce;
      max_entry = (i == 0);
      q         = idx[i];
      expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, q, '0, ita_pkg::TBL_ERR_BUSY);
      expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, 256 + q, '0, ita_pkg::TBL_ERR_BUSY);
      set_stop(q, 1'b1);
      ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, 256 + q, '0, orig);
      w = 128'({rand_entry(), 1'(rv(0, 1)), rand_qlink(), rand_qlink()});
      write_read(ita_pkg::TBL_QUEUE, 256 + q, w, w);
      write_read(ita_pkg::TBL_QUEUE, 256 + q, orig, orig);
      pk       = rv(1, nc - 1);
      by       = rv(1, env.cfg.buffer_bytes - 1);
      ce       = rv(1, nc - 1);
      w        = '0;
      w[63:32] = 32'(by);
      w[79:64] = 16'(pk);
      w[99:80] = 20'(ce);
      ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, q, w, rd);
      ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, q, '0, rd);
      if (rd[99:32] != w[99:32])
        ita_log::error($sformatf(
                       "TBL_QUEUE %0d: packets, bytes, cells %0d %0d %0d, written %0d %0d %0d",
                       q,
                       rd[79:64],
                       rd[63:32],
                       rd[99:80],
                       pk,
                       by,
                       ce
                       ));
      n_written["TBL_QUEUE"]++;
      env.regs.rd(A_ADM_USED_CELLS, v);
      if (v[15:0] != ce)
        ita_log::error($sformatf("ADM_USED_CELLS %0d with queue %0d's count at %0d", v[15:0], q, ce
                       ));
      ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_WRITE, q, '0, rd);
      ok(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, q, '0, rd);
      if (rd[99:32] != '0)
        ita_log::error($sformatf("TBL_QUEUE %0d counts not zero after writing zero: %032x", q, rd));
      env.regs.rd(A_ADM_USED_CELLS, v);
      if (v[15:0] != 0) ita_log::error($sformatf("ADM_USED_CELLS %0d after the zero", v[15:0]));
      set_stop(q, 1'b0);
    end
    refusals(ita_pkg::TBL_QUEUE, nq);
    expect_status(ita_pkg::TBL_QUEUE, ita_pkg::TBL_OP_READ, 256 + nq, '0, ita_pkg::TBL_ERR_RANGE);
  endtask

  task automatic set_stop(int unsigned q, bit stop);
    logic [31:0] v;
    env.regs.rd(A_QUEUE_STOP + 16'(4 * (q / 32)), v);
    v[q%32] = stop;
    env.regs.wr(A_QUEUE_STOP + 16'(4 * (q / 32)), v);
  endtask

  // TBL_DESC: packet entries (index a head cell) and copy descriptors (0x10000 + k).
  task automatic t_desc();
    int unsigned idx[$];
    pick(0, nc, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = '0;
      w[1:0]    = 2'(rv(0, 2));  // hdr_l3
      w[3:2]    = 2'(rv(0, 2));  // MPLS labels
      w[5:4]    = 2'(rv(0, 2));  // VLAN tags
      w[17:6]   = 12'(ru());  // edit_idx
      w[18]     = rv(0, 1);  // trace
      w[22:19]  = 4'(rv(0, 13));  // trap_reason
      w[23]     = rv(0, 1);  // trap
      w[47:24]  = 24'(ru());  // timestamp
      w[51:48]  = 4'(rv(0, na - 1));  // src_port
      w[62:52]  = 11'(rv(60, 1522));  // frame_len
      w[63]     = rv(0, 1);  // bridged
      w[97:64]  = rand_qlink();  // link word
      w[103:98] = 6'(ru());  // dscp
      w[104]    = rv(0, 1);  // dscp_set
      put(ita_pkg::TBL_DESC, idx[i], w, w);
    end
    pick(32'h10000, ncd, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = '0;
      w[11:0]   = 12'(ru());  // edit_idx
      w[12]     = rv(0, 1);  // mirror
      w[36:13]  = 24'(ru());  // timestamp (queue manager chapter, "Table access")
      w[97:64]  = rand_qlink();
      put(ita_pkg::TBL_DESC, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_DESC, nc);
    expect_status(ita_pkg::TBL_DESC, ita_pkg::TBL_OP_READ, 32'h10000 + ncd, '0,
                  ita_pkg::TBL_ERR_RANGE);
  endtask

  // TBL_COUNTER: rows written at even indices, byte counters alone at odd ones, each put back
  // to zero; TBL_SNAPSHOT is read only.
  task automatic t_counter();
    int unsigned         idx [$];
    int unsigned         rows[$];
    logic        [127:0] rd;
    // Rows: port p frame counters (k = 0, 2, 4), queue rows, drop-reason rows; the first
    // and last row of each region.
    rows.push_back(0);
    rows.push_back((na - 1) * 8 + 4);
    rows.push_back(32'h400);
    rows.push_back(32'h400 + (nq - 1) * 8 + 4);
    rows.push_back(32'h800);
    rows.push_back(32'h800 + 31 * 2);
    for (int unsigned i = 0; i < RANDOM_INDICES; i++)
      rows.push_back(32'h400 + rv(0, nq - 1) * 8 + 2 * rv(0, 2));
    foreach (rows[i]) begin
      logic [127:0] w;
      logic [ 63:0] b;
      max_entry = (i == 0);
      w         = max_entry ? '1 : {r64() >> rv(0, 40), r64() >> rv(0, 40)};
      ok(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, rows[i], w, rd);
      if (rd !== w)
        ita_log::error($sformatf(
                       "TBL_COUNTER WRITE 0x%03x answered %032x, written %032x", rows[i], rd, w));
      expect_read(ita_pkg::TBL_COUNTER, rows[i], w);
      expect_read(ita_pkg::TBL_COUNTER, rows[i] + 1, {64'h0, w[127:64]});
      // The byte counter alone: the frame counter keeps its value.
      b = r64();
      ok(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, rows[i] + 1, {64'h0, b}, rd);
      if (rd !== {64'h0, b})
        ita_log::error($sformatf(
                       "TBL_COUNTER WRITE 0x%03x answered %032x, written %016x", rows[i] + 1, rd, b
                       ));
      expect_read(ita_pkg::TBL_COUNTER, rows[i], {b, w[63:0]}, " (after the byte write)");
      n_written["TBL_COUNTER"]++;
      write_read(ita_pkg::TBL_COUNTER, rows[i], '0, '0);
    end
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, na * 8, '0, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, 6, '0, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, 32'h400 + nq * 8, '0,
                  ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_READ, 32'h800 + 64, '0,
                  ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_WRITE, 32'hC00, '0, ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_COUNTER, ita_pkg::TBL_OP_INSERT, 0, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_SNAPSHOT, ita_pkg::TBL_OP_WRITE, 0, '0, ita_pkg::TBL_ERR_OP);
  endtask

  // TBL_ROUTE_V4 / TBL_ROUTE_V6: routes inserted (next hops 0, the last and random ones),
  // searched, deleted; TBL_RESULT_INDEX counts the family's prefixes. WRITE is TBL_ERR_OP.
  task automatic t_route(bit v6);
    ita_pkg::ita_table_e              t;
    int unsigned                      w_bits;
    logic                     [127:0] req    [$];
    logic                     [127:0] rd;
    logic                     [ 23:0] ri;
    ita_pkg::ita_tbl_status_e         st;
    int unsigned                      base;
    t      = v6 ? ita_pkg::TBL_ROUTE_V6 : ita_pkg::TBL_ROUTE_V4;
    w_bits = v6 ? 64 : 32;
    acc(t, ita_pkg::TBL_OP_SEARCH, 0, '0, st, rd, ri);  // for the count of prefixes
    base = ri;
    for (int unsigned i = 0; i < ROUTES; i++) begin
      logic        [127:0] w;
      logic        [ 63:0] key;
      int unsigned         len;
      int unsigned         nh;
      bit                  dup;
      max_entry = (i == 0);
      do begin
        len = rv(1, w_bits);
        key = r64() & ~(64'hFFFF_FFFF_FFFF_FFFF >> len);  // the first len bits of the key
        if (!v6) key = key >> 32;
        dup = 1'b0;
        foreach (req[j]) if (req[j][70:0] == {7'(len), key}) dup = 1'b1;
      end while (dup);
      nh       = (i == 0) ? 0 : (i == 1) ? env.cfg.next_hops - 1 : rv(0, env.cfg.next_hops - 1);
      w        = '0;
      w[63:0]  = key;
      w[70:64] = 7'(len);
      w[91:80] = 12'(nh);
      req.push_back(w);
      acc(t, ita_pkg::TBL_OP_INSERT, 0, w, st, rd, ri);
      if (st != ita_pkg::TBL_OK || ri != base + i + 1)
        ita_log::error($sformatf(
                       "%s INSERT %032x: %s, %0d prefixes (expected %0d)",
                       t.name(),
                       w,
                       st.name(),
                       ri,
                       base + i + 1
                       ));
    end
    foreach (req[i]) begin
      logic [127:0] q;
      q        = req[i];
      q[91:80] = '0;
      acc(t, ita_pkg::TBL_OP_SEARCH, 0, q, st, rd, ri);
      if (st != ita_pkg::TBL_OK || rd !== req[i])
        ita_log::error(
            $sformatf(
            "%s SEARCH %032x: %s, %032x, expected %032x", t.name(), q, st.name(), rd, req[i]));
      n_written[t.name()]++;
    end
    foreach (req[i]) begin
      acc(t, ita_pkg::TBL_OP_DELETE, 0, req[i], st, rd, ri);
      if (st != ita_pkg::TBL_OK || ri != base + ROUTES - i - 1)
        ita_log::error($sformatf(
                       "%s DELETE %032x: %s, %0d prefixes left", t.name(), req[i], st.name(), ri));
      expect_status(t, ita_pkg::TBL_OP_SEARCH, 0, req[i], ita_pkg::TBL_ERR_MISS);
    end
    begin
      logic [127:0] w;
      w        = req[0];
      w[91:80] = 12'(env.cfg.next_hops);
      if (env.cfg.next_hops < 4096)
        expect_status(t, ita_pkg::TBL_OP_INSERT, 0, w, ita_pkg::TBL_ERR_RANGE);
      w        = req[0];
      w[70:64] = 7'(w_bits + 1);
      expect_status(t, ita_pkg::TBL_OP_INSERT, 0, w, ita_pkg::TBL_ERR_RANGE);
      expect_status(t, ita_pkg::TBL_OP_WRITE, 0, req[0], ita_pkg::TBL_ERR_OP);
    end
  endtask

  // TBL_NEXTHOP: every field of ita_nexthop_t.
  task automatic t_nexthop();
    int unsigned idx[$];
    pick(0, env.cfg.next_hops, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry  = (i == 0);
      w          = '0;
      w[1:0]     = 2'(ru());  // action
      w[3:2]     = 2'(ru());  // vlan_op
      w[7:4]     = 4'(rv(0, na - 1));  // port
      w[19:8]    = 12'(ru());  // vlan_vid
      w[21:20]   = 2'(ru());  // mpls_op
      w[22]      = rv(0, 1);  // mpls_two
      w[23]      = rv(0, 1);  // vlan_tpid
      w[43:24]   = 20'(ru());  // label0
      w[63:44]   = 20'(ru());  // label1
      w[111:64]  = 48'(r64());  // dmac
      w[114:112] = 3'(ru());  // vlan_pcp
      w[115]     = rv(0, 1);  // vlan_dei
      w[118:116] = 3'(ru());  // mpls_tc
      w[119]     = rv(0, 1);  // mpls_ttl_set
      w[127:120] = 8'(ru());  // mpls_ttl
      put(ita_pkg::TBL_NEXTHOP, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_NEXTHOP, env.cfg.next_hops);
  endtask

  // TBL_MCAST and TBL_MCAST_LIST, with the list nodes and nodes per group of MCAST_INFO;
  // writes outside the legal ranges are refused and write nothing.
  task automatic t_mcast();
    int unsigned         idx  [$];
    int unsigned         g;
    int unsigned         nmax;
    int unsigned         nl;
    logic        [127:0] last;
    logic        [ 31:0] v;
    env.regs.rd(A_MCAST_INFO, v);
    g    = env.cfg.mcast_groups;
    nmax = v[19:16];
    nl   = v[15:0];
    pick(0, g, idx);
    foreach (idx[i]) begin
      int unsigned cnt;
      max_entry = (i == 0);
      cnt       = rv(0, nmax);
      last      = 128'({1'(rv(0, 1)), 4'(cnt), 14'(rv(0, nl - cnt))});
      put(ita_pkg::TBL_MCAST, idx[i], last, last);
    end
    expect_status(ita_pkg::TBL_MCAST, ita_pkg::TBL_OP_WRITE, idx[$], 128'({4'(nmax + 1), 14'd0}),
                  ita_pkg::TBL_ERR_RANGE);
    expect_status(ita_pkg::TBL_MCAST, ita_pkg::TBL_OP_WRITE, idx[$], 128'({4'(1), 14'(nl)}),
                  ita_pkg::TBL_ERR_RANGE);
    verify();
    refusals(ita_pkg::TBL_MCAST, g);
    pick(0, nl, idx);
    foreach (idx[i]) begin
      max_entry = (i == 0);
      last      = 128'({12'(ru()), 3'(rv(0, env.qpp - 1)), 4'(rv(0, na - 1))});
      put(ita_pkg::TBL_MCAST_LIST, idx[i], last, last);
    end
    expect_status(ita_pkg::TBL_MCAST_LIST, ita_pkg::TBL_OP_WRITE, idx[$], 128'(na),
                  ita_pkg::TBL_ERR_RANGE);
    if (env.qpp < 8)
      expect_status(ita_pkg::TBL_MCAST_LIST, ita_pkg::TBL_OP_WRITE, idx[$], 128'({3'(env.qpp), 4'd0
                    }), ita_pkg::TBL_ERR_RANGE);
    verify();
    refusals(ita_pkg::TBL_MCAST_LIST, nl);
  endtask

  // TBL_SCHED: queue, port and DWRR group entries. Every field is written; a field of another
  // entry kind reads 0, the deficit reads 0 (no traffic), the token count (whole bytes) is 0
  // with the shaper disabled and within 0 .. burst + rate / 2^13 + 1 with it enabled.
  task automatic t_sched();
    int unsigned base[3];
    int unsigned size[3];
    base = '{0, 32'h100, 32'h200};
    size = '{nq, na, na};
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned idx[$];
      pick(base[k], size[k], idx);
      foreach (idx[i]) begin
        logic [127:0] w;
        logic [127:0] exp;
        logic [127:0] rd;
        int           tokens;
        max_entry = (i == 0);
        w         = '0;
        w[0]      = rv(0, 1);  // enable
        w[14:8]   = 7'(rv(1, 127));  // weight
        w[15]     = rv(0, 1);  // dwrr
        w[19:16]  = 4'(rv(0, env.qpp));  // level
        w[57:32]  = 26'(ru());  // rate
        w[79:64]  = 16'(ru());  // burst
        exp       = w;
        if (k != 0) exp[15:8] = '0;
        if (k != 2) exp[19:16] = '0;
        w[127:80] = {$urandom, 16'(ru())};  // deficit and tokens: read only
        ok(ita_pkg::TBL_SCHED, ita_pkg::TBL_OP_WRITE, idx[i], w, rd);
        ok(ita_pkg::TBL_SCHED, ita_pkg::TBL_OP_READ, idx[i], '0, rd);
        tokens = int'(rd[127:96]);
        if (rd[95:0] !== exp[95:0] ||
            (!w[0] && tokens != 0) ||
            (w[0] && (tokens < 0 || tokens > int'(w[79:64]) + int'(w[57:45]) + 1)))
          ita_log::error($sformatf("TBL_SCHED 0x%03x reads %032x, written %032x", idx[i], rd, w));
        n_written["TBL_SCHED"]++;
      end
      expect_status(ita_pkg::TBL_SCHED, ita_pkg::TBL_OP_WRITE, base[k] + size[k], '0,
                    ita_pkg::TBL_ERR_RANGE);
    end
    expect_status(ita_pkg::TBL_SCHED, ita_pkg::TBL_OP_INSERT, 0, '0, ita_pkg::TBL_ERR_OP);
  endtask

  // TBL_WATERMARK (queues, ports, the buffer): with no occupancy a write answers and reads the
  // written value; the read restarts it from the occupancy (zero).
  task automatic t_watermark();
    int unsigned base[3];
    int unsigned size[3];
    base = '{0, 32'h100, 32'h200};
    size = '{nq, na, 1};
    for (int unsigned k = 0; k < 3; k++) begin
      int unsigned idx[$];
      pick(base[k], size[k], idx);
      foreach (idx[i]) begin
        logic [127:0] w;
        logic [127:0] rd;
        max_entry = (i == 0);
        w         = 128'({32'(rv(0, env.cfg.buffer_bytes)), 32'(rv(0, nc))});
        ok(ita_pkg::TBL_WATERMARK, ita_pkg::TBL_OP_WRITE, idx[i], w, rd);
        if (rd !== w)
          ita_log::error(
              $sformatf("TBL_WATERMARK WRITE 0x%03x answered %032x, written %032x", idx[i], rd, w));
        expect_read(ita_pkg::TBL_WATERMARK, idx[i], w);
        expect_read(ita_pkg::TBL_WATERMARK, idx[i], '0, " (after a read)");
        n_written["TBL_WATERMARK"]++;
      end
      expect_status(ita_pkg::TBL_WATERMARK, ita_pkg::TBL_OP_WRITE, base[k] + size[k], '0,
                    ita_pkg::TBL_ERR_RANGE);
    end
    expect_status(ita_pkg::TBL_WATERMARK, ita_pkg::TBL_OP_INSERT, 0, '0, ita_pkg::TBL_ERR_OP);
  endtask

  // TBL_HIST live bins (qid * 8 + bin) written and read, then zero again; snapshot bins
  // (index bit 12) are read only.
  task automatic t_hist();
    int unsigned idx[$];
    pick(0, nq * 8, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      logic [127:0] rd;
      max_entry = (i == 0);
      w         = max_entry ? '1 : {r64() >> rv(0, 40), r64() >> rv(0, 40)};
      ok(ita_pkg::TBL_HIST, ita_pkg::TBL_OP_WRITE, idx[i], w, rd);
      if (rd !== w)
        ita_log::error($sformatf(
                       "TBL_HIST WRITE 0x%03x answered %032x, written %032x", idx[i], rd, w));
      expect_read(ita_pkg::TBL_HIST, idx[i], w);
      n_written["TBL_HIST"]++;
      write_read(ita_pkg::TBL_HIST, idx[i], '0, '0);
      expect_status(ita_pkg::TBL_HIST, ita_pkg::TBL_OP_WRITE, 32'h1000 + idx[i], w,
                    ita_pkg::TBL_ERR_OP);
    end
    refusals(ita_pkg::TBL_HIST, nq * 8);
  endtask

  // TBL_VLAN (index the VID): port bits past the CPU port read zero.
  task automatic t_vlan();
    int unsigned       idx   [$];
    logic        [8:0] ports;
    ports = 9'((1 << na) - 1);
    pick(0, env.cfg.vlans, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      logic [127:0] exp;
      max_entry = (i == 0);
      w         = '0;
      w[8:0]    = 9'(ru());  // member
      w[17:9]   = 9'(ru());  // untagged
      w[18]     = rv(0, 1);  // learn
      exp       = w;
      exp[8:0]  = w[8:0] & ports;
      exp[17:9] = w[17:9] & ports;
      put(ita_pkg::TBL_VLAN, idx[i], w, exp);
    end
    verify();
    refusals(ita_pkg::TBL_VLAN, env.cfg.vlans);
  endtask

  // TBL_ACL_RULE (index rule * 8 + word, IPv4 key): rules written through ita_acl_cfg (words 1
  // to 6 staged, word 0 commits), every word read back against the ACL model's rule;
  // TBL_ACL_COUNTER is read only.
  task automatic t_acl();
    ita_acl_cfg  acl;
    int unsigned idx [$];
    int unsigned nr;
    acl = new(env);
    nr  = env.cfg.acl_rules;
    acl.wait_ready();
    pick(0, nr, idx);
    foreach (idx[i]) begin
      bit          [367:0] value;
      bit          [367:0] mask;
      int unsigned         r;
      max_entry      = (i == 0);
      r              = idx[i];
      value          = 368'({r64(), r64(), r64()});
      mask           = 368'({r64(), r64(), r64()});
      value[367:184] = '0;
      mask[367:184]  = '0;
      acl.rule_write(r, rv(0, 1), value, mask, rv(0, 15));
      wd_known = 1'b0;  // ita_acl_cfg wrote TBL_INDEX and TBL_WDATA0..3
      acl.wait_ready();
      for (int unsigned word = 0; word <= 6; word++) begin
        logic [127:0] exp;
        if (word == 0) exp = 128'({4'(env.model.acl.prof_idx[r]), 3'b000, env.model.acl.valid[r]});
        else if (word <= 3) exp = 128'(env.model.acl.value[r] >> (128 * (word - 1)));
        else exp = 128'(env.model.acl.mask[r] >> (128 * (word - 4)));
        expect_read(ita_pkg::TBL_ACL_RULE, r * 8 + word, exp);
      end
      n_written["TBL_ACL_RULE"]++;
    end
    acl.wait_ready();
    expect_status(ita_pkg::TBL_ACL_RULE, ita_pkg::TBL_OP_WRITE, 7, '0, ita_pkg::TBL_ERR_RANGE);
    refusals(ita_pkg::TBL_ACL_RULE, nr * 8);
    expect_status(ita_pkg::TBL_ACL_COUNTER, ita_pkg::TBL_OP_WRITE, 0, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_ACL_COUNTER, ita_pkg::TBL_OP_WRITE, nr - 1, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_ACL_COUNTER, ita_pkg::TBL_OP_READ, nr, '0, ita_pkg::TBL_ERR_RANGE);
    expect_read(ita_pkg::TBL_ACL_COUNTER, nr - 1, '0);
  endtask

  // ECMP and link-aggregation tables (load-balancing chapter). A member write rewrites its
  // group's row: member 1 is written after member 0 of the same group, which must keep its entry.
  task automatic t_multipath();
    int unsigned idx     [$];
    int unsigned size;
    int unsigned buckets;
    // ECMP groups: 64 buckets each at Edge-switch, 16 at Lab-min.
    buckets = (env.cfg.num_ports == 8) ? 64 : 16;
    size    = env.cfg.ecmp_groups * env.cfg.ecmp_members;
    pick(0, size, idx);
    idx.push_back(1);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = 128'({1'(rv(0, 1)), 4'(rv(0, na - 1)), 12'(rv(0, env.cfg.next_hops - 1))});
      put(ita_pkg::TBL_ECMP_GROUP, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_ECMP_GROUP, size);
    size = env.cfg.ecmp_groups * buckets;
    pick(0, size, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = 128'(rv(0, env.cfg.ecmp_members - 1));
      put(ita_pkg::TBL_ECMP_BUCKET, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_ECMP_BUCKET, size);
    size = env.cfg.lag_groups * env.cfg.lag_members;
    pick(0, size, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = 128'({1'(rv(0, 1)), 4'(rv(0, env.np - 1))});
      put(ita_pkg::TBL_LAG_GROUP, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_LAG_GROUP, size);
    size = env.cfg.lag_groups * 4 * env.cfg.lag_members;
    pick(0, size, idx);
    foreach (idx[i]) begin
      logic [127:0] w;
      max_entry = (i == 0);
      w         = 128'(rv(0, env.cfg.lag_members - 1));
      put(ita_pkg::TBL_LAG_BUCKET, idx[i], w, w);
    end
    verify();
    refusals(ita_pkg::TBL_LAG_BUCKET, size);
  endtask

  // The start of a group of tables, with the core cycle (for the run's time per table).
  function void phase(string what);
    max_entry = 1'b0;
    ita_log::info($sformatf("%s from core cycle %0d", what, $time / 1600));
  endfunction

  // The read-only record tables.
  task automatic t_read_only();
    expect_status(ita_pkg::TBL_CAPTURE, ita_pkg::TBL_OP_WRITE, 0, '0, ita_pkg::TBL_ERR_OP);
    expect_status(ita_pkg::TBL_TRACE, ita_pkg::TBL_OP_WRITE, 0, '0, ita_pkg::TBL_ERR_OP);
  endtask

  virtual task body();
    // The tables whose entries are written and read back (route tables: INSERT and SEARCH).
    string written[$] = '{
        "TBL_PORT_CFG",
        "TBL_MAC",
        "TBL_MAC_HIT",
        "TBL_BUFFER_CELL",
        "TBL_CELL_LINK",
        "TBL_QUEUE",
        "TBL_DESC",
        "TBL_COUNTER",
        "TBL_ROUTE_V4",
        "TBL_ROUTE_V6",
        "TBL_NEXTHOP",
        "TBL_MCAST",
        "TBL_MCAST_LIST",
        "TBL_SCHED",
        "TBL_WATERMARK",
        "TBL_HIST",
        "TBL_VLAN",
        "TBL_ACL_RULE",
        "TBL_ECMP_GROUP",
        "TBL_ECMP_BUCKET",
        "TBL_LAG_GROUP",
        "TBL_LAG_BUCKET"
    };
    wait_bits(A_L3_STATUS, 32'h7, "L3_STATUS");
    wait_bits(A_MCAST_STATUS, 32'h1, "MCAST_STATUS");
    phase("port_cfg");
    t_port_cfg();
    phase("mac");
    t_mac();
    phase("buffer");
    t_buffer();
    // Watermarks before the queue counts, which move the occupancy they follow.
    phase("watermark");
    t_watermark();
    phase("queue");
    t_queue();
    phase("desc");
    t_desc();
    phase("counter");
    t_counter();
    phase("route");
    t_route(1'b0);
    phase("route");
    t_route(1'b1);
    phase("nexthop");
    t_nexthop();
    phase("mcast");
    t_mcast();
    phase("sched");
    t_sched();
    phase("hist");
    t_hist();
    phase("vlan");
    t_vlan();
    phase("acl");
    t_acl();
    phase("multipath");
    t_multipath();
    phase("read_only");
    t_read_only();
    foreach (n_written[t])
      ita_log::info($sformatf(
                    "%s: %0d entries written and read back, %0d refusals checked",
                    t,
                    n_written[t],
                    n_refused.exists(
                        t
                    ) ? n_refused[t] : 0
                    ));
    foreach (written[i])
      if (!n_written.exists(written[i]))
        ita_log::error($sformatf("check did not run: no entry of %s written", written[i]));
  endtask
endclass
