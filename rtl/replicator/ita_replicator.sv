// ita_replicator: multicast replicator. Takes every replicated packet the queue manager hands
// off (a group, a flood, or a unicast copy with a mirror copy), reads its group entry, walks the
// group's replication list one node per cycle, and sends the packet's copies by reference to
// the queue manager's copy port: all copies of a packet consecutively, in slot order (list
// nodes, flood ports, the unicast copy, then the mirror copy), the first carrying the packet's
// number of copies. Holds the group table (TBL_MCAST) and the list memory (TBL_MCAST_LIST).
// Latency: max(nodes, 1) + 8 cycles from a hand-off taken to its first copy valid (idle unit).
// Throughput: a new walk every max(nodes, 1) cycles, one copy per cycle.
// Handshakes: i_rep_valid / o_rep_ready (registered); o_cpy_valid / i_cpy_ready with the copy
// from registers; i_tbl_req / o_tbl_rsp pulses. Hand-offs wait while the tables are cleared
// after reset (o_ready low).
module ita_replicator
  import ita_pkg::*;
  import ita_rep_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    // hand-off from the queue manager
    input  logic                   i_rep_valid,
    output logic                   o_rep_ready,     // registered
    input  ita_rep_req_t           i_rep,
    // copies to the queue manager
    output logic                   o_cpy_valid,     // registered
    input  logic                   i_cpy_ready,
    output ita_copy_req_t          o_cpy,           // registered
    // configuration (quasi-static)
    input  logic          [NA-1:0] i_port_enable,
    input  ita_queue_t             i_mirror_queue,  // MIRROR_CTRL.queue
    output logic                   o_ready,         // tables cleared after reset
    // table access
    input  ita_tbl_req_t           i_tbl_req,
    output ita_tbl_rsp_t           o_tbl_rsp
);

  localparam int unsigned NS = NA + 1;
  localparam int unsigned SLOT_W = $clog2(NS);
  localparam int unsigned G = ita_rep_groups(CFG);
  localparam int unsigned GAW = $clog2(G > 1 ? G : 2);
  localparam int unsigned NLAW = $clog2(ita_rep_list_nodes(CFG));

  logic                        grp_rd;
  logic           [   GAW-1:0] grp_addr;
  ita_rep_group_t              grp_rdata;
  logic                        grp_busy;
  logic                        node_rd;
  logic           [  NLAW-1:0] node_addr;
  ita_rep_node_t               node_rdata;
  logic                        node_busy;
  logic                        drain;
  logic                        walk_idle;
  logic                        start;
  logic                        start_sel;
  ita_rep_pkt_t                start_pkt;
  ita_rep_slot_t  [    NS-1:0] start_slots;
  logic                        slot_wr;
  logic                        slot_sel;
  logic           [SLOT_W-1:0] slot_idx;
  ita_rep_slot_t               slot;
  logic           [       1:0] close;
  logic           [       1:0] buf_free;

  ita_rep_tables #(
      .CFG(CFG)
  ) u_tables (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_grp_rd    (grp_rd),
      .i_grp_addr  (grp_addr),
      .o_grp_rdata (grp_rdata),
      .o_grp_busy  (grp_busy),
      .i_node_rd   (node_rd),
      .i_node_addr (node_addr),
      .o_node_rdata(node_rdata),
      .o_node_busy (node_busy),
      .o_drain     (drain),
      .i_walk_idle (walk_idle),
      .o_ready     (o_ready),
      .i_tbl_req   (i_tbl_req),
      .o_tbl_rsp   (o_tbl_rsp)
  );

  ita_rep_walk #(
      .CFG(CFG)
  ) u_walk (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rep_valid   (i_rep_valid),
      .o_rep_ready   (o_rep_ready),
      .i_rep         (i_rep),
      .i_port_enable (i_port_enable),
      .i_mirror_queue(i_mirror_queue),
      .o_grp_rd      (grp_rd),
      .o_grp_addr    (grp_addr),
      .i_grp_rdata   (grp_rdata),
      .i_grp_busy    (grp_busy),
      .o_node_rd     (node_rd),
      .o_node_addr   (node_addr),
      .i_node_rdata  (node_rdata),
      .i_node_busy   (node_busy),
      .i_drain       (drain),
      .o_walk_idle   (walk_idle),
      .i_ready       (o_ready),
      .o_start       (start),
      .o_start_sel   (start_sel),
      .o_start_pkt   (start_pkt),
      .o_start_slots (start_slots),
      .o_slot_wr     (slot_wr),
      .o_slot_sel    (slot_sel),
      .o_slot_idx    (slot_idx),
      .o_slot        (slot),
      .o_close       (close),
      .i_buf_free    (buf_free)
  );

  ita_rep_emit #(
      .CFG(CFG)
  ) u_emit (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (start),
      .i_start_sel  (start_sel),
      .i_start_pkt  (start_pkt),
      .i_start_slots(start_slots),
      .i_slot_wr    (slot_wr),
      .i_slot_sel   (slot_sel),
      .i_slot_idx   (slot_idx),
      .i_slot       (slot),
      .i_close      (close),
      .o_buf_free   (buf_free),
      .o_cpy_valid  (o_cpy_valid),
      .i_cpy_ready  (i_cpy_ready),
      .o_cpy        (o_cpy)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // No hand-off is taken before the tables are cleared.
  property p_ready_first;
    @(posedge i_clk) disable iff (!i_rst_n) (grp_rd || node_rd) |-> o_ready;
  endproperty
  a_ready_first :
  assert property (p_ready_first)
  else $error("%m: walk before the clear sweep ended");

  // At most NA + 1 copies per packet.
  property p_copies_max;
    @(posedge i_clk) disable iff (!i_rst_n) (o_cpy_valid && o_cpy.first) |-> (32'(o_cpy.copies)
        <= NS);
  endproperty
  a_copies_max :
  assert property (p_copies_max)
  else $error("%m: %0d copies of one packet", o_cpy.copies);
`endif

endmodule
