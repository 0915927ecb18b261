// ita_observe: observability unit, core clock.
// The statistics counters with their snapshot (ita_stats_counters), the latency histogram
// (ita_obs_hist, in the same snapshot), the queue, port and buffer watermarks
// (ita_obs_watermark), the capture buffer (header staging ita_obs_cap_stage, trigger match
// ita_obs_cap_match, recording ita_obs_capture), the packet tracer (ita_obs_tracer) and the
// registers 0x0B00 - 0x0CFF (ita_obs_regs). Every input is an interface between other units,
// observed at the top level, or a registered trace tap of a unit. The counter freeze gates
// the events of the counters, the histogram and the watermarks with one register, so all stop
// at one cycle boundary.
// The time base (core cycles since reset, modulo 2**24) counts as the queue manager's
// enqueue timestamp does. The table responses of the parts are merged here (one at a time).
// Latency: see the parts. Handshakes: observed interfaces; table access and events pulses.
module ita_observe #(
    parameter  ita_pkg::ita_cfg_t CFG     = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW      = ita_pkg::ita_core_bits(CFG),
    localparam int unsigned       NQ      = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       BYTES_W = $clog2(CFG.buffer_bytes + 1)
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset
    // statistics events
    input ita_pkg::ita_stat_evt_t i_evt_rx,
    input ita_pkg::ita_stat_evt_t i_evt_idrop,
    input ita_pkg::ita_stat_evt_t i_evt_drop,
    input ita_pkg::ita_stat_evt_t i_evt_enq,
    input ita_pkg::ita_stat_evt_t i_evt_deq,
    input ita_pkg::ita_stat_evt_t i_evt_tx,
    // counter snapshot (control unit)
    input logic i_snap_go,  // pulse
    input logic i_snap_clear,
    output logic o_snap_done,  // pulse
    // core bus from the ingress aggregator to the parser, observed
    input logic i_bus_valid,
    input logic i_bus_ready,
    input logic [CW-1:0] i_bus_data,
    input ita_pkg::ita_bus_side_t i_bus_side,
    // parse results, decisions, stored packets, observed
    input logic i_parse_valid,
    input logic i_parse_ready,
    input ita_pkg::ita_parse_result_t i_parse,
    input logic i_acl_valid,  // ternary ACL result, one per parse result (packet tracer)
    input ita_acl_pkg::ita_acl_result_t i_acl,
    input logic i_dec_valid,
    input logic i_dec_ready,
    input ita_pkg::ita_decision_t i_dec,
    input logic i_pkt_valid,
    input logic i_pkt_ready,
    input ita_pkg::ita_pkt_stored_t i_pkt,
    // queue manager: occupancy and dequeue responses
    input logic [ita_obs_pkg::WM_CELLS_W-1:0] i_q_cells[NQ],
    input logic [BYTES_W-1:0] i_q_bytes[NQ],
    input logic i_deq_valid,
    input ita_pkg::ita_deq_desc_t i_deq,
    // replicator copies, transmit reports and trace taps of the units, observed
    input logic i_cpy_valid,
    input logic i_cpy_ready,
    input ita_pkg::ita_copy_req_t i_cpy,
    input logic i_tx_valid,
    input ita_pkg::ita_tx_done_t i_tx,
    input ita_pkg::ita_trace_em_t i_trace_em,
    input ita_pkg::ita_trace_lpm_t i_trace_lpm,
    input ita_pkg::ita_trace_lb_t i_trace_lb,
    input ita_pkg::ita_trace_adm_t i_trace_adm,
    input ita_pkg::ita_trace_edit_t i_trace_edit,
    // register port (0x0B00 - 0x0CFF) from the control unit
    input logic [ita_obs_pkg::OBS_ADDR_W-1:0] i_reg_addr,
    input logic i_reg_wr,
    input logic [31:0] i_reg_wdata,
    input logic [3:0] i_reg_wstrb,
    output logic [31:0] o_reg_rdata,
    output logic o_reg_mapped,
    // interrupt pulses: capture trigger, capture done, trace done
    output logic [ita_obs_pkg::OBS_IRQS-1:0] o_irq,
    // table access (TBL_COUNTER, TBL_SNAPSHOT, TBL_CAPTURE, TBL_TRACE, TBL_WATERMARK, TBL_HIST)
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned STAGE_ROW_W = $clog2(cap_stage_rows(CFG));

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  ita_timestamp_t                          now_r;
  logic                                    aged_valid;  // age of the dequeue of 2 cycles ago
  logic                                    aged;
  logic                                    frozen;
  ita_hist_cfg_t                           hist_cfg;
  logic                                    cap_arm;
  logic                                    cap_stop;
  ita_cap_cfg_t                            cap_cfg;
  logic              [      CAP_KEY_W-1:0] cap_match;
  logic              [      CAP_KEY_W-1:0] cap_mask;
  ita_cap_status_t                         cap_status;
  logic                                    trace_enable;
  logic                                    trace_clear;
  logic              [TRACE_TIMEOUT_W-1:0] trace_timeout;
  ita_trace_status_t                       trace_status;
  // Events after the freeze gate.
  ita_stat_evt_t                           evt_rx;
  ita_stat_evt_t                           evt_idrop;
  ita_stat_evt_t                           evt_drop;
  ita_stat_evt_t                           evt_enq;
  ita_stat_evt_t                           evt_deq;
  ita_stat_evt_t                           evt_tx;
  // Snapshot shared with the histogram.
  logic                                    snap_epoch;
  logic                                    snap_clr;
  logic                                    copy_start;
  logic                                    hist_copy_done;
  logic                                    snap_busy;
  logic                                    snap_valid;
  // Capture.
  logic                                    ev_valid;
  ita_cap_meta_t                           ev_meta;
  logic                                    ev_match;
  logic                                    stage_rd_en;
  logic              [    STAGE_ROW_W-1:0] stage_rd_row;
  ita_pkt_tag_t                            stage_tag;
  logic              [    HDR_BYTES*8-1:0] stage_data;
  logic                                    cap_trigger;
  logic                                    cap_done;
  logic                                    cap_freeze;
  logic                                    cap_trace;
  ita_cap_meta_t                           cap_trig_meta;
  logic                                    trace_done;
  // Table responses.
  ita_tbl_rsp_t                            rsp_stats;
  ita_tbl_rsp_t                            rsp_hist;
  ita_tbl_rsp_t                            rsp_wm;
  ita_tbl_rsp_t                            rsp_cap;
  ita_tbl_rsp_t                            rsp_trace;

  // ------------------------------------------------------------------------------------------
  // Time base and freeze gate
  // ------------------------------------------------------------------------------------------

  // Counts exactly as the queue manager's enqueue timestamp: zero in the first cycle after
  // reset, one more every cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      now_r <= '0;
    end else begin
      now_r <= now_r + 1'b1;
    end
  end

  function automatic ita_stat_evt_t gate(ita_stat_evt_t evt, logic freeze);
    ita_stat_evt_t gated;
    gated       = evt;
    gated.valid = evt.valid && !freeze;
    return gated;
  endfunction

  assign evt_rx    = gate(i_evt_rx, frozen);
  assign evt_idrop = gate(i_evt_idrop, frozen);
  assign evt_drop  = gate(i_evt_drop, frozen);
  assign evt_enq   = gate(i_evt_enq, frozen);
  assign evt_deq   = gate(i_evt_deq, frozen);
  assign evt_tx    = gate(i_evt_tx, frozen);

  // ------------------------------------------------------------------------------------------
  // Registers
  // ------------------------------------------------------------------------------------------

  ita_obs_regs u_regs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_addr         (i_reg_addr),
      .i_wr           (i_reg_wr),
      .i_wdata        (i_reg_wdata),
      .i_wstrb        (i_reg_wstrb),
      .o_rdata        (o_reg_rdata),
      .o_mapped       (o_reg_mapped),
      .i_freeze_set   (cap_freeze),
      .o_frozen       (frozen),
      .o_hist_cfg     (hist_cfg),
      .o_cap_arm      (cap_arm),
      .o_cap_stop     (cap_stop),
      .o_cap_cfg      (cap_cfg),
      .o_cap_match    (cap_match),
      .o_cap_mask     (cap_mask),
      .i_cap_status   (cap_status),
      .o_trace_enable (trace_enable),
      .o_trace_clear  (trace_clear),
      .o_trace_timeout(trace_timeout),
      .i_trace_status (trace_status)
  );

  // ------------------------------------------------------------------------------------------
  // Counters, histogram, watermarks
  // ------------------------------------------------------------------------------------------

  ita_stats_counters #(
      .CFG(CFG)
  ) u_stats_counters (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt_rx    (evt_rx),
      .i_evt_idrop (evt_idrop),
      .i_evt_drop  (evt_drop),
      .i_evt_enq   (evt_enq),
      .i_evt_deq   (evt_deq),
      .i_evt_tx    (evt_tx),
      .i_snap_go   (i_snap_go),
      .i_snap_clear(i_snap_clear),
      .o_snap_done (o_snap_done),
      .o_snap_epoch(snap_epoch),
      .o_snap_clr  (snap_clr),
      .o_copy_start(copy_start),
      .i_copy_done (hist_copy_done),
      .o_snap_busy (snap_busy),
      .o_snap_valid(snap_valid),
      .i_tbl_req   (i_tbl_req),
      .o_tbl_rsp   (rsp_stats)
  );

  // Age of the dequeued copies: whether the 24-bit delay has wrapped.
  ita_obs_age #(
      .CFG(CFG)
  ) u_age (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_evt_enq   (i_evt_enq),
      .i_evt_drop  (i_evt_drop),
      .i_deq_valid (i_deq_valid),
      .i_deq       (i_deq),
      .i_now       (now_r),
      .o_aged_valid(aged_valid),
      .o_aged      (aged)
  );

  ita_obs_hist #(
      .CFG(CFG)
  ) u_hist (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_deq_valid (i_deq_valid),
      .i_deq       (i_deq),
      .i_now       (now_r),
      .i_aged_valid(aged_valid),
      .i_aged      (aged),
      .i_cfg       (hist_cfg),
      .i_freeze    (frozen),
      .i_epoch     (snap_epoch),
      .i_clear     (snap_clr),
      .i_copy_start(copy_start),
      .o_copy_done (hist_copy_done),
      .i_snap_busy (snap_busy),
      .i_snap_valid(snap_valid),
      .i_tbl_req   (i_tbl_req),
      .o_tbl_rsp   (rsp_hist)
  );

  ita_obs_watermark #(
      .CFG(CFG)
  ) u_watermark (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_q_cells(i_q_cells),
      .i_q_bytes(i_q_bytes),
      .i_freeze (frozen),
      .i_tbl_req(i_tbl_req),
      .o_tbl_rsp(rsp_wm)
  );

  // ------------------------------------------------------------------------------------------
  // Capture buffer
  // ------------------------------------------------------------------------------------------

  ita_obs_cap_stage #(
      .CFG(CFG)
  ) u_cap_stage (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_bus_valid(i_bus_valid),
      .i_bus_ready(i_bus_ready),
      .i_bus_data (i_bus_data),
      .i_bus_side (i_bus_side),
      .i_rd_en    (stage_rd_en),
      .i_rd_row   (stage_rd_row),
      .o_rd_tag   (stage_tag),
      .o_rd_data  (stage_data)
  );

  ita_obs_cap_match u_cap_match (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_parse_valid(i_parse_valid),
      .i_parse_ready(i_parse_ready),
      .i_parse      (i_parse),
      .i_dec_valid  (i_dec_valid),
      .i_dec_ready  (i_dec_ready),
      .i_dec        (i_dec),
      .i_now        (now_r),
      .i_match      (cap_match),
      .i_mask       (cap_mask),
      .o_ev_valid   (ev_valid),
      .o_ev_meta    (ev_meta),
      .o_ev_match   (ev_match)
  );

  ita_obs_capture #(
      .CFG(CFG)
  ) u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ev_valid    (ev_valid),
      .i_ev_meta     (ev_meta),
      .i_ev_match    (ev_match),
      .o_stage_rd_en (stage_rd_en),
      .o_stage_rd_row(stage_rd_row),
      .i_stage_tag   (stage_tag),
      .i_stage_data  (stage_data),
      .i_arm         (cap_arm),
      .i_stop        (cap_stop),
      .i_cfg         (cap_cfg),
      .o_status      (cap_status),
      .o_trigger     (cap_trigger),
      .o_done        (cap_done),
      .o_freeze      (cap_freeze),
      .o_trace       (cap_trace),
      .o_trig_meta   (cap_trig_meta),
      .i_tbl_req     (i_tbl_req),
      .o_tbl_rsp     (rsp_cap)
  );

  // ------------------------------------------------------------------------------------------
  // Packet tracer
  // ------------------------------------------------------------------------------------------

  ita_obs_tracer #(
      .CFG(CFG)
  ) u_tracer (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_bus_start (i_bus_valid && i_bus_ready),
      .i_bus_side  (i_bus_side),
      .i_parse_take(i_parse_valid && i_parse_ready),
      .i_parse     (i_parse),
      .i_acl_valid (i_acl_valid),
      .i_acl       (i_acl),
      .i_dec_take  (i_dec_valid && i_dec_ready),
      .i_dec       (i_dec),
      .i_pkt_take  (i_pkt_valid && i_pkt_ready),
      .i_pkt       (i_pkt),
      .i_deq_valid (i_deq_valid),
      .i_deq       (i_deq),
      .i_cpy_take  (i_cpy_valid && i_cpy_ready),
      .i_cpy       (i_cpy),
      .i_tx_valid  (i_tx_valid),
      .i_tx        (i_tx),
      .i_tx_evt    (i_evt_tx),
      .i_trace_em  (i_trace_em),
      .i_trace_lpm (i_trace_lpm),
      .i_trace_lb  (i_trace_lb),
      .i_trace_adm (i_trace_adm),
      .i_trace_edit(i_trace_edit),
      .i_now       (now_r),
      .i_aged      (aged),
      .i_trig      (cap_trace),
      .i_trig_meta (cap_trig_meta),
      .i_enable    (trace_enable),
      .i_clear     (trace_clear),
      .i_timeout   (trace_timeout),
      .o_status    (trace_status),
      .o_done      (trace_done),
      .i_tbl_req   (i_tbl_req),
      .o_tbl_rsp   (rsp_trace)
  );

  // ------------------------------------------------------------------------------------------
  // Interrupts and table responses
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_irq                      = '0;
    o_irq[OBS_IRQ_CAP_TRIGGER] = cap_trigger;
    o_irq[OBS_IRQ_CAP_DONE]    = cap_done;
    o_irq[OBS_IRQ_TRACE_DONE]  = trace_done;
  end

  // Each part's response is zero outside its pulse, and one access is outstanding at a time.
  assign o_tbl_rsp = rsp_stats | rsp_hist | rsp_wm | rsp_cap | rsp_trace;

`ifndef SYNTHESIS
  property p_one_rsp;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {rsp_stats.valid, rsp_hist.valid, rsp_wm.valid, rsp_cap.valid, rsp_trace.valid}
    );
  endproperty
  a_one_rsp :
  assert property (p_one_rsp)
  else $error("%m: two parts answered a table access in one cycle");
`endif

endmodule
