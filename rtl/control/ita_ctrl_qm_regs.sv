// ita_ctrl_qm_regs: the queue registers of the control unit (0x0D00 - 0x0DFF), core clock:
// QUEUE_STOP_0..2 (one stop bit per queue index, read/write), FLUSH_CTRL (queue index, and go:
// write 1 to flush that queue) and the read-only FLUSH_STATUS (busy, done, refused, and the
// packets released by the last command). The register file decodes the range and drives one
// access at a time: o_mapped and o_rdata follow i_addr combinationally (the file registers them
// into its response), a write lands at the edge of i_write under the byte strobes.
// A go while the queue manager's flush is busy is ignored (FLUSH_STATUS keeps the running one).
// Latency: none for reads, one edge for writes; o_flush_go is a pulse in the cycle after the
// write. Handshakes: i_flush_done is a pulse with i_flush_pkts and i_flush_reject valid.
module ita_ctrl_qm_regs
  import ita_pkg::*;
#(
    parameter  ita_cfg_t    CFG       = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NQ        = ita_num_queues(CFG),
    localparam int unsigned STOP_REGS = 3                     // 96 stop bits
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    // one register access of the range
    input  logic [      7:0] i_addr,          // byte address within 0x0D00 - 0x0DFF
    input  logic             i_write,         // pulse: write i_wdata under i_wstrb
    input  logic [     31:0] i_wdata,
    input  logic [      3:0] i_wstrb,
    output logic             o_mapped,        // i_addr names a register
    output logic [     31:0] o_rdata,
    // to the queue manager
    output logic [   NQ-1:0] o_q_stop,        // level per queue
    output logic             o_flush_go,      // pulse
    output logic [QID_W-1:0] o_flush_qid,
    input  logic             i_flush_busy,
    input  logic             i_flush_done,    // pulse
    input  logic             i_flush_reject,  // with done: the queue was not stopped
    input  logic [     15:0] i_flush_pkts     // with done: packets released
);

  localparam logic [7:0] OFS_STOP = 8'h00;  // QUEUE_STOP_0..2 at 0x00, 0x04, 0x08
  localparam logic [7:0] OFS_FLUSH_CTRL = 8'h10;
  localparam logic [7:0] OFS_FLUSH_STATUS = 8'h14;
  localparam int unsigned GO_BIT = 31;
  localparam int unsigned ST_BUSY = 0;
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_REFUSED = 2;
  localparam int unsigned ST_PKTS_LSB = 16;

  if (NQ > 32 * STOP_REGS || QID_W > 8) begin : g_check_queues
    $error("%m: %0d queues do not fit the stop registers", NQ);
  end

  // Packed arrays: an unpacked array that is reset becomes a memory in synthesis, whose flops
  // keep the reset only inside their data logic, which a gate-level run from X does not resolve.
  typedef logic [31:0] stop_word_t;
  stop_word_t [STOP_REGS-1:0] stop_r;
  logic       [    QID_W-1:0] qid_r;
  logic                       go_r;
  logic                       done_r;
  logic                       refused_r;
  logic       [         15:0] pkts_r;
  logic                       is_stop;
  logic       [          1:0] stop_word;
  logic                       go_write;

  // QUEUE_STOP_0..2 start at offset 0 (OFS_STOP).
  assign is_stop   = (i_addr < OFS_STOP + 8'(4 * STOP_REGS));
  assign stop_word = i_addr[3:2];

  // ------------------------------------------------------------------------------------------
  // Read decode
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_mapped = 1'b1;
    o_rdata  = '0;
    if (is_stop) begin
      o_rdata = stop_r[stop_word];
    end else begin
      unique case (i_addr)
        OFS_FLUSH_CTRL: o_rdata = 32'(qid_r);
        OFS_FLUSH_STATUS: begin
          o_rdata[ST_BUSY]         = i_flush_busy;
          o_rdata[ST_DONE]         = done_r;
          o_rdata[ST_REFUSED]      = refused_r;
          o_rdata[ST_PKTS_LSB+:16] = pkts_r;
        end
        default:        o_mapped = 1'b0;
      endcase
    end
  end

  // ------------------------------------------------------------------------------------------
  // Writes, the go pulse and the status of the last command
  // ------------------------------------------------------------------------------------------

  // go needs byte lane 3; a go while busy is ignored.
  assign go_write = i_write && (i_addr == OFS_FLUSH_CTRL) && i_wstrb[3] && i_wdata[GO_BIT]
                 && !i_flush_busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned r = 0; r < STOP_REGS; r++) stop_r[r] <= '0;
      qid_r <= '0;
    end else if (i_write && o_mapped) begin
      if (is_stop) begin
        stop_r[stop_word] <= ita_ctrl_pkg::ita_strobe_merge(stop_r[stop_word], i_wdata, i_wstrb);
      end else if ((i_addr == OFS_FLUSH_CTRL) && i_wstrb[0]) begin
        qid_r <= QID_W'(i_wdata[7:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r      <= 1'b0;
      done_r    <= 1'b0;
      refused_r <= 1'b0;
      pkts_r    <= '0;
    end else begin
      go_r <= go_write;
      if (go_write) begin
        done_r    <= 1'b0;
        refused_r <= 1'b0;
        pkts_r    <= '0;
      end else if (i_flush_done) begin
        done_r    <= 1'b1;
        refused_r <= i_flush_reject;
        pkts_r    <= i_flush_pkts;
      end
    end
  end

  for (genvar q = 0; q < NQ; q++) begin : g_stop
    assign o_q_stop[q] = stop_r[q/32][q%32];
  end

  // Stop bits past the configuration's queues are storage only.
  logic unused_stop;
  assign unused_stop = ^{stop_r[0], stop_r[1], stop_r[2]};

  assign o_flush_go  = go_r;
  assign o_flush_qid = qid_r;

`ifndef SYNTHESIS
  // The queue manager reports done only for a command it runs.
  property p_done_after_go;
    @(posedge i_clk) disable iff (!i_rst_n) i_flush_done |-> !go_r;
  endproperty
  a_done_after_go :
  assert property (p_done_after_go)
  else $error("%m: flush done in the cycle of a new go");
`endif

endmodule
