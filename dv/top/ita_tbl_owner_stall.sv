// ita_tbl_owner_stall: makes the owner of one table silent, for ita_test_tbl_owner_stall
// (control unit chapter, "Request tracking per owner"). The design is unchanged: while
// ctl.stall_on is high the testbench forces the one signal by which the owner of
// ctl.stall_table starts the access's wait-free step, so that the access waits in the owner
// and is never answered by itself, while the owner's other work (forwarding reads, frees,
// learns) is not touched: the buffer manager's link-read request of its table port (so no
// link arbiter sees it), the exact-match probe take, the queue manager's descriptor slot, the
// counter engine's bank read requests, the next-hop, VLAN and ECMP tables' and the
// replicator's slot grants, the ACL hit counters' read request. Reported through ctl, from
// the first request for stall_table on the bus after stall_on rose (the stalled access) until
// the next request to the same owner: its tag and core cycle, the abort pulse that repeats its
// tag (op TBL_OP_ABORT, table and tag, core cycle), and the owner's responses that carry the
// tag (count, first status and core cycle).
`timescale 1ps / 1ps
module ita_tbl_owner_stall (
    ita_tb_ctl_if ctl  // knobs and reports
);
  import ita_pkg::*;
  import ita_ctrl_pkg::*;

  task automatic hold(input ita_table_e t);
    unique case (t)
      TBL_CELL_LINK:   force ita_tb_top.dut.u_buffer_manager.tbl_link_req = 1'b0;
      TBL_MAC:         force ita_tb_top.dut.u_exact_match.prb_take = 1'b0;
      TBL_DESC:        force ita_tb_top.dut.u_queue_manager.tbl_go = 1'b0;
      TBL_COUNTER:     force ita_tb_top.dut.u_observe.u_stats_counters.bank_rd_req_r = '0;
      TBL_NEXTHOP: begin
        force ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.u_table.grant = 1'b0;
      end
      TBL_VLAN:        force ita_tb_top.dut.u_action_resolver.u_vlan_table.u_table.grant = 1'b0;
      TBL_ECMP_GROUP:  force ita_tb_top.dut.u_action_resolver.u_route.u_ecmp.grant = 1'b0;
      TBL_MCAST:       force ita_tb_top.dut.u_replicator.u_tables.grant = 1'b0;
      TBL_ACL_COUNTER: force ita_tb_top.dut.u_acl.cnt_req_r = 1'b0;
      default:         $fatal(1, "ita_tbl_owner_stall: no silent owner for table %0d", t);
    endcase
  endtask

  task automatic free(input ita_table_e t);
    unique case (t)
      TBL_CELL_LINK:   release ita_tb_top.dut.u_buffer_manager.tbl_link_req;
      TBL_MAC:         release ita_tb_top.dut.u_exact_match.prb_take;
      TBL_DESC:        release ita_tb_top.dut.u_queue_manager.tbl_go;
      TBL_COUNTER:     release ita_tb_top.dut.u_observe.u_stats_counters.bank_rd_req_r;
      TBL_NEXTHOP:     release ita_tb_top.dut.u_action_resolver.u_route.u_nexthops.u_table.grant;
      TBL_VLAN:        release ita_tb_top.dut.u_action_resolver.u_vlan_table.u_table.grant;
      TBL_ECMP_GROUP:  release ita_tb_top.dut.u_action_resolver.u_route.u_ecmp.grant;
      TBL_MCAST:       release ita_tb_top.dut.u_replicator.u_tables.grant;
      TBL_ACL_COUNTER: release ita_tb_top.dut.u_acl.cnt_req_r;
      default:         ;
    endcase
  endtask

  // Signals are sampled between clock edges, when the registers have settled.
  initial begin
    ita_tbl_req_t   q;
    ita_tbl_rsp_t   r;
    ita_table_e     t;
    ita_tbl_owner_e own;
    ctl.stall_on       = 1'b0;
    ctl.stall_req_seen = 1'b0;
    ctl.stall_abort_n  = 0;
    ctl.stall_rsp_n    = 0;
    forever begin
      @(posedge ctl.stall_on);
      t                  = ita_table_e'(ctl.stall_table);
      own                = tbl_owner(t);
      ctl.stall_req_seen = 1'b0;
      ctl.stall_abort_n  = 0;
      ctl.stall_rsp_n    = 0;
      hold(t);
      fork
        begin
          @(negedge ctl.stall_on);
          free(t);
        end
      join_none
      // The stalled request.
      do begin
        @(negedge ctl.core_clk);
        q = ita_tb_top.dut.tbl_req;
      end while (!(q.valid === 1'b1 && q.table_id == t && q.op != TBL_OP_ABORT));
      ctl.stall_req_seen  = 1'b1;
      ctl.stall_tag       = q.tag;
      ctl.stall_req_cycle = ita_tb_top.core_cycle;
      // Its abort and the owner's responses with its tag, until the owner's next request.
      forever begin
        @(negedge ctl.core_clk);
        q = ita_tb_top.dut.tbl_req;
        r = ita_tb_top.dut.tbl_rsp_own[own];
        if (r.valid === 1'b1 && r.tag == ctl.stall_tag) begin
          if (ctl.stall_rsp_n == 0) begin
            ctl.stall_rsp_status = r.status;
            ctl.stall_rsp_cycle  = ita_tb_top.core_cycle;
          end
          ctl.stall_rsp_n++;
        end
        if (q.valid === 1'b1 && tbl_owner(q.table_id) == own) begin
          if (q.op != TBL_OP_ABORT) break;
          if (q.tag == ctl.stall_tag && q.table_id == t) begin
            if (ctl.stall_abort_n == 0) ctl.stall_abort_cycle = ita_tb_top.core_cycle;
            ctl.stall_abort_n++;
          end
        end
      end
    end
  end
endmodule
