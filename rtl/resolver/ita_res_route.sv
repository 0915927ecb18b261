// ita_res_route: the routed path of the action resolver. Takes every packet at the bridged merge
// (stage E) with its bridged decision and routing context. A packet that is not routed leaves
// at once (early exit) when no packet is in the routed path; otherwise it enters the path,
// LONG = LPM_LATENCY stages that meet the route response and then the next-hop entry, and
// leaves at stage F with the routed decision (rules 5a to 5g) or its bridged one. The next-hop
// table lives here; its table access (TBL_NEXTHOP) passes through. The ECMP group tables
// (ita_lb_select, TBL_ECMP_GROUP and TBL_ECMP_BUCKET) are read with the next-hop table, by the
// route's next-hop index and the packet's flow hash, and choose the member of an ECMP next hop;
// the member choice is registered (four cycles), so the next-hop read starts one cycle after the
// response to meet it, and the routed merge starts from registers only.
// Trace taps (registered): the route response and next-hop entry of a traced frame at stage F,
// and the load-balancing choices (flow hash, ECMP and LAG members) of every traced decision.
// Order: a packet exits early only when every stage of the path is empty, so all older packets
// have left; the two exits never fall in one cycle (a valid stage F blocks the early exit).
// Latency: the early exit is combinational from stage E into the decision FIFO's push; stage F
// is LONG cycles after E. Handshakes: valid only, never stalled (the resolver's credits).
module ita_res_route
  import ita_pkg::*;
  import ita_lpm_pkg::*;
  import ita_res_pkg::*;
  import ita_lb_pkg::*;
#(
    parameter  ita_cfg_t    CFG  = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned LONG = lpm_latency(CFG)
) (
    input logic i_clk,
    input logic i_rst_n,
    // stage E: the bridged merge
    input logic i_valid,
    input ita_decision_t i_dec,  // bridged decision
    input res_route_ctx_t i_route,
    input ita_queue_t i_vlan_queue,
    input ita_lag_map_t i_lag,  // LAG destination map
    input res_mirror_ctx_t i_mirror,
    input ita_hash_t i_hash,  // flow hash
    input res_lag_dst_t i_lag_dst,  // bridged destination port (trace)
    input ita_lag_trace_entry_t [CFG.num_ports-1:0] i_lag_tmap,  // per-port LAG choices (trace)
    // route lookup response (LPM_LATENCY after the request of stage A)
    input logic i_lpm_rsp_valid,
    input ita_lpm_rsp_t i_lpm_rsp,
    // decisions into the FIFO
    output logic o_push,
    output ita_decision_t o_dec,
    output logic [LONG-1:0] o_stage_valid,  // packets in the path
    // next-hop reads of the packet editor (entry three cycles after the request)
    input logic i_ed_rd_valid,
    input logic [NEXTHOP_W-1:0] i_ed_rd_index,
    output ita_nexthop_t o_ed_entry,
    // next-hop table access
    input ita_tbl_req_t i_tbl_req,
    output ita_tbl_rsp_t o_tbl_rsp,
    output logic o_nh_ready,
    output ita_tbl_rsp_t o_ecmp_tbl_rsp,  // ECMP table access
    // trace tap: route response and next-hop entry of a traced frame at stage F (registered)
    output ita_trace_lpm_t o_trace_lpm,
    // trace tap: load-balancing choices of a traced frame's decision (registered)
    output ita_trace_lb_t o_trace_lb
);

  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);
  // Stage of the path in the cycle the route response arrives: stage E is four cycles after
  // the request, the path's stage j is j + 1 cycles after E.
  localparam int unsigned RSP_STAGE = lpm_latency(CFG) - 5;
  // Cycles from the route response to stage F: the ECMP member choice's four.
  localparam int unsigned RSP_TO_F = 4;

  if (RSP_STAGE + RSP_TO_F != LONG - 1) begin : g_check_align
    $error("%m: the next-hop entry does not meet stage F");
  end

  typedef struct packed {
    ita_decision_t                            dec;
    res_route_ctx_t                           route;
    ita_queue_t                               vlan_queue;
    ita_lag_map_t                             lag;
    res_mirror_ctx_t                          mirror;
    ita_hash_t                                hash;
    res_lag_dst_t                             lag_dst;
    ita_lag_trace_entry_t [CFG.num_ports-1:0] lag_tmap;
  } res_long_t;

  // ------------------------------------------------------------------------------------------
  // Path stages
  // ------------------------------------------------------------------------------------------

  logic                 early_exit;
  logic                 enter;
  logic      [LONG-1:0] valid_r;
  res_long_t [LONG-1:0] stage_r;
  res_long_t            stage_in;

  assign early_exit = i_valid && !i_route.routed && !(|valid_r);
  assign enter      = i_valid && !early_exit;

  always_comb begin
    stage_in            = '0;
    stage_in.dec        = i_dec;
    stage_in.route      = i_route;
    stage_in.vlan_queue = i_vlan_queue;
    stage_in.lag        = i_lag;
    stage_in.mirror     = i_mirror;
    stage_in.hash       = i_hash;
    stage_in.lag_dst    = i_lag_dst;
    stage_in.lag_tmap   = i_lag_tmap;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[LONG-2:0], enter};
    end
  end

  always_ff @(posedge i_clk) begin
    if (enter) begin
      stage_r[0] <= stage_in;
    end
    for (int unsigned j = 1; j < LONG; j++) begin
      if (valid_r[j-1]) begin
        stage_r[j] <= stage_r[j-1];
      end
    end
  end

  assign o_stage_valid = valid_r;

  // ------------------------------------------------------------------------------------------
  // Route response and next-hop read
  // ------------------------------------------------------------------------------------------

  // The response's hit and index travel RSP_TO_F cycles to stage F with the next-hop read, which
  // starts one cycle after the response (from its register) so that its entry meets stage F.
  logic         [RSP_TO_F-1:0] rsp_valid_r;
  ita_lpm_rsp_t [RSP_TO_F-1:0] rsp_r;
  ita_lpm_rsp_t                rsp_f;
  ita_nexthop_t                nh_entry;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r <= '0;
    end else begin
      rsp_valid_r <= {rsp_valid_r[RSP_TO_F-2:0], i_lpm_rsp_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_lpm_rsp_valid) rsp_r[0] <= i_lpm_rsp;
    for (int unsigned j = 1; j < RSP_TO_F; j++) begin
      if (rsp_valid_r[j-1]) rsp_r[j] <= rsp_r[j-1];
    end
  end

  assign rsp_f = rsp_r[RSP_TO_F-1];

  ita_nexthop_table #(
      .CFG(CFG)
  ) u_nexthops (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (rsp_valid_r[0] && rsp_r[0].hit),
      .i_rd_index   (rsp_r[0].nexthop),
      .o_entry      (nh_entry),
      .i_ed_rd_valid(i_ed_rd_valid),
      .i_ed_rd_index(i_ed_rd_index),
      .o_ed_entry   (o_ed_entry),
      .i_tbl_req    (i_tbl_req),
      .o_tbl_rsp    (o_tbl_rsp),
      .o_ready      (o_nh_ready)
  );

  // ECMP: the group's bucket and member row, read with the next-hop entry by the route's
  // next-hop index (an ECMP next hop's group is its own index) and the flow hash's low bits.
  localparam int unsigned ECMP_GROUPS = CFG.ecmp_groups;
  localparam int unsigned ECMP_MEMBERS = CFG.ecmp_members;
  localparam int unsigned ECMP_BUCKETS = lb_ecmp_buckets(CFG);
  localparam int unsigned ECMP_GROUP_W = $clog2(ECMP_GROUPS);
  localparam int unsigned ECMP_BUCKET_W = $clog2(ECMP_BUCKETS);
  localparam int unsigned ECMP_PAYLOAD_W = $bits(ita_ecmp_member_t) - 1;

  // An index past the groups reads nothing: its ECMP next hop finds no group at stage F.
  logic ecmp_rd;
  logic ecmp_valid;  // stage F: the read was made
  logic ecmp_empty;
  logic [$clog2(ECMP_MEMBERS)-1:0] ecmp_member_idx;
  logic [ECMP_PAYLOAD_W-1:0] ecmp_payload;
  ita_ecmp_member_t ecmp_choice;
  logic ecmp_ready;  // table access waits for the sweep itself

  assign ecmp_rd = i_lpm_rsp_valid && i_lpm_rsp.hit && (32'(i_lpm_rsp.nexthop) < ECMP_GROUPS);

  ita_lb_select #(
      .TABLE_GROUP   (TBL_ECMP_GROUP),
      .TABLE_BUCKET  (TBL_ECMP_BUCKET),
      .GROUPS        (ECMP_GROUPS),
      .MEMBERS       (ECMP_MEMBERS),
      .BUCKETS       (ECMP_BUCKETS),
      .PAYLOAD_W     (ECMP_PAYLOAD_W),
      .MEMBER_DISABLE(1'b0)
  ) u_ecmp (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rd_valid      (ecmp_rd),
      .i_rd_group      (i_lpm_rsp.nexthop[ECMP_GROUP_W-1:0]),
      .i_rd_bucket     (stage_r[RSP_STAGE].hash[ECMP_BUCKET_W-1:0]),
      .i_member_disable('0),
      .o_valid         (ecmp_valid),
      .o_empty         (ecmp_empty),
      .o_member        (ecmp_member_idx),
      .o_payload       (ecmp_payload),
      .i_tbl_req       (i_tbl_req),
      .o_tbl_rsp       (o_ecmp_tbl_rsp),
      .o_ready         (ecmp_ready)
  );

  assign ecmp_choice = ita_ecmp_member_t'({1'b1, ecmp_payload});

  // ------------------------------------------------------------------------------------------
  // Stage F: routed merge (rules 5a to 5g), or the bridged decision
  // ------------------------------------------------------------------------------------------

  res_long_t     last;
  ita_decision_t dec_f;
  ita_decision_t routed_base;
  logic          nh_port_enabled;
  logic          nh_port_empty;
  ita_port_t     nh_port;

  // A next hop's or ECMP member's port that is a member port of a LAG group stands for the
  // group's chosen member (load-balancing chapter, "Link aggregation"); the CPU port never is.
  assign last            = stage_r[LONG-1];
  assign nh_port_enabled = last.lag.enabled[nh_entry.port];
  assign nh_port_empty   = last.lag.empty[nh_entry.port];
  assign nh_port         = last.lag.port[nh_entry.port];

  // An NH_GROUP entry with the ECMP bit names the ECMP group of its own index.
  logic      nh_ecmp;
  logic      ecmp_port_enabled;
  logic      ecmp_port_empty;
  ita_port_t ecmp_port;

  assign nh_ecmp           = nh_entry.dmac[NH_ECMP_BIT-64];
  assign ecmp_port_enabled = last.lag.enabled[ecmp_choice.port];
  assign ecmp_port_empty   = last.lag.empty[ecmp_choice.port];
  assign ecmp_port         = last.lag.port[ecmp_choice.port];

  // A routed decision starts from the bridged one's packet fields, with no reason, no edit, no
  // group and no mirror.
  always_comb begin
    routed_base                 = last.dec;
    routed_base.mcast           = 1'b0;
    routed_base.mcast_group     = '0;
    routed_base.flood           = 1'b0;
    routed_base.mirror          = 1'b0;
    routed_base.mirror_port     = '0;
    routed_base.drop_reason     = DROP_NONE;
    routed_base.trap_reason     = TRAP_NONE;
    routed_base.edit.l3_routed  = 1'b0;
    routed_base.edit.nexthop    = '0;
    routed_base.edit.vlan_op    = VLAN_OP_NONE;
    routed_base.edit.vlan_vid   = '0;
    routed_base.edit.mpls_op    = MPLS_OP_NONE;
    routed_base.edit.mpls_label = '0;
    routed_base.edit.bridged    = 1'b0;
    routed_base.flood_ports     = '0;
  end

  ita_decision_t dec_rules;

  // A routed frame that the VLAN ingress filter dropped at the bridged merge keeps that drop.
  logic          vlan_filtered;

  assign vlan_filtered = (last.dec.action == ACT_DROP) && (last.dec.drop_reason == DROP_VLAN_FILTER);

  // Rule 10 for a routed forward: ingress mirroring (a next-hop entry has no mirror action).
  assign dec_f = (last.route.routed && !vlan_filtered) ? res_mirror(
      dec_rules, last.mirror.ingress, last.mirror, ita_port_t'(CPU_PORT)
  ) : last.dec;

  always_comb begin
    dec_rules = routed_base;
    if (last.route.routed) begin
      if (last.route.trap != TRAP_NONE) begin
        dec_rules = res_trap(routed_base, last.route.trap, ita_port_t'(CPU_PORT));
      end else if (!rsp_f.hit) begin
        dec_rules = last.route.miss_trap ? res_trap(routed_base, TRAP_NO_ROUTE, ita_port_t'(CPU_PORT
                                                    )) : res_drop(routed_base, DROP_NO_ROUTE);
      end else if (nh_entry.action == NH_TRAP) begin
        dec_rules = res_trap(routed_base, TRAP_NEXTHOP, ita_port_t'(CPU_PORT));
      end else if ((nh_entry.action == NH_GROUP) && nh_ecmp) begin
        // ECMP next hop (rule 5e2): the member chosen by the hash; the packet editor takes the
        // edits of the member's next hop.
        if (!ecmp_valid || ecmp_empty) begin
          dec_rules = res_drop(routed_base, DROP_GROUP_EMPTY);
        end else if (32'(ecmp_choice.port) == CPU_PORT) begin
          dec_rules = res_trap(routed_base, TRAP_NEXTHOP, ita_port_t'(CPU_PORT));
        end else if (ecmp_port_empty) begin
          dec_rules = res_drop(routed_base, DROP_GROUP_EMPTY);
        end else if (!ecmp_port_enabled) begin
          dec_rules = res_drop(routed_base, DROP_EGRESS_DISABLED);
        end else begin
          dec_rules                = res_forward(routed_base, ecmp_port, last.vlan_queue);
          dec_rules.edit.l3_routed = 1'b1;
          dec_rules.edit.nexthop   = ecmp_choice.nexthop;
        end
      end else if (nh_entry.action == NH_GROUP) begin
        // The group's list gives the ports, queues and edits of the copies; an NH_GROUP entry
        // names its group in the low bits of its destination-MAC field. The decision keeps
        // the routed flag and the next-hop index, and no VLAN or MPLS edit of its own.
        dec_rules = res_group(routed_base, nh_entry.dmac[MCAST_GROUP_W-1:0], last.vlan_queue);
        dec_rules.edit.l3_routed = 1'b1;
        dec_rules.edit.nexthop = rsp_f.nexthop;
      end else if (nh_entry.action != NH_FORWARD) begin
        dec_rules = res_drop(routed_base, DROP_NEXTHOP);
      end else if (32'(nh_entry.port) == CPU_PORT) begin
        dec_rules = res_trap(routed_base, TRAP_NEXTHOP, ita_port_t'(CPU_PORT));
      end else if (nh_port_empty) begin
        dec_rules = res_drop(routed_base, DROP_GROUP_EMPTY);
      end else if (!nh_port_enabled) begin
        // A port past the CPU port reads as disabled (its enable bit is zero).
        dec_rules = res_drop(routed_base, DROP_EGRESS_DISABLED);
      end else begin
        dec_rules                 = res_forward(routed_base, nh_port, last.vlan_queue);
        dec_rules.edit.l3_routed  = 1'b1;
        dec_rules.edit.nexthop    = rsp_f.nexthop;
        dec_rules.edit.vlan_op    = nh_entry.vlan_op;
        dec_rules.edit.vlan_vid   = nh_entry.vlan_vid;
        dec_rules.edit.mpls_op    = nh_entry.mpls_op;
        dec_rules.edit.mpls_label = nh_entry.label0;
      end
    end
  end

  assign o_push = early_exit || valid_r[LONG-1];
  assign o_dec  = early_exit ? i_dec : dec_f;

  // Trace tap: the route response and next-hop entry of a traced frame that looked up.
  logic           trace_lpm_take;
  ita_trace_lpm_t trace_lpm_r;

  assign trace_lpm_take = valid_r[LONG-1] && last.dec.trace && last.route.routed
                       && (last.route.trap == TRAP_NONE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_lpm_r.valid <= 1'b0;
    end else begin
      trace_lpm_r.valid <= trace_lpm_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trace_lpm_take) begin
      trace_lpm_r.tag       <= last.dec.tag;
      trace_lpm_r.hit       <= rsp_f.hit;
      trace_lpm_r.nexthop   <= rsp_f.hit ? rsp_f.nexthop : '0;
      trace_lpm_r.nh_action <= rsp_f.hit ? nh_entry.action : NH_DROP;
      trace_lpm_r.nh_port   <= rsp_f.hit ? nh_entry.port : '0;
    end
  end

  assign o_trace_lpm = trace_lpm_r;

  // The packet editor reads the MAC, the second label and mpls_two by the next-hop index.
  logic unused_nh;
  assign unused_nh = ^{nh_entry.dmac, nh_entry.label1, nh_entry.mpls_two, nh_entry.vlan_tpid,
                      nh_entry.vlan_pcp, nh_entry.vlan_dei, nh_entry.mpls_tc,
                      nh_entry.mpls_ttl_set, nh_entry.mpls_ttl};

  // Trace tap: the load-balancing choices of a traced frame's decision (load-balancing
  // chapter, "Trace"), from stage F's registers or, at the early exit, from the bridged merge,
  // in two register stages: the second selects the destination port's LAG choice.
  // Stage F: the ECMP choice of rule 5e2, and the LAG group of the port the rule named (the
  // chosen ECMP member's, or an NH_FORWARD next hop's), none that is the CPU port.
  logic                                     f_routed;
  logic                                     f_ecmp;
  logic                                     f_ecmp_chosen;
  logic                                     f_nh_fwd;
  res_lag_dst_t                             f_lag_dst;
  // Stage 1 of the tap (loaded with the decision's push), stage 2 the tap register.
  ita_trace_lb_t                            lb1_nxt;
  res_lag_dst_t                             lb1_dst_nxt;
  logic                                     lb1_valid_r;
  ita_trace_lb_t                            lb1_r;
  res_lag_dst_t                             lb1_dst_r;
  ita_lag_trace_entry_t [CFG.num_ports-1:0] lb1_tmap_r;
  logic                 [  PORT_VALUES-1:0] lb1_empty_r;
  logic                                     trace_lb_take;
  logic                                     trace_lb_valid_r;
  ita_trace_lb_t                            trace_lb_r;

  assign f_routed      = last.route.routed && !vlan_filtered && (last.route.trap == TRAP_NONE)
                      && rsp_f.hit;
  assign f_ecmp = f_routed && (nh_entry.action == NH_GROUP) && nh_ecmp;
  assign f_ecmp_chosen = f_ecmp && ecmp_valid && !ecmp_empty;
  assign f_nh_fwd = f_routed && (nh_entry.action == NH_FORWARD);
  assign f_lag_dst.port = f_ecmp ? ecmp_choice.port : nh_entry.port;
  assign f_lag_dst.named = (f_ecmp_chosen || f_nh_fwd) && (32'(f_lag_dst.port) != CPU_PORT);

  // Stage 1: the hash and the ECMP choice, the destination port whose LAG choice is taken and
  // the frame's maps, from the early exit or stage F (selected by stage F's valid register); a
  // routed frame's choices replace the bridged ones.
  always_comb begin
    lb1_nxt = '0;
    if (!valid_r[LONG-1]) begin
      lb1_nxt.tag  = i_dec.tag;
      lb1_nxt.hash = i_hash;
      lb1_dst_nxt  = i_lag_dst;
    end else if (last.route.routed && !vlan_filtered) begin
      lb1_nxt.tag         = last.dec.tag;
      lb1_nxt.hash        = last.hash;
      lb1_nxt.ecmp        = f_ecmp;
      lb1_nxt.ecmp_chosen = f_ecmp_chosen;
      lb1_nxt.ecmp_group  = f_ecmp ? rsp_f.nexthop : '0;
      lb1_nxt.ecmp_member = f_ecmp_chosen ? TRACE_ECMP_MEMBER_W'(ecmp_member_idx) : '0;
      lb1_dst_nxt         = f_lag_dst;
    end else begin
      lb1_nxt.tag  = last.dec.tag;
      lb1_nxt.hash = last.hash;
      lb1_dst_nxt  = last.lag_dst;
    end
  end

  // The two exits never fall in one cycle, so a valid stage F selects F's values: the tap
  // adds no load to the early-exit select, which is on the decision's path.
  assign trace_lb_take = valid_r[LONG-1] ? last.dec.trace
                                         : (i_valid && !i_route.routed && !(|valid_r) && i_dec.trace);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lb1_valid_r      <= 1'b0;
      trace_lb_valid_r <= 1'b0;
    end else begin
      lb1_valid_r      <= trace_lb_take;
      trace_lb_valid_r <= lb1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (trace_lb_take) begin
      lb1_r       <= lb1_nxt;
      lb1_dst_r   <= lb1_dst_nxt;
      lb1_tmap_r  <= valid_r[LONG-1] ? last.lag_tmap : i_lag_tmap;
      lb1_empty_r <= valid_r[LONG-1] ? last.lag.empty : i_lag.empty;
    end
  end

  // Stage 2: the LAG choice of the port, from its entry of the trace map (zero past the MAC
  // ports).
  localparam int unsigned TMAP_W = $bits(ita_lag_trace_entry_t);
  logic           [PORT_VALUES-1:0][TMAP_W-1:0] lb1_tmap_pad;
  res_lag_trace_t                               lb2_lag;

  assign lb1_tmap_pad = (PORT_VALUES * TMAP_W)'(lb1_tmap_r);
  assign lb2_lag = res_lag_trace(
      ita_lag_trace_entry_t'(lb1_tmap_pad[lb1_dst_r.port]),
      lb1_empty_r[lb1_dst_r.port],
      lb1_dst_r.named
  );

  always_ff @(posedge i_clk) begin
    if (lb1_valid_r) begin
      trace_lb_r <= lb1_r;
      {trace_lb_r.lag, trace_lb_r.lag_chosen, trace_lb_r.lag_group, trace_lb_r.lag_member} <=
          lb2_lag;
    end
  end

  always_comb begin
    o_trace_lb       = trace_lb_r;
    o_trace_lb.valid = trace_lb_valid_r;
  end

  // The member entry's enable bit is known set for a chosen member; the sweep is short next to
  // any configuration step; the tap's valid is its own register.
  logic unused_ecmp;
  assign unused_ecmp = ^{ecmp_choice.enable, ecmp_ready, trace_lb_r.valid, lb1_r.valid,
                        lb1_r.lag, lb1_r.lag_chosen, lb1_r.lag_group, lb1_r.lag_member};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // The route response arrives exactly for the routed frames that looked their route up.
  property p_rsp_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_lpm_rsp_valid == (valid_r[RSP_STAGE] && stage_r[RSP_STAGE].route.routed
                        && (stage_r[RSP_STAGE].route.trap == TRAP_NONE));
  endproperty
  a_rsp_aligned :
  assert property (p_rsp_aligned)
  else $error("%m: route response out of step with the routed path");

  property p_rsp_at_f;
    @(posedge i_clk) disable iff (!i_rst_n)
    valid_r[LONG-1] && last.route.routed && (last.route.trap == TRAP_NONE) |-> rsp_valid_r[RSP_TO_F-1];
  endproperty
  a_rsp_at_f :
  assert property (p_rsp_at_f)
  else $error("%m: routed frame at stage F without its route response");

  property p_one_exit;
    @(posedge i_clk) disable iff (!i_rst_n) !(early_exit && valid_r[LONG-1]);
  endproperty
  a_one_exit :
  assert property (p_one_exit)
  else $error("%m: early exit and routed merge in one cycle");

  // The tap takes exactly the traced decisions that are pushed.
  property p_trace_lb_take;
    @(posedge i_clk) disable iff (!i_rst_n) trace_lb_take == (o_push && o_dec.trace);
  endproperty
  a_trace_lb_take :
  assert property (p_trace_lb_take)
  else $error("%m: load-balancing tap out of step with the traced decisions");

  property p_routed_forward;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_push && o_dec.edit.l3_routed |-> (o_dec.action == ACT_FORWARD);
  endproperty
  a_routed_forward :
  assert property (p_routed_forward)
  else $error("%m: l3_routed on a decision that is not a forward");
`endif

endmodule
