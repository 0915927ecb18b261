// ita_obs_capture: capture buffer of the observability unit, core clock.
// Takes one event per decision (metadata and trigger match from ita_obs_cap_match) and records
// it, with the frame's 128 header bytes read from the staging RAMs (ita_obs_cap_stage), in the
// capture memory (CAP_ENTRIES records of nine 128-bit words: eight of header bytes, one of
// metadata). Modes: until full (every matching frame until the buffer is full) and ring
// (every frame, overwriting the oldest, stopping CAP_POST frames after the trigger). The
// first match after arm is the trigger: its entry is kept, and the trigger pulse raises the
// interrupt, the counter freeze and the trace of the frame as configured.
// Pipeline: event (decide, staging read), staged row registered, record formed (tag check)
// into the memory request registers, memory access. TBL_CAPTURE reads (index entry * 16 + w)
// use the memory in a cycle without a record write.
// Latency: record written three cycles after its event; table response at least six cycles
// after the request. Handshakes: pulses.
module ita_obs_capture #(
    parameter  ita_pkg::ita_cfg_t CFG         = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       STAGE_ROW_W = $clog2(ita_obs_pkg::cap_stage_rows(CFG))
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset
    // events, one per decision
    input logic i_ev_valid,
    input ita_obs_pkg::ita_cap_meta_t i_ev_meta,
    input logic i_ev_match,
    // staging read
    output logic o_stage_rd_en,
    output logic [STAGE_ROW_W-1:0] o_stage_rd_row,
    input ita_pkg::ita_pkt_tag_t i_stage_tag,
    input logic [ita_obs_pkg::HDR_BYTES*8-1:0] i_stage_data,
    // control and status (registers)
    input logic i_arm,  // pulse
    input logic i_stop,  // pulse
    input ita_obs_pkg::ita_cap_cfg_t i_cfg,
    output ita_obs_pkg::ita_cap_status_t o_status,
    // trigger outputs, pulses
    output logic o_trigger,  // interrupt bit 6
    output logic o_done,  // interrupt bit 7
    output logic o_freeze,  // freeze the counters
    output logic o_trace,  // trace the trigger frame
    output ita_obs_pkg::ita_cap_meta_t o_trig_meta,  // with o_trace
    // table access (TBL_CAPTURE)
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned ENTRIES = CFG.capture_entries;
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned WORDS = CAP_HDR_WORDS + 1;  // header words, then the metadata
  localparam int unsigned REC_W = WORDS * CAP_WORD_W;
  localparam int unsigned WORD_IDX_W = 4;  // index[3:0]
  localparam logic [CAP_IDX_W-1:0] LAST_IDX = CAP_IDX_W'(ENTRIES - 1);

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // State.
  logic                              running_r;
  logic                              triggered_r;
  logic                              done_r;
  logic                              wrapped_r;
  logic            [    CAP_IDX_W:0] count_r;
  logic            [  CAP_IDX_W-1:0] wr_idx_r;
  logic            [  CAP_IDX_W-1:0] trig_idx_r;
  logic            [  CAP_IDX_W-1:0] post_left_r;
  logic            [           31:0] match_count_r;
  // Stage 0 decision.
  logic                              rec0;
  logic                              trig0;
  logic                              stop0;  // the record ends the capture
  logic            [  CAP_IDX_W-1:0] post0;
  // Stage 1 and 2.
  logic                              rec1_r;
  logic            [  CAP_IDX_W-1:0] idx1_r;
  ita_cap_meta_t                     meta1_r;
  logic                              rec2_r;
  logic            [  CAP_IDX_W-1:0] idx2_r;
  ita_cap_meta_t                     meta2_r;
  ita_pkt_tag_t                      stage_tag2_r;
  logic            [HDR_BYTES*8-1:0] stage_data2_r;
  ita_cap_meta_t                     meta2;
  // Memory request registers.
  logic                              mem_en_r;
  logic                              mem_we_r;
  logic            [      IDX_W-1:0] mem_addr_r;
  logic            [      REC_W-1:0] mem_wdata_r;
  logic            [      REC_W-1:0] mem_rdata;
  // Outputs.
  logic                              trigger_r;
  logic                              done_pulse_r;
  logic                              freeze_r;
  logic                              trace_r;
  ita_cap_meta_t                     trig_meta_r;
  // Table read.
  logic                              req_decode;
  ita_tbl_op_e                       req_op;
  logic            [TBL_INDEX_W-1:0] req_index;
  logic            [      IDX_W-1:0] req_entry;
  logic            [ WORD_IDX_W-1:0] req_word;
  ita_tbl_status_e                   dec_status;
  logic                              rd_req;
  logic                              rd_issue;
  logic            [            2:0] rd_pipe_r;  // request register, RAM, output register

  // ------------------------------------------------------------------------------------------
  // Stage 0: record or not, trigger, end of the capture
  // ------------------------------------------------------------------------------------------

  // Frames recorded after the trigger in ring mode, at most ENTRIES - 1.
  assign post0 = (i_cfg.post > LAST_IDX) ? LAST_IDX : i_cfg.post;

  always_comb begin
    rec0  = i_ev_valid && running_r && !i_arm && !i_stop
         && ((i_cfg.mode == CAP_MODE_RING) || i_ev_match);
    trig0 = rec0 && i_ev_match && !triggered_r;
    stop0 = 1'b0;
    if (rec0) begin
      if (i_cfg.mode == CAP_MODE_UNTIL_FULL) begin
        stop0 = (count_r == (CAP_IDX_W + 1)'(ENTRIES - 1));
      end else if (trig0) begin
        stop0 = (post0 == '0);
      end else if (triggered_r) begin
        stop0 = (post_left_r == CAP_IDX_W'(1));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r     <= 1'b0;
      triggered_r   <= 1'b0;
      done_r        <= 1'b0;
      wrapped_r     <= 1'b0;
      count_r       <= '0;
      wr_idx_r      <= '0;
      trig_idx_r    <= '0;
      post_left_r   <= '0;
      match_count_r <= '0;
      trigger_r     <= 1'b0;
      done_pulse_r  <= 1'b0;
      freeze_r      <= 1'b0;
      trace_r       <= 1'b0;
    end else begin
      trigger_r    <= trig0;
      done_pulse_r <= stop0;
      freeze_r     <= trig0 && i_cfg.freeze;
      trace_r      <= trig0 && i_cfg.trace;
      if (i_arm) begin
        running_r     <= 1'b1;
        triggered_r   <= 1'b0;
        done_r        <= 1'b0;
        wrapped_r     <= 1'b0;
        count_r       <= '0;
        wr_idx_r      <= '0;
        trig_idx_r    <= '0;
        match_count_r <= '0;
      end else if (i_stop) begin
        running_r <= 1'b0;
        done_r    <= running_r || done_r;
      end else begin
        if (i_ev_valid && running_r && i_ev_match) match_count_r <= match_count_r + 1'b1;
        if (rec0) begin
          wr_idx_r <= (wr_idx_r == LAST_IDX) ? '0 : wr_idx_r + 1'b1;
          // Only a ring wraps: until full, the index returns to 0 as the buffer fills.
          if ((wr_idx_r == LAST_IDX) && (i_cfg.mode == CAP_MODE_RING)) wrapped_r <= 1'b1;
          if (count_r != (CAP_IDX_W + 1)'(ENTRIES)) count_r <= count_r + 1'b1;
          if (triggered_r && (post_left_r != '0)) post_left_r <= post_left_r - 1'b1;
        end
        if (trig0) begin
          triggered_r <= 1'b1;
          trig_idx_r  <= wr_idx_r;
          post_left_r <= post0;
        end
        if (stop0) begin
          running_r <= 1'b0;
          done_r    <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (trig0) trig_meta_r <= i_ev_meta;
  end

  // Every event reads its staging row: enable and row straight from the event registers.
  assign o_stage_rd_en  = i_ev_valid;
  assign o_stage_rd_row = i_ev_meta.tag[STAGE_ROW_W-1:0];

  // ------------------------------------------------------------------------------------------
  // Stages 1 and 2: staged row, record
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec1_r <= 1'b0;
      rec2_r <= 1'b0;
    end else begin
      rec1_r <= rec0;
      rec2_r <= rec1_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec0) begin
      idx1_r          <= wr_idx_r;
      meta1_r         <= i_ev_meta;
      meta1_r.trigger <= trig0;
    end
    if (rec1_r) begin
      idx2_r        <= idx1_r;
      meta2_r       <= meta1_r;
      stage_tag2_r  <= i_stage_tag;
      stage_data2_r <= i_stage_data;
    end
  end

  always_comb begin
    meta2          = meta2_r;
    meta2.hdr_lost = (stage_tag2_r != meta2_r.tag);
  end

  // ------------------------------------------------------------------------------------------
  // Capture memory: record writes first, table reads in the other cycles
  // ------------------------------------------------------------------------------------------

  assign rd_issue = rd_req && !rec2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r <= 1'b0;
      mem_we_r <= 1'b0;
    end else begin
      mem_en_r <= rec2_r || rd_issue;
      mem_we_r <= rec2_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec2_r) begin
      mem_addr_r  <= IDX_W'(idx2_r);
      mem_wdata_r <= {meta2, stage_data2_r};
    end else if (rd_issue) begin
      mem_addr_r <= req_entry;
    end
  end

  ita_ram_1p #(
      .DEPTH  (ENTRIES),
      .WIDTH  (REC_W),
      .LATENCY(2)
  ) u_mem (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (mem_en_r),
      .i_we   (mem_we_r),
      .i_addr (mem_addr_r),
      .i_wdata(mem_wdata_r),
      .o_rdata(mem_rdata)
  );

  // ------------------------------------------------------------------------------------------
  // Table read
  // ------------------------------------------------------------------------------------------

  assign req_entry = req_index[WORD_IDX_W+:IDX_W];
  assign req_word  = req_index[WORD_IDX_W-1:0];

  always_comb begin
    dec_status = TBL_OK;
    if (req_op != TBL_OP_READ) begin
      dec_status = TBL_ERR_OP;
    end else if ((req_index >> (WORD_IDX_W + IDX_W)) != '0 || (32'(req_word) >= WORDS)) begin
      dec_status = TBL_ERR_RANGE;
    end
  end

  // The read data is in the memory output three cycles after the issue.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_pipe_r <= '0;
    end else begin
      rd_pipe_r <= {rd_pipe_r[1:0], rd_issue};
    end
  end

  ita_obs_tbl_port #(
      .TABLE(TBL_CAPTURE)
  ) u_tbl_port (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_tbl_req (i_tbl_req),
      .o_tbl_rsp (o_tbl_rsp),
      .o_decode  (req_decode),
      .o_op      (req_op),
      .o_index   (req_index),
      .i_status  (dec_status),
      .o_rd_req  (rd_req),
      .i_rd_grant(rd_issue),
      .i_rd_valid(rd_pipe_r[2]),
      .i_rd_data (TBL_DATA_W'(mem_rdata[CAP_WORD_W*req_word+:CAP_WORD_W]))
  );

  logic unused_decode;
  assign unused_decode = req_decode;

  // ------------------------------------------------------------------------------------------
  // Outputs
  // ------------------------------------------------------------------------------------------

  always_comb begin
    o_status             = '0;
    o_status.running     = running_r;
    o_status.triggered   = triggered_r;
    o_status.done        = done_r;
    o_status.wrapped     = wrapped_r;
    o_status.count       = count_r;
    o_status.wr_index    = wr_idx_r;
    o_status.trig_index  = trig_idx_r;
    o_status.match_count = match_count_r;
  end

  assign o_trigger   = trigger_r;
  assign o_done      = done_pulse_r;
  assign o_freeze    = freeze_r;
  assign o_trace     = trace_r;
  assign o_trig_meta = trig_meta_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if (!ita_is_pow2(ENTRIES) || ENTRIES < 2 || ENTRIES > (1 << CAP_IDX_W)) begin : g_check_entries
    $error("%m: %0d capture entries must be a power of two from 2 to %0d", ENTRIES, 1 << CAP_IDX_W);
  end

  logic unused_req;
  assign unused_req = ^{idx2_r, i_ev_meta.reserved_hi};

`ifndef SYNTHESIS

  property p_count_bound;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ENTRIES;
  endproperty
  a_count_bound :
  assert property (p_count_bound)
  else $error("%m: capture count past the buffer");
`endif

endmodule
