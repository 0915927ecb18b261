// ita_queue_join: the input side of the queue manager: the decision, stored-packet and copy
// input buffers (registered ready, bypassed while empty), the A stage and the J register.
// A: a decision and the stored packet at the heads of the two buffers form a pair when both
// are present (their tags are equal: asserted); the arbiter loads the pair or the head copy
// into J (the copy port first, the pair at least every other cycle while both wait) whenever J
// is free or fires. A pair that goes to the replicator is loaded only while the caller shows a
// free hand-off slot (i_rep_room), so J never waits for the replicator. o_a_load starts the
// admission read of the loaded record; both candidates' queues and cells go out beside the
// pick (o_a_pick_copy), which arrives late, so that the admission's selects do not wait for it;
// the pair's queue as its decision's dst_port names it and the trap flag apart (o_a_pair_trap:
// the admission forms the CPU port's queue itself), so that no compare of the action stands in
// front of the selects.
// Latency: A in the cycle both inputs are present (a word bypasses an empty buffer), J the
// next cycle. Handshakes: decisions, stored packets and copies valid/ready with registered
// ready; o_j_valid / i_j_fire (the J record is held until it fires).
module ita_queue_join #(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       NQ  = ita_pkg::ita_num_queues(CFG),
    localparam int unsigned       NQW = $clog2(NQ)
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
    // copies from the multicast replicator
    input logic i_cpy_valid,
    output logic o_cpy_ready,  // registered
    input ita_pkg::ita_copy_req_t i_cpy,
    // A stage: the record loaded into J this cycle, for the admission read
    input logic i_rep_room,  // a hand-off slot is free for a pair loaded now
    output logic o_a_load,
    output logic [NQW-1:0] o_a_pair_qid,  // queue of the pair at the heads by its dst_port
    output logic o_a_pair_trap,  // ... a trap: the decision's queue_id at the CPU port
    output logic [NQW-1:0] o_a_copy_qid,  // queue of the head copy
    output logic o_a_pick_copy,  // the load takes the copy
    output logic [ita_pkg::CELL_CNT_W-1:0] o_a_pair_cells,  // cells of the pair at the heads
    output logic [ita_pkg::CELL_CNT_W-1:0] o_a_copy_cells,  // cells of the head copy
    // J stage
    output logic o_j_valid,
    output ita_queue_pkg::ita_qm_jrec_t o_j,
    input logic i_j_fire,
    // the free-running enqueue time base (core cycles since reset, wraps)
    output ita_pkg::ita_timestamp_t o_timestamp
);

  import ita_pkg::*;
  import ita_queue_pkg::*;

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned DEC_W = $bits(ita_decision_t);
  localparam int unsigned PKT_W = $bits(ita_pkt_stored_t);
  localparam int unsigned CPY_W = $bits(ita_copy_req_t);
  // Stored-packet buffer: a record is issued about four cycles after its packet's last bus word,
  // its decision after the parse and the lookups (about fifteen); at one packet per cycle the
  // records of that many packets wait here for their decisions without stalling the buffer
  // manager (and through it the bus).
  localparam int unsigned PKT_BUF_DEPTH = 32;

  if (!ita_cfg_legal(CFG) || NQW > QID_W) begin : g_check_cfg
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

  logic                     j_valid_r;
  ita_qm_jrec_t             j_r;
  logic                     last_copy_r;  // the last A pick was a copy
  logic                     pair_avail;  // a joined pair can be loaded
  logic                     pair_to_rep;  // the pair at the heads goes to the replicator
  logic                     pick_copy;
  logic                     a_load;
  ita_qm_jrec_t             a_pair;
  ita_qm_jrec_t             a_copy;
  ita_port_t                pair_dst_port;
  logic                     pair_trap;
  logic           [NQW-1:0] pair_fwd_qid;  // the pair's queue by its dst_port (trap or not)
  ita_timestamp_t           timestamp_r;

  // A pair that goes to the replicator is loaded only with a hand-off FIFO slot reserved for it
  // (the FIFO's fill plus the hand-off J holds, i_rep_room), so J never waits for the
  // replicator and the copy port, which returns the copies of earlier hand-offs, is served
  // whatever the FIFO's state; a held pair waits in the input buffers instead.
  assign pair_to_rep = !pkt_head.aborted && !a_pair.dec_drop && a_pair.mcast;
  assign pair_avail = dec_avail && pkt_avail && (!pair_to_rep || i_rep_room);
  assign pick_copy = cpy_avail && !(pair_avail && last_copy_r);
  assign a_load = (!j_valid_r || i_j_fire) && (pair_avail || cpy_avail);
  assign pair_take = a_load && !pick_copy;
  assign cpy_take = a_load && pick_copy;

  // Queue index of a pair: a trap goes to the CPU port's queue named by the decision.
  assign pair_trap = (dec_head.action == ACT_TRAP);
  assign pair_dst_port = pair_trap ? ita_port_t'(ita_cpu_port(CFG)) : dec_head.dst_port;
  assign pair_fwd_qid = NQW'((32'(dec_head.dst_port) << QPP_LOG2)
                             | (32'(dec_head.queue_id) & (QPP - 1)));

  always_comb begin
    a_pair = '0;
    a_pair.tag = pkt_head.tag;
    a_pair.aborted = pkt_head.aborted;
    a_pair.dec_drop = (dec_head.action != ACT_FORWARD) && (dec_head.action != ACT_TRAP);
    a_pair.mcast = dec_head.mcast || dec_head.flood || dec_head.mirror;
    a_pair.rep_group = dec_head.mcast;
    a_pair.rep_flood = dec_head.flood;
    a_pair.rep_flood_ports = dec_head.flood_ports;
    a_pair.rep_mirror = dec_head.mirror;
    a_pair.rep_mirror_port = dec_head.mirror_port;
    a_pair.has_qid = !a_pair.dec_drop;
    a_pair.qid = QID_W'((32'(pair_dst_port) << QPP_LOG2) | (32'(dec_head.queue_id) & (QPP - 1)));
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
    a_pair.info.dscp = dec_head.edit.dscp;
    // A bridged forward keeps its VLAN in the edit index (its next-hop edit is none).
    a_pair.info.bridged = dec_head.edit.bridged && !dec_head.edit.l3_routed;
    a_pair.info.edit_idx = dec_head.edit.l3_routed ? EDIT_IDX_W'(dec_head.edit.nexthop)
                         : (dec_head.edit.bridged ? EDIT_IDX_W'(dec_head.edit.vlan_vid) : '0);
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
    a_copy.qid                = cpy_head.qid;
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
      end else if (i_j_fire) begin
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

  assign o_timestamp    = timestamp_r;

  assign o_a_load       = a_load;
  assign o_a_pair_qid   = pair_fwd_qid;
  assign o_a_pair_trap  = pair_trap;
  assign o_a_copy_qid   = NQW'(a_copy.qid);
  assign o_a_pick_copy  = pick_copy;
  assign o_a_pair_cells = a_pair.cells;
  assign o_a_copy_cells = a_copy.cells;
  assign o_j_valid      = j_valid_r;
  assign o_j            = j_r;

  // The decision's mirror port goes to the replicator (mirror copies arrive as copies).
  logic unused_inputs;
  assign unused_inputs = ^{dec_head.src_port, dec_head.frame_len, dec_head.edit};
  logic unused_fifo_status;
  assign unused_fifo_status = ^{dec_buf_almost_full, dec_buf_count, pkt_buf_almost_full,
                                pkt_buf_count, cpy_buf_almost_full, cpy_buf_count};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Handshakes: a refused input word is held.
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

  // The admission's trap candidate is the pair's queue (the decision's queue_id at the CPU
  // port), its pair candidate the queue of the decision's dst_port.
  logic [NQW-1:0] pair_cpu_qid;
  assign pair_cpu_qid = NQW'((ita_cpu_port(CFG) << QPP_LOG2) | (32'(o_a_pair_qid) & (QPP - 1)));

  property p_pair_queue_split;
    @(posedge i_clk) disable iff (!i_rst_n)
    pair_take |-> (NQW'(a_pair.qid) == (pair_trap ? pair_cpu_qid : o_a_pair_qid));
  endproperty
  a_pair_queue_split :
  assert property (p_pair_queue_split)
  else $error("%m: pair queue %0d not the admission's candidate", a_pair.qid);

  property p_copy_queue;
    @(posedge i_clk) disable iff (!i_rst_n)
    cpy_take && !a_copy.free_pkt |-> (32'(cpy_head.qid) < NQ) &&
      (!cpy_head.first || (32'(cpy_head.copies) <= MAX_COPIES));
  endproperty
  a_copy_queue :
  assert property (p_copy_queue)
  else $error("%m: copy names queue %0d or %0d copies", cpy_head.qid, cpy_head.copies);


`endif

endmodule
