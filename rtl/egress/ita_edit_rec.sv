// ita_edit_rec: the packet editor's edit record of every egress port.
// A dequeue descriptor (cycle t) sends its edit index to the next-hop table's editor copy
// (o_nh_rd_*, the table's address register loads at that edge), its VLAN to the VLAN table's
// egress copy (o_vlan_rd_*), and its header summary, length and port into a three-stage delay
// line. At t + 3 the next-hop entry and the VLAN entry are there: the record is built from
// them, the header summary and the egress port's router MAC, default VID and EDIT_PORT
// setting, and written into the port's record register (ready at t + 4, the first cycle a
// read response of the frame can arrive). A bridged copy with 802.1Q bridging on gets the
// VLAN operation of its VLAN's untagged set for the egress port (a push or a pop of the outer
// tag) instead of a next-hop edit. Operations that do not apply to the received stack become
// NONE here; the number of extra slots the reader adds after the frame's last read is decided
// here too (one that flushes the look-ahead of a core narrower than a cell, and one more when
// the edited frame grows into one more word). EDIT_CTRL's MPLS TTL model decides, for a pop,
// where the popped label's TTL goes.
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
    // VLAN table, egress copy: request in cycle t, entry in cycle t + 3
    output logic                                      o_vlan_rd_valid,
    output ita_vid_t                                  o_vlan_rd_vid,
    input  ita_pkg::ita_vlan_entry_t                  i_vlan_entry,
    // egress port settings (core clock, quasi-static)
    input  ita_mac_t                  [       NA-1:0] i_router_mac,
    input  ita_port_cfg_t             [       NA-1:0] i_port_cfg,
    input  ita_edit_cfg_t                             i_edit_cfg,
    input  ita_vlan_cfg_t                             i_vlan_cfg,
    // records
    output edit_rec_t                 [       NA-1:0] o_rec,
    output logic                      [       NA-1:0] o_rec_load,       // record written this cycle
    output logic                      [          1:0] o_rec_extra       // its extra slots
);

  localparam int unsigned CB = ita_core_bits(CFG) / 8;
  localparam int unsigned QPP_LOG2 = $clog2(CFG.queues_per_port);
  localparam int unsigned PORT_IDX_W = $clog2(NA);
  // A core narrower than a cell holds one word of look-ahead per port: one extra slot flushes
  // it.
  localparam bit LOOK = (CB < CELL_BYTES);
  localparam int unsigned DELAY = 3;
  localparam int unsigned NBW = $clog2(CB);
  // Length changes -8 .. +12 bytes in steps of 4, index (change + 8) / 4.
  localparam int unsigned DELTAS = 6;
  localparam int unsigned DELTA_IDX_W = 3;
  localparam int unsigned DELTA_ZERO = 2;

  // The end step is needed for a length change of delta on a frame of len bytes only when the
  // frame grows into one more word. A shrinking frame writes its last word at its last step
  // (one word earlier), in the cycle after it (ita_editor's tail entry, a frame that keeps its
  // word count) or, with one word, at step 0 (the fold).
  function automatic logic end_step(ita_len_t len, logic signed [LEN_CHANGE_W-1:0] delta);
    logic     [LEN_W:0] sum;
    ita_len_t           len_out;
    ita_len_t           last_in;
    ita_len_t           last_out;
    sum      = {1'b0, len} + {{(LEN_W + 1 - LEN_CHANGE_W) {delta[LEN_CHANGE_W-1]}}, delta};
    len_out  = (sum < (LEN_W + 1)'(FRAME_MIN_BYTES)) ? LEN_W'(FRAME_MIN_BYTES) : LEN_W'(sum);
    last_in  = LEN_W'((len - 1'b1) >> NBW);
    last_out = LEN_W'((len_out - 1'b1) >> NBW);
    return !delta[LEN_CHANGE_W-1] && (last_out != last_in);
  endfunction

  if (NA > (1 << PORT_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the port field", NA);
  end

  // ------------------------------------------------------------------------------------------
  // Next-hop read and the descriptor delay line
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic routed;
    logic vlan;  // tagged by the VLAN table
    logic bridged;  // vid is the frame's VLAN (its received outer VID if tagged)
    ita_vid_t vid;  // the frame's VLAN (bridged copies)
    ita_hdr_sum_t hdr;
    ita_len_t len;
    logic [DELTAS-1:0] end_at;  // the end step is needed for a change of 4 k - 8 bytes
    logic vid_dflt;  // vid is the egress port's default VID
    ita_vid_t default_vid;  // the egress port's, sampled with the descriptor
    logic dscp_edit;  // the packet's DSCP rewrite applies to this copy (rule 7)
    logic [DSCP_W-1:0] dscp;
  } rec_req_t;

  logic     [DELAY-1:0] req_valid_r;
  rec_req_t [DELAY-1:0] req_r;
  rec_req_t             req_in;

  assign o_nh_rd_valid = i_deq_valid;
  assign o_nh_rd_index = i_deq.edit_idx;

  logic [PORT_IDX_W-1:0] req_port;

  assign req_port = PORT_IDX_W'(i_deq.qid >> QPP_LOG2);
  assign req_in.port = req_port;
  assign req_in.routed = (i_deq.edit_idx != '0);
  // A bridged forward copy without an edit of its own; trap and mirror copies leave as stored.
  assign req_in.vlan   = i_vlan_cfg.enable && i_deq.bridged && (i_deq.edit_idx == '0)
                      && (i_deq.action == ACT_FORWARD) && !i_deq.mirror;
  assign req_in.vid = i_deq.vid;
  assign req_in.bridged = i_deq.bridged;
  assign req_in.default_vid = i_port_cfg[req_port].default_vid;
  assign req_in.vid_dflt = (i_deq.vid == i_port_cfg[req_port].default_vid);

  // The end-step test of every possible length change, from the descriptor's length (a
  // register), so that the record build selects a flag instead of adding and comparing.
  for (genvar k = 0; k < DELTAS; k++) begin : g_end_at
    assign req_in.end_at[k] = end_step(i_deq.frame_len, LEN_CHANGE_W'(4 * k - 8));
  end

  assign o_vlan_rd_valid  = i_deq_valid;
  assign o_vlan_rd_vid    = i_deq.vid;
  assign req_in.hdr       = i_deq.hdr;
  // The ACL's DSCP rewrite: every copy of the packet with an IP header but a mirror copy.
  assign req_in.dscp_edit = i_deq.dscp.set && !i_deq.mirror && (i_deq.hdr.l3 != L3_NONE);
  assign req_in.dscp      = i_deq.dscp.dscp;
  assign req_in.len       = i_deq.frame_len;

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

  assign cur = req_r[DELAY-1];
  assign nh  = i_nh_entry;

  // The egress port sends the frame's VLAN untagged.
  logic [(1 << PORT_W)-1:0] untagged_pad;
  logic                     vlan_untagged;

  assign untagged_pad  = (1 << PORT_W)'(i_vlan_entry.untagged);
  assign vlan_untagged = untagged_pad[PORT_W'(cur.port)];

  // Effective VLAN operation: pop and rewrite need a received tag. A copy tagged by the VLAN
  // table pushes its VLAN's tag onto an untagged frame for a tagged port, and pops the outer
  // tag (the VLAN's own) of a tagged frame for an untagged port.
  function automatic ita_vlan_op_e vlan_op_for(logic untagged);
    ita_vlan_op_e vop;
    vop = VLAN_OP_NONE;
    if (cur.vlan) begin
      if (cur.hdr.vlan_tags == 2'd0) begin
        vop = untagged ? VLAN_OP_NONE : VLAN_OP_PUSH;
      end else begin
        vop = untagged ? VLAN_OP_POP : VLAN_OP_NONE;
      end
    end else if (cur.routed) begin
      unique case (nh.vlan_op)
        VLAN_OP_PUSH:    vop = VLAN_OP_PUSH;
        VLAN_OP_POP:     vop = (cur.hdr.vlan_tags != 2'd0) ? VLAN_OP_POP : VLAN_OP_NONE;
        VLAN_OP_REWRITE: vop = (cur.hdr.vlan_tags != 2'd0) ? VLAN_OP_REWRITE : VLAN_OP_NONE;
        default:         vop = VLAN_OP_NONE;
      endcase
    end
    return vop;
  endfunction

  always_comb rec_new.vlan_op = vlan_op_for(vlan_untagged);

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

  // A swap is a label switch: the IP header under the labels keeps its TTL and checksum. A pop
  // under the uniform TTL model copies the popped label's TTL, decremented, into the header
  // below: the next label (two labels) or the IP header (the last label, in place of the
  // decrement).
  logic swap_eff;
  logic pop_eff;
  logic uniform_two;

  assign swap_eff    = (rec_new.mpls_op == MPLS_OP_SWAP);
  assign pop_eff     = (rec_new.mpls_op == MPLS_OP_POP);
  assign uniform_two = i_edit_cfg.mpls_ttl_uniform && pop_eff && (cur.hdr.mpls_labels == 2'd2);

  // Next-hop fields, stack and port settings.
  always_comb begin
    rec_new.routed       = cur.routed;
    rec_new.ttl_edit     = cur.routed && (cur.hdr.l3 != L3_NONE) && !swap_eff && !uniform_two;
    rec_new.ttl_copy     = i_edit_cfg.mpls_ttl_uniform && pop_eff && (cur.hdr.mpls_labels == 2'd1);
    rec_new.lttl_copy    = uniform_two;
    rec_new.dmac         = nh.dmac;
    rec_new.smac         = i_router_mac[cur.port];
    // The VLAN table's pushed tag: TPID 0x8100, PCP 0, DEI 0, the frame's VID.
    rec_new.vlan_tpid    = cur.vlan ? 1'b0 : nh.vlan_tpid;
    rec_new.vlan_pcp     = cur.vlan ? 3'd0 : nh.vlan_pcp;
    rec_new.vlan_dei     = cur.vlan ? 1'b0 : nh.vlan_dei;
    rec_new.vlan_vid     = cur.vlan ? cur.vid : nh.vlan_vid;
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
    rec_new.untag_en     = i_edit_cfg.untag_default[PORT_W'(cur.port)] && !cur.vlan;
    rec_new.default_vid  = cur.default_vid;
    rec_new.dscp_edit    = cur.dscp_edit;
    rec_new.dscp         = cur.dscp;
  end

  // Extra slots. A frame takes the end step (a slot with no read) only when its last output
  // word needs it: a growing frame that needs one more word than it has. The
  // length change is known here but for the untag rule on a received outer tag of unknown VID
  // (a routed copy without a VLAN operation, on an untag_default port): then the end step is
  // taken when either outcome needs it. A bridged copy's received outer VID is its VLAN.
  // Timing: the VLAN entry arrives from the table's output register and its untagged bit is
  // selected by the port, so the count is formed for both values of that bit from the
  // registered fields alone, and the bit only selects one of the two at the end. Likewise the
  // rule-3 compare of the next hop's VID with the default VID: the end step is looked up for
  // both of its outcomes (with the default VID the pushed tag is cancelled, any other tag
  // removed), and the compare only selects one of the two.
  function automatic logic end_step_for(ita_vlan_op_e vop);
    logic                   vid_default;  // the outer VID after the VLAN op is the default
    logic                   vid_unknown;  // it is the received VID of a routed copy
    logic [DELTA_IDX_W-1:0] idx_mpls;  // change index of the MPLS operation alone
    logic [DELTA_IDX_W-1:0] idx_other;  // with the VLAN operation, another VID
    logic [DELTA_IDX_W-1:0] idx_dflt;  // with the VLAN operation, the default VID
    logic                   end_kept;
    logic                   end_untag;
    vid_unknown = rec_new.untag_en && (vop == VLAN_OP_NONE) && (cur.hdr.vlan_tags != 2'd0)
               && !cur.bridged;
    vid_default = rec_new.untag_en
               && (((vop != VLAN_OP_NONE) && (nh.vlan_vid == rec_new.default_vid))
                   || ((vop == VLAN_OP_NONE) && (cur.hdr.vlan_tags != 2'd0) && cur.bridged
                       && cur.vid_dflt));
    idx_mpls = (rec_new.mpls_op == MPLS_OP_PUSH)
             ? (nh.mpls_two ? DELTA_IDX_W'(DELTA_ZERO + 2) : DELTA_IDX_W'(DELTA_ZERO + 1))
             : ((rec_new.mpls_op == MPLS_OP_POP) ? DELTA_IDX_W'(DELTA_ZERO - 1)
                                                : DELTA_IDX_W'(DELTA_ZERO));
    idx_other = idx_mpls + DELTA_IDX_W'(vop == VLAN_OP_PUSH) - DELTA_IDX_W'(vop == VLAN_OP_POP);
    idx_dflt = idx_mpls - DELTA_IDX_W'(vop != VLAN_OP_PUSH);
    end_kept = vid_default ? cur.end_at[idx_dflt] : cur.end_at[idx_other];
    // The received tag removed by rule 3 (only a case without a VLAN operation).
    end_untag = vid_unknown && cur.end_at[idx_mpls-1'b1];
    return end_kept || end_untag;
  endfunction

  logic end_if_untagged;  // the end step, with the VLAN's untagged bit set for the port
  logic end_if_tagged;  // and clear

  // always_comb, not assign: the functions read the stage's signals beyond their arguments.
  always_comb begin
    end_if_untagged = end_step_for(vlan_op_for(1'b1));
    end_if_tagged   = end_step_for(vlan_op_for(1'b0));
    rec_new.extra   = 2'(LOOK) + 2'(vlan_untagged ? end_if_untagged : end_if_tagged);
  end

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
  assign unused_nh = ^{nh.action, nh.port, i_deq, i_vlan_entry.member, i_vlan_entry.learn};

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
