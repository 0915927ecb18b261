// ita_lag_select: the link-aggregation groups of the load-balancing chapter ("Link
// aggregation"). Holds every group's member entries (TBL_LAG_GROUP) and buckets
// (TBL_LAG_BUCKET) in flops, chooses for every frame one member per group from its flow hash
// (the bucket's member, else the first enabled member after it), and resolves every value of
// the destination-port field: a member port stands for its group's chosen member; its
// egress enable, an empty group, the ingress port's group and the flood mask come with it;
// for the packet trace, each MAC port's group and its chosen member's index (o_trace_map).
// The per-port group map is recomputed from the member entries after every member write.
// Latency: i_valid, i_hash and i_src_port in cycle X (A+2 of the resolver) give o_valid,
// o_hash, o_map and o_trace_map in X + 3 (the bridged merge); i_egress_enable is taken in X + 2 and
// i_disable in X + 1. A table access is answered two cycles after its request.
// Handshakes: valid only, never stalled; table request and response pulses, one outstanding.
module ita_lag_select
  import ita_pkg::*;
  import ita_lb_pkg::*;
#(
    parameter ita_cfg_t CFG = ITA_CFG_EDGE_SWITCH
) (
    input logic i_clk,
    input logic i_rst_n,
    // frame: its flow hash and ingress port
    input logic i_valid,
    input ita_hash_t i_hash,
    input ita_port_t i_src_port,
    // quasi-static configuration: members disabled by register, port enables of the frame
    input logic [LAG_GROUPS_MAX-1:0][LAG_MEMBERS_MAX-1:0] i_disable,
    input logic [PORT_VALUES-1:0] i_egress_enable,
    // the frame's hash and destination map, three cycles later
    output logic o_valid,
    output ita_hash_t o_hash,
    output ita_lag_map_t o_map,
    output ita_lag_trace_entry_t [CFG.num_ports-1:0] o_trace_map,  // per MAC port
    // table access
    input ita_tbl_req_t i_tbl_req,
    output ita_tbl_rsp_t o_tbl_rsp
);

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned G = CFG.lag_groups;
  localparam int unsigned M = CFG.lag_members;
  localparam int unsigned B = lb_lag_buckets(CFG);
  localparam int unsigned GW = (G > 1) ? $clog2(G) : 1;
  localparam int unsigned MW = $clog2(M);
  localparam int unsigned BW = $clog2(B);
  localparam int unsigned ENTRY_W = $bits(ita_lag_member_t);

  if (G < 1 || G > LAG_GROUPS_MAX || !ita_is_pow2(G)) begin : g_check_groups
    $error("%m: %0d LAG groups: a power of two up to %0d required", G, LAG_GROUPS_MAX);
  end
  if (M < 2 || M > LAG_MEMBERS_MAX || !ita_is_pow2(M)) begin : g_check_members
    $error("%m: %0d LAG members: a power of two from 2 to %0d required", M, LAG_MEMBERS_MAX);
  end
  if (LAG_HASH_LSB + BW > HASH_W) begin : g_check_hash
    $error("%m: %0d bucket bits past the hash", BW);
  end

  typedef ita_lag_member_t [M-1:0] row_t;
  typedef logic [B-1:0][MW-1:0] buckets_t;

  row_t         [ G-1:0] member_r;
  buckets_t     [ G-1:0] bucket_r;

  // ------------------------------------------------------------------------------------------
  // Table access: captured in the request's cycle, executed and answered from the next
  // ------------------------------------------------------------------------------------------

  logic                  req_take;
  logic                  req_is_bucket;
  logic                  req_ok;
  logic                  req_valid_r;
  logic                  req_ok_r;
  ita_tbl_req_t          req_r;
  logic                  r_bucket;
  logic                  r_write;
  logic         [GW-1:0] r_mgroup;  // member access: group and member
  logic         [MW-1:0] r_member;
  logic         [GW-1:0] r_bgroup;  // bucket access: group and bucket
  logic         [BW-1:0] r_bucket_idx;
  logic                  member_write;
  logic                  bucket_write;

  assign req_take      = i_tbl_req.valid
                      && ((i_tbl_req.table_id == TBL_LAG_GROUP)
                          || (i_tbl_req.table_id == TBL_LAG_BUCKET));
  assign req_is_bucket = (i_tbl_req.table_id == TBL_LAG_BUCKET);
  assign req_ok        = (i_tbl_req.op inside {TBL_OP_READ, TBL_OP_WRITE})
                      && (32'(i_tbl_req.index) < (req_is_bucket ? G * B : G * M));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      req_ok_r    <= 1'b0;
    end else begin
      req_valid_r <= req_take;
      req_ok_r    <= req_take && req_ok;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      req_r <= i_tbl_req;
    end
  end

  assign r_bucket     = (req_r.table_id == TBL_LAG_BUCKET);
  assign r_write      = (req_r.op == TBL_OP_WRITE);
  assign r_mgroup     = GW'(req_r.index >> MW);
  assign r_member     = MW'(req_r.index);
  assign r_bgroup     = GW'(req_r.index >> BW);
  assign r_bucket_idx = BW'(req_r.index);
  assign member_write = req_ok_r && r_write && !r_bucket;
  assign bucket_write = req_ok_r && r_write && r_bucket;

  // The tables are configuration: reset to no member and every bucket on member 0.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      member_r <= '0;
      bucket_r <= '0;
    end else begin
      if (member_write) member_r[r_mgroup][r_member] <= ita_lag_member_t'(req_r.wdata[ENTRY_W-1:0]);
      if (bucket_write) bucket_r[r_bgroup][r_bucket_idx] <= MW'(req_r.wdata);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tbl_rsp <= '0;
    end else begin
      o_tbl_rsp.valid <= req_valid_r;
      if (req_valid_r) begin
        o_tbl_rsp.tag    <= req_r.tag;
        o_tbl_rsp.index  <= req_r.index;
        o_tbl_rsp.status <= tbl_err_status(!req_ok_r, req_r.op);
        o_tbl_rsp.rdata  <= '0;
        if (req_ok_r && !r_write) begin
          o_tbl_rsp.rdata <= r_bucket ? TBL_DATA_W'(bucket_r[r_bgroup][r_bucket_idx])
                                      : TBL_DATA_W'(member_r[r_mgroup][r_member]);
        end
      end
    end
  end

  // The request's valid and the index and data bits past the tables are decoded at capture.
  logic unused_req;
  assign unused_req = ^{req_r.valid, req_r.index, req_r.wdata};

  // ------------------------------------------------------------------------------------------
  // Per-port group map: recomputed one cycle after a member write (the lowest group wins)
  // ------------------------------------------------------------------------------------------

  logic                  map_update_r;
  logic [NP-1:0]         in_group_nxt;
  logic [NP-1:0][GW-1:0] group_of_nxt;
  logic [NP-1:0]         in_group_r;
  logic [NP-1:0][GW-1:0] group_of_r;

  always_comb begin
    in_group_nxt = '0;
    group_of_nxt = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      for (int g = G - 1; g >= 0; g--) begin
        for (int unsigned m = 0; m < M; m++) begin
          if (member_r[g][m].enable && (32'(member_r[g][m].port) == p)) begin
            in_group_nxt[p] = 1'b1;
            group_of_nxt[p] = GW'(g);
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_update_r <= 1'b0;
      in_group_r   <= '0;
      group_of_r   <= '0;
    end else begin
      map_update_r <= member_write;
      if (map_update_r) begin
        in_group_r <= in_group_nxt;
        group_of_r <= group_of_nxt;
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage X: every group's bucket
  // ------------------------------------------------------------------------------------------

  logic      [BW-1:0]         bucket_idx;
  logic      [   2:0]         valid_r;  // [0] X + 1, [1] X + 2, [2] X + 3
  ita_hash_t [   2:0]         hash_r;
  ita_port_t [   1:0]         src_r;
  logic      [ G-1:0][MW-1:0] bsel_r;

  assign bucket_idx = i_hash[LAG_HASH_LSB+:BW];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[1:0], i_valid};
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      hash_r[0] <= i_hash;
      src_r[0]  <= i_src_port;
      for (int unsigned g = 0; g < G; g++) bsel_r[g] <= bucket_r[g][bucket_idx];
    end
    if (valid_r[0]) begin
      hash_r[1] <= hash_r[0];
      src_r[1]  <= src_r[0];
    end
    if (valid_r[1]) begin
      hash_r[2] <= hash_r[1];
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage X + 1: every group's member choice (as ECMP: the bucket's member, else the first
  // enabled member after it)
  // ------------------------------------------------------------------------------------------

  logic      [G-1:0][ M-1:0] enabled;
  logic      [G-1:0][MW-1:0] chosen;
  logic      [G-1:0]         empty;
  ita_port_t [G-1:0]         chosen_port_r;
  logic      [G-1:0][MW-1:0] chosen_r;  // the chosen member's index, for the packet trace
  logic      [G-1:0]         empty_r;

  always_comb begin
    for (int unsigned g = 0; g < G; g++) begin
      for (int unsigned m = 0; m < M; m++) begin
        enabled[g][m] = member_r[g][m].enable && (32'(member_r[g][m].port) < NP)
                     && !i_disable[g][m];
      end
    end
  end

  for (genvar g = 0; g < G; g++) begin : g_choice
    ita_lb_choice #(
        .MEMBERS(M)
    ) u_choice (
        .i_enabled(enabled[g]),
        .i_member (bsel_r[g]),
        .o_member (chosen[g]),
        .o_empty  (empty[g])
    );
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[0]) begin
      for (int unsigned g = 0; g < G; g++) begin
        chosen_port_r[g] <= member_r[g][chosen[g]].port;
        chosen_r[g]      <= empty[g] ? '0 : chosen[g];
        empty_r[g]       <= empty[g];
      end
    end
  end

  // ------------------------------------------------------------------------------------------
  // Stage X + 2: every destination-port value resolved
  // ------------------------------------------------------------------------------------------

  logic                                   src_in_group;
  logic         [         GW-1:0]         src_group;
  ita_lag_map_t                           map_nxt;
  ita_lag_map_t                           map_r;

  // The group map over every port value (zero past the MAC ports), for the ingress port.
  logic         [PORT_VALUES-1:0]         in_group_pad;
  logic         [PORT_VALUES-1:0][GW-1:0] group_of_pad;

  assign in_group_pad = PORT_VALUES'(in_group_r);
  assign group_of_pad = (PORT_VALUES * GW)'(group_of_r);
  assign src_in_group = in_group_pad[src_r[1]];
  assign src_group    = group_of_pad[src_r[1]];

  always_comb begin
    for (int unsigned v = 0; v < PORT_VALUES; v++) begin
      map_nxt.port[v]     = ita_port_t'(v);
      map_nxt.empty[v]    = 1'b0;
      map_nxt.same_src[v] = (ita_port_t'(v) == src_r[1]);
      map_nxt.flood_ok[v] = 1'b1;
      if (v < NP && in_group_r[v]) begin
        map_nxt.port[v] = chosen_port_r[group_of_r[v]];
        map_nxt.empty[v] = empty_r[group_of_r[v]];
        map_nxt.same_src[v] = src_in_group && (src_group == group_of_r[v]);
        map_nxt.flood_ok[v] = !empty_r[group_of_r[v]]
                           && (32'(chosen_port_r[group_of_r[v]]) == v)
                           && !(src_in_group && (src_group == group_of_r[v]));
      end
      map_nxt.enabled[v] = i_egress_enable[map_nxt.port[v]];
    end
  end

  // The trace map: every MAC port's group and that group's chosen member.
  ita_lag_trace_entry_t [NP-1:0] tmap_nxt;
  ita_lag_trace_entry_t [NP-1:0] tmap_r;

  always_comb begin
    for (int unsigned p = 0; p < NP; p++) begin
      tmap_nxt[p] = '0;
      if (in_group_r[p]) begin
        tmap_nxt[p].named  = 1'b1;
        tmap_nxt[p].group  = LAG_GROUP_W'(group_of_r[p]);
        tmap_nxt[p].member = LAG_MEMBER_W'(chosen_r[group_of_r[p]]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[1]) begin
      map_r  <= map_nxt;
      tmap_r <= tmap_nxt;
    end
  end

  assign o_trace_map = tmap_r;

  assign o_valid     = valid_r[2];
  assign o_hash      = hash_r[2];
  assign o_map       = map_r;

  // Disable bits past the configuration's groups and members are stored as zero.
  logic unused_disable;
  assign unused_disable = ^i_disable;

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_one_access;
    @(posedge i_clk) disable iff (!i_rst_n) req_take |-> !req_valid_r;
  endproperty
  a_one_access :
  assert property (p_one_access)
  else $error("%m: table request while another is open");

  // A group with an enabled member chooses one of them.
  for (genvar g = 0; g < G; g++) begin : g_assert
    property p_choice_enabled;
      @(posedge i_clk) disable iff (!i_rst_n) valid_r[0] && !empty[g] |-> enabled[g][chosen[g]];
    endproperty
    a_choice_enabled :
    assert property (p_choice_enabled)
    else $error("%m: group %0d chose member %0d, not enabled", g, chosen[g]);

    property p_keep_bucket;
      @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[0] && enabled[g][bsel_r[g]] |-> (chosen[g] == bsel_r[g]);
    endproperty
    a_keep_bucket :
    assert property (p_keep_bucket)
    else $error("%m: group %0d left its bucket's enabled member", g);

    // The member index registered beside the chosen port is the choice's.
    property p_chosen_index;
      @(posedge i_clk) disable iff (!i_rst_n) valid_r[0] |=> (chosen_r[g] == ($past(
          empty[g]
      ) ? '0 : $past(
          chosen[g]
      )));
    endproperty
    a_chosen_index :
    assert property (p_chosen_index)
    else $error("%m: group %0d: member index register out of step with the choice", g);

    // The chosen member of a group with an enabled member is a MAC port.
    property p_chosen_mac_port;
      @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[1] && !empty_r[g] |-> (32'(chosen_port_r[g]) < NP);
    endproperty
    a_chosen_mac_port :
    assert property (p_chosen_mac_port)
    else $error("%m: group %0d chose port %0d, not a MAC port", g, chosen_port_r[g]);
  end

  // A port that is no member port carries no group and no member in the trace map.
  for (genvar p = 0; p < NP; p++) begin : g_assert_tmap
    property p_tmap_not_named;
      @(posedge i_clk) disable iff (!i_rst_n)
      valid_r[2] && !tmap_r[p].named |-> (tmap_r[p].group == '0) && (tmap_r[p].member == '0);
    endproperty
    a_tmap_not_named :
    assert property (p_tmap_not_named)
    else $error("%m: port %0d names no group but carries a group or a member", p);
  end
`endif

endmodule
