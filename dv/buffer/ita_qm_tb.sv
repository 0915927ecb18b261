// ita_qm_tb: unit testbench of the queue manager (ita_queue_manager), written from the
// interfaces chapter ("Forwarding decisions", "Stored packets", "Join and enqueue",
// "Reference counts", "Queues: dequeue", "Statistics events"). The testbench plays the action
// resolver (decisions), the buffer manager (stored records with unique head cells, some
// aborted) and the egress dispatcher (dequeues of queues that o_q_nonempty shows, in any cycle,
// two in a row from one queue included).
// Checks: the n-th decision joins the n-th stored packet; a drop (abort reason first, then the
// decision's drop reason) emits one drop
// event (port, reason, bytes) and, unless the packet was aborted, a refset of 0 copies; a kept
// pair emits a refset of 1 copy and an enqueue event and is linked at the tail of queue
// dst_port * queues_per_port + queue_id; each dequeue is answered DEQ_LATENCY cycles later
// (ita_pkg) with the queue's head entry in enqueue order (head cell, cells, length, port,
// action, trap reason, trace, the edit index and header summary of the decision), with
// non-decreasing timestamps and a dequeue event; o_q_nonempty never shows a queue without a
// packet and shows a packet enqueued two cycles before. Dequeues of one queue keep DEQ_MIN_GAP
// and reach it. Head cells are unique among the packets held. Admission registers are at their
// reset values (everything admitted). Directed: enqueue into a queue holding one packet while
// that packet is dequeued, for every offset of the dequeue around the join cycle.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +SEED=<n> (else
// +verilator+seed+<n>), +test_name=<name> (the verdict line: PASS <name> / FAIL <name>: ...).
module ita_qm_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned NQ = ita_num_queues(CFG);
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned QPP = CFG.queues_per_port;

  import ita_ub_pkg::*;  // ita_tb_exit, ita_ub (errors, seed, verdict, time limit)

  string test_name = "ita_qm_tb";

  logic clk;
  logic rst_n;
  logic dec_valid;
  logic dec_ready;
  ita_decision_t dec;
  logic pkt_valid;
  logic pkt_ready;
  ita_pkt_stored_t pkt;
  logic refset_valid;
  logic refset_ready;
  ita_refset_t refset;
  logic [NQ-1:0] q_nonempty;
  logic deq_valid;
  ita_qid_t deq_qid;
  logic deq_rsp_valid;
  ita_deq_desc_t deq_rsp;
  ita_stat_evt_t evt_drop;
  ita_stat_evt_t evt_enq;
  ita_stat_evt_t evt_deq;
  ita_tbl_req_t tbl_req;
  ita_tbl_rsp_t tbl_rsp;
  logic rel_valid;
  ita_tx_done_t rel;
  logic rep_valid;
  ita_rep_req_t rep;
  logic cpy_ready;
  ita_adm_cfg_t adm_cfg;
  logic [CELL_PTR_W+3:0] adm_used;
  logic [CELL_PTR_W+3:0] adm_cpu_used;
  logic [$clog2(ita_num_cells(CFG) + ita_num_copy_descs(CFG) + 1)-1:0] q_pkts[NQ];
  logic [$clog2(CFG.buffer_bytes + 1)-1:0] q_bytes[NQ];
  logic [CELL_PTR_W+3:0] q_cells[NQ];

  // Admission at its reset values: no dynamic threshold, every limit all cells.
  always_comb begin
    adm_cfg              = '0;
    adm_cfg.global_limit = (CELL_PTR_W + 1)'(ita_num_cells(CFG));
    adm_cfg.trap_limit   = (CELL_PTR_W + 1)'(ita_num_cells(CFG));
    for (int p = 0; p < MAX_PORTS; p++)
    adm_cfg.port_limit[p] = (CELL_PTR_W + 1)'(ita_num_cells(CFG));
    for (int k = 0; k < MAX_QUEUES_PER_PORT; k++) adm_cfg.alpha[k] = '1;
    for (int k = 0; k < MAX_QUEUES_PER_PORT; k++) adm_cfg.desc_alpha[k] = '1;
    for (int p = 0; p <= MAX_PORTS; p++)
    adm_cfg.desc_port_limit[p] = ADM_DESC_W'(ita_num_copy_descs(CFG));
  end

  ita_ub_clock #(.HALF_PS(5)) u_clk (.o_clk(clk));

  ita_queue_manager #(
      .CFG(CFG)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dec_valid   (dec_valid),
      .o_dec_ready   (dec_ready),
      .i_dec         (dec),
      .i_pkt_valid   (pkt_valid),
      .o_pkt_ready   (pkt_ready),
      .i_pkt         (pkt),
      .o_refset_valid(refset_valid),
      .i_refset_ready(refset_ready),
      .o_refset      (refset),
      .o_rel_valid   (rel_valid),
      .i_rel_ready   (1'b1),
      .o_rel         (rel),
      .o_rep_valid   (rep_valid),
      .i_rep_ready   (1'b1),
      .o_rep         (rep),
      .i_cpy_valid   (1'b0),
      .o_cpy_ready   (cpy_ready),
      .i_cpy         ('0),
      .i_free_cells  ((CELL_PTR_W + 1)'(ita_num_cells(CFG))),
      .i_adm_cfg     (adm_cfg),
      .o_adm_used    (adm_used),
      .o_adm_cpu_used(adm_cpu_used),
      .o_q_nonempty  (q_nonempty),
      .o_q_pkts      (q_pkts),
      .o_q_bytes     (q_bytes),
      .o_q_cells     (q_cells),
      .i_deq_valid   (deq_valid),
      .i_deq_qid     (deq_qid),
      .o_deq_valid   (deq_rsp_valid),
      .o_deq         (deq_rsp),
      .i_q_stop      ('0),
      .i_flush_go    (1'b0),
      .i_flush_qid   ('0),
      .o_flush_busy  (),
      .o_flush_done  (),
      .o_flush_reject(),
      .o_flush_pkts  (),
      .o_evt_drop    (evt_drop),
      .o_evt_enq     (evt_enq),
      .o_evt_deq     (evt_deq),
      .i_tbl_req     (tbl_req),
      .o_tbl_rsp     (tbl_rsp)
  );

  function automatic void fail(string msg);
    ita_ub::fail(msg);
  endfunction

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // ------------------------------------------------------------------------------------------
  // Pairs and the model
  // ------------------------------------------------------------------------------------------

  typedef struct {
    ita_decision_t   dec;
    ita_pkt_stored_t pkt;
  } pair_t;

  pair_t dec_q[$];  // decisions to send
  pair_t pkt_q[$];  // stored records to send
  pair_t join_q[$];  // sent, in pair order, waiting for the join outcome
  ita_refset_t refset_exp[$];
  ita_stat_evt_t drop_exp[$];
  pair_t enq_exp[$];  // kept pairs in order, waiting for their enqueue event
  pair_t qfifo[NQ][$];  // enqueued (event seen), not yet dequeued
  int unsigned deq_in_flight[NQ];
  longint last_enq_cycle[NQ];
  typedef struct {
    longint   cycle;
    ita_qid_t qid;
  } deq_t;
  deq_t          deq_pending                                                                  [$];
  int unsigned   descs_used = 0;  // kept pairs not yet dequeued
  bit            exact_descs = 1'b0;  // the descriptor count is exact (no dequeues in flight)
  ita_cell_ptr_t next_head = '0;
  ita_pkt_tag_t  next_tag = '0;
  int unsigned   n_pairs = 0;
  int unsigned   n_kept = 0;
  int unsigned   n_drops = 0;
  int unsigned   n_full = 0;
  int unsigned   n_deq = 0;
  int unsigned   n_same_cycle = 0;  // directed dequeues within one cycle of the enqueue event
  int unsigned   n_back_to_back = 0;

  function automatic pair_t new_pair(int unsigned qid, int unsigned abort_pct,
                                     int unsigned drop_pct);
    pair_t       p;
    int unsigned len;
    len              = $urandom_range(FRAME_MIN_BYTES, FRAME_MAX_BYTES);
    p.pkt            = '0;
    p.pkt.cell_count = CELL_CNT_W'((len + CELL_BYTES - 1) / CELL_BYTES);
    p.pkt.frame_len  = ita_len_t'(len);
    p.pkt.src_port   = ita_port_t'($urandom_range(NA - 1));
    if ($urandom_range(99) < abort_pct) begin
      p.pkt.aborted      = 1'b1;
      p.pkt.abort_reason = ($urandom_range(1)) ? DROP_RX_ERROR : DROP_ABORT_EXHAUSTED;
      if ($urandom_range(3) == 0) begin
        p.pkt.abort_reason = DROP_BUFFER_FULL;
        p.pkt.cell_count   = '0;
      end
    end
    p.dec             = ita_decision_t'({$urandom, $urandom, $urandom, $urandom});
    // One more bus packet tag per packet (interfaces, "Packet tags"), the same on both records.
    p.pkt.tag         = next_tag;
    next_tag          = next_tag + 1'b1;
    p.dec.tag         = p.pkt.tag;
    p.dec.src_port    = p.pkt.src_port;
    p.dec.frame_len   = p.pkt.frame_len;
    p.dec.mcast       = 1'b0;
    p.dec.mcast_group = '0;
    p.dec.mirror      = 1'b0;
    p.dec.mirror_port = '0;
    // A flood decision is handed to the replicator, which this bench does not model.
    p.dec.flood       = 1'b0;
    p.dec.dst_port    = ita_port_t'(qid / QPP);
    p.dec.queue_id    = ita_queue_t'(qid % QPP);
    if (qid / QPP == NA - 1) begin
      p.dec.action      = ACT_TRAP;
      p.dec.trap_reason = TRAP_DMAC_MISS;
      p.dec.drop_reason = DROP_NONE;
    end else begin
      p.dec.action      = ACT_FORWARD;
      p.dec.trap_reason = TRAP_NONE;
      p.dec.drop_reason = DROP_NONE;
    end
    if ($urandom_range(99) < drop_pct) begin
      p.dec.action      = ACT_DROP;
      p.dec.drop_reason = ($urandom_range(1)) ? DROP_DMAC_MISS : DROP_MALFORMED;
      p.dec.trap_reason = TRAP_NONE;
    end
    return p;
  endfunction

  // Cells of the pairs offered and not yet released (dropped at the join or dequeued): the
  // buffer manager never stores more than the buffer holds, so the offers wait for room.
  localparam int unsigned NUM_CELLS = ita_num_cells(CFG);
  int unsigned cells_live = 0;
  int unsigned cells_extra = 0;  // offers allowed beyond the buffer
  bit          head_busy                                            [NUM_CELLS];

  // Finds a head cell that no held packet uses, from next_head on.
  function automatic bit head_free(output ita_cell_ptr_t head);
    for (int unsigned k = 0; k < NUM_CELLS; k++) begin
      int unsigned h;
      h = (int'(next_head) + k) % NUM_CELLS;
      if (!head_busy[h]) begin
        head      = ita_cell_ptr_t'(h);
        next_head = ita_cell_ptr_t'((h + 1) % NUM_CELLS);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic add_pair(pair_t p);
    int unsigned   n;
    ita_cell_ptr_t h;
    n = 0;
    while (cells_live + p.pkt.cell_count > NUM_CELLS + cells_extra) begin
      @(negedge clk);
      if (++n > 100000) begin
        $display(
            "FAIL %s: no cells released for 100000 cycles (%0d cells held, %0d pairs, %0d kept, %0d dropped, %0d dequeued; %0d decisions and %0d records to send, %0d enqueues and %0d refsets expected)",
            test_name, cells_live, n_pairs, n_kept, n_drops, n_deq, dec_q.size(), pkt_q.size(),
            enq_exp.size(), refset_exp.size());
        ita_tb_exit(1);
      end
    end
    // A head cell names its packet while it is held: take one no held packet uses.
    n = 0;
    while (!head_free(
        h
    )) begin
      @(negedge clk);
      if (++n > 100000) begin
        $display("FAIL %s: no head cell released for 100000 cycles", test_name);
        ita_tb_exit(1);
      end
    end
    p.pkt.head_cell = h;
    if (p.pkt.cell_count != 0) head_busy[p.pkt.head_cell] = 1'b1;
    cells_live += p.pkt.cell_count;
    dec_q.push_back(p);
    pkt_q.push_back(p);
  endtask

  // Decision and stored-packet drivers (independent valid/ready streams).
  int unsigned in_gap_pct = 20;
  initial begin
    dec_valid = 1'b0;
    dec       = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || dec_q.size() == 0 || $urandom_range(99) < in_gap_pct) begin
        dec_valid <= 1'b0;
        continue;
      end
      dec_valid <= 1'b1;
      dec       <= dec_q[0].dec;
      do @(posedge clk); while (!dec_ready && rst_n);
      if (rst_n) void'(dec_q.pop_front());
    end
  end
  initial begin
    pkt_valid = 1'b0;
    pkt       = '0;
    forever begin
      @(negedge clk);
      if (!rst_n || pkt_q.size() == 0 || $urandom_range(99) < in_gap_pct) begin
        pkt_valid <= 1'b0;
        continue;
      end
      pkt_valid <= 1'b1;
      pkt       <= pkt_q[0].pkt;
      do @(posedge clk); while (!pkt_ready && rst_n);
      if (rst_n) begin
        join_q.push_back(pkt_q.pop_front());
        model_join(join_q[$]);
      end
    end
  end

  // The join outcome of a pair, in pair order (the model needs no join timing).
  function automatic void model_join(pair_t p);
    ita_drop_reason_e reason;
    n_pairs++;
    reason = DROP_NONE;
    if (p.pkt.aborted) reason = p.pkt.abort_reason;
    else if (p.dec.action == ACT_DROP) reason = p.dec.drop_reason;
    if (reason != DROP_NONE) begin
      ita_stat_evt_t e;
      e        = '0;
      e.valid  = 1'b1;
      e.port   = p.pkt.src_port;
      e.reason = reason;
      e.bytes  = STAT_BYTES_W'(p.pkt.frame_len);
      drop_exp.push_back(e);
      if (!p.pkt.aborted) refset_exp.push_back('{p.pkt.head_cell, p.pkt.cell_count, '0});
      n_drops++;
      cells_live -= p.pkt.cell_count;
      // A record without cells never marked its head cell (another packet may hold it).
      if (p.pkt.cell_count != 0) head_busy[p.pkt.head_cell] = 1'b0;
      if (reason == DROP_BUFFER_FULL && !p.pkt.aborted) n_full++;
    end else begin
      refset_exp.push_back('{p.pkt.head_cell, p.pkt.cell_count, (PORT_W + 1)'(1)});
      enq_exp.push_back(p);
      descs_used++;
      n_kept++;
    end
  endfunction

  // Refsets: in pair order, with random back-pressure.
  int unsigned refset_bp_pct = 20;
  always @(negedge clk) refset_ready <= ($urandom_range(99) >= refset_bp_pct);
  always @(posedge clk) begin
    if (rst_n && refset_valid && refset_ready) begin
      if (refset_exp.size() == 0) fail("refset without a pair");
      else begin
        ita_refset_t e;
        e = refset_exp.pop_front();
        if (refset != e) fail($sformatf("refset %p, expected %p", refset, e));
      end
    end
  end

  // Drop events: in pair order.
  always @(posedge clk) begin
    if (rst_n && evt_drop.valid) begin
      if (drop_exp.size() == 0) fail("drop event without a dropped pair");
      else begin
        ita_stat_evt_t e;
        e = drop_exp.pop_front();
        if (evt_drop.port != e.port || evt_drop.reason != e.reason || evt_drop.bytes != e.bytes)
          fail($sformatf(
               "drop event port %0d reason %s bytes %0d, expected %0d %s %0d",
               evt_drop.port,
               evt_drop.reason.name(),
               evt_drop.bytes,
               e.port,
               e.reason.name(),
               e.bytes
               ));
      end
    end
  end

  // Enqueue events: kept pairs in order, on their queue.
  always @(posedge clk) begin
    if (rst_n && evt_enq.valid) begin
      if (enq_exp.size() == 0) fail("enqueue event without a kept pair");
      else begin
        pair_t       p;
        int unsigned qid;
        p   = enq_exp.pop_front();
        qid = p.dec.dst_port * QPP + p.dec.queue_id;
        if (evt_enq.qid != ita_qid_t'(qid) || evt_enq.bytes != STAT_BYTES_W'(p.pkt.frame_len))
          fail($sformatf(
               "enqueue event queue %0d bytes %0d, expected %0d %0d",
               evt_enq.qid,
               evt_enq.bytes,
               qid,
               p.pkt.frame_len
               ));
        qfifo[qid].push_back(p);
        last_enq_cycle[qid] = cycle;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Dequeue side
  // ------------------------------------------------------------------------------------------

  int unsigned deq_pct = 50;
  int unsigned same_q_pct = 30;  // repeat the last queue when it is still non-empty
  bit          deq_on = 1'b1;
  int          force_q = -1;  // directed dequeue of one queue in the next cycle
  int          last_q = -1;
  longint      last_deq_cycle                                                       [NQ];
  initial foreach (last_deq_cycle[q]) last_deq_cycle[q] = -100;

  // A queue may be dequeued DEQ_MIN_GAP cycles after its last dequeue request. The package's
  // constants are unsigned: cast them, or the sum with the initial -100 is unsigned and huge.
  localparam longint MIN_GAP = longint'(DEQ_MIN_GAP);
  localparam longint LATENCY = longint'(DEQ_LATENCY);
  function automatic bit gap_ok(int q);
    return cycle >= last_deq_cycle[q] + MIN_GAP;
  endfunction

  // The edit index and header summary a dequeued unicast packet carries (queue manager
  // chapter, "Queue entries"): the next hop of a routed packet, else 0 (a bridged packet's
  // VLAN is in vid); bridged is the decision's edit.bridged of a packet that is not routed.
  function automatic logic [EDIT_IDX_W-1:0] expected_edit_idx(ita_decision_t d);
    return d.edit.l3_routed ? EDIT_IDX_W'(d.edit.nexthop) : '0;
  endfunction

  function automatic ita_hdr_sum_t expected_hdr(ita_decision_t d);
    ita_hdr_sum_t h;
    h.vlan_tags = 2'(d.edit.presence[PRES_VLAN0]) + 2'(d.edit.presence[PRES_VLAN1]);
    h.mpls_labels = 2'(d.edit.presence[PRES_MPLS0]) + 2'(d.edit.presence[PRES_MPLS1]);
    h.l3 = d.edit.presence[PRES_IPV4] ? L3_IPV4 : (d.edit.presence[PRES_IPV6] ? L3_IPV6 : L3_NONE);
    return h;
  endfunction

  always @(negedge clk) begin
    deq_valid <= 1'b0;
    deq_qid   <= ita_qid_t'($urandom);
    if (rst_n) begin
      // o_q_nonempty against the model (sampled here, after the last edge's updates).
      for (int q = 0; q < NQ; q++) begin
        int avail;
        avail = qfifo[q].size() - int'(deq_in_flight[q]);
        if (q_nonempty[q] && avail <= 0)
          fail($sformatf("o_q_nonempty[%0d] set with no packet left to dequeue", q));
        if (!q_nonempty[q] && avail > 0 && cycle >= last_enq_cycle[q] + 2)
          fail($sformatf("o_q_nonempty[%0d] clear with %0d packets enqueued", q, avail));
      end
      begin
        int q;
        q = -1;
        if (force_q >= 0) begin
          q       = force_q;
          force_q = -1;
          if (!q_nonempty[q]) begin
            fail("directed dequeue of an empty queue");
            q = -1;
          end else if (!gap_ok(q)) begin
            fail("directed dequeue closer than DEQ_MIN_GAP");
            q = -1;
          end
        end else if (deq_on && $urandom_range(99) < deq_pct) begin
          if (last_q >= 0 && q_nonempty[last_q] && $urandom_range(99) < same_q_pct) begin
            // Repeat the queue at the earliest cycle the gap allows.
            if (gap_ok(last_q)) q = last_q;
          end else begin
            int start;
            start = $urandom_range(NQ - 1);
            for (int k = 0; k < NQ; k++) begin
              if (q_nonempty[(start+k)%NQ] && gap_ok((start + k) % NQ)) begin
                q = (start + k) % NQ;
                break;
              end
            end
          end
        end
        if (q >= 0) begin
          if (cycle == last_deq_cycle[q] + MIN_GAP) n_back_to_back++;
          last_deq_cycle[q] = cycle;
          deq_valid <= 1'b1;
          deq_qid   <= ita_qid_t'(q);
          deq_in_flight[q]++;
          deq_pending.push_back('{cycle, ita_qid_t'(q)});
          last_q = q;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && deq_rsp_valid) begin
      if (deq_pending.size() == 0) fail("dequeue response without a request");
      else begin
        deq_t  d;
        pair_t p;
        d = deq_pending.pop_front();
        // The request was set up in the cycle whose counter value d.cycle holds at its edge.
        if (cycle != d.cycle + LATENCY)
          fail($sformatf("dequeue answered %0d cycles after the request", cycle - d.cycle));
        deq_in_flight[d.qid]--;
        if (qfifo[d.qid].size() == 0) fail($sformatf("dequeue of queue %0d: no packet", d.qid));
        else begin
          p = qfifo[d.qid].pop_front();
          n_deq++;
          descs_used--;
          cells_live -= p.pkt.cell_count;
          head_busy[p.pkt.head_cell] = 1'b0;
          if (deq_rsp.qid != d.qid || deq_rsp.head_cell != p.pkt.head_cell ||
              deq_rsp.cell_count != p.pkt.cell_count || deq_rsp.frame_len != p.pkt.frame_len ||
              deq_rsp.src_port != p.pkt.src_port || deq_rsp.action != p.dec.action ||
              deq_rsp.trap_reason != p.dec.trap_reason || deq_rsp.mirror ||
              deq_rsp.trace != p.dec.trace || deq_rsp.copy ||
              deq_rsp.edit_idx != expected_edit_idx(
                  p.dec
              ) || deq_rsp.hdr != expected_hdr(
                  p.dec
              ) || deq_rsp.bridged != (p.dec.edit.bridged && !p.dec.edit.l3_routed) ||
                  (p.dec.edit.bridged && !p.dec.edit.l3_routed &&
                   deq_rsp.vid != p.dec.edit.vlan_vid))
            fail($sformatf(
                 "dequeue of queue %0d: head %0d len %0d, expected head %0d len %0d",
                 d.qid,
                 deq_rsp.head_cell,
                 deq_rsp.frame_len,
                 p.pkt.head_cell,
                 p.pkt.frame_len
                 ));
        end
      end
    end
  end

  // Timestamps: non-decreasing within each queue in enqueue order.
  longint q_last_ts[NQ];
  initial foreach (q_last_ts[q]) q_last_ts[q] = -1;
  always @(posedge clk) begin
    if (rst_n && deq_rsp_valid) begin
      if (longint'(deq_rsp.timestamp) < q_last_ts[deq_rsp.qid])
        fail($sformatf(
             "queue %0d timestamp %0d after %0d",
             deq_rsp.qid,
             deq_rsp.timestamp,
             q_last_ts[deq_rsp.qid]
             ));
      q_last_ts[deq_rsp.qid] = longint'(deq_rsp.timestamp);
    end
  end

  // Dequeue events: one per dequeue, with the queue and bytes of the response, in order (the
  // chapter gives no timing between the two: they are paired as they come).
  ita_stat_evt_t deq_evt_exp   [$];
  ita_stat_evt_t deq_evt_got   [$];
  int unsigned   n_deq_evt = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      deq_evt_exp.delete();
      deq_evt_got.delete();
    end else begin
      if (deq_rsp_valid)
        deq_evt_exp.push_back('{1'b1, '0, deq_rsp.qid, 1'b1, DROP_NONE,
                              STAT_BYTES_W'(deq_rsp.frame_len)});
      if (evt_deq.valid) begin
        n_deq_evt++;
        deq_evt_got.push_back(evt_deq);
      end
      while (deq_evt_exp.size() != 0 && deq_evt_got.size() != 0) begin
        ita_stat_evt_t e;
        ita_stat_evt_t g;
        e = deq_evt_exp.pop_front();
        g = deq_evt_got.pop_front();
        if (g.qid != e.qid || g.bytes != e.bytes)
          fail($sformatf(
               "dequeue event queue %0d bytes %0d, expected %0d %0d", g.qid, g.bytes, e.qid, e.bytes
               ));
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  task automatic wait_quiet(string label, int unsigned limit);
    int unsigned n;
    bit          busy;
    n = 0;
    do begin
      @(posedge clk);
      n++;
      busy = dec_q.size() != 0 || pkt_q.size() != 0 || refset_exp.size() != 0 ||
          drop_exp.size() != 0 || enq_exp.size() != 0 || deq_pending.size() != 0;
      if (deq_on) foreach (qfifo[q]) if (qfifo[q].size() != 0) busy = 1'b1;
    end while (busy && n < limit);
    if (busy) fail($sformatf("%s: not quiet after %0d cycles", label, limit));
  endtask

  task automatic phase_random(string label, int unsigned n, int unsigned nq_used);
    exact_descs = 1'b0;
    for (int unsigned i = 0; i < n; i++) add_pair(new_pair($urandom_range(nq_used - 1), 8, 15));
    wait_quiet(label, 50 * n + 1000);
    $display("%s: %0d pairs", label, n);
  endtask

  // A queue holding one packet gets a second one while the first is dequeued: the dequeue is
  // placed at every offset from three cycles before to three cycles after the second
  // packet's enqueue event (its delay from the offer is measured first, without back-pressure).
  task automatic phase_single_entry();
    int unsigned q;
    longint      t0;
    longint      k_enq;
    deq_on        = 1'b0;
    in_gap_pct    = 0;
    refset_bp_pct = 0;
    q             = 0;
    t0            = cycle;
    add_pair(new_pair(q, 0, 0));
    while (qfifo[q].size() == 0) @(negedge clk);
    k_enq  = last_enq_cycle[q] - t0;
    deq_on = 1'b1;
    wait_quiet("single-entry calibration", 1000);
    for (int offset = -3; offset <= 3; offset++) begin
      deq_on = 1'b0;
      q      = $urandom_range(NQ - 1);
      add_pair(new_pair(q, 0, 0));
      while (!q_nonempty[q]) @(negedge clk);
      repeat (3) @(negedge clk);
      t0 = cycle;
      add_pair(new_pair(q, 0, 0));
      while (cycle < t0 + k_enq + offset) @(negedge clk);
      force_q = q;
      if (offset >= -1 && offset <= 1) n_same_cycle++;
      @(negedge clk);
      @(negedge clk);
      deq_on = 1'b1;
      wait_quiet("single-entry", 1000);
    end
    in_gap_pct    = 20;
    refset_bp_pct = 20;
    $display("single-entry queue: enqueue %0d cycles after the offer; 7 directed dequeues,", k_enq);
    $display("single-entry queue: %0d within one cycle of the enqueue event", n_same_cycle);
  endtask

  // Reset in the middle of traffic: the model forgets every pair and queue; after reset every
  // queue must be empty and the next phase runs clean.
  task automatic phase_reset_under_traffic();
    fork
      for (int unsigned i = 0; i < 400; i++) add_pair(new_pair($urandom_range(NQ - 1), 8, 15));
      repeat (300) @(posedge clk);
    join_any
    disable fork;
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (5) @(negedge clk);
    dec_q.delete();
    pkt_q.delete();
    join_q.delete();
    refset_exp.delete();
    drop_exp.delete();
    enq_exp.delete();
    deq_pending.delete();
    foreach (qfifo[q]) begin
      qfifo[q].delete();
      deq_in_flight[q]  = 0;
      last_enq_cycle[q] = -100;
      q_last_ts[q]      = -1;
    end
    descs_used = 0;
    cells_live = 0;
    foreach (head_busy[h]) head_busy[h] = 1'b0;
    foreach (last_deq_cycle[q]) last_deq_cycle[q] = -100;
    rst_n <= 1'b1;
    repeat (3) @(negedge clk);
    if (q_nonempty != '0) fail("a queue non-empty after reset");
  endtask

  initial begin
    int seed;
    // +test_name=<name> and the seed (+verilator+seed+<n> from the test list, +SEED=<n>).
    seed      = int'(ita_ub::start(test_name));
    test_name = ita_ub::test_name;
    $display("%s: seed %0d, %0d queues, %0d cells", test_name, seed, NQ, NUM_CELLS);
    rst_n     = 1'b0;
    deq_valid = 1'b0;
    deq_qid   = '0;
    tbl_req   = '0;
    foreach (last_enq_cycle[q]) last_enq_cycle[q] = -100;
    foreach (deq_in_flight[q]) deq_in_flight[q] = 0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(negedge clk);
    phase_random("random pairs, all queues", 2000, NQ);
    deq_pct    = 90;
    same_q_pct = 80;
    phase_random("random pairs, two queues", 1000, 2);
    deq_pct    = 50;
    same_q_pct = 30;
    phase_single_entry();
    refset_bp_pct = 70;
    phase_random("random pairs, refset back-pressure", 500, NQ);
    refset_bp_pct = 20;
    phase_reset_under_traffic();
    phase_random("random pairs after reset", 500, NQ);
    repeat (10) @(negedge clk);
    $display("pairs %0d: kept %0d, dropped %0d (%0d DROP_BUFFER_FULL); dequeues %0d,", n_pairs,
             n_kept, n_drops, n_full, n_deq);
    $display("dequeues of one queue at DEQ_MIN_GAP %0d, dequeue events %0d", n_back_to_back,
             n_deq_evt);
    if (deq_evt_exp.size() != 0 || deq_evt_got.size() != 0)
      fail($sformatf(
           "%0d dequeues without an event, %0d events without a dequeue",
           deq_evt_exp.size(),
           deq_evt_got.size()
           ));
    if (n_back_to_back == 0) fail("no two dequeues of one queue at the minimum gap");
    ita_ub::verdict();
  end

  initial ita_ub::time_limit(100ms);

endmodule
