// ita_obs_tracer: packet tracer of the observability unit, core clock.
// Follows one frame at a time: a frame that starts on the core bus with its inject metadata's
// trace bit (while enabled), or the capture trigger frame (on request of the capture unit).
// Its record is filled from the interfaces between the units as the frame passes them, each
// recognised by the packet tag (core bus start, parse result, decision, stored packet) or, for
// the dequeue, by the stored head cell with the ingress port and length (trigger frames whose
// stored record came before the trigger: by queue, ingress port and length). The trace ends at
// the dequeue, at a resolver drop or buffer abort once the decision and the stored record are
// known, or TRACE_TIMEOUT cycles after them; the record's eight words are then written into
// a ring of four records (TBL_TRACE) and o_done pulses. A traced frame that arrives while a
// trace is in progress or being written is counted as missed.
// Latency: observed interfaces registered once; a record is written in eight cycles after the
// end. Table response at least five cycles after the request. Handshakes: observed and pulses.
module ita_obs_tracer #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH
) (
    input logic i_clk,  // core clock
    input logic i_rst_n,  // core reset
    // observed interfaces
    input logic i_bus_start,  // a bus word transfer
    input ita_pkg::ita_bus_side_t i_bus_side,
    input logic i_parse_take,  // parse-result handshake
    input ita_pkg::ita_parse_result_t i_parse,
    input logic i_dec_take,  // decision handshake
    input ita_pkg::ita_decision_t i_dec,
    input logic i_pkt_take,  // stored-packet handshake
    input ita_pkg::ita_pkt_stored_t i_pkt,
    input logic i_deq_valid,  // dequeue response
    input ita_pkg::ita_deq_desc_t i_deq,
    input ita_pkg::ita_timestamp_t i_now,
    // trace of the capture trigger frame
    input logic i_trig,  // pulse
    input ita_obs_pkg::ita_cap_meta_t i_trig_meta,
    // control and status (registers)
    input logic i_enable,  // TRACE_CTRL.enable
    input logic i_clear,  // pulse
    input logic [ita_obs_pkg::TRACE_TIMEOUT_W-1:0] i_timeout,
    output ita_obs_pkg::ita_trace_status_t o_status,
    output logic o_done,  // pulse: record written
    // table access (TBL_TRACE)
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp
);

  import ita_pkg::*;
  import ita_obs_pkg::*;

  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_W = $clog2(QPP);
  localparam int unsigned SLOT_W = $clog2(TRACE_RECORDS);
  localparam int unsigned WORD_W = $clog2(TRACE_WORDS);
  localparam int unsigned MEM_DEPTH = TRACE_RECORDS * TRACE_WORDS;
  localparam int unsigned MEM_ADDR_W = SLOT_W + WORD_W;

  typedef enum logic [1:0] {
    TR_IDLE   = 2'd0,
    TR_ACTIVE = 2'd1,
    TR_WRITE  = 2'd2
  } ita_trace_state_e;

  typedef enum logic [2:0] {
    TT_IDLE   = 3'd0,
    TT_DECODE = 3'd1,
    TT_WAIT   = 3'd2,
    TT_ACCESS = 3'd3,
    TT_DATA   = 3'd4,
    TT_RESP   = 3'd5
  } ita_trace_tbl_state_e;

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Observed interfaces, registered (valid bits reset, fields loaded with their valid).
  logic bus_v_r;
  ita_bus_side_t bus_r;
  ita_timestamp_t bus_now_r;
  logic parse_v_r;
  ita_parse_result_t parse_r;
  ita_timestamp_t parse_now_r;
  logic dec_v_r;
  ita_decision_t dec_r;
  ita_timestamp_t dec_now_r;
  logic pkt_v_r;
  ita_pkt_stored_t pkt_r;
  ita_timestamp_t pkt_now_r;
  logic deq_v_r;
  ita_deq_desc_t deq_r;
  ita_timestamp_t deq_now_r;
  logic trig_v_r;
  ita_cap_meta_t trig_r;
  // Trace state.
  ita_trace_state_e st_r;
  logic by_trig_r;
  logic seen_dec_r;
  logic seen_pkt_r;
  logic [TRACE_TIMEOUT_W-1:0] timer_r;
  logic [WORD_W-1:0] wr_word_r;
  logic [7:0] done_count_r;
  logic [2:0] held_r;
  logic [15:0] missed_r;
  logic done_r;
  // Record.
  ita_trace_w0_t w0_r;
  ita_trace_w1_t w1_r;
  ita_ip_addr_t w2_r;
  ita_ip_addr_t w3_r;
  ita_trace_w4_t w4_r;
  ita_trace_w5_t w5_r;
  ita_trace_w6_t w6_r;
  ita_trace_w7_t w7_r;
  logic [TRACE_WORDS-1:0][CAP_WORD_W-1:0] rec_words;
  // Decisions of the cycle.
  logic start_inj;
  logic start_trig;
  logic miss;
  logic hit_parse;
  logic hit_dec;
  logic hit_pkt;
  logic hit_deq;
  logic end_drop;
  logic end_abort;
  logic end_timeout;
  logic finish;
  ita_trace_verdict_e verdict;
  ita_qid_t trig_qid;
  ita_qid_t trig_qid_r;  // queue of a trigger frame
  // Record memory and table read.
  logic mem_en_r;
  logic mem_we_r;
  logic [MEM_ADDR_W-1:0] mem_addr_r;
  logic [CAP_WORD_W-1:0] mem_wdata_r;
  logic [CAP_WORD_W-1:0] mem_rdata;
  ita_trace_tbl_state_e tt_r;
  ita_trace_tbl_state_e tt_nxt;
  logic port_start;  // a table request taken
  ita_tbl_op_e req_op;
  logic [TBL_INDEX_W-1:0] req_index;
  ita_tbl_status_e dec_status;
  ita_tbl_status_e status_r;
  logic rd_issue;
  logic [CAP_WORD_W-1:0] rd_word_r;

  // ------------------------------------------------------------------------------------------
  // Observed interfaces, registered with the cycle of their transfer
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_v_r   <= 1'b0;
      parse_v_r <= 1'b0;
      dec_v_r   <= 1'b0;
      pkt_v_r   <= 1'b0;
      deq_v_r   <= 1'b0;
      trig_v_r  <= 1'b0;
    end else begin
      bus_v_r   <= i_bus_start && i_bus_side.sop;
      parse_v_r <= i_parse_take;
      dec_v_r   <= i_dec_take;
      pkt_v_r   <= i_pkt_take;
      deq_v_r   <= i_deq_valid;
      trig_v_r  <= i_trig;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bus_start && i_bus_side.sop) begin
      bus_r     <= i_bus_side;
      bus_now_r <= i_now;
    end
    if (i_parse_take) begin
      parse_r     <= i_parse;
      parse_now_r <= i_now;
    end
    if (i_dec_take) begin
      dec_r     <= i_dec;
      dec_now_r <= i_now;
    end
    if (i_pkt_take) begin
      pkt_r     <= i_pkt;
      pkt_now_r <= i_now;
    end
    if (i_deq_valid) begin
      deq_r     <= i_deq;
      deq_now_r <= i_now;
    end
    if (i_trig) trig_r <= i_trig_meta;
  end

  // ------------------------------------------------------------------------------------------
  // Start, stage hits, end
  // ------------------------------------------------------------------------------------------

  assign trig_qid = ita_qid_t'(32'(trig_r.dst_port) * QPP + 32'(trig_r.queue_id));

  always_comb begin
    logic inj;
    inj        = bus_v_r && bus_r.sop_inject.trace && i_enable;
    start_inj  = (st_r == TR_IDLE) && inj && !i_clear;
    start_trig = (st_r == TR_IDLE) && trig_v_r && !inj && !i_clear;
    miss       = (inj && !start_inj) || (trig_v_r && !start_trig);
  end

  always_comb begin
    logic active;
    logic deq_key;
    active = (st_r == TR_ACTIVE);
    hit_parse = active && !by_trig_r && parse_v_r && (parse_r.tag == w0_r.tag);
    hit_dec = active && !by_trig_r && dec_v_r && (dec_r.tag == w0_r.tag);
    hit_pkt = active && pkt_v_r && (pkt_r.tag == w0_r.tag) && !seen_pkt_r;
    deq_key   = seen_pkt_r ? (deq_r.head_cell == w5_r.head_cell)
                           : (by_trig_r && (deq_r.qid == trig_qid_r));
    hit_deq   = active && deq_v_r && deq_key && (deq_r.src_port == w0_r.agg_port)
             && (deq_r.frame_len == w0_r.frame_len) && !(seen_pkt_r && w5_r.aborted);
    end_drop = active && seen_dec_r && (w5_r.action == ACT_DROP) && (seen_pkt_r || by_trig_r);
    end_abort = active && seen_dec_r && seen_pkt_r && w5_r.aborted;
    end_timeout = active && seen_dec_r && (seen_pkt_r || by_trig_r) && (timer_r >= i_timeout);
    finish = hit_deq || end_drop || end_abort || end_timeout;
    if (hit_deq) begin
      verdict = TR_VERDICT_DEQUEUED;
    end else if (end_drop) begin
      verdict = TR_VERDICT_DROPPED;
    end else if (end_abort) begin
      verdict = TR_VERDICT_ABORTED;
    end else begin
      verdict = TR_VERDICT_TIMEOUT;
    end
  end

  // The queue of a trigger frame, kept for its dequeue.
  always_ff @(posedge i_clk) begin
    if (start_trig) trig_qid_r <= trig_qid;
  end

  // ------------------------------------------------------------------------------------------
  // Trace state
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      st_r         <= TR_IDLE;
      by_trig_r    <= 1'b0;
      seen_dec_r   <= 1'b0;
      seen_pkt_r   <= 1'b0;
      timer_r      <= '0;
      wr_word_r    <= '0;
      done_count_r <= '0;
      held_r       <= '0;
      missed_r     <= '0;
      done_r       <= 1'b0;
    end else begin
      done_r <= 1'b0;
      if (miss && (missed_r != '1)) missed_r <= missed_r + 1'b1;
      if (i_clear) begin
        st_r         <= TR_IDLE;
        done_count_r <= '0;
        held_r       <= '0;
        missed_r     <= '0;
      end else begin
        unique case (st_r)
          TR_IDLE: begin
            if (start_inj || start_trig) begin
              st_r       <= TR_ACTIVE;
              by_trig_r  <= start_trig;
              seen_dec_r <= start_trig;
              seen_pkt_r <= 1'b0;
              timer_r    <= '0;
            end
          end
          TR_ACTIVE: begin
            if (hit_dec) seen_dec_r <= 1'b1;
            if (hit_pkt) seen_pkt_r <= 1'b1;
            if (seen_dec_r && (seen_pkt_r || by_trig_r) && (timer_r != '1)) begin
              timer_r <= timer_r + 1'b1;
            end
            if (finish) begin
              st_r      <= TR_WRITE;
              wr_word_r <= '0;
            end
          end
          TR_WRITE: begin
            wr_word_r <= wr_word_r + 1'b1;
            if (wr_word_r == WORD_W'(TRACE_WORDS - 1)) begin
              st_r         <= TR_IDLE;
              done_r       <= 1'b1;
              done_count_r <= done_count_r + 1'b1;
              if (32'(held_r) < TRACE_RECORDS) held_r <= held_r + 1'b1;
            end
          end
          default: st_r <= TR_IDLE;
        endcase
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Record fields, stage by stage
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (start_inj || start_trig) begin
      w0_r     <= '0;
      w1_r     <= '0;
      w2_r     <= '0;
      w3_r     <= '0;
      w4_r     <= '0;
      w5_r     <= '0;
      w6_r     <= '0;
      w7_r     <= '0;
      w0_r.seq <= done_count_r;
    end
    if (start_inj) begin
      w0_r.tag                  <= bus_r.sop_tag;
      w0_r.frame_len            <= bus_r.sop_len;
      w0_r.agg_cycle            <= bus_now_r;
      w0_r.agg_lane             <= bus_r.sop_lane;
      w0_r.agg_port             <= bus_r.sop_port;
      w0_r.stages[TR_STAGE_AGG] <= 1'b1;
    end
    if (start_trig) begin
      w0_r.tag                      <= trig_r.tag;
      w0_r.frame_len                <= trig_r.frame_len;
      w0_r.agg_port                 <= trig_r.src_port;
      w0_r.by_trigger               <= 1'b1;
      w0_r.stages[TR_STAGE_AGG]     <= 1'b1;
      w0_r.stages[TR_STAGE_PARSE]   <= 1'b1;
      w0_r.stages[TR_STAGE_RESOLVE] <= 1'b1;
      w1_r.presence                 <= trig_r.presence;
      w1_r.malformed                <= trig_r.malformed;
      w1_r.malformed_cause          <= trig_r.malformed_cause;
      w1_r.fragmented               <= trig_r.fragmented;
      w5_r.action                   <= trig_r.action;
      w5_r.dst_port                 <= trig_r.dst_port;
      w5_r.queue_id                 <= trig_r.queue_id;
      w5_r.mcast                    <= trig_r.mcast;
      w5_r.mcast_group              <= trig_r.mcast_group;
      w5_r.mirror                   <= trig_r.mirror;
      w5_r.drop_reason              <= trig_r.drop_reason;
      w5_r.trap_reason              <= trig_r.trap_reason;
      w5_r.dec_cycle                <= trig_r.cycle;
    end
    if (hit_parse) begin
      w0_r.stages[TR_STAGE_PARSE] <= 1'b1;
      w1_r.presence               <= parse_r.presence;
      w1_r.malformed              <= parse_r.malformed;
      w1_r.malformed_cause        <= parse_r.malformed_cause;
      w1_r.fragmented             <= parse_r.fragmented;
      w1_r.payload_offset         <= parse_r.payload_offset;
      w1_r.hdr_offset             <= parse_r.hdr_offset;
      w1_r.ip_proto               <= parse_r.ip_proto;
      w2_r                        <= parse_r.src_ip;
      w3_r                        <= parse_r.dst_ip;
      w4_r.l4_src_port            <= parse_r.l4_src_port;
      w4_r.l4_dst_port            <= parse_r.l4_dst_port;
      w4_r.parse_cycle            <= parse_now_r;
    end
    if (hit_dec) begin
      w0_r.stages[TR_STAGE_RESOLVE] <= 1'b1;
      w5_r.action                   <= dec_r.action;
      w5_r.dst_port                 <= dec_r.dst_port;
      w5_r.queue_id                 <= dec_r.queue_id;
      w5_r.mcast                    <= dec_r.mcast;
      w5_r.mcast_group              <= dec_r.mcast_group;
      w5_r.mirror                   <= dec_r.mirror;
      w5_r.mirror_port              <= dec_r.mirror_port;
      w5_r.drop_reason              <= dec_r.drop_reason;
      w5_r.trap_reason              <= dec_r.trap_reason;
      w5_r.l3_routed                <= dec_r.edit.l3_routed;
      w5_r.nexthop                  <= dec_r.edit.nexthop;
      w5_r.dec_cycle                <= dec_now_r;
    end
    if (hit_pkt) begin
      w0_r.stages[TR_STAGE_BUFFER] <= 1'b1;
      w5_r.head_cell               <= pkt_r.head_cell;
      w5_r.cells                   <= pkt_r.cell_count;
      w5_r.aborted                 <= pkt_r.aborted;
      w5_r.abort_reason            <= pkt_r.aborted ? pkt_r.abort_reason : DROP_NONE;
      w5_r.stored_cycle            <= pkt_now_r;
    end
    if (hit_deq) begin
      w0_r.stages[TR_STAGE_ENQ]    <= 1'b1;
      w0_r.stages[TR_STAGE_DEQ]    <= 1'b1;
      w0_r.stages[TR_STAGE_EGRESS] <= 1'b1;
      w6_r.qid                     <= deq_r.qid;
      w6_r.enq_cycle               <= deq_r.timestamp;
      w6_r.deq_cycle               <= deq_now_r;
      w6_r.latency                 <= deq_now_r - deq_r.timestamp;
      w6_r.copy                    <= deq_r.copy;
      w6_r.deq_mirror              <= deq_r.mirror;
      w7_r.egress_port             <= ita_port_t'(deq_r.qid >> QPP_W);
    end
    if (finish) w0_r.verdict <= verdict;
  end

  assign rec_words = {w7_r, w6_r, w5_r, w4_r, w3_r, w2_r, w1_r, w0_r};

  // ------------------------------------------------------------------------------------------
  // Record memory: the record's words first, table reads in the other cycles
  // ------------------------------------------------------------------------------------------

  assign rd_issue  = (tt_r == TT_WAIT) && (st_r != TR_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r <= 1'b0;
      mem_we_r <= 1'b0;
    end else begin
      mem_en_r <= (st_r == TR_WRITE) || rd_issue;
      mem_we_r <= (st_r == TR_WRITE);
    end
  end

  always_ff @(posedge i_clk) begin
    if (st_r == TR_WRITE) begin
      mem_addr_r  <= {done_count_r[SLOT_W-1:0], wr_word_r};
      mem_wdata_r <= rec_words[wr_word_r];
    end else if (rd_issue) begin
      mem_addr_r <= req_index[MEM_ADDR_W-1:0];
    end
  end

  ita_ram_1p #(
      .DEPTH  (MEM_DEPTH),
      .WIDTH  (CAP_WORD_W),
      .LATENCY(1)
  ) u_mem (
      .i_clk  (i_clk),
      .i_en   (mem_en_r),
      .i_we   (mem_we_r),
      .i_addr (mem_addr_r),
      .i_wdata(mem_wdata_r),
      .o_rdata(mem_rdata)
  );


  always_comb begin
    dec_status = TBL_OK;
    if (req_op != TBL_OP_READ) begin
      dec_status = TBL_ERR_OP;
    end else if ((req_index >> MEM_ADDR_W) != '0) begin
      dec_status = TBL_ERR_RANGE;
    end
  end

  always_comb begin
    tt_nxt = tt_r;
    unique case (tt_r)
      TT_IDLE:   if (port_start) tt_nxt = TT_DECODE;
      TT_DECODE: tt_nxt = (dec_status == TBL_OK) ? TT_WAIT : TT_RESP;
      TT_WAIT:   if (rd_issue) tt_nxt = TT_ACCESS;
      TT_ACCESS: tt_nxt = TT_DATA;
      TT_DATA:   tt_nxt = TT_RESP;
      TT_RESP:   tt_nxt = TT_IDLE;
      default:   tt_nxt = TT_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tt_r <= TT_IDLE;
    end else begin
      tt_r <= tt_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tt_r == TT_DECODE) begin
      status_r  <= dec_status;
      rd_word_r <= '0;
    end
    if (tt_r == TT_DATA) rd_word_r <= mem_rdata;
  end

  ita_obs_tbl_port #(
      .TABLE(TBL_TRACE)
  ) u_tbl_port (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_tbl_req(i_tbl_req),
      .o_tbl_rsp(o_tbl_rsp),
      .o_start  (port_start),
      .o_op     (req_op),
      .o_index  (req_index),
      .i_done   (tt_r == TT_RESP),
      .i_status (status_r),
      .i_rdata  (rd_word_r)
  );

  always_comb begin
    o_status            = '0;
    o_status.busy       = (st_r != TR_IDLE);
    o_status.held       = held_r;
    o_status.done_count = done_count_r;
    o_status.missed     = missed_r;
  end

  assign o_done = done_r;

  // ------------------------------------------------------------------------------------------
  // Parameter checks and assertions
  // ------------------------------------------------------------------------------------------

  if ($bits(
          ita_trace_w0_t
      ) != CAP_WORD_W || $bits(
          ita_trace_w1_t
      ) != CAP_WORD_W || $bits(
          ita_trace_w4_t
      ) != CAP_WORD_W || $bits(
          ita_trace_w5_t
      ) != CAP_WORD_W || $bits(
          ita_trace_w6_t
      ) != CAP_WORD_W || $bits(
          ita_trace_w7_t
      ) != CAP_WORD_W) begin : g_check_words
    $error("%m: a trace record word is not %0d bits", CAP_WORD_W);
  end
  if (!ita_is_pow2(QPP)) begin : g_check_qpp
    $error("%m: queues per port must be a power of two");
  end

  // Fields of the observed records that the trace record does not hold.
  logic unused_fields;
  assign unused_fields = ^{bus_r, parse_r, dec_r, pkt_r, deq_r, trig_r};

`ifndef SYNTHESIS

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) !(start_inj && start_trig);
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("%m: two traces started in one cycle");
`endif

endmodule
