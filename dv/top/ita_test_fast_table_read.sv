// ita_test_fast_table_read: fast-path row reads of a table other than the counters, while
// line-rate unicast runs (register reference, "Table access, fast path"; control unit
// chapter, "Fast table reads and the snapshot window"). Traffic as in table_access_live. The
// next-hop table's last ROWS entries (no frame of the traffic is routed or carries their edit
// index; every bit of an entry is stored) are written with random data through TBL_CMD. The
// expected rows are the data written. Checked:
// - FAST_CTRL = TBL_NEXTHOP, step 1, last word 3, FAST_INDEX = the first entry: ROWS reads of
//   FAST_RDATA0..3, one at a time, return every entry, OKAY, FAST_STATUS TBL_OK; FAST_INDEX
//   has advanced by ROWS;
// - the same rows read again with the four words of every row pipelined (several reads in
//   flight, read_words of the environment's master);
// - step 2, last word 1: words 0 and 1 of every second entry, the index advancing by 2 after
//   word 1;
// - FAST_CTRL = TBL_PORT_CFG and an undefined code (27): FAST_RDATA0 answers SLVERR with zero
//   data and FAST_STATUS TBL_ERR_OP; with last word 3, FAST_INDEX unchanged by word 0;
// - every frame against the reference model and every counter strictly.
class ita_test_fast_table_read extends ita_test_table_access_live;
  localparam int unsigned ROWS = 8;
  localparam int unsigned WORDS = 4;

  function new(ita_env env, int unsigned top_up, int unsigned known_pct);
    super.new(env, 0, top_up, known_pct);
    this.name = "fast_table_read";
  endfunction

  function automatic logic [31:0] fast_ctrl(ita_pkg::ita_table_e table_id, int unsigned step,
                                            int unsigned last_word);
    return {6'd0, 2'(last_word), 8'(step), 11'd0, 5'(table_id)};
  endfunction

  // Checks one fast-path word against its expected value.
  function void check_word(string what, int unsigned row, int unsigned word, logic [1:0] resp,
                           logic [31:0] got, logic [31:0] exp);
    if (resp !== ita_reg_addr_pkg::OKAY || got !== exp)
      ita_log::error($sformatf(
                     "%s: row %0d word %0d: response %0d, data %08h, expected %08h",
                     what,
                     row,
                     word,
                     resp,
                     got,
                     exp
                     ));
  endfunction

  task automatic check_index(string what, logic [23:0] exp);
    logic [31:0] v;
    env.regs.rd(ita_reg_addr_pkg::A_FAST_INDEX, v);
    if (v[23:0] !== exp)
      ita_log::error($sformatf("%s: FAST_INDEX %0d, expected %0d", what, v[23:0], exp));
  endtask

  task automatic check_status(string what, ita_pkg::ita_tbl_status_e exp);
    logic [31:0] v;
    env.regs.rd(ita_reg_addr_pkg::A_FAST_STATUS, v);
    if (v[4:2] !== 3'(exp))
      ita_log::error($sformatf("%s: FAST_STATUS %08h, expected %s", what, v, exp.name()));
  endtask

  // A table the fast path answers itself: SLVERR, zero data, TBL_ERR_OP, no index step.
  task automatic refused(ita_pkg::ita_table_e table_id, logic [23:0] index);
    logic [31:0] v;
    logic [ 1:0] resp;
    env.regs.wr(ita_reg_addr_pkg::A_FAST_CTRL, fast_ctrl(table_id, 1, WORDS - 1));
    env.regs.wr(ita_reg_addr_pkg::A_FAST_INDEX, 32'(index));
    env.regs.m.read(ita_reg_addr_pkg::A_FAST_RDATA0, v, resp);
    if (resp !== ita_reg_addr_pkg::SLVERR || v !== '0)
      ita_log::error($sformatf(
                     "fast read of table %0d: response %0d, data %08h, expected SLVERR and zero",
                     table_id,
                     resp,
                     v
                     ));
    check_status($sformatf("fast read of table %0d", table_id), ita_pkg::TBL_ERR_OP);
  endtask

  virtual task body();
    logic                     [127:0] entry [ROWS];
    logic                     [ 23:0] base;
    logic                     [  1:0] wresp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    logic                     [ 31:0] v;
    logic                     [  1:0] resp;
    logic                     [ 15:0] addr  [   $];
    logic                     [ 31:0] data  [   $];
    logic                     [  1:0] resp_q[   $];
    env.install_stations(2, 1);
    base = 24'(env.cfg.next_hops - ROWS);
    foreach (entry[r]) begin
      entry[r] = {$urandom(), $urandom(), $urandom(), $urandom()};
      env.regs.tbl(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, base + 24'(r), entry[r], WORDS, 0,
                   1'b0, wresp, st, ri, rd);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("write of next hop %0d: %s", base + 24'(r), st.name()));
    end
    start_traffic();
    cycles(2000);
    // One word at a time.
    env.regs.wr(ita_reg_addr_pkg::A_FAST_CTRL, fast_ctrl(ita_pkg::TBL_NEXTHOP, 1, WORDS - 1));
    env.regs.wr(ita_reg_addr_pkg::A_FAST_INDEX, 32'(base));
    for (int unsigned r = 0; r < ROWS; r++) begin
      keep_traffic();
      for (int unsigned w = 0; w < WORDS; w++) begin
        env.regs.m.read(ita_reg_addr_pkg::A_FAST_RDATA0 + 16'(4 * w), v, resp);
        check_word("one word at a time", r, w, resp, v, entry[r][32*w+:32]);
      end
    end
    check_status("one word at a time", ita_pkg::TBL_OK);
    check_index("one word at a time", base + 24'(ROWS));
    // The words of every row pipelined.
    env.regs.wr(ita_reg_addr_pkg::A_FAST_INDEX, 32'(base));
    for (int unsigned r = 0; r < ROWS; r++) begin
      for (int unsigned w = 0; w < WORDS; w++) begin
        addr.push_back(ita_reg_addr_pkg::A_FAST_RDATA0 + 16'(4 * w));
      end
    end
    keep_traffic();
    env.regs.m.read_words(addr, data, resp_q);
    if (data.size() != ROWS * WORDS || resp_q.size() != ROWS * WORDS) begin
      ita_log::error($sformatf("pipelined: %0d answers for %0d reads", data.size(), addr.size()));
    end else begin
      for (int unsigned r = 0; r < ROWS; r++) begin
        for (int unsigned w = 0; w < WORDS; w++) begin
          check_word("pipelined", r, w, resp_q[WORDS*r+w], data[WORDS*r+w], entry[r][32*w+:32]);
        end
      end
    end
    check_index("pipelined", base + 24'(ROWS));
    // Step 2, last word 1: two words of every second entry.
    env.regs.wr(ita_reg_addr_pkg::A_FAST_CTRL, fast_ctrl(ita_pkg::TBL_NEXTHOP, 2, 1));
    env.regs.wr(ita_reg_addr_pkg::A_FAST_INDEX, 32'(base));
    for (int unsigned r = 0; r < ROWS; r += 2) begin
      for (int unsigned w = 0; w < 2; w++) begin
        env.regs.m.read(ita_reg_addr_pkg::A_FAST_RDATA0 + 16'(4 * w), v, resp);
        check_word("step 2", r, w, resp, v, entry[r][32*w+:32]);
      end
    end
    check_index("step 2", base + 24'(ROWS));
    // Tables the fast path does not read.
    refused(ita_pkg::TBL_PORT_CFG, 24'h0);
    check_index("TBL_PORT_CFG", 24'h0);
    refused(ita_pkg::ita_table_e'(27), 24'h5);
    check_index("table code 27", 24'h5);
    // Back to the counter rows for the end-of-run check.
    env.regs.wr(ita_reg_addr_pkg::A_FAST_CTRL, fast_ctrl(ita_pkg::TBL_COUNTER, 2, 3));
    env.drain();
    env.check_counters(1'b1, 1'b1);
  endtask
endclass
