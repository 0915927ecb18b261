// ita_queue_manager: joins decisions with stored packets and keeps the egress queues.
// The n-th decision pairs with the n-th stored packet (J stage). A pair is dropped for the
// packet's abort (no refset: the buffer manager has freed its cells), the decision's drop, or no
// free descriptor (DROP_BUFFER_FULL); otherwise it takes a descriptor stamped with the core
// cycle counter and is linked at the tail of queue dst_port * queues_per_port + queue_id (the
// CPU port for a trap) by ita_queue_lists. Every pair but an aborted one sends a refset
// (copies 0 on a drop, 1 when kept). One event per drop, enqueue and dequeue.
// Latency: J in the cycle both inputs are present; a kept packet's refset is offered in J (from
// a FIFO when older ones wait) and its enqueue enters the L stage the cycle after the refset is
// taken: J + 1 when i_refset_ready is high, so o_q_nonempty shows it two cycles after J.
// Dequeue: o_deq_valid DEQ_LATENCY = 2 cycles after i_deq_valid; o_q_nonempty shows the
// dequeue the next cycle.
// Handshakes: decisions and stored packets valid/ready with registered ready (input buffers of
// 2 decisions and 32 stored records, bypassed when empty); refsets valid/ready (two-entry FIFO,
// bypassed when empty; the valid never depends on i_refset_ready); dequeue request and
// response valid only. Table access (TBL_QUEUE, TBL_DESC, read only) in idle slots of the
// lists (ita_queue_tbl), answered once three cycles after the slot.
module ita_queue_manager #(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ  = ita_pkg::ita_num_queues(CFG)
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // decisions from the action resolver
    input  logic                              i_dec_valid,
    output logic                              o_dec_ready,     // registered
    input  ita_pkg::ita_decision_t            i_dec,
    // stored packets from the buffer manager
    input  logic                              i_pkt_valid,
    output logic                              o_pkt_ready,     // registered
    input  ita_pkg::ita_pkt_stored_t          i_pkt,
    // reference counts to the buffer manager
    output logic                              o_refset_valid,
    input  logic                              i_refset_ready,
    output ita_pkg::ita_refset_t              o_refset,
    // queue state to the egress scheduler
    output logic                     [NQ-1:0] o_q_nonempty,    // registered
    // dequeue
    input  logic                              i_deq_valid,     // requires o_q_nonempty[i_deq_qid]
    input  ita_pkg::ita_qid_t                 i_deq_qid,
    output logic                              o_deq_valid,     // DEQ_LATENCY after i_deq_valid
    output ita_pkg::ita_deq_desc_t            o_deq,
    // statistics events
    output ita_pkg::ita_stat_evt_t            o_evt_drop,
    output ita_pkg::ita_stat_evt_t            o_evt_enq,
    output ita_pkg::ita_stat_evt_t            o_evt_deq,
    // table access: TBL_QUEUE, TBL_DESC
    input  ita_pkg::ita_tbl_req_t             i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t             o_tbl_rsp
);

  import ita_pkg::*;

  localparam int unsigned DEQ_LATENCY = 2;
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned NQW = $clog2(NQ);
  localparam int unsigned ND = ita_num_descs(CFG);
  localparam int unsigned DPW = $clog2(ND);
  localparam int unsigned PKT_CNT_W = $clog2(ND + 1);
  localparam int unsigned BYTE_CNT_W = $clog2(CFG.buffer_bytes + 1);
  localparam int unsigned DESC_W = $bits(ita_deq_desc_t) - QID_W;
  localparam int unsigned DEC_W = $bits(ita_decision_t);
  localparam int unsigned PKT_W = $bits(ita_pkt_stored_t);
  localparam int unsigned REFSET_W = $bits(ita_refset_t);
  // Stored-packet buffer: a record is issued about four cycles after its packet's last bus word,
  // its decision after the parse and the lookups (about fifteen); at one packet per cycle the
  // records of that many packets wait here for their decisions without stalling the buffer
  // manager (and through it the bus).
  localparam int unsigned PKT_BUF_DEPTH = 32;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end

  // ------------------------------------------------------------------------------------------
  // Input buffers: registered ready, bypassed while empty
  // ------------------------------------------------------------------------------------------

  logic                        join_fire;  // J takes the head decision and the head stored packet
  logic                        dec_buf_valid;
  logic            [DEC_W-1:0] dec_buf_data;
  logic                        dec_buf_full;
  logic                        dec_buf_push;
  logic                        dec_avail;
  ita_decision_t               dec_head;
  logic                        pkt_buf_valid;
  logic            [PKT_W-1:0] pkt_buf_data;
  logic                        pkt_buf_full;
  logic                        pkt_buf_empty;
  logic                        pkt_buf_push;
  logic                        pkt_avail;
  ita_pkt_stored_t             pkt_head;

  assign o_dec_ready  = !dec_buf_full;
  assign o_pkt_ready  = !pkt_buf_full;
  assign dec_avail    = dec_buf_valid || i_dec_valid;
  // The record buffer may hold entries before its output shows them (RAM-backed storage), so the
  // input bypasses it only while it is empty.
  assign pkt_avail    = pkt_buf_valid || (pkt_buf_empty && i_pkt_valid);
  assign dec_head     = dec_buf_valid ? ita_decision_t'(dec_buf_data) : i_dec;
  assign pkt_head     = pkt_buf_valid ? ita_pkt_stored_t'(pkt_buf_data) : i_pkt;
  // An input word is parked unless J consumes it in its transfer cycle (buffer empty).
  assign dec_buf_push = i_dec_valid && o_dec_ready && !(join_fire && !dec_buf_valid);
  assign pkt_buf_push = i_pkt_valid && o_pkt_ready && !(join_fire && !pkt_buf_valid);

  logic                               dec_buf_almost_full;
  logic                               dec_buf_empty;
  logic [                        1:0] dec_buf_count;
  logic                               pkt_buf_almost_full;
  logic [$clog2(PKT_BUF_DEPTH+1)-1:0] pkt_buf_count;

  ita_fifo_sync #(
      .WIDTH(DEC_W),
      .DEPTH(2)
  ) u_dec_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (dec_buf_push),
      .i_data       (i_dec),
      .o_full       (dec_buf_full),
      .o_almost_full(dec_buf_almost_full),
      .o_valid      (dec_buf_valid),
      .o_data       (dec_buf_data),
      .i_pop        (join_fire && dec_buf_valid),
      .o_empty      (dec_buf_empty),
      .o_count      (dec_buf_count)
  );

  ita_fifo_sync #(
      .WIDTH(PKT_W),
      .DEPTH(PKT_BUF_DEPTH)
  ) u_pkt_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (pkt_buf_push),
      .i_data       (i_pkt),
      .o_full       (pkt_buf_full),
      .o_almost_full(pkt_buf_almost_full),
      .o_valid      (pkt_buf_valid),
      .o_data       (pkt_buf_data),
      .i_pop        (join_fire && pkt_buf_valid),
      .o_empty      (pkt_buf_empty),
      .o_count      (pkt_buf_count)
  );

  // ------------------------------------------------------------------------------------------
  // J stage: join, drop order, descriptor allocation, refset
  // ------------------------------------------------------------------------------------------

  logic                       desc_avail;
  logic             [DPW-1:0] desc_free;
  logic                       desc_exhausted;
  logic                       refset_full;
  logic                       tbl_hold;  // a queue read waits for an idle enqueue slot
  logic                       join_aborted;
  logic                       join_dec_drop;
  logic                       join_wants_desc;
  logic                       join_desc_wait;  // descriptors exist but the prefetch is refilling
  logic                       join_keep;
  logic                       join_drop;
  ita_port_t                  join_dst_port;
  logic             [NQW-1:0] join_qid;
  ita_drop_reason_e           join_reason;
  ita_deq_desc_t              join_desc;
  ita_refset_t                join_refset;
  ita_timestamp_t             timestamp_r;
  logic                       lists_free_valid;  // descriptor released by a dequeue
  logic             [DPW-1:0] lists_free_desc;

  assign join_aborted = pkt_head.aborted;
  assign join_dec_drop = (dec_head.action != ACT_FORWARD) && (dec_head.action != ACT_TRAP);
  assign join_wants_desc = !join_aborted && !join_dec_drop;
  assign join_desc_wait = join_wants_desc && !desc_avail && !desc_exhausted;
  assign join_fire = dec_avail && pkt_avail && !tbl_hold && !join_desc_wait
                   && (join_aborted || !refset_full);
  assign join_keep = join_fire && join_wants_desc && desc_avail;
  assign join_drop = join_fire && !join_keep;

  // Queue index: a trap goes to the CPU port's queue named by the decision.
  assign join_dst_port = (dec_head.action == ACT_TRAP) ? ita_port_t'(ita_cpu_port(
      CFG
  )) : dec_head.dst_port;
  assign join_qid = NQW'((32'(join_dst_port) << QPP_LOG2) | (32'(dec_head.queue_id) & (QPP - 1)));

  // Drop order: the packet's abort, the decision's drop, no free descriptor.
  always_comb begin
    if (join_aborted) begin
      join_reason = pkt_head.abort_reason;
    end else if (join_dec_drop) begin
      join_reason = dec_head.drop_reason;
    end else begin
      join_reason = DROP_BUFFER_FULL;
    end
  end

  always_comb begin
    join_desc             = '0;
    join_desc.head_cell   = pkt_head.head_cell;
    join_desc.cell_count  = pkt_head.cell_count;
    join_desc.frame_len   = pkt_head.frame_len;
    join_desc.src_port    = pkt_head.src_port;
    join_desc.timestamp   = timestamp_r;
    join_desc.action      = dec_head.action;
    join_desc.trap_reason = dec_head.trap_reason;
    join_desc.mirror      = dec_head.mirror;
    join_desc.trace       = dec_head.trace;
    join_desc.edit        = dec_head.edit;
  end

  always_comb begin
    join_refset            = '0;
    join_refset.head_cell  = pkt_head.head_cell;
    join_refset.cell_count = pkt_head.cell_count;
    join_refset.copies     = (PORT_W + 1)'(join_keep);
  end

  // Free-running enqueue time stamp.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timestamp_r <= '0;
    end else begin
      timestamp_r <= timestamp_r + 1'b1;
    end
  end

  ita_queue_desc_free #(
      .CFG(CFG)
  ) u_desc_free (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_avail    (desc_avail),
      .o_desc     (desc_free),
      .i_alloc    (join_keep),
      .o_exhausted(desc_exhausted),
      .i_free     (lists_free_valid),
      .i_free_desc(lists_free_desc)
  );

  // Reference sets. A kept packet's enqueue travels with its reference set and reaches the
  // lists only in the cycle after the buffer manager has taken the reference set: the packet
  // cannot be dequeued, read and reported done before its count is set, however long the
  // buffer manager holds i_refset_ready low. While the FIFO is empty, J offers its reference
  // set directly (valid from J, not from i_refset_ready); one not taken in that cycle enters
  // the FIFO and is offered again from there, unchanged, until it is taken.
  localparam int unsigned RS_ENTRY_W = 1 + NQW + DPW + DESC_W + REFSET_W;

  logic [RS_ENTRY_W-1:0] rs_push_data;
  logic [RS_ENTRY_W-1:0] rs_data;
  logic                  rs_fifo_valid;
  logic                  rs_direct;  // J offers its reference set past the empty FIFO
  logic                  rs_push;
  logic                  rs_pop;
  logic                  rs_take;  // the offered reference set is taken this cycle
  logic                  rs_keep;
  logic [       NQW-1:0] rs_qid;
  logic [       DPW-1:0] rs_desc;
  logic [    DESC_W-1:0] rs_desc_data;
  logic [  REFSET_W-1:0] rs_refset;
  logic                  refset_almost_full;
  logic                  refset_empty;
  logic [           1:0] refset_count;

  assign rs_push_data = {join_keep, join_qid, desc_free, join_desc[DESC_W-1:0], join_refset};
  assign {rs_keep, rs_qid, rs_desc, rs_desc_data, rs_refset} = rs_data;
  assign rs_direct = !rs_fifo_valid && join_fire && !join_aborted;
  assign o_refset_valid = rs_fifo_valid || rs_direct;
  assign o_refset = rs_fifo_valid ? ita_refset_t'(rs_refset) : join_refset;
  assign rs_take = o_refset_valid && i_refset_ready;
  assign rs_pop = rs_fifo_valid && i_refset_ready;
  assign rs_push = join_fire && !join_aborted && !(rs_direct && i_refset_ready);

  ita_fifo_sync #(
      .WIDTH(RS_ENTRY_W),
      .DEPTH(2)
  ) u_refset_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rs_push),
      .i_data       (rs_push_data),
      .o_full       (refset_full),
      .o_almost_full(refset_almost_full),
      .o_valid      (rs_fifo_valid),
      .o_data       (rs_data),
      .i_pop        (rs_pop),
      .o_empty      (refset_empty),
      .o_count      (refset_count)
  );

  // The enqueue (L stage input), from the reference set taken; the drop event, from J.
  logic                       enq_l_valid_r;
  logic          [   NQW-1:0] enq_l_qid_r;
  logic          [   DPW-1:0] enq_l_desc_r;
  logic          [DESC_W-1:0] enq_l_data_r;
  logic                       enq_take;
  ita_stat_evt_t              evt_drop_r;

  // The entry taken: the FIFO's head, or J's own past the empty FIFO.
  assign enq_take = rs_take && (rs_fifo_valid ? rs_keep : join_keep);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_l_valid_r    <= 1'b0;
      evt_drop_r.valid <= 1'b0;
    end else begin
      enq_l_valid_r    <= enq_take;
      evt_drop_r.valid <= join_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_take) begin
      enq_l_qid_r  <= rs_fifo_valid ? rs_qid : join_qid;
      enq_l_desc_r <= rs_fifo_valid ? rs_desc : desc_free;
      enq_l_data_r <= rs_fifo_valid ? rs_desc_data : join_desc[DESC_W-1:0];
    end
  end

  // A drop names its queue when the decision named one (forward or trap).
  always_ff @(posedge i_clk) begin
    if (join_drop) begin
      evt_drop_r.port    <= pkt_head.src_port;
      evt_drop_r.qid     <= join_dec_drop ? '0 : QID_W'(join_qid);
      evt_drop_r.has_qid <= !join_dec_drop;
      evt_drop_r.reason  <= join_reason;
      evt_drop_r.bytes   <= STAT_BYTES_W'(pkt_head.frame_len);
    end
  end

  assign o_evt_drop = evt_drop_r;

  // ------------------------------------------------------------------------------------------
  // Queue lists (L, C, W stages)
  // ------------------------------------------------------------------------------------------

  logic                 deq_req;
  logic                 tbl_go;
  logic                 tbl_go_desc;
  logic [      DPW-1:0] tbl_go_index;
  logic                 lists_deq_valid;
  logic [      NQW-1:0] lists_deq_qid;
  logic [   DESC_W-1:0] lists_desc_data;
  logic [      DPW-1:0] lists_tbl_head;
  logic [      DPW-1:0] lists_tbl_tail;
  logic [PKT_CNT_W-1:0] lists_tbl_pkts;
  logic [      DPW-1:0] lists_tbl_next;

  // A request outside the configuration's queues is ignored (and flagged by an assertion).
  assign deq_req = i_deq_valid && (32'(i_deq_qid) < NQ);

  ita_queue_lists #(
      .CFG(CFG)
  ) u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enq_valid (enq_l_valid_r),
      .i_enq_qid   (enq_l_qid_r),
      .i_enq_desc  (enq_l_desc_r),
      .i_enq_data  (enq_l_data_r),
      .i_deq_valid (deq_req),
      .i_deq_qid   (i_deq_qid[NQW-1:0]),
      .i_tbl_valid (tbl_go),
      .i_tbl_desc  (tbl_go_desc),
      .i_tbl_index (tbl_go_index),
      .o_q_nonempty(o_q_nonempty),
      .o_deq_valid (lists_deq_valid),
      .o_deq_qid   (lists_deq_qid),
      .o_desc_data (lists_desc_data),
      .o_free_valid(lists_free_valid),
      .o_free_desc (lists_free_desc),
      .o_tbl_head  (lists_tbl_head),
      .o_tbl_tail  (lists_tbl_tail),
      .o_tbl_pkts  (lists_tbl_pkts),
      .o_tbl_next  (lists_tbl_next)
  );

  assign o_deq_valid = lists_deq_valid;
  assign o_deq       = ita_deq_desc_t'({QID_W'(lists_deq_qid), lists_desc_data});

  // Enqueue event from the L-stage registers; dequeue event one cycle after o_deq.
  ita_stat_evt_t evt_deq_r;
  ita_deq_desc_t enq_l_fields;

  assign enq_l_fields = ita_deq_desc_t'({QID_W'(0), enq_l_data_r});

  always_comb begin
    o_evt_enq         = '0;
    o_evt_enq.valid   = enq_l_valid_r;
    o_evt_enq.port    = PORT_W'(enq_l_qid_r >> QPP_LOG2);
    o_evt_enq.qid     = QID_W'(enq_l_qid_r);
    o_evt_enq.has_qid = 1'b1;
    o_evt_enq.reason  = DROP_NONE;
    o_evt_enq.bytes   = enq_l_fields.frame_len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_deq_r.valid <= 1'b0;
    end else begin
      evt_deq_r.valid <= lists_deq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lists_deq_valid) begin
      evt_deq_r.port    <= PORT_W'(lists_deq_qid >> QPP_LOG2);
      evt_deq_r.qid     <= QID_W'(lists_deq_qid);
      evt_deq_r.has_qid <= 1'b1;
      evt_deq_r.reason  <= DROP_NONE;
      evt_deq_r.bytes   <= o_deq.frame_len;
    end
  end

  assign o_evt_deq = evt_deq_r;

  // ------------------------------------------------------------------------------------------
  // Byte counts: enqueue and dequeue both update two cycles after their L stage
  // ------------------------------------------------------------------------------------------

  logic                      enq_c_valid_r;
  logic     [       NQW-1:0] enq_c_qid_r;
  ita_len_t                  enq_c_len_r;
  logic                      enq_w_valid_r;
  logic     [       NQW-1:0] enq_w_qid_r;
  ita_len_t                  enq_w_len_r;
  logic     [       NQW-1:0] bytes_e_qid;
  logic     [BYTE_CNT_W-1:0] bytes_e_count;
  logic     [       NQW-1:0] tbl_w_qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_c_valid_r <= 1'b0;
      enq_w_valid_r <= 1'b0;
    end else begin
      enq_c_valid_r <= enq_l_valid_r;
      enq_w_valid_r <= enq_c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_l_valid_r) begin
      enq_c_qid_r <= enq_l_qid_r;
      enq_c_len_r <= o_evt_enq.bytes;
    end
    if (enq_c_valid_r) begin
      enq_w_qid_r <= enq_c_qid_r;
      enq_w_len_r <= enq_c_len_r;
    end
  end

  // A queue read has the enqueue port to itself in its W cycle (its slot had no enqueue).
  assign bytes_e_qid = enq_w_valid_r ? enq_w_qid_r : tbl_w_qid;

  ita_queue_bytes #(
      .CFG(CFG)
  ) u_bytes (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_e_valid(enq_w_valid_r),
      .i_e_qid  (bytes_e_qid),
      .i_e_len  (enq_w_len_r),
      .o_e_count(bytes_e_count),
      .i_d_valid(lists_deq_valid),
      .i_d_qid  (lists_deq_qid),
      .i_d_len  (o_deq.frame_len)
  );

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  ita_queue_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_tbl_req  (i_tbl_req),
      .o_tbl_rsp  (o_tbl_rsp),
      .i_deq_valid(i_deq_valid),
      .i_enq_valid(enq_l_valid_r),
      .o_join_hold(tbl_hold),
      .o_go       (tbl_go),
      .o_go_desc  (tbl_go_desc),
      .o_go_index (tbl_go_index),
      .o_queue_qid(tbl_w_qid),
      .i_head     (lists_tbl_head),
      .i_tail     (lists_tbl_tail),
      .i_pkts     (lists_tbl_pkts),
      .i_next     (lists_tbl_next),
      .i_desc_data(lists_desc_data),
      .i_bytes    (bytes_e_count)
  );

  // ------------------------------------------------------------------------------------------
  // Unused inputs and outputs
  // ------------------------------------------------------------------------------------------

  // Multicast expansion and mirror copies are made by the multicast replicator; until then
  // the decision's group and mirror port are not used here.
  logic unused_inputs;
  assign unused_inputs = ^{i_dec.mcast, i_dec.mcast_group, i_dec.mirror_port,
                           dec_head.mcast, dec_head.mcast_group, dec_head.mirror_port,
                           dec_head.src_port, dec_head.frame_len, enq_l_fields, join_desc.qid};
  logic unused_fifo_status;
  assign unused_fifo_status = ^{dec_buf_almost_full, dec_buf_empty, dec_buf_count,
                                pkt_buf_almost_full, pkt_buf_empty, pkt_buf_count,
                                refset_almost_full, refset_empty, refset_count};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Handshakes of the inputs: a refused word is held.
  property p_dec_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_dec_valid && !o_dec_ready |=> i_dec_valid && $stable(
        i_dec
    );
  endproperty
  a_dec_held :
  assert property (p_dec_held)
  else $error("%m: decision changed before o_dec_ready");

  property p_pkt_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_pkt_valid && !o_pkt_ready |=> i_pkt_valid && $stable(
        i_pkt
    );
  endproperty
  a_pkt_held :
  assert property (p_pkt_held)
  else $error("%m: stored packet changed before o_pkt_ready");

  property p_refset_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_refset_valid && !i_refset_ready |=> o_refset_valid && $stable(
        o_refset
    );
  endproperty
  a_refset_held :
  assert property (p_refset_held)
  else $error("%m: refset changed before i_refset_ready");

  // The n-th decision describes the n-th stored packet: same bus packet tag, port and length.
  property p_join_match;
    @(posedge i_clk) disable iff (!i_rst_n)
    join_fire |-> (dec_head.tag == pkt_head.tag) && (join_aborted ||
      ((dec_head.src_port == pkt_head.src_port) && (dec_head.frame_len == pkt_head.frame_len)));
  endproperty
  a_join_match :
  assert property (p_join_match)
  else $error("%m: decision and stored packet do not describe the same frame");

  property p_join_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    join_fire && !join_dec_drop |->
      (32'(join_dst_port) < NA) && (32'(dec_head.queue_id) < QPP);
  endproperty
  a_join_queue :
  assert property (p_join_queue)
  else
    $error(
        "%m: decision names port %0d queue %0d, outside the configuration",
        join_dst_port,
        dec_head.queue_id
    );

  property p_drop_has_reason;
    @(posedge i_clk) disable iff (!i_rst_n) join_drop |-> (join_reason != DROP_NONE);
  endproperty
  a_drop_has_reason :
  assert property (p_drop_has_reason)
  else $error("%m: drop without a reason");

  property p_kept_has_cells;
    @(posedge i_clk) disable iff (!i_rst_n) join_keep |-> (pkt_head.cell_count != '0);
  endproperty
  a_kept_has_cells :
  assert property (p_kept_has_cells)
  else $error("%m: kept packet without cells");

  // Dequeue requests: inside the configuration and never of an empty queue.
  property p_deq_valid_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid |-> (32'(i_deq_qid) < NQ) && o_q_nonempty[i_deq_qid[NQW-1:0]];
  endproperty
  a_deq_valid_queue :
  assert property (p_deq_valid_queue)
  else $error("%m: dequeue of empty or absent queue %0d", i_deq_qid);

  property p_deq_latency;
    @(posedge i_clk) disable iff (!i_rst_n)
    deq_req |-> ##DEQ_LATENCY o_deq_valid && (o_deq.qid == $past(
        i_deq_qid, DEQ_LATENCY
    ));
  endproperty
  a_deq_latency :
  assert property (p_deq_latency)
  else $error("%m: dequeue response not DEQ_LATENCY cycles after the request");
`endif

endmodule
