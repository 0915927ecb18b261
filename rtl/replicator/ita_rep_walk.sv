// ita_rep_walk: request side of the multicast replicator. Takes the queue manager's hand-offs
// into a two-entry input FIFO, reads each request's group entry (group RAM, three cycles),
// queues the entry with its request in a hold FIFO, then walks the group's list one node read
// per cycle and checks each node (port enabled, ingress port pruned) into its slot of a
// gather buffer of the emitter. A request without a group (flood, unicast with a mirror copy)
// and the mirror slot of every request are written as the walk starts. Two gather buffers
// alternate; a buffer is closed one cycle after its last slot write.
// Stages: I (input FIFO), P (pop, group read), G1..G3 (group data), hold FIFO, W (one node
// read per cycle, or one cycle without nodes), N1..N3 (node data), K (slot write), close.
// Throughput: one request per cycle into the group read; max(nodes, 1) cycles per request in
// W. Handshakes: i_rep_valid / o_rep_ready (registered); the emitter's buffers by o_start,
// o_slot_wr, o_close and i_buf_free; the RAM reads as ita_rep_tables states them.
module ita_rep_walk
  import ita_pkg::*;
  import ita_rep_pkg::*;
#(
    parameter  ita_cfg_t    CFG    = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA     = ita_num_all_ports(CFG),
    localparam int unsigned NS     = NA + 1,
    localparam int unsigned SLOT_W = $clog2(NS),
    localparam int unsigned G      = ita_rep_groups(CFG),
    localparam int unsigned GAW    = $clog2(G > 1 ? G : 2),
    localparam int unsigned NLAW   = $clog2(ita_rep_list_nodes(CFG))
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    // hand-off from the queue manager
    input  logic                        i_rep_valid,
    output logic                        o_rep_ready,     // registered
    input  ita_rep_req_t                i_rep,
    // configuration (quasi-static)
    input  logic           [    NA-1:0] i_port_enable,
    input  ita_queue_t                  i_mirror_queue,
    // group and list RAMs (ita_rep_tables)
    output logic                        o_grp_rd,
    output logic           [   GAW-1:0] o_grp_addr,
    input  ita_rep_group_t              i_grp_rdata,
    input  logic                        i_grp_busy,
    output logic                        o_node_rd,
    output logic           [  NLAW-1:0] o_node_addr,
    input  ita_rep_node_t               i_node_rdata,
    input  logic                        i_node_busy,
    input  logic                        i_drain,         // a group write waits
    output logic                        o_walk_idle,     // from registers only
    input  logic                        i_ready,         // tables cleared
    // gather buffers of the emitter
    output logic                        o_start,         // a walk starts buffer o_start_sel
    output logic                        o_start_sel,
    output ita_rep_pkt_t                o_start_pkt,
    output ita_rep_slot_t  [    NS-1:0] o_start_slots,   // every slot's first value
    output logic                        o_slot_wr,       // a node's slot
    output logic                        o_slot_sel,
    output logic           [SLOT_W-1:0] o_slot_idx,
    output ita_rep_slot_t               o_slot,
    output logic           [       1:0] o_close,         // per buffer: all slots written
    input  logic           [       1:0] i_buf_free
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QPP_LOG2 = $clog2(QPP);
  localparam int unsigned REQ_W = $bits(ita_rep_req_t);
  localparam int unsigned HOLD_DEPTH = 4;  // requests from the group read to W
  localparam int unsigned HOLD_W = REQ_W + REP_GROUP_W;
  localparam int unsigned HOLD_CNT_W = $clog2(HOLD_DEPTH + 1);
  localparam int unsigned G_STAGES = 3;  // group read to registered data

  if (NA > (1 << SLOT_W) || NA >= (1 << REP_COUNT_W)) begin : g_check_slots
    $error("%m: %0d ports do not fit the slot index or the node count", NA);
  end

  // Queue index of a copy: the port's first queue plus the queue within the port.
  function automatic ita_qid_t copy_qid(ita_port_t port, logic [QUEUE_W-1:0] queue);
    return QID_W'((32'(port) << QPP_LOG2) | (32'(queue) & (QPP - 1)));
  endfunction

  // ------------------------------------------------------------------------------------------
  // I: input FIFO; P: pop and group read
  // ------------------------------------------------------------------------------------------

  logic                          in_full;
  logic                          in_valid;
  logic         [     REQ_W-1:0] in_data;
  ita_rep_req_t                  in_req;
  logic                          pop;
  logic         [  G_STAGES-1:0] g_vld_r;
  ita_rep_req_t [  G_STAGES-1:0] g_req_r;
  logic         [  G_STAGES-1:0] g_oob_r;  // the group index is past the group table
  logic         [HOLD_CNT_W-1:0] hold_count;
  logic         [HOLD_CNT_W-1:0] inflight;
  logic                          in_oob;
  logic                          in_almost_full;
  logic                          in_empty;
  logic         [           1:0] in_count;

  assign o_rep_ready = !in_full;
  assign in_req      = ita_rep_req_t'(in_data);

  ita_fifo_sync #(
      .WIDTH(REQ_W),
      .DEPTH(2)
  ) u_in (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (i_rep_valid && o_rep_ready),
      .i_data       (i_rep),
      .o_full       (in_full),
      .o_almost_full(in_almost_full),
      .o_valid      (in_valid),
      .o_data       (in_data),
      .i_pop        (pop),
      .o_empty      (in_empty),
      .o_count      (in_count)
  );

  // Requests between the pop and the hold FIFO's head, against the hold FIFO's room.
  assign inflight = HOLD_CNT_W'(g_vld_r[0]) + HOLD_CNT_W'(g_vld_r[1]) + HOLD_CNT_W'(g_vld_r[2])
                  + hold_count;
  assign pop = in_valid && i_ready && !i_drain && !i_grp_busy && (32'(inflight) < HOLD_DEPTH);
  assign in_oob = (32'(in_req.mcast_group) >= G);
  assign o_grp_rd = pop;
  assign o_grp_addr = GAW'(in_req.mcast_group);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      g_vld_r <= '0;
    end else begin
      g_vld_r <= {g_vld_r[G_STAGES-2:0], pop};
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop) begin
      g_req_r[0] <= in_req;
      g_oob_r[0] <= in_oob;
    end
    for (int unsigned s = 1; s < G_STAGES; s++) begin
      if (g_vld_r[s-1]) begin
        g_req_r[s] <= g_req_r[s-1];
        g_oob_r[s] <= g_oob_r[s-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Hold FIFO: a request with its group entry (count 0 when it names no group)
  // ------------------------------------------------------------------------------------------

  ita_rep_group_t              g3_group;
  logic                        hold_valid;
  logic           [HOLD_W-1:0] hold_data;
  logic                        hold_empty;
  ita_rep_req_t                h_req;
  ita_rep_group_t              h_grp;
  logic                        h_pop;
  logic                        hold_full;
  logic                        hold_almost_full;

  assign g3_group       = (g_req_r[2].mcast && !g_oob_r[2]) ? i_grp_rdata : '0;
  assign {h_req, h_grp} = hold_data;

  ita_fifo_sync #(
      .WIDTH(HOLD_W),
      .DEPTH(HOLD_DEPTH)
  ) u_hold (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (g_vld_r[2]),
      .i_data       ({g_req_r[2], g3_group}),
      .o_full       (hold_full),
      .o_almost_full(hold_almost_full),
      .o_valid      (hold_valid),
      .o_data       (hold_data),
      .i_pop        (h_pop),
      .o_empty      (hold_empty),
      .o_count      (hold_count)
  );

  // ------------------------------------------------------------------------------------------
  // W: walk start and node reads
  // ------------------------------------------------------------------------------------------

  logic                           w_act_r;  // node reads left to issue
  logic                           w_sel_r;  // buffer being filled by the walk
  logic      [   REP_COUNT_W-1:0] w_idx_r;
  logic      [   REP_COUNT_W-1:0] w_cnt_r;
  logic      [REP_NODE_IDX_W-1:0] w_base_r;
  ita_port_t                      w_src_r;
  logic                           w_prune_r;
  logic                           next_sel_r;  // buffer of the next walk
  logic                           w_issue;
  logic                           w_issue_last;
  logic                           start;
  logic                           start_nodes;  // the starting walk reads nodes
  logic      [REP_NODE_IDX_W-1:0] node_addr;

  assign w_issue      = w_act_r && !i_node_busy;
  assign w_issue_last = w_issue && (w_idx_r == (w_cnt_r - REP_COUNT_W'(1)));
  assign start        = hold_valid && i_buf_free[next_sel_r] && (!w_act_r || w_issue_last);
  assign start_nodes  = (h_grp.count != '0);
  assign h_pop        = start;
  assign node_addr    = w_base_r + REP_NODE_IDX_W'(w_idx_r);
  assign o_node_rd    = w_issue;
  assign o_node_addr  = NLAW'(node_addr);
  assign o_walk_idle  = !(|g_vld_r) && hold_empty && !w_act_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_act_r    <= 1'b0;
      w_idx_r    <= '0;
      next_sel_r <= 1'b0;
    end else begin
      if (start) begin
        w_act_r    <= start_nodes;
        w_idx_r    <= '0;
        next_sel_r <= !next_sel_r;
      end else if (w_issue) begin
        w_act_r <= !w_issue_last;
        w_idx_r <= w_idx_r + REP_COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      w_sel_r   <= next_sel_r;
      w_cnt_r   <= h_grp.count;
      w_base_r  <= h_grp.base;
      w_src_r   <= h_req.src_port;
      w_prune_r <= h_grp.prune_ingress;
    end
  end

  // First slot values: a flood's ports or a unicast copy, and the mirror copy.
  always_comb begin
    o_start_slots = '0;
    if (!h_req.mcast) begin
      if (h_req.flood) begin
        for (int unsigned p = 0; p < NP; p++) begin
          o_start_slots[p].valid = i_port_enable[p] && (h_req.src_port != PORT_W'(p))
                                && h_req.flood_ports[p];
          o_start_slots[p].qid = copy_qid(PORT_W'(p), h_req.qid[QUEUE_W-1:0]);
        end
      end else begin
        o_start_slots[0].valid    = 1'b1;
        o_start_slots[0].qid      = h_req.qid;
        o_start_slots[0].edit_idx = h_req.edit_idx;
      end
    end
    if (h_req.mirror) begin
      o_start_slots[NA].valid  = 1'b1;
      o_start_slots[NA].qid    = copy_qid(h_req.mirror_port, i_mirror_queue);
      o_start_slots[NA].mirror = 1'b1;
    end
  end

  assign o_start = start;
  assign o_start_sel = next_sel_r;
  assign o_start_pkt = '{
          head_cell: h_req.head_cell,
          cell_count: h_req.cell_count,
          frame_len: h_req.frame_len,
          src_port: h_req.src_port
      };

  // ------------------------------------------------------------------------------------------
  // N1..N3: node data; K: node check into its slot
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic              sel;
    logic [SLOT_W-1:0] idx;
    logic              last;
    ita_port_t         src;
    logic              prune;
  } node_tag_t;

  logic      [     G_STAGES-1:0] n_vld_r;
  node_tag_t [     G_STAGES-1:0] n_tag_r;
  node_tag_t                     n_new;
  node_tag_t                     k_tag;
  logic                          k_keep;
  logic      [(1 << PORT_W)-1:0] enable_pad;  // port enables, zero past the CPU port

  assign n_new = '{
          sel: w_sel_r,
          idx: SLOT_W'(w_idx_r),
          last: w_issue_last,
          src: w_src_r,
          prune: w_prune_r
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      n_vld_r <= '0;
    end else begin
      n_vld_r <= {n_vld_r[G_STAGES-2:0], w_issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_issue) begin
      n_tag_r[0] <= n_new;
    end
    for (int unsigned s = 1; s < G_STAGES; s++) begin
      if (n_vld_r[s-1]) begin
        n_tag_r[s] <= n_tag_r[s-1];
      end
    end
  end

  // A node on a disabled port, or on the ingress port of a pruning group, makes no copy.
  assign k_tag = n_tag_r[2];
  assign enable_pad = (1 << PORT_W)'(i_port_enable);
  assign k_keep = enable_pad[i_node_rdata.port]
               && !(k_tag.prune && (i_node_rdata.port == k_tag.src));

  assign o_slot_wr = n_vld_r[2];
  assign o_slot_sel = k_tag.sel;
  assign o_slot_idx = k_tag.idx;
  assign o_slot = '{
          valid: k_keep,
          qid: copy_qid(i_node_rdata.port, i_node_rdata.queue_id),
          edit_idx: i_node_rdata.edit_idx,
          mirror: 1'b0
      };

  // Close: one cycle after the last slot write (a walk without nodes: after its start).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_close <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        o_close[b] <= (start && !start_nodes && (next_sel_r == 1'(b)))
                   || (n_vld_r[2] && k_tag.last && (k_tag.sel == 1'(b)));
      end
    end
  end

  // Fields of the request that the copies do not need.
  logic unused_req;
  assign unused_req = ^{h_req.tag, h_req.trace, h_req.mcast_group};
  // The input FIFO is read by its valid flag; the hold FIFO's room is the in-flight count.
  logic unused_fifo_flags;
  assign unused_fifo_flags = ^{in_almost_full, in_empty, in_count, hold_full, hold_almost_full};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // A hand-off names a group or a flood, not both.
  property p_one_kind;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rep_valid && o_rep_ready) |-> !(i_rep.mcast
        && i_rep.flood);
  endproperty
  a_one_kind :
  assert property (p_one_kind)
  else $error("%m: hand-off with both mcast and flood");

  // The hold FIFO never overflows: at most HOLD_DEPTH requests after the pop.
  property p_hold_room;
    @(posedge i_clk) disable iff (!i_rst_n) 32'(inflight) <= HOLD_DEPTH;
  endproperty
  a_hold_room :
  assert property (p_hold_room)
  else $error("%m: %0d requests past the group read", inflight);

  // A walk reads at most NA nodes, inside the list memory.
  property p_walk_range;
    @(posedge i_clk) disable iff (!i_rst_n) w_act_r |-> ((32'(w_cnt_r) <= NA)
        && (32'(node_addr) < ita_rep_list_nodes(
        CFG
    )));
  endproperty
  a_walk_range :
  assert property (p_walk_range)
  else $error("%m: walk of %0d nodes at %0d", w_cnt_r, node_addr);

  // A node's slot is written into a buffer that a walk has started and not yet closed.
  property p_slot_sel;
    @(posedge i_clk) disable iff (!i_rst_n) o_slot_wr |-> !i_buf_free[o_slot_sel];
  endproperty
  a_slot_sel :
  assert property (p_slot_sel)
  else $error("%m: slot write into a free buffer");

  // The hand-off is held while not taken.
  property p_rep_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rep_valid && !o_rep_ready) |=> (i_rep_valid
        && $stable(
        i_rep
    ));
  endproperty
  a_rep_stable :
  assert property (p_rep_stable)
  else $error("%m: hand-off changed while not taken");
`endif

endmodule
