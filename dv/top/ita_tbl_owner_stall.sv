// ita_tbl_owner_stall: makes one table owner silent, for ita_test_tbl_owner_stall (control unit
// chapter, "Request tracking per owner"). The design is unchanged: while ctl.stall_on is high
// the buffer manager's link-read grants to its table port (tbl_link_grant) are forced low, so
// a TBL_CELL_LINK READ waits in the owner and is never answered by itself; the traffic's own
// link reads are not touched. Reported through ctl, from the first TBL_CELL_LINK request on
// the bus after stall_on rose (the stalled access) until the next request to the same owner:
// its tag and core cycle, the abort pulse that repeats its tag (op TBL_OP_ABORT, table and
// tag, core cycle), and the buffer manager's responses that carry the tag (count, first
// status and core cycle).
`timescale 1ps / 1ps
module ita_tbl_owner_stall (
    ita_tb_ctl_if ctl  // knobs and reports
);
  import ita_pkg::*;

  function automatic bit buffer_table(ita_table_e t);
    return t inside {TBL_BUFFER_CELL, TBL_CELL_LINK, TBL_FREE_LIST};
  endfunction

  // Signals are sampled between clock edges, when the registers have settled.
  initial begin
    ita_tbl_req_t q;
    ita_tbl_rsp_t r;
    ctl.stall_on       = 1'b0;
    ctl.stall_req_seen = 1'b0;
    ctl.stall_abort_n  = 0;
    ctl.stall_rsp_n    = 0;
    forever begin
      @(posedge ctl.stall_on);
      ctl.stall_req_seen = 1'b0;
      ctl.stall_abort_n  = 0;
      ctl.stall_rsp_n    = 0;
      force ita_tb_top.dut.u_buffer_manager.tbl_link_grant = 2'b00;
      fork
        begin
          @(negedge ctl.stall_on);
          release ita_tb_top.dut.u_buffer_manager.tbl_link_grant;
        end
      join_none
      // The stalled request.
      do begin
        @(negedge ctl.core_clk);
        q = ita_tb_top.dut.tbl_req;
      end while (!(q.valid === 1'b1 && q.table_id == TBL_CELL_LINK && q.op != TBL_OP_ABORT));
      ctl.stall_req_seen  = 1'b1;
      ctl.stall_tag       = q.tag;
      ctl.stall_req_cycle = ita_tb_top.core_cycle;
      // Its abort and the owner's responses with its tag, until the owner's next request.
      forever begin
        @(negedge ctl.core_clk);
        q = ita_tb_top.dut.tbl_req;
        r = ita_tb_top.dut.tbl_rsp_bm;
        if (r.valid === 1'b1 && r.tag == ctl.stall_tag) begin
          if (ctl.stall_rsp_n == 0) begin
            ctl.stall_rsp_status = r.status;
            ctl.stall_rsp_cycle  = ita_tb_top.core_cycle;
          end
          ctl.stall_rsp_n++;
        end
        if (q.valid === 1'b1 && buffer_table(q.table_id)) begin
          if (q.op != TBL_OP_ABORT) break;
          if (q.tag == ctl.stall_tag && q.table_id == TBL_CELL_LINK) begin
            if (ctl.stall_abort_n == 0) ctl.stall_abort_cycle = ita_tb_top.core_cycle;
            ctl.stall_abort_n++;
          end
        end
      end
    end
  end
endmodule
