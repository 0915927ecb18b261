// ita_test_tbl_timeout: a table access that times out at the top level, and the late response
// to it (control unit chapter, "Indirect table access" and "Interrupts"; register reference,
// "Indirect table access"). Every table has an owner that answers in time, so the testbench
// makes one answer late (ita_tbl_late_rsp; the design is unchanged). tbl_timeout keeps the
// next-hop table's response to one READ from the control unit and gives it to the control
// unit while the next access waits; tbl_timeout_owner instead holds the table's grant until
// then, so that the table itself still holds the READ when the next access starts and answers
// late on its own. The next-hop table aborts a timed-out access: with its response kept, the
// owner's answer to the abort is kept from the control unit too; with its grant held, the
// owner drops the READ on the abort and its answer to it is the late answer, before the next
// access starts. Traffic as in table_access_live: line-rate
// 60-byte unicast on every MAC port, port p to the stations of port p + 1 (Lab-min: 30 % to
// unknown destinations, dropped), which keeps the editor's next-hop reads going. Checked:
// - the held READ (entry A): its TBL_CMD write answers SLVERR no earlier than
//   TBL_TIMEOUT_CYCLES core cycles after its start and before the control side's timeout;
//   TBL_STATUS done, not busy, TBL_ERR_TIMEOUT; TBL_RDATA0..3 and TBL_RESULT_INDEX zero;
// - the timeout interrupt (only it enabled): IRQ_RAW and IRQ_STATUS bit tbl_timeout set and
//   o_irq high; a write of 1 to IRQ_STATUS.tbl_timeout clears both and o_irq falls;
// - one request outstanding: no request on the bus between the held READ and its late answer
//   but one abort pulse with its tag; with the response kept, the late answer (the held READ's
//   tag) reaches the control unit while the next access (a READ of entry B) waits with its
//   request held; with the grant held, the owner's answer to the abort comes within four core
//   cycles of it; the next request goes out after the late answer with the next tag, and the
//   access answers OKAY with entry B's data and index, not the late answer's, with no second
//   timeout and no other response hidden by the hold;
// - a READ of entry A afterwards returns the entry written (the table was not disturbed);
// - every frame against the reference model and every counter strictly.
class ita_test_tbl_timeout extends ita_test_table_access_live;
  bit owner_hold;  // hold the table's grant, else its response

  // Core and control clock periods of the testbench (ita_tb_top), picoseconds.
  localparam longint CORE_PS = 1600;
  localparam longint CTRL_PS = 5000;
  // The control unit's timeouts (control unit chapter, "Indirect table access" and "Timeouts
  // and resets").
  localparam longint TBL_TIMEOUT_CYCLES = 4096;
  localparam longint CTRL_TIMEOUT_CYCLES = 8192;
  localparam logic [31:0] IRQ_TBL_TIMEOUT = 32'h1;

  // The traffic of table_access_live (top_up frames per port kept waiting, known_pct % to
  // known stations).
  function new(ita_env env, string name, int unsigned top_up, int unsigned known_pct,
               bit owner_hold);
    super.new(env, 0, top_up, known_pct);
    this.name       = name;
    this.owner_hold = owner_hold;
  endfunction

  // A READ of one table entry: response, status register, result index and data, and the
  // core cycles the TBL_CMD write took.
  task automatic tbl_read(input ita_pkg::ita_table_e table_id, input logic [23:0] index,
                          output logic [1:0] resp, output logic [31:0] status,
                          output logic [23:0] result_index, output logic [127:0] rdata,
                          output longint core_cycles);
    logic   [31:0] v;
    longint        t0;
    env.regs.wr(ita_reg_addr_pkg::A_TBL_INDEX, 32'(index));
    t0 = env.ctl.core_cycle;
    env.regs.m.write(ita_reg_addr_pkg::A_TBL_CMD, {
                     1'b1, 20'h0, 3'(ita_pkg::TBL_OP_READ), 3'h0, 5'(table_id)}, 4'hF, resp);
    core_cycles = env.ctl.core_cycle - t0;
    env.regs.rd(ita_reg_addr_pkg::A_TBL_STATUS, status);
    env.regs.rd(ita_reg_addr_pkg::A_TBL_RESULT_INDEX, v);
    result_index = v[23:0];
    for (int unsigned i = 0; i < 4; i++) begin
      env.regs.rd(ita_reg_addr_pkg::A_TBL_RDATA0 + 16'(4 * i), v);
      rdata[32*i+:32] = v;
    end
  endtask

  // A READ of one next-hop entry.
  task automatic nh_read(input logic [23:0] index, output logic [1:0] resp,
                         output logic [31:0] status, output logic [23:0] result_index,
                         output logic [127:0] rdata, output longint core_cycles);
    tbl_read(ita_pkg::TBL_NEXTHOP, index, resp, status, result_index, rdata, core_cycles);
  endtask

  // Checks a completed access: its response, TBL_STATUS (done, not busy, the status), the
  // result index and the data.
  function void check_access(string what, logic [1:0] resp, logic [1:0] exp_resp,
                             logic [31:0] status, ita_pkg::ita_tbl_status_e exp_status,
                             logic [23:0] result_index, logic [23:0] exp_index, logic [127:0] rdata,
                             logic [127:0] exp_rdata);
    if (resp !== exp_resp)
      ita_log::error($sformatf("%s: TBL_CMD response %0d, expected %0d", what, resp, exp_resp));
    if (status[0] !== 1'b0 || status[1] !== 1'b1 || status[4:2] !== 3'(exp_status))
      ita_log::error(
          $sformatf(
          "%s: TBL_STATUS %08h, expected done, not busy, status %s", what, status, exp_status.name()
          ));
    if (result_index !== exp_index)
      ita_log::error($sformatf(
                     "%s: TBL_RESULT_INDEX %0d, expected %0d", what, result_index, exp_index));
    if (rdata !== exp_rdata)
      ita_log::error($sformatf("%s: TBL_RDATA %032h, expected %032h", what, rdata, exp_rdata));
  endfunction

  // IRQ_RAW and IRQ_STATUS bit tbl_timeout, and o_irq once its synchronizer has followed.
  task automatic check_irq(string when, bit exp);
    logic [31:0] raw;
    logic [31:0] st;
    repeat (8) @(posedge env.ctl.ctrl_clk);
    env.regs.rd(ita_reg_addr_pkg::A_IRQ_RAW, raw);
    env.regs.rd(ita_reg_addr_pkg::A_IRQ_STATUS, st);
    if (raw[0] !== exp || st[0] !== exp || env.axil.vif.irq !== exp)
      ita_log::error($sformatf(
                     "%s: IRQ_RAW %08h, IRQ_STATUS %08h, o_irq %b; tbl_timeout expected %b",
                     when,
                     raw,
                     st,
                     env.axil.vif.irq,
                     exp
                     ));
    if (st & ~IRQ_TBL_TIMEOUT)
      ita_log::error($sformatf("%s: IRQ_STATUS %08h shows a source not enabled", when, st));
  endtask

  virtual task body();
    logic                     [ 23:0] ix_a;
    logic                     [ 23:0] ix_b;
    logic                     [127:0] entry_a;
    logic                     [127:0] entry_b;
    logic                     [  1:0] resp;
    logic                     [ 31:0] status;
    logic                     [ 23:0] result_index;
    logic                     [127:0] rdata;
    logic                     [  1:0] wresp;
    ita_pkg::ita_tbl_status_e         st;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    longint                           core_cycles;
    // Two next-hop entries with different contents (every bit of the entry is stored; no
    // frame of the traffic is routed or carries their edit index).
    ix_a    = 24'(env.cfg.next_hops - 1);
    ix_b    = 24'(env.cfg.next_hops - 2);
    entry_a = {$urandom(), $urandom(), $urandom(), $urandom()};
    entry_b = ~entry_a ^ {$urandom(), $urandom(), $urandom(), $urandom()};
    if (entry_b == entry_a) entry_b = ~entry_a;
    env.install_stations(2, 1);
    env.regs.tbl(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, ix_a, entry_a, 4, 0, 1'b0, wresp, st,
                 ri, rd);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("write of entry A: %s", st.name()));
    env.regs.tbl(ita_pkg::TBL_NEXTHOP, ita_pkg::TBL_OP_WRITE, ix_b, entry_b, 4, 0, 1'b0, wresp, st,
                 ri, rd);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("write of entry B: %s", st.name()));
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_ENABLE, IRQ_TBL_TIMEOUT);
    check_irq("before the timeout", 1'b0);
    start_traffic();
    cycles(2000);
    // The held READ of entry A times out.
    keep_traffic();
    env.ctl.tbl_hold_table = 5'(ita_pkg::TBL_NEXTHOP);
    env.ctl.tbl_hold_owner = owner_hold;
    env.ctl.tbl_hold       = 1'b1;
    nh_read(ix_a, resp, status, result_index, rdata, core_cycles);
    ita_log::info($sformatf("the held READ was answered after %0d core cycles", core_cycles));
    if (core_cycles < TBL_TIMEOUT_CYCLES || core_cycles * CORE_PS >= CTRL_TIMEOUT_CYCLES * CTRL_PS)
      ita_log::error(
          $sformatf(
          "held READ answered after %0d core cycles: not the table-access timeout", core_cycles));
    if (!owner_hold && env.ctl.tbl_held !== 1'b1)
      ita_log::error("check did not run: the owner's response to the held READ was not seen");
    check_access("held READ of entry A", resp, ita_reg_addr_pkg::SLVERR, status,
                 ita_pkg::TBL_ERR_TIMEOUT, result_index, 24'h0, rdata, '0);
    // The interrupt: raised, then cleared.
    check_irq("after the timeout", 1'b1);
    env.regs.wr(ita_reg_addr_pkg::A_IRQ_STATUS, IRQ_TBL_TIMEOUT);
    check_irq("after the clear", 1'b0);
    // The next access: the late response comes while it waits, and is not taken for its own.
    keep_traffic();
    nh_read(ix_b, resp, status, result_index, rdata, core_cycles);
    if (env.ctl.tbl_late_given !== 1'b1) begin
      ita_log::error("check did not run: the late response was not given to the control unit");
    end else begin
      ita_log::info($sformatf(
                    "late response: tag %0d (held READ %0d), answered %0d, seen %0d",
                    env.ctl.tbl_late_tag,
                    env.ctl.tbl_held_tag,
                    env.ctl.tbl_held_cycle,
                    env.ctl.tbl_late_cycle
                    ));
      if (env.ctl.tbl_late_tag != env.ctl.tbl_held_tag)
        ita_log::error($sformatf(
                       "the late response carries tag %0d, not the held READ's %0d",
                       env.ctl.tbl_late_tag,
                       env.ctl.tbl_held_tag
                       ));
      if (env.ctl.tbl_abort_n != 1)
        ita_log::error($sformatf(
                       "%0d abort pulses with the held READ's tag, expected 1", env.ctl.tbl_abort_n
                       ));
      else if (owner_hold && (env.ctl.tbl_late_cycle <= env.ctl.tbl_abort_cycle
                              || env.ctl.tbl_late_cycle > env.ctl.tbl_abort_cycle + 4))
        ita_log::error($sformatf(
                       "the owner answered the abort at cycle %0d, the abort at %0d",
                       env.ctl.tbl_late_cycle,
                       env.ctl.tbl_abort_cycle
                       ));
      if (!owner_hold && (env.ctl.tbl_late_waiting !== 1'b1 || env.ctl.tbl_late_held !== 1'b1))
        ita_log::error($sformatf(
                       "check did not run: late response (tag %0d): control unit %s",
                       env.ctl.tbl_late_tag,
                       env.ctl.tbl_late_waiting ? "had sent the next request" : "did not wait"
                       ));
      if (env.ctl.tbl_late_wait_tag != env.ctl.tbl_held_tag)
        ita_log::error($sformatf(
                       "late response: the last request sent had tag %0d, not the held READ's %0d",
                       env.ctl.tbl_late_wait_tag,
                       env.ctl.tbl_held_tag
                       ));
      if (env.ctl.tbl_early_req != 0)
        ita_log::error($sformatf(
                       "%0d table requests on the bus while the held READ was outstanding",
                       env.ctl.tbl_early_req
                       ));
      ita_log::info($sformatf(
                    "requests before the late response %0d; next request: tag %0d at %0d",
                    env.ctl.tbl_early_req,
                    env.ctl.tbl_next_tag,
                    env.ctl.tbl_next_cycle
                    ));
      if (env.ctl.tbl_next_seen !== 1'b1)
        ita_log::error("check did not run: no table request after the late response");
      else if (env.ctl.tbl_next_tag != 4'(env.ctl.tbl_held_tag + 1)
               || env.ctl.tbl_next_cycle <= env.ctl.tbl_late_cycle)
        ita_log::error($sformatf(
                       "next request: tag %0d at cycle %0d, expected %0d after cycle %0d",
                       env.ctl.tbl_next_tag,
                       env.ctl.tbl_next_cycle,
                       4'(env.ctl.tbl_held_tag + 1),
                       env.ctl.tbl_late_cycle
                       ));
    end
    if (env.ctl.tbl_hidden_other != 0)
      ita_log::error(
          $sformatf("%0d other table responses were hidden by the hold", env.ctl.tbl_hidden_other));
    env.ctl.tbl_hold = 1'b0;
    check_access("READ of entry B after the late response", resp, ita_reg_addr_pkg::OKAY, status,
                 ita_pkg::TBL_OK, result_index, ix_b, rdata, entry_b);
    check_irq("after the late response", 1'b0);
    // The entry that timed out reads back as written.
    nh_read(ix_a, resp, status, result_index, rdata, core_cycles);
    check_access("READ of entry A after the timeout", resp, ita_reg_addr_pkg::OKAY, status,
                 ita_pkg::TBL_OK, result_index, ix_a, rdata, entry_a);
    check_irq("at the end", 1'b0);
    env.drain();
    env.check_counters(1'b1, 1'b1);
  endtask
endclass
