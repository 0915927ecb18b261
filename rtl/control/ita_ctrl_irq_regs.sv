// ita_ctrl_irq_regs: interrupt aggregation and counter snapshot control of the control unit,
// core clock: IRQ_RAW (pending bits set by the source pulses), IRQ_ENABLE, IRQ_STATUS (reads
// IRQ_RAW & IRQ_ENABLE, write 1 to clear), the registered interrupt o_irq, and SNAP_CTRL
// (go, clear, busy) with the snapshot pulse to the counter engine.
// The register file decodes one access at a time: o_rdata follows i_sel (registered in the
// file) and is zero for other selects; a write lands at the edge of i_write under the byte
// strobes. A SNAP_CTRL go while a snapshot runs is refused (o_snap_refused, same cycle as
// i_write: the file answers SLVERR) and starts nothing.
// Latency: a source pulse sets its pending bit at the next edge and o_irq one edge later;
// o_snap_go is one cycle after the go write. Handshakes: none (pulses and levels).
module ita_ctrl_irq_regs
  import ita_pkg::*;
  import ita_ctrl_pkg::*;
(
    input  logic                            i_clk,           // core clock
    input  logic                            i_rst_n,         // core reset, synchronous
    // execute step of the register file: the decoded access
    input  ita_reg_sel_e                    i_sel,
    input  logic                            i_write,         // pulse: write the access
    input  logic          [AXIL_DATA_W-1:0] i_wdata,
    input  logic          [AXIL_STRB_W-1:0] i_wstrb,
    output logic          [AXIL_DATA_W-1:0] o_rdata,
    output logic                            o_snap_refused,  // go while busy
    // interrupt sources (pulses)
    input  logic                            i_tbl_timeout,
    input  logic                            i_insert_fail,
    input  logic                            i_learn_lost,
    input  logic          [  OBS_IRQ_W-1:0] i_obs_irq,       // capture trigger, done, trace
    input  logic                            i_flush_done,
    input  ita_stat_evt_t                   i_evt_idrop,
    input  ita_stat_evt_t                   i_evt_drop,
    output logic                            o_irq,           // |(IRQ_RAW & IRQ_ENABLE)
    // counter snapshot
    output logic                            o_snap_go,       // pulse
    output logic                            o_snap_clear,    // level, sampled with go
    input  logic                            i_snap_done      // pulse
);

  localparam int unsigned DW = AXIL_DATA_W;

  logic [IRQ_W-1:0] irq_enable_r;
  logic [IRQ_W-1:0] irq_raw_r;
  logic [IRQ_W-1:0] irq_raw_nxt;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic             irq_r;
  logic [   DW-1:0] wmask;
  logic             snap_go_write;  // a SNAP_CTRL write with go in a strobed lane
  logic             snap_start;
  logic             snap_clear_r;
  logic             snap_busy_r;
  logic             snap_go_r;

  always_comb begin
    for (int unsigned lane = 0; lane < AXIL_STRB_W; lane++) begin
      wmask[8*lane+:8] = {8{i_wstrb[lane]}};
    end
  end

  // ------------------------------------------------------------------------------------------
  // Interrupts: raw status set by events, cleared by writing 1 to IRQ_STATUS
  // ------------------------------------------------------------------------------------------

  // Only the valid bit and the reason of a drop event select an interrupt source.
  logic unused_evt;
  assign unused_evt = ^{i_evt_idrop.port, i_evt_idrop.qid, i_evt_idrop.has_qid,
                        i_evt_idrop.bytes, i_evt_drop.port, i_evt_drop.qid,
                        i_evt_drop.has_qid, i_evt_drop.bytes};

  always_comb begin
    irq_set = '0;
    irq_set[IRQ_TBL_TIMEOUT] = i_tbl_timeout;
    irq_set[IRQ_INSERT_FAIL] = i_insert_fail;
    irq_set[IRQ_INGRESS_OVF] = i_evt_idrop.valid && (i_evt_idrop.reason == DROP_INGRESS_OVERFLOW);
    irq_set[IRQ_BUFFER_EXH] = i_evt_drop.valid
                           && (i_evt_drop.reason inside {DROP_BUFFER_FULL, DROP_ABORT_EXHAUSTED});
    irq_set[IRQ_SNAP_DONE] = i_snap_done;
    irq_set[IRQ_LEARN_LOST] = i_learn_lost;
    irq_set[IRQ_QUEUE_FLUSH] = i_flush_done;
    irq_set[OBS_IRQ_LSB+:OBS_IRQ_W] = i_obs_irq;
  end

  // A clear and a new event of one bit in the same cycle leave the bit set.
  always_comb begin
    irq_clear = '0;
    if (i_write && (i_sel == SEL_IRQ_STATUS)) irq_clear = IRQ_W'(i_wdata & wmask);
    irq_raw_nxt = (irq_raw_r & ~irq_clear) | irq_set;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_raw_r    <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
    end else begin
      irq_raw_r <= irq_raw_nxt;
      irq_r     <= |(irq_raw_r & irq_enable_r);
      if (i_write && (i_sel == SEL_IRQ_ENABLE)) begin
        irq_enable_r <= IRQ_W'(ita_strobe_merge(DW'(irq_enable_r), i_wdata, i_wstrb)) & IRQ_IMPL;
      end
    end
  end

  assign o_irq = irq_r;

  // ------------------------------------------------------------------------------------------
  // Counter snapshot: go while idle starts one; busy until the counter engine reports done
  // ------------------------------------------------------------------------------------------

  assign snap_go_write  = i_write && (i_sel == SEL_SNAP_CTRL) && i_wstrb[SNAP_GO_BIT/8]
                       && i_wdata[SNAP_GO_BIT];
  assign snap_start = snap_go_write && !snap_busy_r;
  assign o_snap_refused = snap_go_write && snap_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_clear_r <= 1'b0;
      snap_busy_r  <= 1'b0;
      snap_go_r    <= 1'b0;
    end else begin
      snap_go_r <= snap_start;
      if (i_write && (i_sel == SEL_SNAP_CTRL) && i_wstrb[SNAP_CLEAR_BIT/8]) begin
        snap_clear_r <= i_wdata[SNAP_CLEAR_BIT];
      end
      if (snap_start) begin
        snap_busy_r <= 1'b1;
      end else if (i_snap_done) begin
        snap_busy_r <= 1'b0;
      end
    end
  end

  assign o_snap_go    = snap_go_r;
  assign o_snap_clear = snap_clear_r;

  // ------------------------------------------------------------------------------------------
  // Read data
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_rdata = '0;
    unique case (i_sel)
      SEL_IRQ_STATUS: o_rdata = DW'(irq_raw_r & irq_enable_r);
      SEL_IRQ_ENABLE: o_rdata = DW'(irq_enable_r);
      SEL_IRQ_RAW:    o_rdata = DW'(irq_raw_r);
      SEL_SNAP_CTRL: begin
        o_rdata[SNAP_CLEAR_BIT] = snap_clear_r;
        o_rdata[SNAP_BUSY_BIT]  = snap_busy_r;
      end
      default:        o_rdata = '0;
    endcase
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_snap_done_when_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_snap_done |-> snap_busy_r;
  endproperty
  a_snap_done_when_busy :
  assert property (p_snap_done_when_busy)
  else $error("%m: snapshot done without a snapshot in progress");

  property p_snap_go_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_snap_go |=> !o_snap_go;
  endproperty
  a_snap_go_pulse :
  assert property (p_snap_go_pulse)
  else $error("%m: snapshot go longer than one cycle");

  property p_irq_impl;
    @(posedge i_clk) disable iff (!i_rst_n) (irq_raw_r & ~IRQ_IMPL) == '0;
  endproperty
  a_irq_impl :
  assert property (p_irq_impl)
  else $error("%m: pending bit of an undefined interrupt source");
`endif

endmodule
