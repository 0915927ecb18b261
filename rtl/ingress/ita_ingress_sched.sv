// ita_ingress_sched: round robin and word planner of the ingress aggregator (core clock).
// A port offers a frame when its descriptor and the frame's first word are both at the heads
// of its FIFOs (packet-mode commits make the whole frame readable at once). The round robin
// (one grant per packet) picks one offering port into the candidate register; the port stays
// busy, out of the round robin, until the frame's last word is read. The planner then emits
// one word plan per advancing cycle: it continues the packet in progress with one FIFO read
// per word, starts a candidate at lane 0 when idle, or, when the packet in progress ends with
// free lanes, starts the candidate in the same word at the next lane (a shared word) by
// reading the candidate's first word on the second (head) read path. An idle planner (no
// packet in progress, no candidate) starts the granted frame in its grant cycle instead.
// Latency: a frame offered in cycle t is planned (its first FIFO read) in t when the planner is
// idle, else a candidate in t+1 and planned in t+2 at the earliest. The plan, the read selects
// and the FIFO pops are combinational from registers and, when idle, the round robin.
// Handshakes: i_adv (registered in the packing datapath) advances the plan and every pop; a
// port whose FIFO read side enters reset during its frame has its remaining reads suppressed
// and the frame marked eop_err.
module ita_ingress_sched
  import ita_pkg::*;
  import ita_ingress_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG)
) (
    // Core clock and its synchronized reset
    input logic i_clk,
    input logic i_rst_n,

    // Frame heads of the ports
    input  logic              [NA-1:0] i_desc_valid,     // descriptor FIFO has an entry
    input  ita_ingress_cand_t [NA-1:0] i_cand,           // descriptor and metadata at the head
    output logic              [NA-1:0] o_desc_pop,       // registered
    input  logic              [NA-1:0] i_data_valid,     // data FIFO offers a word
    input  logic              [NA-1:0] i_fifo_in_reset,  // a read side of the port in reset
    output logic              [NA-1:0] o_data_pop,

    // Word plan to the packing datapath
    input  logic                       i_adv,      // the plan advances this cycle
    output ita_ingress_slot_t          o_slot,
    output logic              [NA-1:0] o_cur_sel,  // one-hot port of the current path
    output logic              [NA-1:0] o_head_sel  // one-hot port of the head path
);

  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned IDX_W = (NA > 1) ? $clog2(NA) : 1;

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  // Every frame covers at least one whole word of lanes: at most one sop and one eop per word.
  if ((FRAME_MIN_BYTES + LANE_BYTES - 1) / LANE_BYTES < NL) begin : g_check_min_frame
    $error("%m: minimum frame shorter than one core word");
  end
  if (NA > MAX_PORTS + 1) begin : g_check_ports
    $error("%m: %0d ports exceed MAX_PORTS + 1", NA);
  end

  // ------------------------------------------------------------------------------------------
  // Round robin into the candidate register
  // ------------------------------------------------------------------------------------------

  logic              [   NA-1:0] busy_r;  // granted frame not yet completely read
  logic              [   NA-1:0] busy_nxt;
  logic              [   NA-1:0] kill_r;  // FIFO reset during the busy frame: reads suppressed
  logic              [   NA-1:0] kill_nxt;
  logic              [   NA-1:0] rr_req;
  logic              [   NA-1:0] rr_grant;
  logic                          rr_grant_valid;
  logic              [IDX_W-1:0] rr_grant_idx;
  logic                          rr_accept;
  logic                          rr_locked;
  logic                          cand_free;  // the candidate register can take a grant
  logic                          cand_valid_r;
  ita_ingress_cand_t             cand_r;
  logic              [   NA-1:0] cand_sel_r;  // one-hot port of the candidate
  ita_ingress_cand_t             cand_mux;
  logic                          consume;  // the planner starts the candidate this cycle
  logic                          direct;  // idle planner: the grant is the candidate
  logic                          c_valid;  // a candidate (register or direct grant) is present
  ita_ingress_cand_t             c;  // its descriptor, metadata and port
  logic              [   NA-1:0] c_sel;  // its port, one-hot
  logic              [   NA-1:0] last_pop;  // a frame's last word is read this cycle
  logic              [   NA-1:0] desc_pop_r;

  // A port whose descriptor leaves its FIFO this cycle (popped one cycle after its grant)
  // still shows that descriptor: the port is masked until the next one is at the head.
  assign rr_req    = i_desc_valid & i_data_valid & ~busy_r & ~desc_pop_r;
  assign cand_free = !cand_valid_r || consume;
  assign rr_accept = rr_grant_valid && cand_free;

  ita_rr_arbiter #(
      .N              (NA),
      .HOLD_FOR_PACKET(1'b0)
  ) u_rr_arbiter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rr_req),
      .o_grant      (rr_grant),
      .o_grant_valid(rr_grant_valid),
      .o_grant_idx  (rr_grant_idx),
      .i_accept     (rr_accept),
      .i_last       (1'b1),
      .o_locked     (rr_locked)
  );

  always_comb begin : p_cand_mux
    cand_mux = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      cand_mux = cand_mux | (i_cand[port] & {$bits(ita_ingress_cand_t) {rr_grant[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cand_valid_r <= 1'b0;
      desc_pop_r   <= '0;
    end else begin
      // A grant that the idle planner starts directly does not enter the register.
      if (cand_free) begin
        cand_valid_r <= rr_grant_valid && !(direct && i_adv);
      end
      desc_pop_r <= rr_accept ? rr_grant : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rr_accept) begin
      cand_r     <= cand_mux;
      cand_sel_r <= rr_grant;
    end
  end

  // The descriptor leaves its FIFO one cycle after the grant; the port is busy meanwhile.
  assign o_desc_pop = desc_pop_r;

  always_comb begin : p_busy
    busy_nxt = (busy_r | (rr_accept ? rr_grant : '0)) & ~last_pop;
    kill_nxt = (kill_r | (busy_r & i_fifo_in_reset)) & ~last_pop;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= '0;
      kill_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      kill_r <= kill_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Planner state: the packet in progress
  // ------------------------------------------------------------------------------------------

  // a_left_r counts the packet's lanes not yet placed in a word; its next word is the last
  // when at most NL remain. Flags about the next word are kept precomputed so that the pops
  // and read selects leave registers through one or two gates.
  logic                          act_r;  // a packet is in progress
  logic             [    NA-1:0] a_sel_r;  // its port, one-hot
  logic             [LANE_W-1:0] a_rot_r;  // its start lane (rotation of its words)
  ita_frame_lanes_t              a_left_r;
  logic                          a_last_r;  // next word is its last: a_left_r <= NL
  logic                          a_share_ok_r;  // that last word has free lanes: a_left_r < NL
  logic                          a_pop_r;  // next word reads a word of the packet
  logic                          a_last_pop_r;  // ... and it is the packet's last word in the FIFO
  logic             [       2:0] a_eop_lo_r;  // byte of the last lane that holds the last byte
  logic                          a_err_r;
  logic                          a_fault_r;  // a read of the packet found no word

  logic                          act_nxt;
  logic             [    NA-1:0] a_sel_nxt;
  logic             [LANE_W-1:0] a_rot_nxt;
  ita_frame_lanes_t              a_left_nxt;
  logic             [       2:0] a_eop_lo_nxt;
  logic                          a_err_nxt;
  logic                          a_fault_nxt;

  // Idle fast path: with no packet in progress and no candidate, the grant of this cycle is
  // planned at once (its descriptor through the grant's AND-OR select, its port one-hot from
  // the round robin), saving the candidate register's cycle. A shared word always takes the
  // candidate from the register.
  assign direct  = !act_r && !cand_valid_r && rr_grant_valid;
  assign c_valid = cand_valid_r || direct;
  assign c       = cand_valid_r ? cand_r : cand_mux;
  assign c_sel   = cand_valid_r ? cand_sel_r : rr_grant;

  // ------------------------------------------------------------------------------------------
  // Word plan of this cycle
  // ------------------------------------------------------------------------------------------

  logic              fresh;  // no packet in progress: the candidate starts at lane 0
  logic              share;  // the candidate starts after the last lane of the packet
  logic              cur_pop;
  logic [    NA-1:0] cur_sel;
  logic              cur_last_pop;
  logic              head_pop;
  logic              head_last_pop;
  logic [    NA-1:0] readable;  // ports whose read this cycle returns a word
  logic              cur_fault;
  logic              head_fault;
  logic [       2:0] cand_eop_lo;
  logic [LANE_W-1:0] left_lane;  // a_left_r as a lane index (last word only)

  assign fresh         = !act_r && c_valid;
  assign share         = act_r && a_last_r && a_share_ok_r && c_valid;
  assign consume       = i_adv && (fresh || share);

  assign cur_pop       = act_r ? a_pop_r : c_valid;
  assign cur_sel       = act_r ? a_sel_r : c_sel;
  assign cur_last_pop  = act_r ? a_last_pop_r : c.desc.one_word;
  assign head_pop      = share;
  assign head_last_pop = c.desc.one_word;

  assign o_cur_sel     = cur_sel;
  assign o_head_sel    = c_sel;

  always_comb begin : p_pops
    o_data_pop = '0;
    last_pop   = '0;
    if (i_adv) begin
      o_data_pop = (cur_pop ? cur_sel : '0) | (head_pop ? c_sel : '0);
      last_pop = ((cur_pop && cur_last_pop) ? cur_sel : '0)
               | ((head_pop && head_last_pop) ? c_sel : '0);
    end
    o_data_pop = o_data_pop & ~kill_r;
  end

  assign readable    = i_data_valid & ~kill_r;
  assign cur_fault   = cur_pop && ((cur_sel & ~readable) != '0);
  assign head_fault  = head_pop && ((c_sel & ~readable) != '0);

  assign cand_eop_lo = c.desc.len[2:0] - 3'd1;
  assign left_lane   = a_left_r[LANE_W-1:0];

  always_comb begin : p_slot_lanes
    o_slot.valid    = act_r || c_valid;
    o_slot.head     = share;
    o_slot.cur_rot  = act_r ? a_rot_r : '0;
    o_slot.head_rot = share ? left_lane : '0;
    if (!act_r) begin
      o_slot.carry_end = '0;
      o_slot.cur_end   = ita_lane_bound_t'(NL);
    end else if (a_last_r) begin
      // The carry holds lanes below the start lane, the packet's words cover the rest.
      o_slot.carry_end = (ita_lane_bound_t'(a_rot_r) < ita_lane_bound_t'(a_left_r))
                         ? ita_lane_bound_t'(a_rot_r) : ita_lane_bound_t'(a_left_r);
      o_slot.cur_end = ita_lane_bound_t'(a_left_r);
    end else begin
      o_slot.carry_end = ita_lane_bound_t'(a_rot_r);
      o_slot.cur_end   = ita_lane_bound_t'(NL);
    end
  end

  // Bus packet tag: one more for every packet the planner starts, wrapping.
  ita_pkt_tag_t tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_r <= '0;
    end else if (consume) begin
      tag_r <= tag_r + 1'b1;
    end
  end

  always_comb begin : p_slot_side
    o_slot.rx_port = '0;
    o_slot.side    = '0;
    if (fresh || share) begin
      o_slot.rx_port         = c.rx_port;
      o_slot.side.sop        = 1'b1;
      o_slot.side.sop_lane   = share ? left_lane : '0;
      o_slot.side.sop_port   = c.meta.sop_port;
      o_slot.side.sop_len    = c.desc.len;
      o_slot.side.sop_inject = c.meta.inject;
      o_slot.side.sop_tag    = tag_r;
      // Only complete frames are in the FIFOs: the frame's tuser error is known at its start.
      o_slot.side.sop_err    = c.desc.err;
    end
    if (act_r) begin
      if (a_last_r) begin
        o_slot.side.eop      = 1'b1;
        o_slot.side.eop_byte = {left_lane - LANE_W'(1), a_eop_lo_r};
        o_slot.side.eop_err  = a_err_r || a_fault_r || cur_fault;
      end
    end else if (c_valid && c.desc.one_word) begin
      o_slot.side.eop      = 1'b1;
      o_slot.side.eop_byte = {LANE_W'(NL - 1), cand_eop_lo};
      o_slot.side.eop_err  = c.desc.err || cur_fault;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Planner next state
  // ------------------------------------------------------------------------------------------

  always_comb begin : p_plan_next
    act_nxt      = act_r;
    a_sel_nxt    = a_sel_r;
    a_rot_nxt    = a_rot_r;
    a_left_nxt   = a_left_r;
    a_eop_lo_nxt = a_eop_lo_r;
    a_err_nxt    = a_err_r;
    a_fault_nxt  = a_fault_r;
    if (act_r && !a_last_r) begin
      a_left_nxt  = a_left_r - ita_frame_lanes_t'(NL);
      a_fault_nxt = a_fault_r || cur_fault;
    end else if (share) begin
      // The candidate's first word filled lanes left_lane .. NL-1 of this word.
      a_sel_nxt    = c_sel;
      a_rot_nxt    = left_lane;
      a_left_nxt   = c.desc.lanes + a_left_r - ita_frame_lanes_t'(NL);
      a_eop_lo_nxt = cand_eop_lo;
      a_err_nxt    = c.desc.err;
      a_fault_nxt  = head_fault;
    end else if (act_r) begin
      act_nxt = 1'b0;
    end else if (fresh) begin
      act_nxt      = !c.desc.one_word;
      a_sel_nxt    = c_sel;
      a_rot_nxt    = '0;
      a_left_nxt   = c.desc.lanes - ita_frame_lanes_t'(NL);
      a_eop_lo_nxt = cand_eop_lo;
      a_err_nxt    = c.desc.err;
      a_fault_nxt  = cur_fault;
    end
  end

  // Flags of the word after the next: last word, free lanes in it, a read, the last read. A
  // non-last word always reads; the last word reads unless the packet's final lanes are all
  // in the carry (it started late in its first word).
  logic a_last_nxt;
  logic a_share_ok_nxt;
  logic a_pop_nxt;
  logic a_last_pop_nxt;

  always_comb begin : p_plan_lookahead
    a_last_nxt = (a_left_nxt <= ita_frame_lanes_t'(NL));
    a_share_ok_nxt = (a_left_nxt < ita_frame_lanes_t'(NL));
    a_pop_nxt = !a_last_nxt || (a_left_nxt > ita_frame_lanes_t'(a_rot_nxt));
    a_last_pop_nxt = a_pop_nxt
                     && (a_left_nxt <= ita_frame_lanes_t'(NL) + ita_frame_lanes_t'(a_rot_nxt));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_r        <= 1'b0;
      a_sel_r      <= '0;
      a_rot_r      <= '0;
      a_left_r     <= '0;
      a_last_r     <= 1'b0;
      a_share_ok_r <= 1'b0;
      a_pop_r      <= 1'b0;
      a_last_pop_r <= 1'b0;
      a_fault_r    <= 1'b0;
    end else if (i_adv) begin
      act_r        <= act_nxt;
      a_sel_r      <= a_sel_nxt;
      a_rot_r      <= a_rot_nxt;
      a_left_r     <= a_left_nxt;
      a_last_r     <= a_last_nxt;
      a_share_ok_r <= a_share_ok_nxt;
      a_pop_r      <= a_pop_nxt;
      a_last_pop_r <= a_last_pop_nxt;
      a_fault_r    <= a_fault_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_adv) begin
      a_eop_lo_r <= a_eop_lo_nxt;
      a_err_r    <= a_err_nxt;
    end
  end

  logic unused_grant;
  assign unused_grant = ^{rr_grant_idx, rr_locked};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // The candidate's port is busy and is not the port of the packet in progress.
  property p_cand_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    cand_valid_r |-> $onehot(cand_sel_r) && ((cand_sel_r & ~busy_r) == '0);
  endproperty
  a_cand_busy : assert property (p_cand_busy)
  else $error("%m: candidate port not busy");

  // Two reads in one word come from two ports (a port is read at most once per cycle).
  property p_share_other_port;
    @(posedge i_clk) disable iff (!i_rst_n)
    share && cur_pop |-> ((c_sel & a_sel_r) == '0);
  endproperty
  a_share_other_port : assert property (p_share_other_port)
  else $error("%m: shared word reads one port on both read paths");

  property p_cur_sel_onehot;
    @(posedge i_clk) disable iff (!i_rst_n)
    cur_pop |-> $onehot(cur_sel);
  endproperty
  a_cur_sel_onehot : assert property (p_cur_sel_onehot)
  else $error("%m: current read select %b not one-hot", cur_sel);

  // A read outside a FIFO reset always finds a word (the FIFOs sustain one read per cycle
  // once a committed frame is at the head).
  property p_pop_readable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_data_pop & ~i_data_valid & ~i_fifo_in_reset) == '0;
  endproperty
  a_pop_readable : assert property (p_pop_readable)
  else $error("%m: read of an empty data FIFO (%b)", o_data_pop & ~i_data_valid);

  // Precomputed flags agree with the lane count.
  property p_plan_flags;
    @(posedge i_clk) disable iff (!i_rst_n)
    act_r |-> (a_last_r == (a_left_r <= ita_frame_lanes_t'(NL)))
              && (a_share_ok_r == (a_left_r < ita_frame_lanes_t'(NL)))
              && (a_left_r != '0) && (32'(a_rot_r) < NL) && $onehot(a_sel_r);
  endproperty
  a_plan_flags : assert property (p_plan_flags)
  else $error("%m: planner state inconsistent");

  property p_slot_bounds;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_slot.valid |-> (o_slot.carry_end <= o_slot.cur_end)
                     && (o_slot.cur_end <= ita_lane_bound_t'(NL));
  endproperty
  a_slot_bounds : assert property (p_slot_bounds)
  else $error("%m: word plan lane bounds out of order");

  // The last word of a packet reads exactly when its lanes reach past the carry.
  property p_last_pop;
    @(posedge i_clk) disable iff (!i_rst_n)
    act_r && a_last_r |-> (a_pop_r == (a_left_r > ita_frame_lanes_t'(a_rot_r)))
                          && (a_last_pop_r == a_pop_r);
  endproperty
  a_last_pop : assert property (p_last_pop)
  else $error("%m: last-word read flag inconsistent");
`endif
  // verilog_format: on

endmodule
