// ita_test_tbl_owner_stall: one table owner silent at the top level while the others are used
// (control unit chapter, "Request tracking per owner"; interfaces chapter, "Table access").
// Traffic as in table_access_live (line-rate 60-byte unicast on every MAC port). The testbench
// makes the buffer manager's table port silent (ita_tbl_owner_stall: its link-read grants
// forced low; the design is unchanged). Checked:
// - normal latency: two rounds of a READ of entry 0 of every table with an owner (codes 0 to
//   22; cell 0's link included), the worst owner latency of each in control cycles (as
//   table_access_live measures it);
// - the silent access, a TBL_CELL_LINK READ: SLVERR no earlier than TBL_TIMEOUT_CYCLES core
//   cycles after its start and before the control side's timeout, TBL_STATUS done with
//   TBL_ERR_TIMEOUT, zero data and result index; the timeout interrupt raised and cleared;
// - the abort: one TBL_OP_ABORT pulse with the silent request's table and tag, the cycle after
//   its timeout, and exactly one answer of the owner with that tag, TBL_OK, within four cycles
//   of the abort (the owner never answers the dropped READ itself);
// - while the owner is still silent, a READ of entry 0 of every other table (the buffer
//   manager's TBL_BUFFER_CELL and TBL_FREE_LIST included: the aborted owner is ready again)
//   answers TBL_OK within twice its normal latency plus 32 control cycles;
// - once the owner answers again, a TBL_CELL_LINK READ answers TBL_OK within twice its normal
//   latency plus 32 control cycles, and with its own index; after the traffic has drained, a
//   TBL_CELL_LINK WRITE of a free cell and its READ return the written link;
// - every frame against the reference model and every counter strictly.
class ita_test_tbl_owner_stall extends ita_test_tbl_timeout;
  // The control unit's table code range with owners in this design (TBL_PORT_CFG to
  // TBL_ACL_COUNTER; the multipath tables have none).
  localparam int LAST_OWNED = int'(ita_pkg::TBL_ACL_COUNTER);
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
      ita_log::error("check did not run: the silent TBL_CELL_LINK request was not seen");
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
      ita_log::error($sformatf(
                     "%0d answers of the buffer manager with the silent request's tag, expected 1",
                     env.ctl.stall_rsp_n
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

  virtual task body();
    logic                     [  1:0] resp;
    logic                     [ 31:0] status;
    logic                     [ 23:0] result_index;
    logic                     [127:0] rdata;
    logic                     [127:0] link;
    logic                     [  1:0] wresp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ri;
    logic                     [ 23:0] cell_ix;
    longint                           core_cycles;
    longint                           lat;
    env.install_stations(2, 1);
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_ENABLE, IRQ_TBL_TIMEOUT);
    start_traffic();
    cycles(2000);
    // Normal latency of every table under the traffic.
    for (int unsigned r = 0; r < 2; r++) other_tables(NO_SKIP, 1'b0, "normal");
    foreach (base_lat[t]) ita_log::info($sformatf("%s: normal %0d", t.name(), base_lat[t]));
    // The silent owner: its READ times out and is aborted.
    cell_ix = 24'($urandom_range(ita_pkg::ita_num_cells(env.cfg) - 1));
    keep_traffic();
    env.ctl.stall_on = 1'b1;
    tbl_read(ita_pkg::TBL_CELL_LINK, cell_ix, resp, status, result_index, rdata, core_cycles);
    ita_log::info($sformatf("the silent READ was answered after %0d core cycles", core_cycles));
    if (core_cycles < TBL_TIMEOUT_CYCLES || core_cycles * CORE_PS >= CTRL_TIMEOUT_CYCLES * CTRL_PS)
      ita_log::error(
          $sformatf(
          "silent READ answered after %0d core cycles: not the table-access timeout", core_cycles));
    check_access("silent READ", resp, ita_reg_addr_pkg::SLVERR, status, ita_pkg::TBL_ERR_TIMEOUT,
                 result_index, 24'h0, rdata, '0);
    check_irq("after the timeout", 1'b1);
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_STATUS, IRQ_TBL_TIMEOUT);
    check_irq("after the clear", 1'b0);
    // Every other table while the owner is still silent.
    other_tables(ita_pkg::TBL_CELL_LINK, 1'b1, "owner silent");
    check_abort();
    // The owner answers again: its next access.
    env.ctl.stall_on = 1'b0;
    keep_traffic();
    timed_access(ita_pkg::TBL_CELL_LINK, ita_pkg::TBL_OP_READ, cell_ix, '0, 0, st, rdata, lat);
    if (st != ita_pkg::TBL_OK || lat > 2 * base_lat[ita_pkg::TBL_CELL_LINK] + LAT_MARGIN)
      ita_log::error($sformatf(
                     "READ after the silence: %s after %0d control cycles, normal %0d",
                     st.name(),
                     lat,
                     base_lat[ita_pkg::TBL_CELL_LINK]
                     ));
    tbl_read(ita_pkg::TBL_CELL_LINK, cell_ix, resp, status, result_index, rdata, core_cycles);
    if (resp !== ita_reg_addr_pkg::OKAY || status[4:2] !== 3'(ita_pkg::TBL_OK)
        || result_index !== cell_ix || rdata[127:32] !== '0)
      ita_log::error($sformatf(
                     "READ after the silence: response %0d, TBL_STATUS %08h, index %0d, data %h",
                     resp,
                     status,
                     result_index,
                     rdata
                     ));
    check_irq("after the silence", 1'b0);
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
