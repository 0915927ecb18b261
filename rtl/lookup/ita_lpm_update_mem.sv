// ita_lpm_update_mem: memory-operation port of the route-table update sequencer
// (ita_lpm_update). The sequencer issues one operation at a time on the levels' port; it is
// held in o_mem_op with o_mem_valid until i_mem_grant, and a granted read stays outstanding
// until its i_mem_rvalid pulse, when its data word is captured as an entry, a slot or a count,
// by the memory it was read from; each keeps the last read of its memory.
// Latency: o_mem_valid rises the cycle after i_issue; o_idle is high from the cycle after the
// grant of a write, or after the data of the last outstanding read has been captured.
// o_can_issue is high while no operation is held or the held one is granted in this cycle with
// i_mem_follow: the next operation follows at the grant edge, so that a run of writes or of
// reads of one memory takes one granted cycle each (reads return in order, three cycles after
// their grants). A grant without i_mem_follow (an entry of the root or the short table, whose
// grant depends on the engine's lookup input) ends the held operation, and the next one is
// issued in the cycle after.
// i_withdraw (an aborted access) drops a held operation; one granted in that cycle stands, and
// a read's data still returns.
// Handshakes: i_issue only while o_can_issue; o_mem_valid/i_mem_grant held until granted or
// withdrawn.
module ita_lpm_update_mem
  import ita_pkg::*;
  import ita_lpm_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // from the sequencer
    input  logic            i_issue,       // start the operation i_op
    input  logic            i_withdraw,    // drop the held operation unless granted now
    input  ita_lpm_mem_op_t i_op,
    output logic            o_idle,        // no operation in flight
    output logic            o_can_issue,   // i_issue is taken at this edge
    // memory operations on the levels
    output logic            o_mem_valid,
    output ita_lpm_mem_op_t o_mem_op,
    input  logic            i_mem_grant,
    input  logic            i_mem_follow,  // with i_mem_grant: the next may follow at its edge
    input  logic            i_mem_rvalid,
    input  ita_lpm_entry_t  i_mem_rdata,
    // the last read's data
    output ita_lpm_entry_t  o_word,        // of an entry memory
    output ita_lpm_slot_t   o_slot,        // of a slot memory
    output ita_lpm_count_t  o_count        // of a count memory
);

  logic            mem_valid_r;
  ita_lpm_mem_op_t mem_op_r;
  // Granted reads still to return: at most one per cycle of the read latency.
  localparam int unsigned RD_OUT_MAX = 4;
  logic [$clog2(RD_OUT_MAX+1)-1:0] rd_out_r;
  logic                            rd_granted;

  assign o_mem_valid = mem_valid_r;
  assign o_mem_op    = mem_op_r;
  assign o_idle      = !mem_valid_r && (rd_out_r == '0);
  assign o_can_issue = !mem_valid_r || i_mem_follow;
  assign rd_granted  = mem_valid_r && !mem_op_r.we && i_mem_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= 1'b0;
    end else if (i_issue) begin
      mem_valid_r <= 1'b1;
    end else if (i_mem_grant || i_withdraw) begin
      mem_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_out_r <= '0;
    end else if (rd_granted != i_mem_rvalid) begin
      rd_out_r <= rd_granted ? rd_out_r + 1'b1 : rd_out_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) mem_op_r <= i_op;
  end

  always_ff @(posedge i_clk) begin
    if (i_mem_rvalid) begin
      unique case (mem_op_r.space)
        SPACE_ENTRY: o_word <= i_mem_rdata;
        SPACE_SLOT:  o_slot <= ita_lpm_slot_t'(i_mem_rdata.link_tail[LPM_SLOT_W-1:0]);
        default:     o_count <= ita_lpm_count_t'(i_mem_rdata.link_tail[LPM_CNT_W-1:0]);
      endcase
    end
  end

`ifndef SYNTHESIS
  // A grant that lets the next operation follow is a grant.
  property p_follow_granted;
    @(posedge i_clk) disable iff (!i_rst_n) i_mem_follow |-> i_mem_grant;
  endproperty
  a_follow_granted :
  assert property (p_follow_granted)
  else $error("%m: follow without a grant");

  // A held operation stays, unchanged, until its grant or a withdraw.
  property p_op_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    mem_valid_r && !i_mem_grant && !i_withdraw |=> mem_valid_r && $stable(
        mem_op_r
    );
  endproperty
  a_op_held :
  assert property (p_op_held)
  else $error("%m: operation withdrawn or changed before its grant");

  // A withdraw never comes with an issue.
  property p_withdraw_alone;
    @(posedge i_clk) disable iff (!i_rst_n) i_withdraw |-> !i_issue;
  endproperty
  a_withdraw_alone :
  assert property (p_withdraw_alone)
  else $error("%m: operation issued with a withdraw");

  // One operation at a time on the memory port.
  property p_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_can_issue;
  endproperty
  a_one_op :
  assert property (p_one_op)
  else $error("%m: memory operation issued while one is in flight");

  // Read data only for an outstanding read, and never more of them than the latency allows.
  property p_rd_out;
    @(posedge i_clk) disable iff (!i_rst_n) i_mem_rvalid |-> (rd_out_r != '0);
  endproperty
  a_rd_out :
  assert property (p_rd_out)
  else $error("%m: read data without an outstanding read");

  property p_rd_out_max;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(rd_out_r) <= RD_OUT_MAX;
  endproperty
  a_rd_out_max :
  assert property (p_rd_out_max)
  else $error("%m: %0d reads outstanding", rd_out_r);
`endif

endmodule
