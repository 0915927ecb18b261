// ita_tbl_late_rsp: makes one table response late, for ita_test_tbl_timeout (control unit
// chapter, "Indirect table access"). The design is unchanged: only the time at which the
// control unit sees a response moves. After ctl.tbl_hold rises it waits for the next request
// for table ctl.tbl_hold_table (the held access) on the table-access bus, then, by
// ctl.tbl_hold_owner:
// - 0, response kept: the control unit's response input (dut.tbl_rsp, the select of the units'
//   responses) is forced idle; the owner's answer to the held access, taken from the units'
//   own outputs, is kept and given to the control unit for one cycle, one cycle after the
//   next request on the bus (the access after the one that timed out); the net is then
//   released. Any other response hidden meanwhile is counted (ctl.tbl_hidden_other).
// - 1, owner held (TBL_NEXTHOP only): the next-hop table's grant is forced low, so the table
//   keeps the request, until one cycle after the next request on the bus; the first answer of
//   the table after that reaches the control unit as the owner gives it.
// Reported through ctl: the held access's tag, the tag and core cycle of the late answer, and
// whether the control unit was waiting for an access, with which tag, when it saw the answer.
`timescale 1ps / 1ps
module ita_tbl_late_rsp (
    ita_tb_ctl_if ctl  // knobs and reports
);
  import ita_pkg::*;

  ita_tbl_rsp_t tb_tbl_rsp;  // the value forced onto dut.tbl_rsp

  // The answering unit's response, from the units' own outputs (never forced).
  function automatic ita_tbl_rsp_t owner_rsp();
    ita_tbl_rsp_t r;
    r = '0;
    if (ita_tb_top.dut.tbl_rsp_em.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_em;
    if (ita_tb_top.dut.tbl_rsp_bm.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_bm;
    if (ita_tb_top.dut.tbl_rsp_qm.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_qm;
    if (ita_tb_top.dut.tbl_rsp_stats.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_stats;
    if (ita_tb_top.dut.tbl_rsp_egress.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_egress;
    if (ita_tb_top.dut.tbl_rsp_lpm.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_lpm;
    if (ita_tb_top.dut.tbl_rsp_nh.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_nh;
    if (ita_tb_top.dut.tbl_rsp_rep.valid === 1'b1) r = ita_tb_top.dut.tbl_rsp_rep;
    return r;
  endfunction

  // Signals are sampled between clock edges, when the registers have settled.
  task automatic next_request(input bit count_hidden);
    ita_tbl_rsp_t seen;
    forever begin
      @(negedge ctl.core_clk);
      if (ita_tb_top.dut.tbl_req.valid === 1'b1) break;
      seen = owner_rsp();
      if (count_hidden && seen.valid) ctl.tbl_hidden_other++;
    end
  endtask

  // The control unit's engine as it sees the late answer (sampled in the answer's cycle).
  function automatic void report_late(ita_tbl_rsp_t late);
    ctl.tbl_late_tag      = late.tag;
    ctl.tbl_late_cycle    = ita_tb_top.core_cycle;
    ctl.tbl_late_waiting  = (ita_tb_top.dut.u_ctrl.u_tbl_engine.state_r == 2'd1);  // ENG_WAIT
    ctl.tbl_late_wait_tag = ita_tb_top.dut.u_ctrl.u_tbl_engine.req_r.tag;
  endfunction

  initial begin
    ita_tbl_rsp_t held;
    ita_tbl_rsp_t seen;
    ctl.tbl_hold         = 1'b0;
    ctl.tbl_hold_owner   = 1'b0;
    ctl.tbl_held         = 1'b0;
    ctl.tbl_late_given   = 1'b0;
    ctl.tbl_hidden_other = 0;
    tb_tbl_rsp           = '0;
    forever begin
      @(posedge ctl.tbl_hold);
      ctl.tbl_held       = 1'b0;
      ctl.tbl_late_given = 1'b0;
      do
      @(negedge ctl.core_clk);
      while (!(ita_tb_top.dut.tbl_req.valid === 1'b1 &&
               5'(ita_tb_top.dut.tbl_req.table_id) == ctl.tbl_hold_table));
      ctl.tbl_held_tag = ita_tb_top.dut.tbl_req.tag;
      if (ctl.tbl_hold_owner) begin
        force ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.grant = 1'b0;
        next_request(1'b0);
        @(negedge ctl.core_clk);
        release ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.grant;
        ctl.tbl_held = 1'b1;
        do begin
          @(negedge ctl.core_clk);
          seen = owner_rsp();
        end while (!seen.valid);
        report_late(seen);
        ctl.tbl_held_cycle = ctl.tbl_late_cycle;
        ctl.tbl_late_given = 1'b1;
      end else begin
        force ita_tb_top.dut.tbl_rsp = tb_tbl_rsp;
        forever begin
          @(negedge ctl.core_clk);
          seen = owner_rsp();
          if (seen.valid && seen.tag == ctl.tbl_held_tag) break;
          if (seen.valid) ctl.tbl_hidden_other++;
        end
        held               = seen;
        ctl.tbl_held_cycle = ita_tb_top.core_cycle;
        ctl.tbl_held       = 1'b1;
        next_request(1'b1);
        @(negedge ctl.core_clk);
        seen = owner_rsp();
        if (seen.valid) ctl.tbl_hidden_other++;
        tb_tbl_rsp = held;
        report_late(held);
        // Idle again before the release: a released variable keeps its forced value until its
        // always_comb block runs again.
        @(negedge ctl.core_clk);
        tb_tbl_rsp = '0;
        #(1ps);
        release ita_tb_top.dut.tbl_rsp;
        ctl.tbl_late_given = 1'b1;
      end
    end
  end
endmodule
