// ita_lpm_update_mem: memory-operation port of the route-table update sequencer
// (ita_lpm_update). The sequencer issues one operation at a time on the levels' port; it is
// held in o_mem_op with o_mem_valid until i_mem_grant, and a read stays outstanding until its
// i_mem_rvalid pulse, when its data word is captured as an entry, a slot or a count, by the
// memory it was read from; each keeps the last read of its memory.
// Latency: o_mem_valid rises the cycle after i_issue; o_idle is high from the cycle after the
// grant of a write, or after the data of a read has been captured.
// Handshakes: i_issue only while o_idle; o_mem_valid/i_mem_grant held until granted.
module ita_lpm_update_mem
  import ita_pkg::*;
  import ita_lpm_pkg::*;
(
    input  logic            i_clk,
    input  logic            i_rst_n,
    // from the sequencer
    input  logic            i_issue,       // start the operation i_op
    input  ita_lpm_mem_op_t i_op,
    output logic            o_idle,        // no operation in flight
    // memory operations on the levels
    output logic            o_mem_valid,
    output ita_lpm_mem_op_t o_mem_op,
    input  logic            i_mem_grant,
    input  logic            i_mem_rvalid,
    input  ita_lpm_entry_t  i_mem_rdata,
    // the last read's data
    output ita_lpm_entry_t  o_word,        // of an entry memory
    output ita_lpm_slot_t   o_slot,        // of a slot memory
    output ita_lpm_count_t  o_count        // of a count memory
);

  logic            mem_valid_r;
  ita_lpm_mem_op_t mem_op_r;
  logic            mem_wait_rd_r;  // the operation is a read still to return

  assign o_mem_valid = mem_valid_r;
  assign o_mem_op    = mem_op_r;
  assign o_idle      = !mem_valid_r && !mem_wait_rd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r   <= 1'b0;
      mem_wait_rd_r <= 1'b0;
    end else if (i_issue) begin
      mem_valid_r   <= 1'b1;
      mem_wait_rd_r <= !i_op.we;
    end else begin
      if (i_mem_grant) mem_valid_r <= 1'b0;
      if (i_mem_rvalid) mem_wait_rd_r <= 1'b0;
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
  // One operation at a time on the memory port.
  property p_one_op;
    @(posedge i_clk) disable iff (!i_rst_n) i_issue |-> o_idle;
  endproperty
  a_one_op :
  assert property (p_one_op)
  else $error("%m: memory operation issued while one is in flight");
`endif

endmodule
