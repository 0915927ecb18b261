// ita_action_resolver: turns each parse result into one forwarding decision, in order.
// Stage A (the accept cycle) builds the exact-match keys {VID, MAC} (VID of the outer tag, or
// the ingress port's default VID) and the route lookup key, and evaluates the rules that need
// no lookup: CPU inject bypass, ingress port disabled, malformed, the drops of routed frames
// past the parse depth or with a bad IPv4 checksum, invalid source MAC, and the
// routing checks (ita_res_l3). A packet that passes the first four issues one exact-match
// request, a routed frame that passes the routing checks one route lookup; every packet enters
// a context delay line of EM_LATENCY + 1 stages that meets the exact-match response. The
// bridged merge applies the destination-lookup rules (a group entry, flooding by the miss
// policy) and issues a learn request; the routed path (ita_res_route) meets the route response
// and the next-hop entry. The VLAN table (ita_vlan_table) is read in the accept cycle in
// parallel with the exact-match request; its entry meets the response at the bridged merge
// (ingress filter, per-VLAN learning, flood domain). A forward of rule 5 or 6 gets a mirror
// copy (rule 10) at the merge that decides it; the ternary ACL's result then changes a decision
// of rules 5 and 6 (ita_res_acl_merge, rule 11) before the decision register.
// Latency: 6 cycles from the parse-result transfer to o_dec_valid (empty FIFO: the decision goes
// into its output register) for a packet that exits at the bridged merge, LPM_LATENCY + 6 for a
// routed frame and for any packet behind one in the routed path. One packet per cycle.
// Handshakes: parse results valid/ready with o_parse_ready registered, high while a credit
// (a free FIFO entry not claimed by a packet in flight) is left; exact match and route lookup
// valid only; the lookup commits (learn, source hit bit, ACL hit) register pulses after the
// packet's end, none for a packet cut by a port reset (ita_res_commit_hold; their receivers take
// every one); decisions valid/ready from the FIFO; next-hop table access pulses.
module ita_action_resolver
  import ita_pkg::*;
  import ita_lpm_pkg::*;
  import ita_res_pkg::*;
  import ita_lb_pkg::*;
  import ita_acl_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    // core bus at the parser's input (packet ends, for the commit hold)
    input  logic                                i_bus_take,
    input  ita_bus_side_t                       i_bus_side,
    // parse results from the parser
    input  logic                                i_parse_valid,
    output logic                                o_parse_ready,    // registered, credit based
    input  ita_parse_result_t                   i_parse,
    // exact-match lookup
    output logic                                o_em_req_valid,
    output ita_em_req_t                         o_em_req,
    input  logic                                i_em_rsp_valid,
    input  ita_em_rsp_t                         i_em_rsp,
    output logic                                o_learn_valid,
    output ita_learn_req_t                      o_learn,
    output logic                                o_hit_set_valid,  // source hit bit commit
    output logic              [MAC_INDEX_W-1:0] o_hit_set_index,
    // route lookup
    output logic                                o_lpm_req_valid,
    output ita_lpm_req_t                        o_lpm_req,
    input  logic                                i_lpm_rsp_valid,
    input  ita_lpm_rsp_t                        i_lpm_rsp,
    // ternary ACL result, one per accepted parse result, at the bridged merge
    input  logic                                i_acl_valid,
    input  ita_acl_result_t                     i_acl,
    output logic                                o_acl_hit_valid,  // rule hit commit
    output logic              [ ACL_RULE_W-1:0] o_acl_hit_rule,
    output ita_len_t                            o_acl_hit_bytes,
    // configuration (core clock, quasi-static)
    input  ita_port_cfg_t     [         NA-1:0] i_port_cfg,
    input  ita_miss_policy_e                    i_miss_policy,
    input  ita_mcast_cfg_t                      i_mcast_cfg,
    input  ita_mac_t          [         NA-1:0] i_router_mac,
    input  ita_l3_cfg_t                         i_l3_cfg,
    input  ita_vlan_cfg_t                       i_vlan_cfg,
    input  ita_hash_cfg_t                       i_hash_cfg,
    // next-hop and VLAN table access
    input  ita_tbl_req_t                        i_tbl_req,
    output ita_tbl_rsp_t                        o_tbl_rsp,
    output ita_tbl_rsp_t                        o_vlan_tbl_rsp,
    output ita_tbl_rsp_t                        o_ecmp_tbl_rsp,   // ECMP group and bucket tables
    output logic                                o_nh_ready,
    // next-hop reads of the packet editor (entry three cycles after the request)
    input  logic                                i_ed_rd_valid,
    input  logic              [  NEXTHOP_W-1:0] i_ed_rd_index,
    output ita_nexthop_t                        o_ed_entry,
    // VLAN table reads of the packet editor (entry three cycles after the request)
    input  logic                                i_ed_vlan_rd,
    input  ita_vid_t                            i_ed_vlan_vid,
    output ita_vlan_entry_t                     o_ed_vlan_entry,
    // decisions to the queue manager
    output logic                                o_dec_valid,
    input  logic                                i_dec_ready,
    output ita_decision_t                       o_dec,
    // trace taps to the packet tracer (registered)
    output ita_trace_em_t                       o_trace_em,
    output ita_trace_lpm_t                      o_trace_lpm,
    output ita_trace_lb_t                       o_trace_lb
);

  localparam int unsigned EM_LAT = RES_EM_LATENCY;
  localparam int unsigned LAST = EM_LAT;  // delay-line stage that meets the response
  localparam int unsigned STAGES = EM_LAT + 1;
  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);
  localparam int unsigned NUM_MAC = CFG.num_ports;
  localparam int unsigned QPP = CFG.queues_per_port;
  localparam int unsigned QUEUE_SHIFT = 3 - $clog2(QPP);  // PCP is 3 bits
  localparam int unsigned CREDIT_W = $clog2(DEC_FIFO_DEPTH + 1);
  // Accept to the same credit usable again, routed frame: the routed path, the push register,
  // the FIFO's RAM path, the pop and the counter's register.
  localparam int unsigned CREDIT_LOOP = lpm_latency(CFG) + 11;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (DEC_FIFO_DEPTH < CREDIT_LOOP) begin : g_check_fifo
    $error(
        "%m: DEC_FIFO_DEPTH (%0d) below the credit loop of %0d cycles", DEC_FIFO_DEPTH, CREDIT_LOOP
    );
  end

  // Configuration of a port; an index past the CPU port reads as a disabled port.
  function automatic ita_port_cfg_t port_cfg(ita_port_cfg_t [NA-1:0] cfgs, ita_port_t port);
    return (32'(port) < NA) ? cfgs[port] : '0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Stage A: accept, keys, rules without lookup
  // ------------------------------------------------------------------------------------------

  logic                            accept;
  logic                            credit_available;
  logic             [CREDIT_W-1:0] credits;
  logic                            dec_pop;
  ita_port_cfg_t                   src_cfg;
  logic                            outer_tagged;
  ita_vid_t                        vid;
  logic                            inject_invalid;
  logic                            smac_invalid;
  res_ctx_t                        ctx_a;
  res_route_ctx_t                  route_a;
  logic                            lpm_lookup_a;
  ita_lpm_req_t                    lpm_req_a;
  res_flood_ctx_t                  flood_a;
  res_mirror_ctx_t                 mirror_a;
  ita_flood_group_t                src_flood_group;
  logic                            mirror_port_enabled;
  ita_drop_reason_e                l3_pre_drop;  // routed frames: parse depth, IPv4 checksum

  assign accept        = i_parse_valid && o_parse_ready;
  assign o_parse_ready = credit_available;

  // A credit is a decision-FIFO entry: taken when a packet enters, returned when its decision
  // leaves the FIFO, so the FIFO never overflows and the pipeline never stalls.
  ita_credit_counter #(
      .MAX(DEC_FIFO_DEPTH)
  ) u_credits (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_take     (accept),
      .i_return   (dec_pop),
      .o_available(credit_available),
      .o_credits  (credits)
  );

  assign src_cfg = port_cfg(i_port_cfg, i_parse.src_port);
  assign outer_tagged = i_parse.presence[PRES_VLAN0];
  assign vid = outer_tagged ? i_parse.vlan[0].vid : src_cfg.default_vid;
  assign inject_invalid = (32'(i_parse.inject.dst_port) > CPU_PORT)
                       || (32'(i_parse.inject.queue_id) >= QPP);
  // Group bit (least significant bit of the first byte) or the all-zero address.
  assign smac_invalid = i_parse.smac[MAC_W-8] || (i_parse.smac == '0);

  // Flood target and mirror settings under the configuration of the accept cycle.
  assign src_flood_group = (32'(i_parse.src_port) < NA) ? i_mcast_cfg.flood_group[i_parse.src_port]
                         : '0;
  assign mirror_port_enabled = (32'(i_mcast_cfg.mirror_port) < NA)
                            && i_port_cfg[i_mcast_cfg.mirror_port].enable;

  always_comb begin
    flood_a = '0;
    flood_a.miss_flood = (i_miss_policy == MISS_FLOOD)
                      || (i_mcast_cfg.bcast_flood && (i_parse.dmac == '1));
    unique case (i_mcast_cfg.flood_mode)
      FLOOD_PORT: begin
        flood_a.mcast = src_flood_group.enable;
        flood_a.group = src_flood_group.group;
      end
      default: begin
        flood_a.mcast = 1'b0;
      end
    endcase
    // A flood without a group stays inside the frame's VLAN with 802.1Q bridging, and always
    // in FLOOD_VLAN mode.
    flood_a.vlan = i_vlan_cfg.enable || (i_mcast_cfg.flood_mode == FLOOD_VLAN);
    mirror_a = '0;
    mirror_a.ok = i_mcast_cfg.mirror_enable && mirror_port_enabled;
    mirror_a.ingress = (32'(i_parse.src_port) < NA) && i_mcast_cfg.mirror_ingress[i_parse.src_port];
    mirror_a.port = i_mcast_cfg.mirror_port;
  end

  // Rules in priority order: bypass, ingress port disabled, malformed, routed-frame drops,
  // invalid source MAC.
  always_comb begin
    ctx_a               = '0;
    ctx_a.src_port      = i_parse.src_port;
    ctx_a.tag           = i_parse.tag;
    ctx_a.frame_len     = i_parse.frame_len;
    ctx_a.trace         = i_parse.inject.trace;
    ctx_a.bypass_port   = i_parse.inject.dst_port;
    ctx_a.bypass_queue  = i_parse.inject.queue_id;
    ctx_a.learn_key.vid = vid;
    ctx_a.learn_key.mac = i_parse.smac;
    ctx_a.presence      = i_parse.presence;
    ctx_a.pre           = RES_PRE_DROP;
    ctx_a.pre_drop      = DROP_NONE;
    // Inject metadata is meaningful only on a frame from the CPU port.
    if (i_parse.inject.injected && i_parse.inject.bypass) begin
      ctx_a.pre      = inject_invalid ? RES_PRE_DROP : RES_PRE_BYPASS;
      ctx_a.pre_drop = inject_invalid ? DROP_INJECT_INVALID : DROP_NONE;
    end else if (!src_cfg.enable || i_parse.inject.src_port_invalid) begin
      // An injection that named a port past the CPU port arrives as the CPU port's, marked.
      ctx_a.pre_drop = DROP_PORT_DISABLED;
    end else if (i_parse.rx_error) begin
      // No lookup: an errored frame neither learns nor sets a hit bit.
      ctx_a.pre_drop = DROP_RX_ERROR;
    end else if (i_parse.malformed) begin
      ctx_a.pre_drop = DROP_MALFORMED;
    end else if (l3_pre_drop != DROP_NONE) begin
      ctx_a.pre_drop = l3_pre_drop;
    end else if (smac_invalid) begin
      ctx_a.pre_drop = DROP_SMAC_INVALID;
    end else begin
      ctx_a.pre = RES_PRE_LOOKUP;
    end
    ctx_a.tag          = i_parse.tag;
    ctx_a.route        = route_a;
    ctx_a.flood        = flood_a;
    ctx_a.mirror       = mirror_a;
    ctx_a.learn_enable = (ctx_a.pre == RES_PRE_LOOKUP) && src_cfg.learn_enable;
    ctx_a.move_trap    = src_cfg.move_trap;
    ctx_a.vlan_enable  = i_vlan_cfg.enable;
    // The configuration a packet is decided under is the one of its accept cycle.
    ctx_a.miss_trap    = (i_miss_policy == MISS_TRAP);
    for (int unsigned port = 0; port < NA; port++) begin
      ctx_a.egress_enable[port] = i_port_cfg[port].enable;
    end
    // Queue from the outer tag's PCP, scaled to the port's queues; untagged frames use 0.
    ctx_a.vlan_queue = outer_tagged ? ita_queue_t'(i_parse.vlan[0].pcp >> QUEUE_SHIFT) : '0;
    // Edit offsets: the L3 header, and the first byte after the Ethernet header and tags.
    if (i_parse.presence[PRES_IPV4]) begin
      ctx_a.off_l3 = i_parse.hdr_offset[PRES_IPV4];
    end else if (i_parse.presence[PRES_IPV6]) begin
      ctx_a.off_l3 = i_parse.hdr_offset[PRES_IPV6];
    end
    ctx_a.off_after_l2 = ita_offset_t'(ETH_HDR_BYTES)
                       + (i_parse.presence[PRES_VLAN0] ? ita_offset_t'(VLAN_TAG_BYTES) : '0)
                       + (i_parse.presence[PRES_VLAN1] ? ita_offset_t'(VLAN_TAG_BYTES) : '0);
  end

  // The learn limit is the exact-match engine's.
  // The mirror queue is the replicator's.
  logic unused_src_cfg;
  assign unused_src_cfg = ^{src_cfg.learn_limit, i_mcast_cfg.mirror_queue};

  // Routing checks of rule 5 (router MAC, family, router address, TTL, IPv4 options).
  ita_res_l3 #(
      .CFG(CFG)
  ) u_l3 (
      .i_parse     (i_parse),
      .i_lookup    (ctx_a.pre == RES_PRE_LOOKUP),
      .i_router_mac(i_router_mac),
      .i_l3_cfg    (i_l3_cfg),
      .o_route     (route_a),
      .o_pre_drop  (l3_pre_drop),
      .o_lkp_valid (lpm_lookup_a),
      .o_lkp       (lpm_req_a)
  );

  // The route lookup request of a routed frame that passed rules 5a to 5c.
  logic         lpm_req_valid_r;
  ita_lpm_req_t lpm_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lpm_req_valid_r <= 1'b0;
    end else begin
      lpm_req_valid_r <= accept && lpm_lookup_a;
    end
  end

  // The request's data loads with every accepted packet, not only with a lookup: its enable
  // then skips the routing checks (the deepest logic of the accept cycle), and the route
  // lookup engine reads the data only with the valid.
  always_ff @(posedge i_clk) begin
    if (accept) begin
      lpm_req_r <= lpm_req_a;
    end
  end

  assign o_lpm_req_valid = lpm_req_valid_r;
  assign o_lpm_req       = lpm_req_r;

  // Only a packet that reaches the lookup rules looks up: a bypassed or early-dropped packet
  // leaves the table, its hit bits and the learn queue alone.
  logic        em_req_valid_r;
  ita_em_req_t em_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      em_req_valid_r <= 1'b0;
    end else begin
      em_req_valid_r <= accept && (ctx_a.pre == RES_PRE_LOOKUP);
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      em_req_r.dst_key.vid <= vid;
      em_req_r.dst_key.mac <= i_parse.dmac;
      em_req_r.src_key.vid <= vid;
      em_req_r.src_key.mac <= i_parse.smac;
      em_req_r.src_port    <= i_parse.src_port;
    end
  end

  assign o_em_req_valid = em_req_valid_r;
  assign o_em_req       = em_req_r;

  // ------------------------------------------------------------------------------------------
  // Context delay line (stage 0 is in step with the request, stage LAST with the response)
  // ------------------------------------------------------------------------------------------

  logic     [STAGES-1:0] ctx_valid_r;
  res_ctx_t [STAGES-1:0] ctx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else begin
      ctx_valid_r <= {ctx_valid_r[STAGES-2:0], accept};
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      ctx_r[0] <= ctx_a;
    end
  end

  for (genvar stage = 1; stage < STAGES; stage++) begin : g_delay
    always_ff @(posedge i_clk) begin
      if (ctx_valid_r[stage-1]) begin
        ctx_r[stage] <= ctx_r[stage-1];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // VLAN table: read at the accept, entry at A + 3, delayed to the bridged merge
  // ------------------------------------------------------------------------------------------

  localparam int unsigned VLAN_RD_LATENCY = 3;
  localparam int unsigned VLAN_DELAY = LAST + 1 - VLAN_RD_LATENCY;

  ita_vlan_entry_t                  vlan_rd;
  ita_vlan_entry_t [VLAN_DELAY-1:0] vlan_d_r;
  logic                             vlan_ready;

  ita_vlan_table #(
      .CFG(CFG)
  ) u_vlan_table (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_rd_valid   (accept),
      .i_rd_vid     (vid),
      .o_entry      (vlan_rd),
      .i_ed_rd_valid(i_ed_vlan_rd),
      .i_ed_rd_vid  (i_ed_vlan_vid),
      .o_ed_entry   (o_ed_vlan_entry),
      .i_tbl_req    (i_tbl_req),
      .o_tbl_rsp    (o_vlan_tbl_rsp),
      .o_ready      (vlan_ready)
  );

  // Stage LAST - VLAN_DELAY of the context delay line holds the packet whose entry is out.
  always_ff @(posedge i_clk) begin
    if (ctx_valid_r[LAST-VLAN_DELAY]) vlan_d_r[0] <= vlan_rd;
  end

  for (genvar d = 1; d < VLAN_DELAY; d++) begin : g_vlan_delay
    always_ff @(posedge i_clk) begin
      if (ctx_valid_r[LAST-VLAN_DELAY+d]) vlan_d_r[d] <= vlan_d_r[d-1];
    end
  end

  // The sweep is short next to any configuration step; reads during it see no member.
  logic unused_vlan_ready;
  assign unused_vlan_ready = vlan_ready;


  // ------------------------------------------------------------------------------------------
  // Flow hash and link aggregation (load-balancing chapter): the hash at A + 2, every LAG
  // group's member choice, and the destination-port map at the bridged merge
  // ------------------------------------------------------------------------------------------

  localparam int unsigned HASH_LATENCY = 2;
  localparam int unsigned LAG_LATENCY = 3;

  if (HASH_LATENCY + LAG_LATENCY != STAGES) begin : g_check_lag_align
    $error("%m: the LAG map does not meet the bridged merge");
  end

  logic                               hash_x_valid;
  ita_hash_t                          hash_x;
  logic                               hash_m_valid;
  ita_hash_t                          hash_m;
  ita_lag_map_t                       lag_m;
  ita_lag_trace_entry_t [NUM_MAC-1:0] lag_tmap_m;  // the packet trace's per-port LAG choices
  ita_tbl_rsp_t                       ecmp_tbl_rsp;
  ita_tbl_rsp_t                       lag_tbl_rsp;

  ita_flow_hash #(
      .LATENCY(HASH_LATENCY)
  ) u_flow_hash (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(accept),
      .i_parse(i_parse),
      .i_vid  (vid),
      .i_cfg  (i_hash_cfg),
      .o_valid(hash_x_valid),
      .o_hash (hash_x)
  );

  // Stage 1 of the delay line holds the packet whose hash is out; stage 3 the one whose map is
  // built.
  ita_lag_select #(
      .CFG(CFG)
  ) u_lag (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (hash_x_valid),
      .i_hash         (hash_x),
      .i_src_port     (ctx_r[HASH_LATENCY-1].src_port),
      .i_disable      (i_hash_cfg.lag_disable),
      .i_egress_enable(ctx_r[STAGES-2].egress_enable),
      .o_valid        (hash_m_valid),
      .o_hash         (hash_m),
      .o_map          (lag_m),
      .o_trace_map    (lag_tmap_m),
      .i_tbl_req      (i_tbl_req),
      .o_tbl_rsp      (lag_tbl_rsp)
  );

  // One access is open at a time to the two multipath table owners.
  assign o_ecmp_tbl_rsp = lag_tbl_rsp.valid ? lag_tbl_rsp : ecmp_tbl_rsp;

  // ------------------------------------------------------------------------------------------
  // Merge stage: lookup rules, queue, reasons, learning
  // ------------------------------------------------------------------------------------------

  res_ctx_t      ctx_m;
  logic          ctx_m_valid;
  logic          dst_is_cpu;
  logic          dst_is_src;
  logic          dst_enabled;
  ita_decision_t dec_m;

  assign ctx_m       = ctx_r[LAST];
  assign ctx_m_valid = ctx_valid_r[LAST];
  // A member port of a LAG group stands for the group's chosen member (the CPU port never is
  // one); the map gives its port, egress enable, empty group and the ingress group.
  logic      dst_empty;
  ita_port_t dst_resolved;

  assign dst_is_cpu   = (32'(i_em_rsp.dst_port) == CPU_PORT);
  assign dst_is_src   = lag_m.same_src[i_em_rsp.dst_port];
  assign dst_empty    = lag_m.empty[i_em_rsp.dst_port];
  // A port past the CPU port reads as disabled (its enable bit is zero in the context).
  assign dst_enabled  = lag_m.enabled[i_em_rsp.dst_port];
  assign dst_resolved = lag_m.port[i_em_rsp.dst_port];

  // The port enables reach the merge in the LAG map, built from delay-line stage 3.
  logic unused_ctx_enable;
  assign unused_ctx_enable = ^ctx_m.egress_enable;

  // The source address is in the table on another port (a static entry included); the
  // member ports of one LAG group count as one port.
  logic station_move;

  assign station_move = i_em_rsp.src_hit && !lag_m.same_src[i_em_rsp.src_port];

  // 802.1Q: the frame's VLAN entry at the merge; the ingress filter and per-VLAN learning.
  ita_vlan_entry_t                     vlan_m;
  logic            [(1 << PORT_W)-1:0] vlan_member_pad;  // member set, zero past the CPU port
  logic                                vlan_filtered;
  logic                                vlan_learn_ok;

  assign vlan_m          = vlan_d_r[VLAN_DELAY-1];
  assign vlan_member_pad = (1 << PORT_W)'(vlan_m.member);
  assign vlan_filtered   = ctx_m.vlan_enable && !vlan_member_pad[ctx_m.src_port];
  assign vlan_learn_ok   = !ctx_m.vlan_enable || (vlan_m.learn && !vlan_filtered);

  // The untagged set is the packet editor's (egress copy).
  logic unused_vlan_untagged;
  assign unused_vlan_untagged = ^vlan_m.untagged;

  // Forward to a port and queue, trap to the CPU port's queue 0, or drop (port and queue 0).
  function automatic ita_decision_t set_forward(ita_decision_t dec, ita_port_t port,
                                                ita_queue_t queue);
    return res_forward(dec, port, queue);
  endfunction

  function automatic ita_decision_t set_trap(ita_decision_t dec, ita_trap_reason_e reason);
    return res_trap(dec, reason, ita_port_t'(CPU_PORT));
  endfunction

  function automatic ita_decision_t set_drop(ita_decision_t dec, ita_drop_reason_e reason);
    return res_drop(dec, reason);
  endfunction

  // Rules in priority order after the pre-lookup ones: station-move trap, destination hit on a
  // group entry, on the ingress port, on the CPU port, on a disabled port, plain hit; a miss
  // floods (broadcast with bcast_flood, or MISS_FLOOD), traps (MISS_TRAP) or drops (MISS_DROP
  // and the undefined value). Then rule 10: the mirror copy of a forward.
  ita_decision_t dec_rules;
  logic          mirror_want;

  assign mirror_want = (ctx_m.pre == RES_PRE_LOOKUP)
                    && (ctx_m.mirror.ingress || (i_em_rsp.dst_hit && i_em_rsp.dst_mirror));
  assign dec_m = res_mirror(dec_rules, mirror_want, ctx_m.mirror, ita_port_t'(CPU_PORT));

  always_comb begin
    dec_rules                   = '0;
    dec_rules.tag               = ctx_m.tag;
    dec_rules.action            = ACT_DROP;
    dec_rules.src_port          = ctx_m.src_port;
    dec_rules.tag               = ctx_m.tag;
    dec_rules.frame_len         = ctx_m.frame_len;
    dec_rules.drop_reason       = DROP_NONE;
    dec_rules.trap_reason       = TRAP_NONE;
    dec_rules.trace             = ctx_m.trace;
    dec_rules.edit.vlan_op      = VLAN_OP_NONE;
    dec_rules.edit.mpls_op      = MPLS_OP_NONE;
    dec_rules.edit.presence     = ctx_m.presence;
    dec_rules.edit.off_l3       = ctx_m.off_l3;
    dec_rules.edit.off_after_l2 = ctx_m.off_after_l2;
    if (ctx_m.pre == RES_PRE_BYPASS) begin
      dec_rules = set_forward(dec_rules, ctx_m.bypass_port, ctx_m.bypass_queue);
    end else if (ctx_m.pre != RES_PRE_LOOKUP) begin
      dec_rules = set_drop(dec_rules, ctx_m.pre_drop);
    end else if (vlan_filtered) begin
      dec_rules = set_drop(dec_rules, DROP_VLAN_FILTER);
    end else if (station_move && ctx_m.move_trap) begin
      dec_rules = set_trap(dec_rules, TRAP_STATION_MOVE);
    end else if (i_em_rsp.dst_hit && i_em_rsp.dst_mcast) begin
      // A group entry: the group's list and its prune flag decide the ports.
      dec_rules = res_group(dec_rules, i_em_rsp.dst_group, ctx_m.vlan_queue);
    end else if (i_em_rsp.dst_hit) begin
      // Same port before the CPU port: a CPU frame to one of its own addresses is dropped.
      if (dst_is_src) begin
        dec_rules = set_drop(dec_rules, DROP_SAME_PORT);
      end else if (dst_is_cpu) begin
        dec_rules = set_trap(dec_rules, TRAP_DMAC_CPU);
      end else if (dst_empty) begin
        dec_rules = set_drop(dec_rules, DROP_GROUP_EMPTY);
      end else if (!dst_enabled) begin
        dec_rules = set_drop(dec_rules, DROP_EGRESS_DISABLED);
      end else begin
        dec_rules = set_forward(dec_rules, dst_resolved, ctx_m.vlan_queue);
      end
    end else if (ctx_m.flood.miss_flood) begin
      dec_rules = res_flood(dec_rules, ctx_m.flood, ctx_m.vlan_queue);
      // One copy per LAG group, to its chosen member, none to the ingress group.
      dec_rules.flood_ports = (ctx_m.flood.vlan ? vlan_m.member : '1) & lag_m.flood_ok[MAX_PORTS:0];
    end else if (ctx_m.miss_trap) begin
      dec_rules = set_trap(dec_rules, TRAP_DMAC_MISS);
    end else begin
      dec_rules = set_drop(dec_rules, DROP_DMAC_MISS);
    end
    // Every forward of the bridging rules carries its VLAN for the egress tagging.
    if ((ctx_m.pre == RES_PRE_LOOKUP) && (dec_rules.action == ACT_FORWARD)) begin
      dec_rules.edit.bridged  = 1'b1;
      dec_rules.edit.vlan_vid = ctx_m.learn_key.vid;
    end
  end

  // Packet trace: the destination port of a unicast destination hit that passed the same-port
  // and CPU-port rules (rule 6d; load-balancing chapter, "Trace"), for the tap of the routed
  // path.
  logic         lag_dst_m;
  res_lag_dst_t lag_dst_port_m;

  assign lag_dst_m = (ctx_m.pre == RES_PRE_LOOKUP) && !vlan_filtered
                  && !(station_move && ctx_m.move_trap) && i_em_rsp.dst_hit
                  && !i_em_rsp.dst_mcast && !dst_is_src && !dst_is_cpu;

  // The tap selects the port's entry of the trace map after the merge (ita_res_route), so the
  // merge only registers the port and the condition.
  assign lag_dst_port_m.named = lag_dst_m;
  assign lag_dst_port_m.port = i_em_rsp.dst_port;

  // Learning: a source miss, or a station move of a non-static entry. The request, the source
  // hit and the ACL hit wait for the packet's end on the bus and are dropped for a packet cut
  // by a port reset.
  logic           learn_nxt;
  ita_learn_req_t learn_m;

  assign learn_m.key = ctx_m.learn_key;
  assign learn_m.port = ctx_m.src_port;
  assign learn_nxt = ctx_m_valid && ctx_m.learn_enable && vlan_learn_ok
                  && (!i_em_rsp.src_hit || (station_move && !i_em_rsp.src_static));

  // Every learn is offered; the engine filters, queues or counts it as lost.
  ita_res_commit_hold #(
      .CFG         (CFG),
      .MERGE_STAGES(STAGES)
  ) u_commit_hold (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_bus_take     (i_bus_take),
      .i_bus_side     (i_bus_side),
      .i_merge_valid  (ctx_m_valid),
      .i_merge_tag    (ctx_m.tag),
      .i_learn_valid  (learn_nxt),
      .i_learn        (learn_m),
      .i_src_hit      (i_em_rsp_valid && i_em_rsp.src_hit),
      .i_src_index    (i_em_rsp.src_index),
      .i_acl_valid    (i_acl_valid),
      .i_acl          (i_acl),
      .i_frame_len    (ctx_m.frame_len),
      .o_learn_valid  (o_learn_valid),
      .o_learn        (o_learn),
      .o_hit_set_valid(o_hit_set_valid),
      .o_hit_set_index(o_hit_set_index),
      .o_acl_hit_valid(o_acl_hit_valid),
      .o_acl_hit_rule (o_acl_hit_rule),
      .o_acl_hit_bytes(o_acl_hit_bytes)
  );

  // Trace tap: the exact-match response of a frame with the trace flag that looked up.
  ita_trace_em_t trace_em_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_em_r.valid <= 1'b0;
    end else begin
      trace_em_r.valid <= i_em_rsp_valid && ctx_m.trace;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_em_rsp_valid && ctx_m.trace) begin
      trace_em_r.tag <= ctx_m.tag;
      trace_em_r.rsp <= i_em_rsp;
    end
  end

  assign o_trace_em = trace_em_r;

  // ------------------------------------------------------------------------------------------
  // Decision FIFO
  // ------------------------------------------------------------------------------------------

  localparam int unsigned DEC_W = $bits(ita_decision_t);
  localparam int unsigned LONG = lpm_latency(CFG);

  // Routed path: routed frames, and bridged ones behind them, take their decision at stage F;
  // others go into the FIFO from the bridged merge.
  logic                     route_push;
  ita_decision_t            route_dec;
  logic                     dec_push;
  ita_decision_t            dec_push_data;
  logic          [LONG-1:0] route_stage_valid;

  ita_res_route #(
      .CFG(CFG)
  ) u_route (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (ctx_m_valid),
      .i_dec          (dec_m),
      .i_route        (ctx_m.route),
      .i_vlan_queue   (ctx_m.vlan_queue),
      .i_lag          (lag_m),
      .i_mirror       (ctx_m.mirror),
      .i_hash         (hash_m),
      .i_lag_dst      (lag_dst_port_m),
      .i_lag_tmap     (lag_tmap_m),
      .i_lpm_rsp_valid(i_lpm_rsp_valid),
      .i_lpm_rsp      (i_lpm_rsp),
      .o_push         (route_push),
      .o_dec          (route_dec),
      .o_stage_valid  (route_stage_valid),
      .i_ed_rd_valid  (i_ed_rd_valid),
      .i_ed_rd_index  (i_ed_rd_index),
      .o_ed_entry     (o_ed_entry),
      .i_tbl_req      (i_tbl_req),
      .o_tbl_rsp      (o_tbl_rsp),
      .o_nh_ready     (o_nh_ready),
      .o_ecmp_tbl_rsp (ecmp_tbl_rsp),
      .o_trace_lpm    (o_trace_lpm),
      .o_trace_lb     (o_trace_lb)
  );

  // Rule 11: the ACL result of the same packet, in packet order (at most one per credit).
  ita_res_acl_merge #(
      .CFG  (CFG),
      .DEPTH(DEC_FIFO_DEPTH)
  ) u_acl_merge (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_acl_valid(i_acl_valid),
      .i_acl      (i_acl),
      .i_push     (route_push),
      .i_dec      (route_dec),
      .o_push     (dec_push),
      .o_dec      (dec_push_data)
  );

  logic                dec_full;
  logic                dec_almost_full;
  logic                dec_empty;
  logic [CREDIT_W-1:0] dec_count;
  logic [   DEC_W-1:0] dec_head;

  // The FIFO's storage is a RAM: its write register (WR_REG) keeps every macro pin behind a
  // register, while a decision that finds the FIFO empty goes straight into its output
  // register (no decision register in front of the FIFO).
  ita_fifo_sync #(
      .WIDTH (DEC_W),
      .DEPTH (DEC_FIFO_DEPTH),
      .WR_REG(1'b1)
  ) u_dec_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (dec_push),
      .i_data       (dec_push_data),
      .o_full       (dec_full),
      .o_almost_full(dec_almost_full),
      .o_valid      (o_dec_valid),
      .o_data       (dec_head),
      .i_pop        (dec_pop),
      .o_empty      (dec_empty),
      .o_count      (dec_count)
  );

  assign dec_pop = o_dec_valid && i_dec_ready;
  assign o_dec   = ita_decision_t'(dec_head);

  // The credits make these flags redundant for the data path; the assertions use the count.
  logic unused_fifo_flags;
  assign unused_fifo_flags = dec_full ^ dec_almost_full ^ dec_empty;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Every response meets the context of the packet that issued its request.
  property p_response_aligned;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_em_rsp_valid == (ctx_m_valid && (ctx_m.pre == RES_PRE_LOOKUP));
  endproperty
  a_response_aligned :
  assert property (p_response_aligned)
  else $error("%m: lookup response out of step with the context delay line");

  property p_hash_aligned;
    @(posedge i_clk) disable iff (!i_rst_n) hash_m_valid == ctx_m_valid;
  endproperty
  a_hash_aligned :
  assert property (p_hash_aligned)
  else $error("%m: flow hash out of step with the context delay line");

  // One decision per parse result: packets taken and not yet popped are exactly those in the
  // delay line and in the FIFO, and each holds one credit.
  logic [CREDIT_W:0] in_line;

  always_comb begin
    in_line = '0;
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      in_line = in_line + (CREDIT_W + 1)'(ctx_valid_r[stage]);
    end
    for (int unsigned stage = 0; stage < LONG; stage++) begin
      in_line = in_line + (CREDIT_W + 1)'(route_stage_valid[stage]);
    end
  end

  property p_one_decision_per_packet;
    @(posedge i_clk) disable iff (!i_rst_n)
    (CREDIT_W + 1)'(DEC_FIFO_DEPTH) - (CREDIT_W + 1)'(credits)
        == in_line + (CREDIT_W + 1)'(dec_count);
  endproperty
  a_one_decision_per_packet :
  assert property (p_one_decision_per_packet)
  else $error("%m: packets in flight do not match the credits used");

  property p_credit_never_negative;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!accept || (credits != '0)) && (32'(credits) <= DEC_FIFO_DEPTH);
  endproperty
  a_credit_never_negative :
  assert property (p_credit_never_negative)
  else $error("%m: packet accepted without a credit");

  // Exactly one reason for a dropped or trapped decision, none otherwise (but TRAP_MIRROR on a
  // forward mirrored to the CPU port); a group and a flood never together; mirrors on forwards.
  logic push_cpu_mirror;

  assign push_cpu_mirror = (dec_push_data.action == ACT_FORWARD) && dec_push_data.mirror
                        && (32'(dec_push_data.mirror_port) == CPU_PORT);

  property p_one_reason;
    @(posedge i_clk) disable iff (!i_rst_n)
    dec_push |-> ((dec_push_data.action == ACT_DROP) == (dec_push_data.drop_reason != DROP_NONE))
              && (((dec_push_data.action == ACT_TRAP) || push_cpu_mirror)
                  == (dec_push_data.trap_reason != TRAP_NONE))
              && (!push_cpu_mirror || (dec_push_data.trap_reason == TRAP_MIRROR))
              && !(dec_push_data.mcast && dec_push_data.flood)
              && (!(dec_push_data.mcast || dec_push_data.flood || dec_push_data.mirror)
                  || (dec_push_data.action == ACT_FORWARD))
              && (dec_push_data.action != 2'd3);
  endproperty
  a_one_reason :
  assert property (p_one_reason)
  else $error("%m: decision with a missing or extra drop or trap reason");

  property p_parse_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_parse_valid && !o_parse_ready |=> i_parse_valid && $stable(
        i_parse
    );
  endproperty
  a_parse_stable :
  assert property (p_parse_stable)
  else $error("%m: parse result withdrawn or changed while stalled");

  property p_dec_stable;
    @(posedge i_clk) disable iff (!i_rst_n) o_dec_valid && !i_dec_ready |=> o_dec_valid && $stable(
        o_dec
    );
  endproperty
  a_dec_stable :
  assert property (p_dec_stable)
  else $error("%m: decision withdrawn or changed while stalled");

  property p_src_port_range;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (32'(i_parse.src_port) < NA);
  endproperty
  a_src_port_range :
  assert property (p_src_port_range)
  else $error("%m: parse result from port %0d beyond the CPU port", i_parse.src_port);
`endif

endmodule
