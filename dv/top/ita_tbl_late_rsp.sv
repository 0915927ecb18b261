// ita_tbl_late_rsp: makes one table response late, for ita_test_tbl_timeout (control unit
// chapter, "Indirect table access"). The design is unchanged: only the time at which the
// control unit sees a response moves. After ctl.tbl_hold rises it waits for the next request
// for table ctl.tbl_hold_table (the held access) on the table-access bus, then, by
// ctl.tbl_hold_owner:
// - 0, response kept: the next-hop table's response input of the control unit
//   (dut.tbl_rsp_own[OWN_NEXTHOP]) is forced idle; the owner's answer to the held access, taken
//   from the units' own outputs, is kept and given to the control unit for one cycle,
//   LATE_CYCLES after the control unit's next access started (the access after the one that
//   timed out); the net is then released. Any other response hidden meanwhile is counted (ctl.tbl_hidden_other).
// - 1, owner held (TBL_NEXTHOP only): the next-hop table's grant is forced low, so the table
//   keeps the request until the control unit's abort after the timeout; the table's first
//   answer with the held tag (to the abort) reaches the control unit as the owner gives it,
//   and the grant is released.
// Reported through ctl: the held access's tag, the tag and core cycle of the late answer,
// whether the control unit was waiting for an access and held its request, with the tag of its
// last request, when it saw the answer; the requests on the bus between the held one and the
// late answer (abort pulses with the held tag counted apart), and the first one after it.
`timescale 1ps / 1ps
module ita_tbl_late_rsp (
    ita_tb_ctl_if ctl  // knobs and reports
);
  import ita_pkg::*;

  // Core cycles from the next access's start to the late answer or the grant's release.
  localparam int unsigned LATE_CYCLES = 40;
  // The control unit engine's states (ita_ctrl_tbl_engine): waiting for an access's end.
  localparam logic [1:0] ENG_WAIT = 2'd1;

  ita_tbl_rsp_t tb_tbl_rsp;  // the value forced onto the next-hop table's response input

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

  // A request on the bus while the held access is outstanding: an abort of it, or another.
  function automatic void count_req();
    if (ita_tb_top.dut.tbl_req.valid !== 1'b1) return;
    if (ita_tb_top.dut.tbl_req.op == TBL_OP_ABORT && ita_tb_top.dut.tbl_req.tag == ctl.tbl_held_tag)
    begin
      if (ctl.tbl_abort_n == 0) ctl.tbl_abort_cycle = ita_tb_top.core_cycle;
      ctl.tbl_abort_n++;
    end else begin
      ctl.tbl_early_req++;
    end
  endfunction

  function automatic logic engine_waiting();
    return ita_tb_top.dut.u_ctrl.u_tbl_engine.state_r == ENG_WAIT;
  endfunction

  // Signals are sampled between clock edges, when the registers have settled. Waits until the
  // held access has ended (timed out) and the next one has waited LATE_CYCLES, counting the
  // requests on the bus and, with count_hidden, the units' responses meanwhile.
  task automatic next_access(input bit count_hidden);
    ita_tbl_rsp_t seen;
    int unsigned  n;
    bit           ended;
    ended = 1'b0;
    n     = 0;
    forever begin
      @(negedge ctl.core_clk);
      count_req();
      seen = owner_rsp();
      // The owner's answer to the abort carries the held tag: kept from the control unit too.
      if (count_hidden && seen.valid && seen.tag != ctl.tbl_held_tag) ctl.tbl_hidden_other++;
      if (!engine_waiting()) ended = 1'b1;
      else if (ended) n++;
      if (n == LATE_CYCLES) break;
    end
  endtask

  // The control unit's engine as it sees the late answer (sampled in the answer's cycle).
  function automatic void report_late(ita_tbl_rsp_t late);
    ctl.tbl_late_tag      = late.tag;
    ctl.tbl_late_cycle    = ita_tb_top.core_cycle;
    ctl.tbl_late_waiting  = engine_waiting();
    ctl.tbl_late_wait_tag = ita_tb_top.dut.u_ctrl.u_tbl_engine.req_r.tag;
    ctl.tbl_late_held     = ita_tb_top.dut.u_ctrl.u_tbl_engine.held_r;
  endfunction

  // The first request on the bus after the late answer.
  task automatic report_next();
    do @(negedge ctl.core_clk); while (ita_tb_top.dut.tbl_req.valid !== 1'b1);
    ctl.tbl_next_tag   = ita_tb_top.dut.tbl_req.tag;
    ctl.tbl_next_cycle = ita_tb_top.core_cycle;
    ctl.tbl_next_seen  = 1'b1;
  endtask

  initial begin
    ita_tbl_rsp_t held;
    ita_tbl_rsp_t seen;
    ctl.tbl_hold         = 1'b0;
    ctl.tbl_hold_owner   = 1'b0;
    ctl.tbl_held         = 1'b0;
    ctl.tbl_late_given   = 1'b0;
    ctl.tbl_hidden_other = 0;
    ctl.tbl_early_req    = 0;
    ctl.tbl_abort_n      = 0;
    ctl.tbl_next_seen    = 1'b0;
    tb_tbl_rsp           = '0;
    forever begin
      @(posedge ctl.tbl_hold);
      ctl.tbl_held       = 1'b0;
      ctl.tbl_late_given = 1'b0;
      ctl.tbl_early_req  = 0;
      ctl.tbl_abort_n    = 0;
      ctl.tbl_next_seen  = 1'b0;
      do
      @(negedge ctl.core_clk);
      while (!(ita_tb_top.dut.tbl_req.valid === 1'b1 &&
               5'(ita_tb_top.dut.tbl_req.table_id) == ctl.tbl_hold_table));
      ctl.tbl_held_tag = ita_tb_top.dut.tbl_req.tag;
      if (ctl.tbl_hold_owner) begin
        force ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.u_table.grant = 1'b0;
        ctl.tbl_held = 1'b1;
        do begin
          @(negedge ctl.core_clk);
          count_req();
          seen = owner_rsp();
        end while (!(seen.valid && seen.tag == ctl.tbl_held_tag));
        report_late(seen);
        release ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.u_table.grant;
        ctl.tbl_held_cycle = ctl.tbl_late_cycle;
        ctl.tbl_late_given = 1'b1;
        report_next();
      end else begin
        force ita_tb_top.dut.tbl_rsp_own[ita_ctrl_pkg::OWN_NEXTHOP] = tb_tbl_rsp;
        forever begin
          @(negedge ctl.core_clk);
          count_req();
          seen = owner_rsp();
          if (seen.valid && seen.tag == ctl.tbl_held_tag) break;
          if (seen.valid) ctl.tbl_hidden_other++;
        end
        held               = seen;
        ctl.tbl_held_cycle = ita_tb_top.core_cycle;
        ctl.tbl_held       = 1'b1;
        next_access(1'b1);
        tb_tbl_rsp = held;
        report_late(held);
        // Idle again before the release: a released variable keeps its forced value until its
        // always_comb block runs again.
        @(negedge ctl.core_clk);
        tb_tbl_rsp = '0;
        #(1ps);
        release ita_tb_top.dut.tbl_rsp_own[ita_ctrl_pkg::OWN_NEXTHOP];
        ctl.tbl_late_given = 1'b1;
        report_next();
      end
    end
  end
endmodule
