// ita_test_tbl_owner_stall: one table owner at a time silent at the top level while the others
// are used (control unit chapter, "Request tracking per owner"; interfaces chapter, "Table
// access"). Traffic as in table_access_live (line-rate 60-byte unicast on every MAC port). The
// testbench makes an owner silent (ita_tbl_owner_stall: the one signal that lets the access
// take its wait-free step is forced; the design is unchanged), in turn for an owner of each
// kind: the buffer manager (TBL_CELL_LINK), exact match (TBL_MAC), the queue manager
// (TBL_DESC), the counter engine (TBL_COUNTER), the next-hop, VLAN and ECMP tables, the
// replicator (TBL_MCAST) and the ACL hit counters. Checked for each:
// - the silent READ: SLVERR no earlier than TBL_TIMEOUT_CYCLES core cycles after its start
//   and before the control side's timeout, TBL_STATUS done with TBL_ERR_TIMEOUT, zero data
//   and result index; the timeout interrupt raised and cleared;
// - the abort: one TBL_OP_ABORT pulse with the silent request's table and tag, the cycle after
//   its timeout, and exactly one answer of the owner with that tag, TBL_OK, within four cycles
//   of the abort (the owner drops the READ and never answers it itself);
// - while the owner is still silent, a READ of entry 0 of every other table (for the buffer
//   manager; for the others one table of another owner) answers TBL_OK within twice its
//   normal latency plus 32 control cycles (normal: the worst of two rounds of every table);
// - once the owner answers again, a READ of the same entry answers TBL_OK within twice its
//   normal latency plus 32 control cycles, and with its own index; after the traffic has
//   drained, a TBL_CELL_LINK WRITE of a free cell and its READ return the written link;
// - every frame against the reference model and every counter strictly.
class ita_test_tbl_owner_stall extends ita_test_tbl_timeout;
  // The control unit's table code range with owners in this design (TBL_PORT_CFG to
  // TBL_ECMP_BUCKET; the link-aggregation tables have none).
  localparam int LAST_OWNED = int'(ita_pkg::TBL_ECMP_BUCKET);
  // Allowed latency under the silent owner: twice the normal one plus this, control cycles.
  localparam longint LAT_MARGIN = 32;
  // A table code outside the range read: no table is skipped.
  localparam ita_pkg::ita_table_e NO_SKIP = ita_pkg::TBL_LAG_BUCKET;

  longint base_lat[ita_pkg::ita_table_e];  // normal latency per table, control cycles

  function new(ita_env env, int unsigned top_up, int unsigned known_pct);
    super.new(env, "tbl_owner_stall", top_up, known_pct, 1'b0);
  endfunction

  // A READ of entry 0 of every table with an owner but skip; with check, each must answer
  // TBL_OK within twice its normal latency plus LAT_MARGIN, else its latency is recorded as
  // normal (the worst seen).
  task automatic other_tables(input ita_pkg::ita_table_e skip, input bit check, input string what);
    for (int t = 0; t <= LAST_OWNED; t++) begin
      ita_pkg::ita_table_e              tid;
      ita_pkg::ita_tbl_status_e         st;
      logic                     [127:0] rd;
      longint                           lat;
      tid = ita_pkg::ita_table_e'(t);
      if (tid == skip) continue;
      keep_traffic();
      timed_access(tid, ita_pkg::TBL_OP_READ, 24'h0, '0, 0, st, rd, lat);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("%s: READ of %s entry 0: %s", what, tid.name(), st.name()));
      if (!check) begin
        if (!base_lat.exists(tid) || lat > base_lat[tid]) base_lat[tid] = lat;
      end else if (lat > 2 * base_lat[tid] + LAT_MARGIN) begin
        ita_log::error($sformatf(
                       "%s: READ of %s took %0d control cycles, normal %0d",
                       what,
                       tid.name(),
                       lat,
                       base_lat[tid]
                       ));
      end
    end
  endtask

  // The abort of the silent access and the owner's answer to it.
  function void check_abort();
    if (env.ctl.stall_req_seen !== 1'b1) begin
      ita_log::error("check did not run: the silent request was not seen");
      return;
    end
    ita_log::info($sformatf(
                  "silent request: tag %0d at %0d; %0d abort pulses (first at %0d); %0d answers",
                  env.ctl.stall_tag,
                  env.ctl.stall_req_cycle,
                  env.ctl.stall_abort_n,
                  env.ctl.stall_abort_cycle,
                  env.ctl.stall_rsp_n
                  ));
    if (env.ctl.stall_abort_n != 1)
      ita_log::error(
          $sformatf(
          "%0d abort pulses with the silent request's tag, expected 1", env.ctl.stall_abort_n));
    else if (env.ctl.stall_abort_cycle - env.ctl.stall_req_cycle != TBL_TIMEOUT_CYCLES)
      ita_log::error($sformatf(
                     "abort %0d core cycles after the silent request, expected %0d",
                     env.ctl.stall_abort_cycle - env.ctl.stall_req_cycle,
                     TBL_TIMEOUT_CYCLES
                     ));
    if (env.ctl.stall_rsp_n != 1)
      ita_log::error(
          $sformatf(
          "%0d answers of the owner with the silent request's tag, expected 1", env.ctl.stall_rsp_n
          ));
    else if (env.ctl.stall_abort_n >= 1 && (env.ctl.stall_rsp_status != 3'(ita_pkg::TBL_OK)
             || env.ctl.stall_rsp_cycle <= env.ctl.stall_abort_cycle
             || env.ctl.stall_rsp_cycle > env.ctl.stall_abort_cycle + 4))
      ita_log::error($sformatf(
                     "answer with the silent tag: status %0d at %0d, abort at %0d",
                     env.ctl.stall_rsp_status,
                     env.ctl.stall_rsp_cycle,
                     env.ctl.stall_abort_cycle
                     ));
  endfunction

  // The owner of table t silent: its READ of index ix times out and is aborted; with all_others
  // every other table is read while it is silent, else a READ of other.
  task automatic silent_owner(input ita_pkg::ita_table_e t, input logic [23:0] ix,
                              input bit all_others, input ita_pkg::ita_table_e other);
    logic                     [  1:0] resp;
    logic                     [ 31:0] status;
    logic                     [ 23:0] result_index;
    logic                     [127:0] rdata;
    ita_pkg::ita_tbl_status_e         st;
    longint                           core_cycles;
    longint                           lat;
    string                            what;
    what = $sformatf("silent %s", t.name());
    keep_traffic();
    env.ctl.stall_table = 5'(t);
    env.ctl.stall_on    = 1'b1;
    tbl_read(t, ix, resp, status, result_index, rdata, core_cycles);
    ita_log::info($sformatf("%s: the READ was answered after %0d core cycles", what, core_cycles));
    if (core_cycles < TBL_TIMEOUT_CYCLES || core_cycles * CORE_PS >= CTRL_TIMEOUT_CYCLES * CTRL_PS)
      ita_log::error(
          $sformatf(
          "%s: READ answered after %0d core cycles: not the table-access timeout", what, core_cycles
          ));
    check_access({what, " READ"}, resp, ita_reg_addr_pkg::SLVERR, status, ita_pkg::TBL_ERR_TIMEOUT,
                 result_index, 24'h0, rdata, '0);
    check_irq({what, ": after the timeout"}, 1'b1);
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_STATUS, IRQ_TBL_TIMEOUT);
    check_irq({what, ": after the clear"}, 1'b0);
    // The other tables while the owner is still silent.
    if (all_others) begin
      other_tables(t, 1'b1, {what, ": owner silent"});
    end else begin
      keep_traffic();
      timed_access(other, ita_pkg::TBL_OP_READ, 24'h0, '0, 0, st, rdata, lat);
      if (st != ita_pkg::TBL_OK || lat > 2 * base_lat[other] + LAT_MARGIN)
        ita_log::error($sformatf(
                       "%s: READ of %s: %s after %0d control cycles, normal %0d",
                       what,
                       other.name(),
                       st.name(),
                       lat,
                       base_lat[other]
                       ));
    end
    check_abort();
    // The owner answers again: its next access.
    env.ctl.stall_on = 1'b0;
    keep_traffic();
    timed_access(t, ita_pkg::TBL_OP_READ, ix, '0, 0, st, rdata, lat);
    if (st != ita_pkg::TBL_OK || lat > 2 * base_lat[t] + LAT_MARGIN)
      ita_log::error($sformatf(
                     "%s: READ after the silence: %s after %0d control cycles, normal %0d",
                     what,
                     st.name(),
                     lat,
                     base_lat[t]
                     ));
    tbl_read(t, ix, resp, status, result_index, rdata, core_cycles);
    if (resp !== ita_reg_addr_pkg::OKAY || status[4:2] !== 3'(ita_pkg::TBL_OK)
        || result_index !== ix)
      ita_log::error($sformatf(
                     "%s: READ after the silence: response %0d, TBL_STATUS %08h, index %0d",
                     what,
                     resp,
                     status,
                     result_index
                     ));
    check_irq({what, ": after the silence"}, 1'b0);
  endtask

  virtual task body();
    logic [1:0] resp;
    logic [31:0] status;
    logic [23:0] result_index;
    logic [127:0] rdata;
    logic [127:0] link;
    logic [1:0] wresp;
    ita_pkg::ita_tbl_status_e st;
    logic [23:0] ri;
    logic [23:0] cell_ix;
    longint core_cycles;
    int only;
    // The silent owners, each with a table of another owner read meanwhile.
    ita_pkg::ita_table_e kinds[] = '{
        ita_pkg::TBL_CELL_LINK,
        ita_pkg::TBL_MAC,
        ita_pkg::TBL_DESC,
        ita_pkg::TBL_COUNTER,
        ita_pkg::TBL_NEXTHOP,
        ita_pkg::TBL_VLAN,
        ita_pkg::TBL_ECMP_GROUP,
        ita_pkg::TBL_MCAST,
        ita_pkg::TBL_ACL_COUNTER
    };
    ita_pkg::ita_table_e others[] = '{
        NO_SKIP,
        ita_pkg::TBL_QUEUE,
        ita_pkg::TBL_MAC,
        ita_pkg::TBL_NEXTHOP,
        ita_pkg::TBL_COUNTER,
        ita_pkg::TBL_NEXTHOP,
        ita_pkg::TBL_VLAN,
        ita_pkg::TBL_ECMP_GROUP,
        ita_pkg::TBL_MCAST
    };
    env.install_stations(2, 1);
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_ENABLE, IRQ_TBL_TIMEOUT);
    start_traffic();
    cycles(2000);
    // Normal latency of every table under the traffic.
    for (int unsigned r = 0; r < 2; r++) other_tables(NO_SKIP, 1'b0, "normal");
    foreach (base_lat[t]) ita_log::info($sformatf("%s: normal %0d", t.name(), base_lat[t]));
    // An owner of each kind silent in turn: its READ times out and is aborted (+stall_only=<n>:
    // table code n alone, to find a fault).
    cell_ix = 24'($urandom_range(ita_pkg::ita_num_cells(env.cfg) - 1));
    if (!$value$plusargs("stall_only=%d", only)) only = -1;
    foreach (kinds[k]) begin
      if (only >= 0 && only != int'(kinds[k])) continue;
      silent_owner(kinds[k], (kinds[k] == ita_pkg::TBL_CELL_LINK) ? cell_ix : 24'h0,
                   kinds[k] == ita_pkg::TBL_CELL_LINK, others[k]);
    end
    env.drain();
    // A free cell_ix's link, written and read back.
    link = 128'($urandom_range(ita_pkg::ita_num_cells(env.cfg) - 1));
    env.regs.tbl(ita_pkg::TBL_CELL_LINK, ita_pkg::TBL_OP_WRITE, cell_ix, link, 1, 0, 1'b0, wresp,
                 st, ri, rdata);
    if (wresp !== ita_reg_addr_pkg::OKAY || st != ita_pkg::TBL_OK)
      ita_log::error($sformatf("WRITE of cell %0d's link: %0d %s", cell_ix, wresp, st.name()));
    tbl_read(ita_pkg::TBL_CELL_LINK, cell_ix, resp, status, result_index, rdata, core_cycles);
    check_access("READ of the written link", resp, ita_reg_addr_pkg::OKAY, status, ita_pkg::TBL_OK,
                 result_index, cell_ix, rdata, link);
    env.check_counters(1'b1, 1'b1);
  endtask
endclass
