// ita_queue_manager: joins decisions with stored packets, admits, and keeps the egress queues.
// ita_queue_join: input buffers, the A stage (a decision pairs with the stored packet of the
// same tag; the copy port first, the pair at least every other cycle while both wait) and the
// J register. J (here): drop order (abort, decision drop, admission or no copy descriptor); a
// unicast pair sends a refset (copies 1 kept, 0 dropped) and is enqueued as the entry of its
// head cell; a multicast pair goes to the replicator (o_rep, a slot reserved in A); a copy's
// first request sends the packet's refset, each copy is enqueued as a copy entry or released.
// ita_queue_refset: refsets, and the enqueues and releases executed only once their refset was
// taken. ita_queue_lists keeps the queues; ita_queue_flush runs the stop-and-flush command;
// ita_queue_admit, ita_queue_bytes and ita_queue_tbl: admission, byte counts, table access.
// Latency: A in the cycle both inputs are present, J the next; a kept packet's enqueue enters L
// the cycle after its refset is taken (J + 1 when i_refset_ready is high); o_q_nonempty shows it
// one cycle later. Dequeue: o_deq_valid DEQ_LATENCY = 3 cycles after i_deq_valid.
// Handshakes: decisions, stored packets and copies valid/ready with registered ready; refsets,
// releases and replicator hand-offs valid/ready, the valid never depending on the ready;
// dequeue requests and responses valid only; a stopped queue (i_q_stop) shows empty on
// o_q_nonempty. Table access: TBL_QUEUE, TBL_DESC (ita_queue_tbl).
module ita_queue_manager #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NQ = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned OCC_W = ita_pkg::CELL_PTR_W + 4,
    localparam int unsigned PKTS_W = $clog2(
        ita_pkg::ita_num_cells(CFG) + ita_pkg::ita_num_copy_descs(CFG) + 1
    ),
    localparam int unsigned BYTES_W = $clog2(CFG.buffer_bytes + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    // decisions from the action resolver
    input logic i_dec_valid,
    output logic o_dec_ready,  // registered
    input ita_pkg::ita_decision_t i_dec,
    // stored packets from the buffer manager
    input logic i_pkt_valid,
    output logic o_pkt_ready,  // registered
    input ita_pkg::ita_pkt_stored_t i_pkt,
    // reference counts to the buffer manager
    output logic o_refset_valid,
    input logic i_refset_ready,
    output ita_pkg::ita_refset_t o_refset,
    output logic o_rel_valid,  // one reference released (valid/ready)
    input logic i_rel_ready,
    output ita_pkg::ita_tx_done_t o_rel,
    // multicast replicator: packets to replicate, copies to enqueue
    output logic o_rep_valid,
    input logic i_rep_ready,
    output ita_pkg::ita_rep_req_t o_rep,
    input logic i_cpy_valid,
    output logic o_cpy_ready,  // registered
    input ita_pkg::ita_copy_req_t i_cpy,
    // admission: buffer state, registers, occupancy
    input logic [ita_pkg::CELL_PTR_W:0] i_free_cells,
    input ita_pkg::ita_adm_cfg_t i_adm_cfg,
    output logic [OCC_W-1:0] o_adm_used,
    output logic [OCC_W-1:0] o_adm_cpu_used,
    // queue state to the egress scheduler
    output logic [NQ-1:0] o_q_nonempty,  // registered, stopped queues shown empty
    output logic [PKTS_W-1:0] o_q_pkts[NQ],
    output logic [BYTES_W-1:0] o_q_bytes[NQ],
    output logic [OCC_W-1:0] o_q_cells[NQ],
    // dequeue
    input logic i_deq_valid,  // o_q_nonempty[i_deq_qid]
    input ita_pkg::ita_qid_t i_deq_qid,
    output logic o_deq_valid,  // DEQ_LATENCY after request
    output ita_pkg::ita_deq_desc_t o_deq,
    // queue stop and flush (control unit's queue registers)
    input logic [NQ-1:0] i_q_stop,  // level per queue
    input logic i_flush_go,  // pulse
    input ita_pkg::ita_qid_t i_flush_qid,
    output logic o_flush_busy,
    output logic o_flush_done,  // pulse
    output logic o_flush_reject,  // with done: the queue was not stopped
    output logic [15:0] o_flush_pkts,  // with done: entries released
    // statistics events
    output ita_pkg::ita_stat_evt_t o_evt_drop,
    output ita_pkg::ita_stat_evt_t o_evt_enq,
    output ita_pkg::ita_stat_evt_t o_evt_deq,
    // table access: TBL_QUEUE, TBL_DESC
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp,
    // trace tap: every admission outcome of J (registered)
    output ita_pkg::ita_trace_adm_t o_trace_adm
);

  import ita_pkg::*;
  import ita_queue_pkg::*;

  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned NQW = $clog2(NQ);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  localparam int unsigned KPW = $clog2(NCD);
  localparam int unsigned REP_W = $bits(ita_rep_req_t);
  // Hand-off FIFO: four slots sustain one multicast pair per cycle with the slot reservation of
  // the A stage (fill plus the hand-off in J).
  localparam int unsigned REP_DEPTH = 4;
  localparam int unsigned REP_CNT_W = $clog2(REP_DEPTH + 1) + 1;

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end

  // ------------------------------------------------------------------------------------------
  // Input side: buffers, A stage, J register
  // ------------------------------------------------------------------------------------------

  logic                            a_load;
  logic           [       NQW-1:0] a_pair_qid;
  logic                            a_pair_trap;
  logic           [       NQW-1:0] a_copy_qid;
  logic                            a_pick_copy;
  logic           [CELL_CNT_W-1:0] a_pair_cells;
  logic           [CELL_CNT_W-1:0] a_copy_cells;
  logic                            j_valid;
  ita_qm_jrec_t                    j_r;
  logic                            j_fire;
  logic                            rep_room;
  ita_timestamp_t                  now;  // the join's time base

  ita_queue_join #(
      .CFG(CFG)
  ) u_join (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dec_valid   (i_dec_valid),
      .o_dec_ready   (o_dec_ready),
      .i_dec         (i_dec),
      .i_pkt_valid   (i_pkt_valid),
      .o_pkt_ready   (o_pkt_ready),
      .i_pkt         (i_pkt),
      .i_cpy_valid   (i_cpy_valid),
      .o_cpy_ready   (o_cpy_ready),
      .i_cpy         (i_cpy),
      .i_rep_room    (rep_room),
      .o_a_load      (a_load),
      .o_a_pair_qid  (a_pair_qid),
      .o_a_pair_trap (a_pair_trap),
      .o_a_copy_qid  (a_copy_qid),
      .o_a_pick_copy (a_pick_copy),
      .o_a_pair_cells(a_pair_cells),
      .o_a_copy_cells(a_copy_cells),
      .o_j_valid     (j_valid),
      .o_j           (j_r),
      .i_j_fire      (j_fire),
      .o_timestamp   (now)
  );

  // ------------------------------------------------------------------------------------------
  // Admission (A and J stages) and the copy descriptor free list
  // ------------------------------------------------------------------------------------------

  logic                           adm_admit;
  logic                           adm_cpu;
  logic          [     OCC_W-1:0] adm_q_occ;
  logic          [     OCC_W-1:0] adm_thr;
  logic                           adm_dyn_off;
  logic                           adm_charge;
  logic                           adm_desc_admit;
  logic                           dis_valid;
  logic          [       NQW-1:0] dis_qid;
  logic          [CELL_CNT_W-1:0] dis_cells;
  logic                           dis_copy;
  ita_cell_ptr_t                  dis_index;
  logic                           cd_avail;
  logic          [       KPW-1:0] cd_desc;
  logic                           cd_exhausted;

  // Table write of a stopped queue's counts: packets in the slot (lists), bytes and cells two
  // cycles later, where an enqueue of the slot's cycle would reach the byte count (none does:
  // the slot has no enqueue); the cells then wait in the admission for a quiet cycle.
  logic                           tbl_cnt_wr;
  logic          [    PKTS_W-1:0] tbl_cnt_pkts;
  logic          [   BYTES_W-1:0] tbl_cnt_bytes;
  logic          [     OCC_W-1:0] tbl_cnt_cells;
  logic                           tbl_cnt_done;
  logic                           cnt_w1_valid_r;
  logic                           cnt_w2_valid_r;
  logic          [       NQW-1:0] cnt_w1_qid_r;
  logic          [       NQW-1:0] cnt_w2_qid_r;
  logic          [   BYTES_W-1:0] cnt_w1_bytes_r;
  logic          [   BYTES_W-1:0] cnt_w2_bytes_r;
  logic          [     OCC_W-1:0] cnt_w1_cells_r;
  logic          [     OCC_W-1:0] cnt_w2_cells_r;
  logic          [       NQW-1:0] tbl_qid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cnt_w1_valid_r <= 1'b0;
      cnt_w2_valid_r <= 1'b0;
    end else begin
      cnt_w1_valid_r <= tbl_cnt_wr;
      cnt_w2_valid_r <= cnt_w1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tbl_cnt_wr) begin
      cnt_w1_qid_r   <= tbl_qid;
      cnt_w1_bytes_r <= tbl_cnt_bytes;
      cnt_w1_cells_r <= tbl_cnt_cells;
    end
    if (cnt_w1_valid_r) begin
      cnt_w2_qid_r   <= cnt_w1_qid_r;
      cnt_w2_bytes_r <= cnt_w1_bytes_r;
      cnt_w2_cells_r <= cnt_w1_cells_r;
    end
  end

  ita_queue_admit #(
      .CFG(CFG)
  ) u_admit (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_adm_cfg),
      .i_free_cells  (i_free_cells),
      .i_a_load      (a_load),
      .i_a_pair_qid  (a_pair_qid),
      .i_a_pair_trap (a_pair_trap),
      .i_a_copy_qid  (a_copy_qid),
      .i_a_pick_copy (a_pick_copy),
      .i_a_pair_cells(a_pair_cells),
      .i_a_copy_cells(a_copy_cells),
      .o_admit       (adm_admit),
      .o_cpu         (adm_cpu),
      .o_q_occ       (adm_q_occ),
      .o_thr         (adm_thr),
      .o_dyn_off     (adm_dyn_off),
      .i_charge      (adm_charge),
      .o_desc_admit  (adm_desc_admit),
      .i_charge_desc (adm_charge && j_r.copy),
      .i_dis_valid   (dis_valid),
      .i_dis_qid     (dis_qid),
      .i_dis_cells   (dis_cells),
      .i_dis_copy    (dis_copy),
      .i_cw_valid    (cnt_w2_valid_r),
      .i_cw_qid      (cnt_w2_qid_r),
      .i_cw_cells    (cnt_w2_cells_r),
      .o_cw_done     (tbl_cnt_done),
      .o_q_cells     (o_q_cells),
      .o_used        (o_adm_used),
      .o_cpu_used    (o_adm_cpu_used)
  );

  ita_queue_desc_free #(
      .ND(NCD)
  ) u_copy_free (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .o_avail    (cd_avail),
      .o_desc     (cd_desc),
      .i_alloc    (adm_charge && j_r.copy),
      .o_exhausted(cd_exhausted),
      .i_free     (dis_valid && dis_copy),
      .i_free_desc(KPW'(dis_index))
  );

  // ------------------------------------------------------------------------------------------
  // J stage: outcome
  // ------------------------------------------------------------------------------------------

  logic             j_wants_adm;  // a unicast pair or a copy: admission applies
  logic             j_desc_wait;  // a copy descriptor exists but the prefetch is refilling
  logic             j_keep;  // admitted (and, for a copy, a descriptor taken)
  logic             j_refset;  // J sends a reference set
  logic             j_rel;
  logic             j_may_rel;  // J's entry may carry a release (before the admission)
  logic             j_entry;  // J needs a refset FIFO slot (or its direct offer)
  logic             j_rep;  // hand-off to the replicator
  logic             j_info;  // write the packet's information
  logic             j_drop;
  ita_drop_reason_e j_reason;
  ita_qm_rs_entry_t rs_new;
  logic             rs_full;

  assign j_wants_adm = j_r.copy ? !j_r.free_pkt : (!j_r.aborted && !j_r.dec_drop && !j_r.mcast);
  // J's flow control (j_fire, and through it the A-stage loads) does not wait for the
  // admission decision, whose adds and compares are the longest path of the stage: a copy
  // waits for a prefetched descriptor whether or not it is admitted, and every copy and every
  // unicast pair needs a reference-set FIFO slot. A hand-off never waits (slot reserved in A).
  assign j_desc_wait = j_r.copy && j_wants_adm && !cd_avail && !cd_exhausted;
  assign j_keep      = j_wants_adm && adm_admit && (!j_r.copy || (adm_desc_admit && cd_avail));
  assign j_refset    = j_r.copy ? j_r.first : (!j_r.aborted && !j_rep);
  assign j_may_rel   = j_r.copy && j_wants_adm;
  assign j_rel       = j_may_rel && !j_keep;
  assign j_entry     = j_refset || (j_r.copy && j_wants_adm);
  assign j_rep       = !j_r.copy && !j_r.aborted && !j_r.dec_drop && j_r.mcast;
  assign j_info      = j_rep || (!j_r.copy && j_keep);
  assign j_drop      = j_r.copy ? (j_r.free_pkt || !j_keep) : (!j_rep && !j_keep);
  assign j_fire      = j_valid && !j_desc_wait && !(j_entry && rs_full);
  assign adm_charge  = j_fire && j_keep;

  // Drop order: abort, decision drop, empty group; then admission of the cells, then no copy
  // descriptor left, then the copy descriptor admission (which at its reset values refuses
  // nothing while a descriptor is left).
  always_comb begin
    if (j_r.aborted || j_r.dec_drop || j_r.free_pkt) begin
      j_reason = j_r.reason;
    end else if (!adm_admit) begin
      j_reason = adm_cpu ? DROP_TRAP_OVERFLOW : DROP_ADMISSION;
    end else if (j_r.copy && !cd_exhausted && !adm_desc_admit) begin
      j_reason = DROP_COPY_ADMISSION;
    end else begin
      j_reason = DROP_BUFFER_FULL;
    end
  end

  always_comb begin
    rs_new = '0;
    rs_new.has_refset = j_refset;
    rs_new.refset.head_cell = j_r.head_cell;
    rs_new.refset.cell_count = j_r.cells;
    rs_new.refset.copies = j_r.copy ? j_r.copies : (PORT_W + 1)'(j_keep);
    rs_new.enq = j_keep;
    rs_new.rel = j_rel;
    rs_new.qid = j_r.qid;
    rs_new.entry = j_r.copy ?
    '{copy: 1'b1, index: CELL_PTR_W'(cd_desc)}
    :
    '{copy: 1'b0, index: j_r.head_cell};
    rs_new.head_cell = j_r.head_cell;
    rs_new.cells = j_r.cells;
    rs_new.copy_info = j_r.copy_info;
    rs_new.frame_len = j_r.frame_len;
  end

  // Trace tap: the admission outcome of a pair or copy to which admission applies.
  logic           trace_adm_take;
  ita_trace_adm_t trace_adm_r;

  assign trace_adm_take = j_fire && j_wants_adm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_adm_r.valid <= 1'b0;
    end else begin
      trace_adm_r.valid <= trace_adm_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trace_adm_take) begin
      trace_adm_r.copy      <= j_r.copy;
      trace_adm_r.tag       <= j_r.copy ? '0 : j_r.tag;
      trace_adm_r.head_cell <= j_r.head_cell;
      trace_adm_r.qid       <= ita_qid_t'(j_r.qid);
      trace_adm_r.occupancy <= ADM_OCC_W'(adm_q_occ);
      trace_adm_r.threshold <= ADM_OCC_W'(adm_thr);
      trace_adm_r.dyn_off   <= adm_dyn_off;
      trace_adm_r.kept      <= j_keep;
      trace_adm_r.reason    <= j_keep ? DROP_NONE : j_reason;
    end
  end

  assign o_trace_adm = trace_adm_r;

  // ------------------------------------------------------------------------------------------
  // Reference sets, and the enqueues and releases that wait for them
  // ------------------------------------------------------------------------------------------

  logic             enq_l_valid;
  ita_qm_rs_entry_t enq_l;
  logic             frel_valid;
  logic             frel_ready;
  ita_tx_done_t     frel;

  ita_queue_refset u_refset (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_push        (j_fire && j_entry),
      .i_entry       (rs_new),
      .i_may_rel     (j_may_rel),
      .o_full        (rs_full),
      .o_refset_valid(o_refset_valid),
      .i_refset_ready(i_refset_ready),
      .o_refset      (o_refset),
      .o_enq_valid   (enq_l_valid),
      .o_enq         (enq_l),
      .i_frel_valid  (frel_valid),
      .o_frel_ready  (frel_ready),
      .i_frel        (frel),
      .o_rel_valid   (o_rel_valid),
      .i_rel_ready   (i_rel_ready),
      .o_rel         (o_rel)
  );

  // ------------------------------------------------------------------------------------------
  // Replicator hand-off
  // ------------------------------------------------------------------------------------------

  ita_rep_req_t                           rep_new;
  logic         [              REP_W-1:0] rep_data;
  logic                                   rep_full;
  logic                                   rep_almost_full;
  logic                                   rep_empty;
  logic         [$clog2(REP_DEPTH+1)-1:0] rep_count;
  logic         [          REP_CNT_W-1:0] rep_reserved;

  always_comb begin
    rep_new             = '0;
    rep_new.tag         = j_r.tag;
    rep_new.head_cell   = j_r.head_cell;
    rep_new.cell_count  = j_r.cells;
    rep_new.frame_len   = j_r.frame_len;
    rep_new.src_port    = j_r.src_port;
    rep_new.mcast       = j_r.rep_group;
    rep_new.mcast_group = j_r.group;
    rep_new.flood       = j_r.rep_flood;
    rep_new.flood_ports = j_r.rep_flood_ports;
    rep_new.qid         = ita_qid_t'(j_r.qid);
    rep_new.edit_idx    = j_r.info.bridged ? '0 : j_r.info.edit_idx;
    rep_new.mirror      = j_r.rep_mirror;
    rep_new.mirror_port = j_r.rep_mirror_port;
    rep_new.trace       = j_r.info.trace;
  end

  ita_fifo_sync #(
      .WIDTH(REP_W),
      .DEPTH(REP_DEPTH)
  ) u_rep_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (j_fire && j_rep),
      .i_data       (rep_new),
      .o_full       (rep_full),
      .o_almost_full(rep_almost_full),
      .o_valid      (o_rep_valid),
      .o_data       (rep_data),
      .i_pop        (o_rep_valid && i_rep_ready),
      .o_empty      (rep_empty),
      .o_count      (rep_count)
  );

  assign o_rep        = ita_rep_req_t'(rep_data);
  // Slots in use: the FIFO's fill (registered) and the hand-off J holds.
  assign rep_reserved = REP_CNT_W'(rep_count) + REP_CNT_W'(j_valid && j_rep);
  assign rep_room     = (rep_reserved < REP_CNT_W'(REP_DEPTH));

  // ------------------------------------------------------------------------------------------
  // Packet information and drop events (J's drops and the flushed entries)
  // ------------------------------------------------------------------------------------------

  logic          info_wr_r;
  ita_cell_ptr_t info_cell_r;
  ita_pkt_info_t info_r;
  ita_stat_evt_t evt_drop_r;
  logic          j_drop_evt;
  logic          fevt_valid;
  ita_stat_evt_t fevt;

  // A flush's drop event takes a cycle without one of J.
  assign j_drop_evt = j_fire && j_drop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_wr_r        <= 1'b0;
      evt_drop_r.valid <= 1'b0;
    end else begin
      info_wr_r        <= j_fire && j_info;
      evt_drop_r.valid <= j_drop_evt || fevt_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (j_fire && j_info) begin
      info_cell_r <= j_r.head_cell;
      info_r      <= j_r.info;
    end
    if (j_drop_evt) begin
      evt_drop_r.port    <= j_r.src_port;
      evt_drop_r.qid     <= j_r.has_qid ? j_r.qid : '0;
      evt_drop_r.has_qid <= j_r.has_qid;
      evt_drop_r.reason  <= j_reason;
      evt_drop_r.bytes   <= STAT_BYTES_W'(j_r.frame_len);
    end else if (fevt_valid) begin
      evt_drop_r.port    <= fevt.port;
      evt_drop_r.qid     <= fevt.qid;
      evt_drop_r.has_qid <= fevt.has_qid;
      evt_drop_r.reason  <= fevt.reason;
      evt_drop_r.bytes   <= fevt.bytes;
    end
  end

  assign o_evt_drop = evt_drop_r;

  // ------------------------------------------------------------------------------------------
  // Stop and flush
  // ------------------------------------------------------------------------------------------

  logic deq_req;  // the scheduler's dequeue request
  logic fl_deq;  // a flush dequeue
  logic [NQW-1:0] fl_deq_qid;
  logic l_deq;  // the lists' dequeue port
  logic [NQW-1:0] l_deq_qid;
  logic [NQ-1:0] l_nonempty;
  logic [PKTS_W-1:0] l_pkts[NQ];
  logic l_out_valid;
  ita_deq_desc_t l_out;
  logic [DEQ_LATENCY-1:0] fl_mark_r;  // the dequeue 1 .. DEQ_LATENCY cycles ago was a flush
  logic fevt_valid_raw;

  // The scheduler requests only queues it sees non-empty, all inside the configuration
  // (asserted below); the request's queue index, an input, goes to the lists' queue selects
  // and the flush's port arbitration with no range compare in front of them.
  assign deq_req   = i_deq_valid;
  assign l_deq     = deq_req || fl_deq;
  assign l_deq_qid = deq_req ? i_deq_qid[NQW-1:0] : fl_deq_qid;

  ita_queue_flush #(
      .CFG(CFG)
  ) u_flush (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_q_stop   (i_q_stop),
      .i_go       (i_flush_go),
      .i_qid      (NQW'(i_flush_qid)),
      .i_qid_ok   (32'(i_flush_qid) < NQ),
      .o_busy     (o_flush_busy),
      .o_done     (o_flush_done),
      .o_refused  (o_flush_reject),
      .o_pkts     (o_flush_pkts),
      .i_q_pkts   (l_pkts),
      .i_sched_deq(deq_req),
      .o_deq      (fl_deq),
      .o_deq_qid  (fl_deq_qid),
      .i_out_valid(l_out_valid && fl_mark_r[DEQ_LATENCY-1]),
      .i_out      (l_out),
      .o_rel_valid(frel_valid),
      .i_rel_ready(frel_ready),
      .o_rel      (frel),
      .o_evt_valid(fevt_valid_raw),
      .i_evt_ready(!j_drop_evt),
      .o_evt      (fevt)
  );

  assign fevt_valid = fevt_valid_raw && !j_drop_evt;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fl_mark_r <= '0;
    end else begin
      fl_mark_r <= {fl_mark_r[DEQ_LATENCY-2:0], fl_deq};
    end
  end

  // A stopped queue shows empty to the scheduler (its dequeues stop); the flags stay registered
  // and the stop bits are registers of the control unit.
  assign o_q_nonempty = l_nonempty & ~i_q_stop;
  assign o_q_pkts     = l_pkts;
  // Scheduler dequeues leave on o_deq; flushed entries go to the flush (release and event).
  assign o_deq_valid  = l_out_valid && !fl_mark_r[DEQ_LATENCY-1];
  assign o_deq        = l_out;

  // ------------------------------------------------------------------------------------------
  // Queue lists
  // ------------------------------------------------------------------------------------------

  logic           tbl_go;
  logic           tbl_wr;
  logic           tbl_qptr_wr;
  logic           tbl_go_copy;
  ita_cell_ptr_t  tbl_go_index;
  ita_pkt_info_t  tbl_info;
  ita_copy_desc_t tbl_copy;
  ita_qlink_t     tbl_link;
  ita_pkt_info_t  tbl_wr_info;
  ita_copy_desc_t tbl_wr_copy_info;
  ita_copy_desc_t enq_copy;
  ita_qlink_t     tbl_wr_link;
  ita_qm_qptr_t   tbl_qptr;
  ita_entry_t     tbl_head;
  ita_entry_t     tbl_nxt;
  logic           tbl_nxt_ok;
  ita_entry_t     tbl_tail;
  ita_qlink_t     tbl_head_pos;
  ita_qlink_t     tbl_nxt_pos;

  // A copy's descriptor takes the cycle of its enqueue (L stage) as its timestamp: every copy of
  // a packet is enqueued in a cycle of its own.
  assign enq_copy = '{timestamp: now, info: enq_l.copy_info};

  ita_queue_lists #(
      .CFG(CFG)
  ) u_lists (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_enq_valid       (enq_l_valid),
      .i_enq_qid         (NQW'(enq_l.qid)),
      .i_enq_entry       (enq_l.entry),
      .i_enq_cell        (enq_l.head_cell),
      .i_enq_cells       (enq_l.cells),
      .i_enq_copy        (enq_copy),
      .i_info_wr         (info_wr_r),
      .i_info_cell       (info_cell_r),
      .i_info            (info_r),
      .i_deq_valid       (l_deq),
      .i_deq_qid         (l_deq_qid),
      .i_tbl_valid       (tbl_go),
      .i_tbl_copy        (tbl_go_copy),
      .i_tbl_index       (tbl_go_index),
      .o_tbl_info        (tbl_info),
      .o_tbl_copy        (tbl_copy),
      .o_tbl_link        (tbl_link),
      .i_tbl_wr          (tbl_wr),
      .i_tbl_wr_info     (tbl_wr_info),
      .i_tbl_wr_copy_info(tbl_wr_copy_info),
      .i_tbl_wr_link     (tbl_wr_link),
      .i_qptr_wr         (tbl_qptr_wr),
      .i_qptr            (tbl_qptr),
      .i_cnt_wr          (tbl_cnt_wr),
      .i_cnt_pkts        (tbl_cnt_pkts),
      .i_tbl_qid         (tbl_qid),
      .o_tbl_head        (tbl_head),
      .o_tbl_nxt         (tbl_nxt),
      .o_tbl_nxt_ok      (tbl_nxt_ok),
      .o_tbl_tail        (tbl_tail),
      .o_tbl_head_pos    (tbl_head_pos),
      .o_tbl_nxt_pos     (tbl_nxt_pos),
      .o_q_nonempty      (l_nonempty),
      .o_q_pkts          (l_pkts),
      .o_dis_valid       (dis_valid),
      .o_dis_qid         (dis_qid),
      .o_dis_cells       (dis_cells),
      .o_dis_copy        (dis_copy),
      .o_dis_index       (dis_index),
      .o_deq_valid       (l_out_valid),
      .o_deq             (l_out)
  );

  // Enqueue event from the L-stage registers; dequeue event one cycle after o_deq.
  ita_stat_evt_t evt_deq_r;

  always_comb begin
    o_evt_enq         = '0;
    o_evt_enq.valid   = enq_l_valid;
    o_evt_enq.port    = PORT_W'(enq_l.qid >> QPP_LOG2);
    o_evt_enq.qid     = enq_l.qid;
    o_evt_enq.has_qid = 1'b1;
    o_evt_enq.reason  = DROP_NONE;
    o_evt_enq.bytes   = STAT_BYTES_W'(enq_l.frame_len);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_deq_r.valid <= 1'b0;
    end else begin
      evt_deq_r.valid <= o_deq_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_deq_valid) begin
      evt_deq_r.port    <= PORT_W'(o_deq.qid >> QPP_LOG2);
      evt_deq_r.qid     <= o_deq.qid;
      evt_deq_r.has_qid <= 1'b1;
      evt_deq_r.reason  <= DROP_NONE;
      evt_deq_r.bytes   <= o_deq.frame_len;
    end
  end

  assign o_evt_deq = evt_deq_r;

  // ------------------------------------------------------------------------------------------
  // Byte counts: enqueue two cycles after its L stage, every dequeue (flushed ones too) at D3
  // ------------------------------------------------------------------------------------------

  logic                   enq_c_valid_r;
  logic     [    NQW-1:0] enq_c_qid_r;
  ita_len_t               enq_c_len_r;
  logic                   enq_w_valid_r;
  logic     [    NQW-1:0] enq_w_qid_r;
  ita_len_t               enq_w_len_r;
  logic     [BYTES_W-1:0] bytes_e_count;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_c_valid_r <= 1'b0;
      enq_w_valid_r <= 1'b0;
    end else begin
      enq_c_valid_r <= enq_l_valid;
      enq_w_valid_r <= enq_c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_l_valid) begin
      enq_c_qid_r <= NQW'(enq_l.qid);
      enq_c_len_r <= enq_l.frame_len;
    end
    if (enq_c_valid_r) begin
      enq_w_qid_r <= enq_c_qid_r;
      enq_w_len_r <= enq_c_len_r;
    end
  end

  ita_queue_bytes #(
      .CFG(CFG)
  ) u_bytes (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_e_valid(enq_w_valid_r),
      .i_e_qid  (enq_w_qid_r),
      .i_e_len  (enq_w_len_r),
      .o_e_count(bytes_e_count),
      .i_d_valid(l_out_valid),
      .i_d_qid  (l_out.qid[NQW-1:0]),
      .i_d_len  (l_out.frame_len),
      .i_t_valid(cnt_w2_valid_r),
      .i_t_qid  (cnt_w2_qid_r),
      .i_t_bytes(cnt_w2_bytes_r),
      .o_count  (o_q_bytes)
  );

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  ita_queue_tbl #(
      .CFG(CFG)
  ) u_tbl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_tbl_req     (i_tbl_req),
      .o_tbl_rsp     (o_tbl_rsp),
      .i_slot_busy   (l_deq || info_wr_r || enq_l_valid),
      .o_go          (tbl_go),
      .o_wr          (tbl_wr),
      .o_qptr_wr     (tbl_qptr_wr),
      .o_cnt_wr      (tbl_cnt_wr),
      .o_cnt_pkts    (tbl_cnt_pkts),
      .o_cnt_bytes   (tbl_cnt_bytes),
      .o_cnt_cells   (tbl_cnt_cells),
      .i_cnt_done    (tbl_cnt_done),
      .o_wr_info     (tbl_wr_info),
      .o_wr_copy_info(tbl_wr_copy_info),
      .o_wr_link     (tbl_wr_link),
      .o_qptr        (tbl_qptr),
      .i_q_stop      (i_q_stop),
      .i_flush_busy  (o_flush_busy),
      .i_flush_qid   (fl_deq_qid),
      .o_go_copy     (tbl_go_copy),
      .o_go_index    (tbl_go_index),
      .o_qid         (tbl_qid),
      .i_head        (tbl_head),
      .i_nxt         (tbl_nxt),
      .i_nxt_ok      (tbl_nxt_ok),
      .i_tail        (tbl_tail),
      .i_head_pos    (tbl_head_pos),
      .i_nxt_pos     (tbl_nxt_pos),
      .i_pkts        (l_pkts[tbl_qid]),
      .i_bytes       (o_q_bytes[tbl_qid]),
      .i_cells       (o_q_cells[tbl_qid]),
      .i_info        (tbl_info),
      .i_copy        (tbl_copy),
      .i_link        (tbl_link)
  );

  // ------------------------------------------------------------------------------------------
  // Unused signals
  // ------------------------------------------------------------------------------------------

  logic unused_signals;
  // Lab-min's queue index needs fewer bits than ita_qid_t holds.
  assign unused_signals = ^{i_flush_qid, bytes_e_count, dis_index, rep_almost_full, rep_empty,
                            rep_full, fevt.valid, enq_l.has_refset, enq_l.refset, enq_l.enq,
                            enq_l.rel};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_rep_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rep_valid && !i_rep_ready |=> o_rep_valid && $stable(
        o_rep
    );
  endproperty
  a_rep_held :
  assert property (p_rep_held)
  else $error("%m: replicator hand-off changed before i_rep_ready");

  // The A stage reserved a hand-off slot for every pair that J hands to the replicator.
  property p_rep_reserved;
    @(posedge i_clk) disable iff (!i_rst_n) j_fire && j_rep |-> !rep_full;
  endproperty
  a_rep_reserved :
  assert property (p_rep_reserved)
  else $error("%m: hand-off to the replicator without a reserved slot");

  property p_drop_has_reason;
    @(posedge i_clk) disable iff (!i_rst_n) j_fire && j_drop |-> (j_reason != DROP_NONE);
  endproperty
  a_drop_has_reason :
  assert property (p_drop_has_reason)
  else $error("%m: drop without a reason");

  property p_kept_has_cells;
    @(posedge i_clk) disable iff (!i_rst_n) j_fire && j_keep |-> (j_r.cells != '0);
  endproperty
  a_kept_has_cells :
  assert property (p_kept_has_cells)
  else $error("%m: kept packet without cells");

  // Dequeue requests: inside the configuration and never of an empty queue (a queue stopped in
  // the last cycles may still be dequeued while it holds entries).
  property p_deq_valid_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid |-> (32'(i_deq_qid) < NQ) && l_nonempty[i_deq_qid[NQW-1:0]];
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

  // The scheduler never dequeues the queue a flush is emptying (it is stopped).
  property p_flush_alone;
    @(posedge i_clk) disable iff (!i_rst_n)
    deq_req && o_flush_busy && fl_deq_qid == i_deq_qid[NQW-1:0] |-> !fl_deq && !(|fl_mark_r);
  endproperty
  a_flush_alone :
  assert property (p_flush_alone)
  else $error("%m: scheduler dequeue of queue %0d while it is flushed", i_deq_qid);
`endif

endmodule
