// ita_obs_tracer: packet tracer of the observability unit, core clock.
// Follows one frame at a time: a frame that starts on the core bus with its inject metadata's
// trace bit (while enabled), or the capture trigger frame (on request of the capture unit).
// Its record is filled from the reports of the units as the frame passes them: by the packet
// tag (core bus start, parse result, ternary ACL result, exact-match, prefix-match and
// load-balancing taps, decision, stored packet, admission of the pair), then by the stored head cell (admission of a copy, the
// replicator's first copy, the dequeue with the ingress port and length; trigger frames whose
// stored record came before the trigger: by queue, ingress port and length), then by the
// dequeued copy's head cell and egress port (editor tap, transmit report). The trace ends at
// the transmit report, at a resolver drop or buffer abort once the decision and the stored
// record are known, at a refusal of the pair at admission, in the cycle after the refusals of
// a replicated packet's copies (counted by head cell) reach its number of copies, at a packet
// with no copy, or TRACE_TIMEOUT cycles after the decision and the stored record; the record's
// eight words are then written into a ring of four records (TBL_TRACE) and o_done pulses. A
// traced frame that arrives while a trace is in progress or being written is counted as missed.
// The dequeue stage's latency saturates at 2^24 - 1 for a copy that waited 2^24 cycles or more
// (i_aged, one cycle after the stage). Latency: reports registered once; a record is written in
// eight cycles after the end. Table response at least five cycles after the request.
// Handshakes: observed and pulses.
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
    input logic i_acl_valid,  // ternary ACL result, one per parse result
    input ita_acl_pkg::ita_acl_result_t i_acl,
    input logic i_dec_take,  // decision handshake
    input ita_pkg::ita_decision_t i_dec,
    input logic i_pkt_take,  // stored-packet handshake
    input ita_pkg::ita_pkt_stored_t i_pkt,
    input logic i_deq_valid,  // dequeue response
    input ita_pkg::ita_deq_desc_t i_deq,
    input logic i_cpy_take,  // replicator copy handshake
    input ita_pkg::ita_copy_req_t i_cpy,
    input logic i_tx_valid,  // transmit report of the packet editor
    input ita_pkg::ita_tx_done_t i_tx,
    input ita_pkg::ita_stat_evt_t i_tx_evt,  // with i_tx_valid: port and bytes
    input ita_pkg::ita_trace_em_t i_trace_em,  // trace taps
    input ita_pkg::ita_trace_lpm_t i_trace_lpm,
    input ita_pkg::ita_trace_lb_t i_trace_lb,
    input ita_pkg::ita_trace_adm_t i_trace_adm,
    input ita_pkg::ita_trace_edit_t i_trace_edit,
    input ita_pkg::ita_timestamp_t i_now,
    input logic i_aged,  // ita_obs_age: the dequeue response of two cycles ago waited 2^24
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

  // ------------------------------------------------------------------------------------------
  // Declarations
  // ------------------------------------------------------------------------------------------

  // Observed interfaces and taps, registered (valid bits reset, fields loaded with their
  // valid).
  logic bus_v_r;
  ita_bus_side_t bus_r;
  ita_timestamp_t bus_now_r;
  logic parse_v_r;
  ita_parse_result_t parse_r;
  ita_timestamp_t parse_now_r;
  logic acl_v_r;
  ita_acl_pkg::ita_acl_result_t acl_r;
  logic dec_v_r;
  ita_decision_t dec_r;
  ita_timestamp_t dec_now_r;
  logic pkt_v_r;
  ita_pkt_stored_t pkt_r;
  ita_timestamp_t pkt_now_r;
  logic deq_v_r;
  ita_deq_desc_t deq_r;
  ita_timestamp_t deq_now_r;
  logic cpy_v_r;
  ita_copy_req_t cpy_r;
  logic tx_v_r;
  ita_tx_done_t tx_r;
  ita_stat_evt_t tx_evt_r;
  ita_timestamp_t tx_now_r;
  logic em_v_r;
  ita_trace_em_t em_r;
  logic lpm_v_r;
  ita_trace_lpm_t lpm_r;
  logic lb_v_r;
  ita_trace_lb_t lb_r;
  logic adm_v_r;
  ita_trace_adm_t adm_r;
  logic edit_v_r;
  ita_trace_edit_t edit_r;
  logic trig_v_r;
  ita_cap_meta_t trig_r;
  // Trace state.
  ita_trace_state_e st_r;
  logic by_trig_r;
  logic seen_dec_r;
  logic seen_pkt_r;
  ita_cell_ptr_t deq_cell_r;  // head cell of the dequeued copy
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
  logic active;
  logic hit_parse;
  logic hit_acl;
  logic hit_em;
  logic hit_lpm;
  logic hit_lb;
  logic hit_dec;
  logic hit_pkt;
  logic hit_adm;
  logic hit_adm_copy;  // any copy's admission, after the replication stage
  logic hit_rep;
  logic hit_deq;
  logic hit_deq_r;
  logic hit_edit;
  logic hit_tx;
  logic end_drop;
  logic end_abort;
  logic end_refused;
  logic all_refused;  // every copy of the packet refused (registered counts)
  logic end_no_copy;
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
  logic req_decode;
  ita_tbl_op_e req_op;
  logic [TBL_INDEX_W-1:0] req_index;
  ita_tbl_status_e dec_status;
  logic rd_req;
  logic rd_issue;
  logic [1:0] rd_pipe_r;  // request register, RAM

  // ------------------------------------------------------------------------------------------
  // Observed interfaces and taps, registered with the cycle of their transfer
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_v_r   <= 1'b0;
      parse_v_r <= 1'b0;
      acl_v_r   <= 1'b0;
      dec_v_r   <= 1'b0;
      pkt_v_r   <= 1'b0;
      deq_v_r   <= 1'b0;
      cpy_v_r   <= 1'b0;
      tx_v_r    <= 1'b0;
      em_v_r    <= 1'b0;
      lpm_v_r   <= 1'b0;
      lb_v_r    <= 1'b0;
      adm_v_r   <= 1'b0;
      edit_v_r  <= 1'b0;
      trig_v_r  <= 1'b0;
    end else begin
      bus_v_r   <= i_bus_start && i_bus_side.sop;
      parse_v_r <= i_parse_take;
      acl_v_r   <= i_acl_valid;
      dec_v_r   <= i_dec_take;
      pkt_v_r   <= i_pkt_take;
      deq_v_r   <= i_deq_valid;
      cpy_v_r   <= i_cpy_take && i_cpy.first;
      tx_v_r    <= i_tx_valid;
      em_v_r    <= i_trace_em.valid;
      lpm_v_r   <= i_trace_lpm.valid;
      lb_v_r    <= i_trace_lb.valid;
      adm_v_r   <= i_trace_adm.valid;
      edit_v_r  <= i_trace_edit.valid;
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
    if (i_acl_valid) acl_r <= i_acl;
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
    if (i_cpy_take && i_cpy.first) cpy_r <= i_cpy;
    if (i_tx_valid) begin
      tx_r     <= i_tx;
      tx_evt_r <= i_tx_evt;
      tx_now_r <= i_now;
    end
    if (i_trace_em.valid) em_r <= i_trace_em;
    if (i_trace_lpm.valid) lpm_r <= i_trace_lpm;
    if (i_trace_lb.valid) lb_r <= i_trace_lb;
    if (i_trace_adm.valid) adm_r <= i_trace_adm;
    if (i_trace_edit.valid) edit_r <= i_trace_edit;
    if (i_trig) trig_r <= i_trig_meta;
  end

  // ------------------------------------------------------------------------------------------
  // Start and stage hits: each stage is taken once, by its first matching report
  // ------------------------------------------------------------------------------------------

  assign trig_qid = ita_qid_t'(32'(trig_r.dst_port) * QPP + 32'(trig_r.queue_id));

  always_comb begin
    logic inj;
    inj        = bus_v_r && bus_r.sop_inject.trace && i_enable;
    start_inj  = (st_r == TR_IDLE) && inj && !i_clear;
    start_trig = (st_r == TR_IDLE) && trig_v_r && !inj && !i_clear;
    miss       = (inj && !start_inj) || (trig_v_r && !start_trig);
  end

  // Up to the join: the packet tag. A trigger trace takes its parser, exact-match,
  // prefix-match and resolver stages from the capture only.
  always_comb begin
    logic by_tag;
    active    = (st_r == TR_ACTIVE);
    by_tag    = active && !by_trig_r;
    // Every hit is guarded by its stage bit: the 12-bit tag wraps while a frame waits (about
    // 8,600 core cycles at line rate), and a later frame with the same tag must not overwrite
    // the recorded stage.
    hit_parse = by_tag && parse_v_r && (parse_r.tag == w0_r.tag) && !w0_r.stages[TR_STAGE_PARSE];
    hit_acl   = by_tag && acl_v_r && (acl_r.tag == w0_r.tag) && !w6_r.acl.seen;
    hit_em    = by_tag && em_v_r && (em_r.tag == w0_r.tag) && !w0_r.stages[TR_STAGE_EM];
    hit_lpm   = by_tag && lpm_v_r && (lpm_r.tag == w0_r.tag) && !w0_r.stages[TR_STAGE_LPM];
    hit_lb    = by_tag && lb_v_r && (lb_r.tag == w0_r.tag) && !w0_r.lb_seen;
    hit_dec   = by_tag && dec_v_r && (dec_r.tag == w0_r.tag) && !w0_r.stages[TR_STAGE_RESOLVE];
    hit_pkt   = active && pkt_v_r && (pkt_r.tag == w0_r.tag) && !seen_pkt_r;
  end

  // From the join to the dequeue: the pair's tag, then the stored head cell.
  always_comb begin
    logic adm_key;
    logic deq_key;
    adm_key = adm_r.copy ? (seen_pkt_r && (adm_r.head_cell == w5_r.head_cell))
                         : (adm_r.tag == w0_r.tag);
    hit_adm = active && adm_v_r && adm_key && !w0_r.stages[TR_STAGE_ADM];
    // The replicator hands the first copy over (and the replication stage is recorded) at least
    // two cycles before the queue manager's admission tap of any copy of the packet reaches
    // these registers, so the number of copies is known when the first refusal is counted.
    hit_adm_copy = active && adm_v_r && adm_r.copy && adm_key && w0_r.stages[TR_STAGE_REPL];
    hit_rep = active && cpy_v_r && seen_pkt_r && (cpy_r.head_cell == w5_r.head_cell)
           && !w0_r.stages[TR_STAGE_REPL];
    deq_key = seen_pkt_r ? (deq_r.head_cell == w5_r.head_cell)
                         : (by_trig_r && (deq_r.qid == trig_qid_r));
    hit_deq = active && deq_v_r && deq_key && (deq_r.src_port == w0_r.agg_port)
           && (deq_r.frame_len == w0_r.frame_len) && !(seen_pkt_r && w5_r.aborted)
           && !w0_r.stages[TR_STAGE_DEQ];
  end

  // After the dequeue: the dequeued copy's head cell and egress port.
  always_comb begin
    logic sent;
    sent = active && w0_r.stages[TR_STAGE_DEQ];
    hit_edit = sent && edit_v_r && (edit_r.head_cell == deq_cell_r)
            && (edit_r.port == w7_r.egress_port) && !w0_r.stages[TR_STAGE_EDIT];
    hit_tx = sent && tx_v_r && (tx_r.head_cell == deq_cell_r)
          && (tx_evt_r.port == w7_r.egress_port);
  end

  // End of the trace, in the order of precedence of the verdicts.
  always_comb begin
    logic both_seen;
    both_seen   = active && seen_dec_r && (seen_pkt_r || by_trig_r);
    end_drop    = both_seen && (w5_r.action == ACT_DROP);
    end_abort   = active && seen_dec_r && seen_pkt_r && w5_r.aborted;
    // From registers only: the count and the copies are compared one cycle after the last
    // refusal was counted.
    all_refused = active && (w6_r.refused != '0) && (w6_r.refused == w6_r.copies);
    end_refused = (hit_adm && !adm_r.copy && !adm_r.kept) || all_refused;
    end_no_copy = hit_rep && (cpy_r.copies == '0);
    end_timeout = both_seen && (timer_r >= i_timeout);
    finish      = hit_tx || end_drop || end_abort || end_refused || end_no_copy || end_timeout;
    if (hit_tx) begin
      verdict = TR_VERDICT_SENT;
    end else if (end_drop) begin
      verdict = TR_VERDICT_DROPPED;
    end else if (end_abort) begin
      verdict = TR_VERDICT_ABORTED;
    end else if (end_refused) begin
      verdict = TR_VERDICT_ADM_REFUSED;
    end else if (end_no_copy) begin
      verdict = TR_VERDICT_NO_COPY;
    end else begin
      verdict = TR_VERDICT_TIMEOUT;
    end
  end

  // The queue of a trigger frame, kept for its dequeue; the dequeued copy's head cell.
  always_ff @(posedge i_clk) begin
    if (start_trig) trig_qid_r <= trig_qid;
    if (hit_deq) deq_cell_r <= deq_r.head_cell;
  end

  // The dequeue stage's age verdict comes one cycle after its hit.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hit_deq_r <= 1'b0;
    end else begin
      hit_deq_r <= hit_deq;
    end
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
  // Record fields: start, aggregator, parser, lookups
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (start_inj || start_trig) begin
      w0_r     <= '0;
      w1_r     <= '0;
      w2_r     <= '0;
      w3_r     <= '0;
      w4_r     <= '0;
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
      w1_r.depth_exceeded           <= trig_r.depth_exceeded;
      w1_r.ipv4_cksum_bad           <= trig_r.ipv4_cksum_bad;
    end
    if (hit_parse) begin
      w0_r.stages[TR_STAGE_PARSE] <= 1'b1;
      w1_r.presence               <= parse_r.presence;
      w1_r.malformed              <= parse_r.malformed;
      w1_r.malformed_cause        <= parse_r.malformed_cause;
      w1_r.fragmented             <= parse_r.fragmented;
      w1_r.depth_exceeded         <= parse_r.depth_exceeded;
      w1_r.ipv4_cksum_bad         <= parse_r.ipv4_cksum_bad;
      w1_r.payload_offset         <= parse_r.payload_offset;
      w1_r.hdr_offset             <= parse_r.hdr_offset;
      w1_r.ip_proto               <= parse_r.ip_proto;
      w2_r                        <= parse_r.src_ip;
      w3_r                        <= parse_r.dst_ip;
      w4_r.l4_src_port            <= parse_r.l4_src_port;
      w4_r.l4_dst_port            <= parse_r.l4_dst_port;
      w4_r.parse_cycle            <= parse_now_r;
    end
    if (hit_em) begin
      w0_r.stages[TR_STAGE_EM] <= 1'b1;
      w4_r.em_dst_hit          <= em_r.rsp.dst_hit;
      w4_r.em_dst_port         <= em_r.rsp.dst_port;
      w4_r.em_dst_index        <= em_r.rsp.dst_index;
      w4_r.em_dst_mcast        <= em_r.rsp.dst_mcast;
      w4_r.em_dst_group        <= em_r.rsp.dst_mcast ? em_r.rsp.dst_group : '0;
      w4_r.em_src_hit          <= em_r.rsp.src_hit;
      w4_r.em_src_port         <= em_r.rsp.src_port;
      w4_r.em_src_index        <= em_r.rsp.src_index;
    end
    if (hit_lpm) begin
      w0_r.stages[TR_STAGE_LPM] <= 1'b1;
      w4_r.lpm_hit              <= lpm_r.hit;
      w4_r.lpm_nexthop          <= lpm_r.nexthop;
      w4_r.nh_action            <= lpm_r.nh_action;
      w4_r.nh_port              <= lpm_r.nh_port;
    end
    // The load-balancing tap, part of the resolver's report: two cycles after the decision's
    // push, so at the latest in the cycle in which a drop decision ends the trace (the decision
    // reaches dec_r two cycles after its push at the earliest, end_drop one cycle later).
    if (hit_lb) begin
      w0_r.lb_seen     <= 1'b1;
      w0_r.flow_hash   <= lb_r.hash;
      w0_r.ecmp        <= lb_r.ecmp;
      w0_r.ecmp_chosen <= lb_r.ecmp_chosen;
      w0_r.ecmp_member <= lb_r.ecmp_member;
      w0_r.ecmp_group  <= lb_r.ecmp_group;
    end
    if (hit_dec) w0_r.stages[TR_STAGE_RESOLVE] <= 1'b1;
    if (hit_pkt) w0_r.stages[TR_STAGE_BUFFER] <= 1'b1;
    if (hit_adm) w0_r.stages[TR_STAGE_ADM] <= 1'b1;
    if (hit_rep) w0_r.stages[TR_STAGE_REPL] <= 1'b1;
    if (hit_deq) w0_r.stages[TR_STAGE_DEQ] <= 1'b1;
    if (hit_edit) w0_r.stages[TR_STAGE_EDIT] <= 1'b1;
    if (hit_tx) w0_r.stages[TR_STAGE_EGRESS] <= 1'b1;
    if (finish) w0_r.verdict <= verdict;
  end

  // ------------------------------------------------------------------------------------------
  // Record fields: resolver, buffer, admission, replication, dequeue, editor, egress
  // ------------------------------------------------------------------------------------------

  always_ff @(posedge i_clk) begin
    if (start_inj || start_trig) begin
      w5_r <= '0;
      w6_r <= '0;
      w7_r <= '0;
    end
    if (start_trig) begin
      w5_r.action      <= trig_r.action;
      w5_r.dst_port    <= trig_r.dst_port;
      w5_r.queue_id    <= trig_r.queue_id;
      w5_r.mcast       <= trig_r.mcast;
      w5_r.mcast_group <= trig_r.mcast_group;
      w5_r.mirror      <= trig_r.mirror;
      w5_r.drop_reason <= trig_r.drop_reason;
      w5_r.trap_reason <= trig_r.trap_reason;
      w5_r.dec_cycle   <= trig_r.cycle;
    end
    if (hit_dec) begin
      w5_r.action      <= dec_r.action;
      w5_r.dst_port    <= dec_r.dst_port;
      w5_r.queue_id    <= dec_r.queue_id;
      w5_r.mcast       <= dec_r.mcast;
      w5_r.mcast_group <= dec_r.mcast_group;
      w5_r.mirror      <= dec_r.mirror;
      w5_r.mirror_port <= dec_r.mirror_port;
      w5_r.drop_reason <= dec_r.drop_reason;
      w5_r.trap_reason <= dec_r.trap_reason;
      w5_r.l3_routed   <= dec_r.edit.l3_routed;
      w5_r.nexthop     <= dec_r.edit.nexthop;
      w5_r.dec_cycle   <= dec_now_r;
    end
    if (hit_lb) begin
      w5_r.lag        <= lb_r.lag;
      w5_r.lag_chosen <= lb_r.lag_chosen;
      w5_r.lag_group  <= lb_r.lag_group;
      w5_r.lag_member <= lb_r.lag_member;
    end
    if (hit_pkt) begin
      w5_r.head_cell    <= pkt_r.head_cell;
      w5_r.cells        <= pkt_r.cell_count;
      w5_r.aborted      <= pkt_r.aborted;
      w5_r.abort_reason <= pkt_r.aborted ? pkt_r.abort_reason : DROP_NONE;
      w5_r.stored_cycle <= pkt_now_r;
    end
    if (hit_adm) begin
      w7_r.adm_qid       <= adm_r.qid;
      w7_r.adm_occupancy <= adm_r.occupancy;
      w7_r.adm_threshold <= adm_r.threshold;
      w7_r.adm_dyn_off   <= adm_r.dyn_off;
      w7_r.adm_kept      <= adm_r.kept;
      w7_r.adm_reason    <= adm_r.reason;
    end
    // The ACL result: the rule and its profile, whether or not rule 11 applied it (the
    // decision's fields show what it did).
    if (hit_acl) begin
      w6_r.acl.seen   <= 1'b1;
      w6_r.acl.hit    <= acl_r.hit;
      w6_r.acl.rule   <= acl_r.rule;
      w6_r.acl.action <= acl_r.action;
    end
    if (hit_rep) w6_r.copies <= 6'(cpy_r.copies);
    if (hit_adm_copy && !adm_r.kept) w6_r.refused <= w6_r.refused + 1'b1;
    if (hit_deq) begin
      w6_r.qid         <= deq_r.qid;
      w6_r.enq_cycle   <= deq_r.timestamp;
      w6_r.deq_cycle   <= deq_now_r;
      w6_r.latency     <= deq_now_r - deq_r.timestamp;
      w6_r.copy        <= deq_r.copy;
      w6_r.deq_mirror  <= deq_r.mirror;
      w7_r.egress_port <= ita_port_t'(deq_r.qid >> QPP_W);
    end
    // A copy that waited 2^24 cycles or more: the wrapped difference saturates.
    if (hit_deq_r && i_aged) w6_r.latency <= '1;
    if (hit_edit) begin
      w7_r.ed_mac          <= edit_r.mac;
      w7_r.ed_ttl          <= edit_r.ttl;
      w7_r.ed_cksum        <= edit_r.cksum;
      w7_r.ed_vlan_push    <= edit_r.vlan_push;
      w7_r.ed_vlan_pop     <= edit_r.vlan_pop;
      w7_r.ed_vlan_rewrite <= edit_r.vlan_rewrite;
      w7_r.ed_untag        <= edit_r.untag;
      w7_r.ed_mpls_op      <= edit_r.mpls_op;
      w7_r.ed_mpls_push    <= edit_r.mpls_push;
      w7_r.ed_len          <= edit_r.len;
    end
    if (hit_tx) begin
      w7_r.tx_cycle <= tx_now_r;
      w7_r.tx_len   <= ita_len_t'(tx_evt_r.bytes);
    end
  end

  assign rec_words = {w7_r, w6_r, w5_r, w4_r, w3_r, w2_r, w1_r, w0_r};

  // ------------------------------------------------------------------------------------------
  // Record memory: the record's words first, table reads in the other cycles
  // ------------------------------------------------------------------------------------------

  assign rd_issue  = rd_req && (st_r != TR_WRITE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r  <= 1'b0;
      mem_we_r  <= 1'b0;
      rd_pipe_r <= '0;
    end else begin
      mem_en_r  <= (st_r == TR_WRITE) || rd_issue;
      mem_we_r  <= (st_r == TR_WRITE);
      rd_pipe_r <= {rd_pipe_r[0], rd_issue};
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
      .i_rst_n(i_rst_n),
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

  // The read data is in the memory output two cycles after the issue.
  ita_obs_tbl_port #(
      .TABLE(TBL_TRACE)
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
      .i_rd_valid(rd_pipe_r[1]),
      .i_rd_data (TBL_DATA_W'(mem_rdata))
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
  if (MAX_COPIES >= 64) begin : g_check_copies
    $error("%m: %0d copies do not fit the record's copies field", MAX_COPIES);
  end

  // Fields of the observed records that the trace record does not hold.
  logic unused_fields;
  assign unused_fields = ^{bus_r, parse_r, dec_r, pkt_r, deq_r, trig_r, cpy_r, tx_r, tx_evt_r,
                           em_r.valid, lpm_r.valid, lb_r.valid, adm_r.valid, edit_r.valid,
                           req_decode, acl_r.mirror_ok, acl_r.mirror_port};

`ifndef SYNTHESIS

  property p_one_start;
    @(posedge i_clk) disable iff (!i_rst_n) !(start_inj && start_trig);
  endproperty
  a_one_start :
  assert property (p_one_start)
  else $error("%m: two traces started in one cycle");

  // A stage after the dequeue names the copy that was dequeued.
  property p_tx_after_deq;
    @(posedge i_clk) disable iff (!i_rst_n) hit_tx || hit_edit |-> w0_r.stages[TR_STAGE_DEQ];
  endproperty
  a_tx_after_deq :
  assert property (p_tx_after_deq)
  else $error("%m: editor or egress stage before the dequeue");

  // A copy of the traced packet reaches admission only after its first copy was recorded, and
  // no more copies are refused than the packet has.
  property p_copy_after_repl;
    @(posedge i_clk) disable iff (!i_rst_n)
      active && adm_v_r && adm_r.copy && seen_pkt_r && (adm_r.head_cell == w5_r.head_cell)
      |-> w0_r.stages[TR_STAGE_REPL];
  endproperty
  a_copy_after_repl :
  assert property (p_copy_after_repl)
  else $error("%m: admission of a copy of the traced packet before its replication stage");

  property p_refused_bound;
    @(posedge i_clk) disable iff (!i_rst_n) active |-> (w6_r.refused <= w6_r.copies);
  endproperty
  a_refused_bound :
  assert property (p_refused_bound)
  else $error("%m: more copies refused than the packet has");
`endif

endmodule
