// ita_edit_rec: the packet editor's edit record of every egress port.
// A dequeue descriptor (cycle t) sends its edit index to the next-hop table's editor copy
// (o_nh_rd_*, the table's address register loads at that edge) and its header summary, length
// and port into a three-stage delay line. At t + 3 the next-hop entry is there: the record is
// built from it, the header summary and the egress port's router MAC, default VID and
// EDIT_PORT setting, and written into the port's record register (ready at t + 4, the first
// cycle a read response of the frame can arrive). Operations that do not apply to the received
// stack become NONE here; the number of extra slots the reader adds after the frame's last read
// is decided here too (two with the look-ahead of a core narrower than a cell, else one when
// the frame may change length).
// Latency: descriptor to record register 3 cycles (written at the end of t + 3).
// Handshakes: valid only; one descriptor per port at a time (the reader's pending rule).
module ita_edit_rec
  import ita_pkg::*;
  import ita_edit_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    // dequeue descriptors (cycle t)
    input  logic                                      i_deq_valid,
    input  ita_deq_desc_t                             i_deq,
    // next-hop table, editor copy: request in cycle t, entry in cycle t + 3
    output logic                                      o_nh_rd_valid,
    output logic                      [NEXTHOP_W-1:0] o_nh_rd_index,
    input  ita_res_pkg::ita_nexthop_t                 i_nh_entry,
    // egress port settings (core clock, quasi-static)
    input  ita_mac_t                  [       NA-1:0] i_router_mac,
    input  ita_port_cfg_t             [       NA-1:0] i_port_cfg,
    input  ita_edit_cfg_t                             i_edit_cfg,
    // records
    output edit_rec_t                 [       NA-1:0] o_rec,
    output logic                      [       NA-1:0] o_rec_load,     // record written this cycle
    output logic                      [          1:0] o_rec_extra     // its extra slots
);

  localparam int unsigned CB = ita_core_bits(CFG) / 8;
  localparam int unsigned QPP_LOG2 = $clog2(CFG.queues_per_port);
  localparam int unsigned PORT_IDX_W = $clog2(NA);
  // A core narrower than a cell holds one word of look-ahead per port: one extra slot flushes
  // it, one more is the end step.
  localparam bit LOOK = (CB < CELL_BYTES);
  localparam int unsigned DELAY = 3;

  if (NA > (1 << PORT_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the port field", NA);
  end

  // ------------------------------------------------------------------------------------------
  // Next-hop read and the descriptor delay line
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic                  routed;
    ita_hdr_sum_t          hdr;
    ita_len_t              len;
  } rec_req_t;

  logic     [DELAY-1:0] req_valid_r;
  rec_req_t [DELAY-1:0] req_r;
  rec_req_t             req_in;

  assign o_nh_rd_valid = i_deq_valid;
  assign o_nh_rd_index = i_deq.edit_idx;

  assign req_in.port   = PORT_IDX_W'(i_deq.qid >> QPP_LOG2);
  assign req_in.routed = (i_deq.edit_idx != '0);
  assign req_in.hdr    = i_deq.hdr;
  assign req_in.len    = i_deq.frame_len;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= '0;
    end else begin
      req_valid_r <= {req_valid_r[DELAY-2:0], i_deq_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_deq_valid) req_r[0] <= req_in;
    for (int i = 1; i < DELAY; i++) begin
      if (req_valid_r[i-1]) req_r[i] <= req_r[i-1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Record build (cycle t + 3)
  // ------------------------------------------------------------------------------------------

  rec_req_t                  cur;
  ita_res_pkg::ita_nexthop_t nh;
  edit_rec_t                 rec_new;
  logic                      vid_default;  // a pushed or rewritten VID is the default VID
  logic                      may_move;  // bytes may be inserted or removed

  assign cur = req_r[DELAY-1];
  assign nh  = i_nh_entry;

  // Effective VLAN operation: pop and rewrite need a received tag.
  always_comb begin
    rec_new.vlan_op = VLAN_OP_NONE;
    if (cur.routed) begin
      unique case (nh.vlan_op)
        VLAN_OP_PUSH: rec_new.vlan_op = VLAN_OP_PUSH;
        VLAN_OP_POP:  rec_new.vlan_op = (cur.hdr.vlan_tags != 2'd0) ? VLAN_OP_POP : VLAN_OP_NONE;
        VLAN_OP_REWRITE: begin
          rec_new.vlan_op = (cur.hdr.vlan_tags != 2'd0) ? VLAN_OP_REWRITE : VLAN_OP_NONE;
        end
        default:      rec_new.vlan_op = VLAN_OP_NONE;
      endcase
    end
  end

  // Effective MPLS operation: swap and pop need a label, the pop of the last label an IP header.
  always_comb begin
    rec_new.mpls_op = MPLS_OP_NONE;
    if (cur.routed) begin
      unique case (nh.mpls_op)
        MPLS_OP_PUSH: rec_new.mpls_op = MPLS_OP_PUSH;
        MPLS_OP_SWAP: rec_new.mpls_op = (cur.hdr.mpls_labels != 2'd0) ? MPLS_OP_SWAP : MPLS_OP_NONE;
        MPLS_OP_POP: begin
          rec_new.mpls_op = ((cur.hdr.mpls_labels == 2'd2)
                          || ((cur.hdr.mpls_labels == 2'd1) && (cur.hdr.l3 != L3_NONE)))
                          ? MPLS_OP_POP : MPLS_OP_NONE;
        end
        default: rec_new.mpls_op = MPLS_OP_NONE;
      endcase
    end
  end

  // A swap is a label switch: the IP header under the labels keeps its TTL and checksum.
  logic swap_eff;
  assign swap_eff = (rec_new.mpls_op == MPLS_OP_SWAP);

  // Next-hop fields, stack and port settings.
  always_comb begin
    rec_new.routed       = cur.routed;
    rec_new.ttl_edit     = cur.routed && (cur.hdr.l3 != L3_NONE) && !swap_eff;
    rec_new.dmac         = nh.dmac;
    rec_new.smac         = i_router_mac[cur.port];
    rec_new.vlan_tpid    = nh.vlan_tpid;
    rec_new.vlan_pcp     = nh.vlan_pcp;
    rec_new.vlan_dei     = nh.vlan_dei;
    rec_new.vlan_vid     = nh.vlan_vid;
    rec_new.mpls_two     = nh.mpls_two;
    rec_new.label0       = nh.label0;
    rec_new.label1       = nh.label1;
    rec_new.mpls_tc      = nh.mpls_tc;
    rec_new.mpls_ttl_set = nh.mpls_ttl_set;
    rec_new.mpls_ttl     = nh.mpls_ttl;
    rec_new.vlan_tags    = cur.hdr.vlan_tags;
    rec_new.mpls_labels  = cur.hdr.mpls_labels;
    rec_new.l3           = cur.hdr.l3;
    rec_new.frame_len    = cur.len;
    rec_new.untag_en     = i_edit_cfg.untag_default[PORT_W'(cur.port)];
    rec_new.default_vid  = i_port_cfg[cur.port].default_vid;
  end

  // Extra slots. Whether a received tag is the default VLAN is only known from the frame, so a
  // frame that may be untagged gets its extra slot in any case.
  assign vid_default = rec_new.untag_en && (nh.vlan_vid == rec_new.default_vid);
  assign may_move = ((rec_new.vlan_op == VLAN_OP_PUSH) && !vid_default)
                 || (rec_new.vlan_op == VLAN_OP_POP)
                 || ((rec_new.vlan_op == VLAN_OP_REWRITE) && vid_default)
                 || ((rec_new.vlan_op == VLAN_OP_NONE) && rec_new.untag_en
                     && (cur.hdr.vlan_tags != 2'd0))
                 || (rec_new.mpls_op == MPLS_OP_PUSH) || (rec_new.mpls_op == MPLS_OP_POP);
  assign rec_new.extra = LOOK ? 2'd2 : {1'b0, may_move};

  // ------------------------------------------------------------------------------------------
  // Record registers
  // ------------------------------------------------------------------------------------------

  edit_rec_t [NA-1:0] rec_r;

  for (genvar p = 0; p < NA; p++) begin : g_rec
    assign o_rec_load[p] = req_valid_r[DELAY-1] && (cur.port == PORT_IDX_W'(p));

    always_ff @(posedge i_clk) begin
      if (o_rec_load[p]) begin
        rec_r[p] <= rec_new;
      end
    end
  end

  assign o_rec       = rec_r;
  assign o_rec_extra = rec_new.extra;

  // The queue and next-hop bits beyond the port and the descriptor's other fields are not
  // needed here.
  logic unused_nh;
  assign unused_nh = ^{nh.action, nh.port, i_deq};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_port_range;
    @(posedge i_clk) disable iff (!i_rst_n) i_deq_valid |-> (32'(req_in.port) < NA);
  endproperty
  a_port_range :
  assert property (p_port_range)
  else $error("%m: descriptor for port %0d beyond the ports", req_in.port);

  property p_stack_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_deq_valid |-> (i_deq.hdr.vlan_tags <= 2'd2) && (i_deq.hdr.mpls_labels <= 2'd2);
  endproperty
  a_stack_range :
  assert property (p_stack_range)
  else $error("%m: header summary beyond two tags or two labels");
`endif

endmodule
