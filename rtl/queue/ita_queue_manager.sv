// ita_queue_manager: joins decisions with stored packets, admits, and keeps the egress queues.
// A decision pairs with the stored packet of the same tag (the heads of the two input buffers).
// A: the arbiter picks the pair or a copy from the replicator (copy port first, the pair at
// least every other cycle while both wait) and the admission unit registers its counts.
// J: drop order (abort, decision drop, admission or no copy descriptor); a unicast pair sends
// a refset (copies 1 kept, 0 dropped) and is enqueued as the entry of its head cell; a multicast
// pair goes to the replicator (o_rep); a copy's first request sends the packet's refset (its
// number of copies), each copy is enqueued as a copy entry or released on o_rel. An enqueue or
// release leaves the refset FIFO only after its packet's refset was taken. Per-packet
// information is written by head cell; ita_queue_lists keeps the queues.
// Latency: A in the cycle both inputs are present, J the next; a kept packet's enqueue enters L
// the cycle after its refset is taken (J + 1 when i_refset_ready is high); o_q_nonempty shows it
// one cycle later. Dequeue: o_deq_valid DEQ_LATENCY = 3 cycles after i_deq_valid.
// Handshakes: decisions, stored packets and copies valid/ready with registered ready (input
// buffers, bypassed when empty); refsets and replicator hand-offs valid/ready, the valid never
// depending on the ready; releases valid/ready; dequeue requests and responses valid only.
// Table access (TBL_QUEUE, TBL_DESC, read only) through ita_queue_tbl.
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
    output logic [NQ-1:0] o_q_nonempty,  // registered
    output logic [PKTS_W-1:0] o_q_pkts[NQ],
    output logic [BYTES_W-1:0] o_q_bytes[NQ],
    output logic [OCC_W-1:0] o_q_cells[NQ],
    // dequeue
    input logic i_deq_valid,  // o_q_nonempty[i_deq_qid]
    input ita_pkg::ita_qid_t i_deq_qid,
    output logic o_deq_valid,  // DEQ_LATENCY after request
    output ita_pkg::ita_deq_desc_t o_deq,
    // statistics events
    output ita_pkg::ita_stat_evt_t o_evt_drop,
    output ita_pkg::ita_stat_evt_t o_evt_enq,
    output ita_pkg::ita_stat_evt_t o_evt_deq,
    // table access: TBL_QUEUE, TBL_DESC
    input ita_pkg::ita_tbl_req_t i_tbl_req,
    output ita_pkg::ita_tbl_rsp_t o_tbl_rsp
);

  import ita_pkg::*;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned NQW = $clog2(NQ);
  localparam int unsigned NCD = ita_num_copy_descs(CFG);
  localparam int unsigned KPW = $clog2(NCD);
  localparam int unsigned DEC_W = $bits(ita_decision_t);
  localparam int unsigned PKT_W = $bits(ita_pkt_stored_t);
  localparam int unsigned CPY_W = $bits(ita_copy_req_t);
  localparam int unsigned REP_W = $bits(ita_rep_req_t);
  // Stored-packet buffer: a record is issued about four cycles after its packet's last bus word,
  // its decision after the parse and the lookups (about fifteen); at one packet per cycle the
  // records of that many packets wait here for their decisions without stalling the buffer
  // manager (and through it the bus).
  localparam int unsigned PKT_BUF_DEPTH = 32;
  localparam int unsigned RS_DEPTH = 4;
  // Hand-off FIFO: four slots sustain one multicast pair per cycle with the slot reservation of
  // the A stage (fill plus the hand-off in J).
  localparam int unsigned REP_DEPTH = 4;
  localparam int unsigned REP_CNT_W = $clog2(REP_DEPTH + 1) + 1;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end

  // ------------------------------------------------------------------------------------------
  // Input buffers: registered ready, bypassed while empty
  // ------------------------------------------------------------------------------------------

  logic                        pair_take;  // A takes the head decision and the head stored packet
  logic                        cpy_take;  // A takes the head copy
  logic                        dec_buf_valid;
  logic            [DEC_W-1:0] dec_buf_data;
  logic                        dec_buf_full;
  logic                        dec_buf_empty;
  logic                        dec_avail;
  ita_decision_t               dec_head;
  logic                        pkt_buf_valid;
  logic            [PKT_W-1:0] pkt_buf_data;
  logic                        pkt_buf_full;
  logic                        pkt_buf_empty;
  logic                        pkt_avail;
  ita_pkt_stored_t             pkt_head;
  logic                        cpy_buf_valid;
  logic            [CPY_W-1:0] cpy_buf_data;
  logic                        cpy_buf_full;
  logic                        cpy_buf_empty;
  logic                        cpy_avail;
  ita_copy_req_t               cpy_head;

  assign o_dec_ready = !dec_buf_full;
  assign o_pkt_ready = !pkt_buf_full;
  assign o_cpy_ready = !cpy_buf_full;
  // A buffer may hold entries before its output shows them (RAM-backed storage), so an input
  // bypasses it only while it is empty.
  assign dec_avail   = dec_buf_valid || (dec_buf_empty && i_dec_valid);
  assign pkt_avail   = pkt_buf_valid || (pkt_buf_empty && i_pkt_valid);
  assign cpy_avail   = cpy_buf_valid || (cpy_buf_empty && i_cpy_valid);
  assign dec_head    = dec_buf_valid ? ita_decision_t'(dec_buf_data) : i_dec;
  assign pkt_head    = pkt_buf_valid ? ita_pkt_stored_t'(pkt_buf_data) : i_pkt;
  assign cpy_head    = cpy_buf_valid ? ita_copy_req_t'(cpy_buf_data) : i_cpy;

  logic                               dec_buf_almost_full;
  logic [                        1:0] dec_buf_count;
  logic                               pkt_buf_almost_full;
  logic [$clog2(PKT_BUF_DEPTH+1)-1:0] pkt_buf_count;
  logic                               cpy_buf_almost_full;
  logic [                        1:0] cpy_buf_count;

  // An input word is parked unless A consumes it in its transfer cycle (buffer empty).
  ita_fifo_sync #(
      .WIDTH(DEC_W),
      .DEPTH(2)
  ) u_dec_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_dec_valid && o_dec_ready && !(pair_take && dec_buf_empty)),
      .i_data       (i_dec),
      .o_full       (dec_buf_full),
      .o_almost_full(dec_buf_almost_full),
      .o_valid      (dec_buf_valid),
      .o_data       (dec_buf_data),
      .i_pop        (pair_take && dec_buf_valid),
      .o_empty      (dec_buf_empty),
      .o_count      (dec_buf_count)
  );

  ita_fifo_sync #(
      .WIDTH(PKT_W),
      .DEPTH(PKT_BUF_DEPTH)
  ) u_pkt_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_pkt_valid && o_pkt_ready && !(pair_take && pkt_buf_empty)),
      .i_data       (i_pkt),
      .o_full       (pkt_buf_full),
      .o_almost_full(pkt_buf_almost_full),
      .o_valid      (pkt_buf_valid),
      .o_data       (pkt_buf_data),
      .i_pop        (pair_take && pkt_buf_valid),
      .o_empty      (pkt_buf_empty),
      .o_count      (pkt_buf_count)
  );

  ita_fifo_sync #(
      .WIDTH(CPY_W),
      .DEPTH(2)
  ) u_cpy_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_cpy_valid && o_cpy_ready && !(cpy_take && cpy_buf_empty)),
      .i_data       (i_cpy),
      .o_full       (cpy_buf_full),
      .o_almost_full(cpy_buf_almost_full),
      .o_valid      (cpy_buf_valid),
      .o_data       (cpy_buf_data),
      .i_pop        (cpy_take && cpy_buf_valid),
      .o_empty      (cpy_buf_empty),
      .o_count      (cpy_buf_count)
  );

  // ------------------------------------------------------------------------------------------
  // A stage: arbitration and the J record
  // ------------------------------------------------------------------------------------------

  // The J record: one pair or one copy, with what J needs of it.
  typedef struct packed {
    logic copy;  // a copy from the replicator (else a pair)
    ita_pkt_tag_t tag;  // pair: the bus packet tag
    logic aborted;  // pair: the stored packet was aborted
    logic dec_drop;  // pair: the decision drops it
    logic mcast;  // pair: hand it to the replicator
    logic rep_group;  // pair: the hand-off names a group
    logic rep_flood;  // pair: the hand-off floods
    logic rep_mirror;  // pair: the hand-off adds a mirror copy
    ita_port_t rep_mirror_port;
    logic free_pkt;  // copy: first request with no copy, frees the packet
    logic first;  // copy: carries the packet's reference set
    logic [PORT_W:0] copies;
    logic has_qid;  // a queue was chosen (counted in drop events)
    logic [NQW-1:0] qid;
    ita_cell_ptr_t head_cell;
    logic [CELL_CNT_W-1:0] cells;
    ita_len_t frame_len;
    ita_port_t src_port;
    ita_drop_reason_e reason;  // abort or decision drop reason
    ita_pkt_info_t info;
    ita_copy_info_t copy_info;
    logic [MCAST_GROUP_W-1:0] group;
  } j_rec_t;

  logic                           j_valid_r;
  j_rec_t                         j_r;
  logic                           j_fire;
  logic                           last_copy_r;  // the last A pick was a copy
  logic                           pair_avail;  // a joined pair can be loaded
  logic                           pair_to_rep;  // the pair at the heads goes to the replicator
  logic           [REP_CNT_W-1:0] rep_reserved;
  logic                           rep_room;
  logic                           pick_copy;
  logic                           a_load;
  j_rec_t                         a_pair;
  j_rec_t                         a_copy;
  ita_port_t                      pair_dst_port;
  ita_timestamp_t                 timestamp_r;

  // pair_avail needs a reserved hand-off slot for a pair that goes to the replicator (below).
  assign pair_avail = dec_avail && pkt_avail && (!pair_to_rep || rep_room);
  assign pick_copy = cpy_avail && !(pair_avail && last_copy_r);
  assign a_load = (!j_valid_r || j_fire) && (pair_avail || cpy_avail);
  assign pair_take = a_load && !pick_copy;
  assign cpy_take = a_load && pick_copy;

  // Queue index of a pair: a trap goes to the CPU port's queue named by the decision.
  assign pair_dst_port = (dec_head.action == ACT_TRAP) ? ita_port_t'(ita_cpu_port(
      CFG
  )) : dec_head.dst_port;

  always_comb begin
    a_pair = '0;
    a_pair.tag = pkt_head.tag;
    a_pair.aborted = pkt_head.aborted;
    a_pair.dec_drop = (dec_head.action != ACT_FORWARD) && (dec_head.action != ACT_TRAP);
    a_pair.mcast = dec_head.mcast || dec_head.flood || dec_head.mirror;
    a_pair.rep_group = dec_head.mcast;
    a_pair.rep_flood = dec_head.flood;
    a_pair.rep_mirror = dec_head.mirror;
    a_pair.rep_mirror_port = dec_head.mirror_port;
    a_pair.has_qid = !a_pair.dec_drop;
    a_pair.qid = NQW'((32'(pair_dst_port) << QPP_LOG2) | (32'(dec_head.queue_id) & (QPP - 1)));
    a_pair.head_cell = pkt_head.head_cell;
    a_pair.cells = pkt_head.cell_count;
    a_pair.frame_len = pkt_head.frame_len;
    a_pair.src_port = pkt_head.src_port;
    a_pair.reason = pkt_head.aborted ? pkt_head.abort_reason : dec_head.drop_reason;
    a_pair.info.frame_len = pkt_head.frame_len;
    a_pair.info.src_port = pkt_head.src_port;
    a_pair.info.timestamp = timestamp_r;
    a_pair.info.trap = (dec_head.action == ACT_TRAP);
    a_pair.info.trap_reason = dec_head.trap_reason;
    a_pair.info.trace = dec_head.trace;
    a_pair.info.edit_idx = dec_head.edit.l3_routed ? EDIT_IDX_W'(dec_head.edit.nexthop) : '0;
    // The packet editor's summary of the parsed headers.
    a_pair.info.hdr.vlan_tags   = 2'(dec_head.edit.presence[PRES_VLAN0])
                                + 2'(dec_head.edit.presence[PRES_VLAN1]);
    a_pair.info.hdr.mpls_labels = 2'(dec_head.edit.presence[PRES_MPLS0])
                                + 2'(dec_head.edit.presence[PRES_MPLS1]);
    a_pair.info.hdr.l3 = dec_head.edit.presence[PRES_IPV4] ? L3_IPV4
                       : (dec_head.edit.presence[PRES_IPV6] ? L3_IPV6 : L3_NONE);
    a_pair.group = dec_head.mcast_group;
  end

  always_comb begin
    a_copy                    = '0;
    a_copy.copy               = 1'b1;
    a_copy.free_pkt           = cpy_head.first && (cpy_head.copies == '0);
    a_copy.first              = cpy_head.first;
    a_copy.copies             = cpy_head.copies;
    a_copy.has_qid            = !a_copy.free_pkt;
    a_copy.qid                = NQW'(cpy_head.qid);
    a_copy.head_cell          = cpy_head.head_cell;
    a_copy.cells              = cpy_head.cell_count;
    a_copy.frame_len          = cpy_head.frame_len;
    a_copy.src_port           = cpy_head.src_port;
    a_copy.reason             = DROP_MCAST_EMPTY;
    a_copy.copy_info.edit_idx = cpy_head.edit_idx;
    a_copy.copy_info.mirror   = cpy_head.mirror;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      j_valid_r   <= 1'b0;
      last_copy_r <= 1'b0;
      timestamp_r <= '0;
    end else begin
      if (a_load) begin
        j_valid_r   <= 1'b1;
        last_copy_r <= pick_copy;
      end else if (j_fire) begin
        j_valid_r <= 1'b0;
      end
      timestamp_r <= timestamp_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (a_load) begin
      j_r <= pick_copy ? a_copy : a_pair;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Admission (A and J stages) and the copy descriptor free list
  // ------------------------------------------------------------------------------------------

  logic                           adm_admit;
  logic                           adm_cpu;
  logic                           adm_charge;
  logic                           dis_valid;
  logic          [       NQW-1:0] dis_qid;
  logic          [CELL_CNT_W-1:0] dis_cells;
  logic                           dis_copy;
  ita_cell_ptr_t                  dis_index;
  logic                           cd_avail;
  logic          [       KPW-1:0] cd_desc;
  logic                           cd_exhausted;

  ita_queue_admit #(
      .CFG(CFG)
  ) u_admit (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (i_adm_cfg),
      .i_free_cells(i_free_cells),
      .i_a_load    (a_load),
      .i_a_qid     (pick_copy ? a_copy.qid : a_pair.qid),
      .i_a_cells   (pick_copy ? a_copy.cells : a_pair.cells),
      .o_admit     (adm_admit),
      .o_cpu       (adm_cpu),
      .i_charge    (adm_charge),
      .i_dis_valid (dis_valid),
      .i_dis_qid   (dis_qid),
      .i_dis_cells (dis_cells),
      .o_q_cells   (o_q_cells),
      .o_used      (o_adm_used),
      .o_cpu_used  (o_adm_cpu_used)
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
  logic             j_enq;
  logic             j_rel;
  logic             j_entry;  // J needs a refset FIFO slot (or its direct offer)
  logic             j_rep;  // hand-off to the replicator
  logic             j_info;  // write the packet's information
  logic             j_drop;
  ita_drop_reason_e j_reason;
  ita_refset_t      j_refset_data;
  ita_entry_t       j_entry_id;
  logic             rs_full;
  logic             rep_full;

  assign j_wants_adm = j_r.copy ? !j_r.free_pkt : (!j_r.aborted && !j_r.dec_drop && !j_r.mcast);
  // J's flow control (j_fire, and through it the A-stage loads) does not wait for the
  // admission decision, whose adds and compares are the longest path of the stage: a copy
  // waits for a prefetched descriptor whether or not it is admitted, and every copy and every
  // unicast pair needs a reference-set FIFO slot.
  assign j_desc_wait = j_r.copy && j_wants_adm && !cd_avail && !cd_exhausted;
  assign j_keep      = j_wants_adm && adm_admit && (!j_r.copy || cd_avail);
  assign j_refset    = j_r.copy ? j_r.first : (!j_r.aborted && !j_rep);
  assign j_enq       = j_keep;
  assign j_rel       = j_r.copy && j_wants_adm && !j_keep;
  assign j_entry     = j_refset || (j_r.copy && j_wants_adm);
  assign j_rep       = !j_r.copy && !j_r.aborted && !j_r.dec_drop && j_r.mcast;
  assign j_info      = j_rep || (!j_r.copy && j_keep);
  assign j_drop      = j_r.copy ? (j_r.free_pkt || !j_keep) : (!j_rep && !j_keep);
  assign j_fire      = j_valid_r && !j_desc_wait && !(j_entry && rs_full);
  assign adm_charge  = j_fire && j_keep;

  // Drop order: abort, decision drop, empty group; then admission, then no copy descriptor.
  always_comb begin
    if (j_r.aborted || j_r.dec_drop || j_r.free_pkt) begin
      j_reason = j_r.reason;
    end else if (!adm_admit) begin
      j_reason = adm_cpu ? DROP_TRAP_OVERFLOW : DROP_ADMISSION;
    end else begin
      j_reason = DROP_BUFFER_FULL;
    end
  end

  always_comb begin
    j_refset_data            = '0;
    j_refset_data.head_cell  = j_r.head_cell;
    j_refset_data.cell_count = j_r.cells;
    j_refset_data.copies     = j_r.copy ? j_r.copies : (PORT_W + 1)'(j_keep);
  end

  assign j_entry_id = j_r.copy ?
      '{copy: 1'b1, index: CELL_PTR_W'(cd_desc)}
      : '{copy: 1'b0, index: j_r.head_cell};

  // ------------------------------------------------------------------------------------------
  // Reference sets, and the enqueues and releases that wait for them
  // ------------------------------------------------------------------------------------------

  // An enqueue or release travels with (or behind) its packet's reference set and is executed
  // only in the cycle after the buffer manager has taken that set: a copy cannot be dequeued,
  // read and reported done, nor released, before its count is set, however long the buffer
  // manager holds i_refset_ready low. While the FIFO is empty, J offers its reference set
  // directly (valid from J, not from i_refset_ready); one not taken in that cycle enters the
  // FIFO and is offered from there, unchanged, until taken. An entry without a reference set
  // (a later copy of a packet) leaves as soon as it reaches the head.
  typedef struct packed {
    logic                  has_refset;
    ita_refset_t           refset;
    logic                  enq;
    logic                  rel;
    logic [NQW-1:0]        qid;
    ita_entry_t            entry;
    ita_cell_ptr_t         head_cell;
    logic [CELL_CNT_W-1:0] cells;
    ita_copy_info_t        copy_info;
    ita_len_t              frame_len;
  } rs_entry_t;

  localparam int unsigned RS_ENTRY_W = $bits(rs_entry_t);

  rs_entry_t                          rs_new;
  rs_entry_t                          rs_head;
  logic      [        RS_ENTRY_W-1:0] rs_data;
  logic                               rs_fifo_valid;
  logic                               rs_direct;  // J offers its entry past the empty FIFO
  logic                               rs_direct_ok;  // ... and it can execute (release slot)
  logic                               rs_head_ok;  // the FIFO head can execute (release slot)
  logic                               rel_full;  // release FIFO full (registered)
  logic                               rs_direct_take;
  logic                               rs_head_take;
  logic                               rs_push;
  rs_entry_t                          rs_taken;  // the entry executed this cycle
  logic                               rs_take;
  logic                               rs_almost_full;
  logic                               rs_empty;
  logic      [$clog2(RS_DEPTH+1)-1:0] rs_count;

  always_comb begin
    rs_new            = '0;
    rs_new.has_refset = j_refset;
    rs_new.refset     = j_refset_data;
    rs_new.enq        = j_enq;
    rs_new.rel        = j_rel;
    rs_new.qid        = j_r.qid;
    rs_new.entry      = j_entry_id;
    rs_new.head_cell  = j_r.head_cell;
    rs_new.cells      = j_r.cells;
    rs_new.copy_info  = j_r.copy_info;
    rs_new.frame_len  = j_r.frame_len;
  end

  // An entry with a release executes only with a release FIFO slot free (a register), and its
  // reference set is offered only then, so the offer never depends on i_rel_ready and a set
  // once offered stays offered: only this entry can push a release.
  assign rs_head = rs_entry_t'(rs_data);
  assign rs_direct = !rs_fifo_valid && j_fire && j_entry;
  assign rs_direct_ok = rs_direct && (!j_rel || !rel_full);
  assign rs_head_ok = rs_fifo_valid && (!rs_head.rel || !rel_full);
  assign rs_direct_take = rs_direct_ok && (!j_refset || i_refset_ready);
  assign rs_head_take = rs_head_ok && (!rs_head.has_refset || i_refset_ready);
  assign rs_push = j_fire && j_entry && !rs_direct_take;
  assign rs_take = rs_direct_take || rs_head_take;
  assign rs_taken = rs_fifo_valid ? rs_head : rs_new;
  assign o_refset_valid = rs_fifo_valid ? (rs_head_ok && rs_head.has_refset)
                                        : (rs_direct_ok && j_refset);
  assign o_refset = rs_fifo_valid ? rs_head.refset : j_refset_data;

  ita_fifo_sync #(
      .WIDTH(RS_ENTRY_W),
      .DEPTH(RS_DEPTH)
  ) u_refset_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rs_push),
      .i_data       (rs_new),
      .o_full       (rs_full),
      .o_almost_full(rs_almost_full),
      .o_valid      (rs_fifo_valid),
      .o_data       (rs_data),
      .i_pop        (rs_head_take),
      .o_empty      (rs_empty),
      .o_count      (rs_count)
  );

  // The enqueue (L stage input), from the entry taken.
  logic      enq_l_valid_r;
  rs_entry_t enq_l_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enq_l_valid_r <= 1'b0;
    end else begin
      enq_l_valid_r <= rs_take && rs_taken.enq;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rs_take && rs_taken.enq) begin
      enq_l_r <= rs_taken;
    end
  end

  // Releases to the buffer manager (valid/ready): a FIFO whose full flag holds back the entry
  // that would release, so a release burst longer than the buffer manager's release queue
  // waits in the reference-set FIFO and, behind it, in J; none is lost.
  localparam int unsigned REL_DEPTH = 2;
  localparam int unsigned REL_W = $bits(ita_tx_done_t);

  ita_tx_done_t                           rel_new;
  logic         [              REL_W-1:0] rel_data;
  logic                                   rel_almost_full;
  logic                                   rel_empty;
  logic         [$clog2(REL_DEPTH+1)-1:0] rel_count;

  always_comb begin
    rel_new            = '0;
    rel_new.head_cell  = rs_taken.head_cell;
    rel_new.cell_count = rs_taken.cells;
  end

  ita_fifo_sync #(
      .WIDTH(REL_W),
      .DEPTH(REL_DEPTH)
  ) u_rel_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (rs_take && rs_taken.rel),
      .i_data       (rel_new),
      .o_full       (rel_full),
      .o_almost_full(rel_almost_full),
      .o_valid      (o_rel_valid),
      .o_data       (rel_data),
      .i_pop        (o_rel_valid && i_rel_ready),
      .o_empty      (rel_empty),
      .o_count      (rel_count)
  );

  assign o_rel = ita_tx_done_t'(rel_data);

  // ------------------------------------------------------------------------------------------
  // Replicator hand-off, packet information, drop event
  // ------------------------------------------------------------------------------------------

  ita_rep_req_t                           rep_new;
  logic         [              REP_W-1:0] rep_data;
  logic                                   rep_almost_full;
  logic                                   rep_empty;
  logic         [$clog2(REP_DEPTH+1)-1:0] rep_count;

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
    rep_new.qid         = ita_qid_t'(j_r.qid);
    rep_new.edit_idx    = j_r.info.edit_idx;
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

  // A pair that goes to the replicator is loaded only with a hand-off FIFO slot reserved for it
  // (the FIFO's fill plus the hand-off J holds), so J never waits for the replicator and the
  // copy port, which returns the copies of earlier hand-offs, is served whatever the FIFO's
  // state; a held pair waits in the input buffers instead.
  assign pair_to_rep  = !pkt_head.aborted && !a_pair.dec_drop && a_pair.mcast;
  assign rep_reserved = REP_CNT_W'(rep_count) + REP_CNT_W'(j_valid_r && j_rep);
  assign rep_room     = (rep_reserved < REP_CNT_W'(REP_DEPTH));

  logic          info_wr_r;
  ita_cell_ptr_t info_cell_r;
  ita_pkt_info_t info_r;
  ita_stat_evt_t evt_drop_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      info_wr_r        <= 1'b0;
      evt_drop_r.valid <= 1'b0;
    end else begin
      info_wr_r        <= j_fire && j_info;
      evt_drop_r.valid <= j_fire && j_drop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (j_fire && j_info) begin
      info_cell_r <= j_r.head_cell;
      info_r      <= j_r.info;
    end
    if (j_fire && j_drop) begin
      evt_drop_r.port    <= j_r.src_port;
      evt_drop_r.qid     <= j_r.has_qid ? QID_W'(j_r.qid) : '0;
      evt_drop_r.has_qid <= j_r.has_qid;
      evt_drop_r.reason  <= j_reason;
      evt_drop_r.bytes   <= STAT_BYTES_W'(j_r.frame_len);
    end
  end

  assign o_evt_drop = evt_drop_r;

  // ------------------------------------------------------------------------------------------
  // Queue lists
  // ------------------------------------------------------------------------------------------

  logic                     deq_req;
  logic                     tbl_go;
  logic                     tbl_go_copy;
  ita_cell_ptr_t            tbl_go_index;
  logic           [NQW-1:0] tbl_qid;
  ita_pkt_info_t            tbl_info;
  ita_copy_info_t           tbl_copy;
  ita_qlink_t               tbl_link;
  ita_entry_t               tbl_head;
  ita_entry_t               tbl_nxt;
  logic                     tbl_nxt_ok;
  ita_entry_t               tbl_tail;

  // A request outside the configuration's queues is ignored (and flagged by an assertion).
  assign deq_req = i_deq_valid && (32'(i_deq_qid) < NQ);

  ita_queue_lists #(
      .CFG(CFG)
  ) u_lists (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_enq_valid (enq_l_valid_r),
      .i_enq_qid   (enq_l_r.qid),
      .i_enq_entry (enq_l_r.entry),
      .i_enq_cell  (enq_l_r.head_cell),
      .i_enq_cells (enq_l_r.cells),
      .i_enq_copy  (enq_l_r.copy_info),
      .i_info_wr   (info_wr_r),
      .i_info_cell (info_cell_r),
      .i_info      (info_r),
      .i_deq_valid (deq_req),
      .i_deq_qid   (i_deq_qid[NQW-1:0]),
      .i_tbl_valid (tbl_go),
      .i_tbl_copy  (tbl_go_copy),
      .i_tbl_index (tbl_go_index),
      .o_tbl_info  (tbl_info),
      .o_tbl_copy  (tbl_copy),
      .o_tbl_link  (tbl_link),
      .i_tbl_qid   (tbl_qid),
      .o_tbl_head  (tbl_head),
      .o_tbl_nxt   (tbl_nxt),
      .o_tbl_nxt_ok(tbl_nxt_ok),
      .o_tbl_tail  (tbl_tail),
      .o_q_nonempty(o_q_nonempty),
      .o_q_pkts    (o_q_pkts),
      .o_dis_valid (dis_valid),
      .o_dis_qid   (dis_qid),
      .o_dis_cells (dis_cells),
      .o_dis_copy  (dis_copy),
      .o_dis_index (dis_index),
      .o_deq_valid (o_deq_valid),
      .o_deq       (o_deq)
  );

  // Enqueue event from the L-stage registers; dequeue event one cycle after o_deq.
  ita_stat_evt_t evt_deq_r;

  always_comb begin
    o_evt_enq         = '0;
    o_evt_enq.valid   = enq_l_valid_r;
    o_evt_enq.port    = PORT_W'(enq_l_r.qid >> QPP_LOG2);
    o_evt_enq.qid     = QID_W'(enq_l_r.qid);
    o_evt_enq.has_qid = 1'b1;
    o_evt_enq.reason  = DROP_NONE;
    o_evt_enq.bytes   = STAT_BYTES_W'(enq_l_r.frame_len);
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
  // Byte counts: enqueue two cycles after its L stage, dequeue from o_deq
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
      enq_c_valid_r <= enq_l_valid_r;
      enq_w_valid_r <= enq_c_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (enq_l_valid_r) begin
      enq_c_qid_r <= enq_l_r.qid;
      enq_c_len_r <= enq_l_r.frame_len;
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
      .i_d_valid(o_deq_valid),
      .i_d_qid  (o_deq.qid[NQW-1:0]),
      .i_d_len  (o_deq.frame_len),
      .o_count  (o_q_bytes)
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
      .o_go       (tbl_go),
      .o_go_copy  (tbl_go_copy),
      .o_go_index (tbl_go_index),
      .o_qid      (tbl_qid),
      .i_head     (tbl_head),
      .i_nxt      (tbl_nxt),
      .i_nxt_ok   (tbl_nxt_ok),
      .i_tail     (tbl_tail),
      .i_pkts     (o_q_pkts[tbl_qid]),
      .i_bytes    (o_q_bytes[tbl_qid]),
      .i_cells    (o_q_cells[tbl_qid]),
      .i_info     (tbl_info),
      .i_copy     (tbl_copy),
      .i_link     (tbl_link)
  );

  // ------------------------------------------------------------------------------------------
  // Unused signals
  // ------------------------------------------------------------------------------------------

  // The decision's mirror port goes to the replicator (mirror copies arrive as copies).
  logic unused_inputs;
  assign unused_inputs = ^{dec_head.src_port, dec_head.frame_len, dec_head.edit, bytes_e_count,
                           dis_index};
  logic unused_fifo_status;
  assign unused_fifo_status = ^{dec_buf_almost_full, dec_buf_count, pkt_buf_almost_full,
                                pkt_buf_count, cpy_buf_almost_full, cpy_buf_count,
                                rs_almost_full, rs_empty, rs_count, rep_almost_full, rep_empty,
                                rep_count, rep_full, rel_almost_full, rel_empty, rel_count,
                                enq_l_r.has_refset, enq_l_r.refset, enq_l_r.enq,
                                enq_l_r.rel};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Handshakes: a refused input word is held; an offered output is held until taken.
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

  property p_cpy_held;
    @(posedge i_clk) disable iff (!i_rst_n) i_cpy_valid && !o_cpy_ready |=> i_cpy_valid && $stable(
        i_cpy
    );
  endproperty
  a_cpy_held :
  assert property (p_cpy_held)
  else $error("%m: copy request changed before o_cpy_ready");

  property p_refset_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_refset_valid && !i_refset_ready |=> o_refset_valid && $stable(
        o_refset
    );
  endproperty
  a_refset_held :
  assert property (p_refset_held)
  else $error("%m: refset changed before i_refset_ready");

  property p_rel_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rel_valid && !i_rel_ready |=> o_rel_valid && $stable(
        o_rel
    );
  endproperty
  a_rel_held :
  assert property (p_rel_held)
  else $error("%m: release changed before i_rel_ready");

  // A release is pushed only with a slot free (the entry waits otherwise).
  property p_rel_room;
    @(posedge i_clk) disable iff (!i_rst_n) rs_take && rs_taken.rel |-> !rel_full;
  endproperty
  a_rel_room :
  assert property (p_rel_room)
  else $error("%m: release pushed into a full release FIFO");

  property p_rep_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rep_valid && !i_rep_ready |=> o_rep_valid && $stable(
        o_rep
    );
  endproperty
  a_rep_held :
  assert property (p_rep_held)
  else $error("%m: replicator hand-off changed before i_rep_ready");

  // A pair is joined only with equal tags; then port and length agree unless aborted.
  property p_join_tag;
    @(posedge i_clk) disable iff (!i_rst_n) pair_take |-> (dec_head.tag == pkt_head.tag);
  endproperty
  a_join_tag :
  assert property (p_join_tag)
  else $error("%m: decision tag %0h joined with stored packet tag %0h", dec_head.tag, pkt_head.tag);

  property p_join_match;
    @(posedge i_clk) disable iff (!i_rst_n)
    pair_take && !pkt_head.aborted |->
      (dec_head.src_port == pkt_head.src_port) && (dec_head.frame_len == pkt_head.frame_len);
  endproperty
  a_join_match :
  assert property (p_join_match)
  else $error("%m: decision and stored packet of one tag describe different frames");

  property p_join_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    pair_take && !a_pair.dec_drop |->
      (32'(pair_dst_port) < NA) && (32'(dec_head.queue_id) < QPP);
  endproperty
  a_join_queue :
  assert property (p_join_queue)
  else
    $error(
        "%m: decision names port %0d queue %0d, outside the configuration",
        pair_dst_port,
        dec_head.queue_id
    );

  property p_copy_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    cpy_take && !a_copy.free_pkt |-> (32'(cpy_head.qid) < NQ) &&
      (!cpy_head.first || (32'(cpy_head.copies) <= MAX_COPIES));
  endproperty
  a_copy_queue :
  assert property (p_copy_queue)
  else $error("%m: copy names queue %0d or %0d copies", cpy_head.qid, cpy_head.copies);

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
