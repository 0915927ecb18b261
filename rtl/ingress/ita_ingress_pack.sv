// ita_ingress_pack: packing datapath of the ingress aggregator (core clock).
// Executes the scheduler's word plans in two stages that advance together on o_adv:
//   read  : the current-path and head-path FIFO words are selected (one-hot AND-OR of the
//           ports' FIFO outputs) and registered with the plan;
//   merge : each word is rotated up by its start lane (a log-shifter of 8-byte lanes), the
//           plan's lane bounds are decoded into three lane masks, and each lane takes the
//           carry (the previous word's rotated data), the current word or the head word; the
//           rotated word that continues a packet becomes the carry.
// The merged word enters a two-entry output buffer whose first entry is the bus register.
// Latency: two cycles from a plan (and its FIFO reads) to the bus register; the word is on
// the bus in the third.
// Handshakes: bus valid/ready (AXI4-Stream rules, o_bus_valid and payload registered).
// o_adv is registered: it is high while the second buffer entry is empty, so a word leaving
// the merge stage always finds room and i_bus_ready reaches no register but the buffer's.
module ita_ingress_pack
  import ita_pkg::*;
  import ita_ingress_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned NA  = ita_num_all_ports(CFG),
    localparam int unsigned CW  = ita_core_bits(CFG)
) (
    // Core clock and its synchronized reset
    input logic i_clk,
    input logic i_rst_n,

    // Word plan and FIFO read data (read stage)
    input  ita_ingress_slot_t                  i_slot,
    input  logic              [NA-1:0]         i_cur_sel,   // one-hot port of the current path
    input  logic              [NA-1:0]         i_head_sel,  // one-hot port of the head path
    input  logic              [NA-1:0][CW-1:0] i_rd_data,   // data FIFO outputs of all ports
    output logic                               o_adv,       // registered: the pipeline advances

    // Core packet bus
    output logic                   o_bus_valid,
    input  logic                   i_bus_ready,
    output logic          [CW-1:0] o_bus_data,
    output ita_bus_side_t          o_bus_side,

    // Statistics: a frame entered the bus (its sop word was taken)
    output ita_stat_evt_t o_evt_rx
);

  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned LANE_BITS = 8 * LANE_BYTES;
  localparam int unsigned ROT_W = $clog2(NL);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (NL < 2 || (1 << ROT_W) != NL || NL > MAX_LANES) begin : g_check_lanes
    $error("%m: core word of %0d lanes is not supported", NL);
  end

  // Rotates a word up by rot lanes: lane l of the result is lane (l - rot) mod NL.
  function automatic logic [CW-1:0] rotate_lanes(logic [CW-1:0] word, logic [ROT_W-1:0] rot);
    logic [CW-1:0] result;
    result = word;
    for (int unsigned stage = 0; stage < ROT_W; stage++) begin
      if (rot[stage]) begin
        result = (result << (LANE_BITS << stage)) | (result >> (CW - (LANE_BITS << stage)));
      end
    end
    return result;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Read stage
  // ------------------------------------------------------------------------------------------

  logic                       rd_valid_r;
  ita_ingress_slot_t          rd_slot_r;
  logic              [CW-1:0] rd_cur_r;
  logic              [CW-1:0] rd_head_r;
  logic              [CW-1:0] rd_cur_nxt;
  logic              [CW-1:0] rd_head_nxt;

  always_comb begin : p_read_select
    rd_cur_nxt  = '0;
    rd_head_nxt = '0;
    for (int unsigned port = 0; port < NA; port++) begin
      rd_cur_nxt  = rd_cur_nxt | (i_rd_data[port] & {CW{i_cur_sel[port]}});
      rd_head_nxt = rd_head_nxt | (i_rd_data[port] & {CW{i_head_sel[port]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (o_adv) begin
      rd_valid_r <= i_slot.valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_adv) begin
      rd_slot_r <= i_slot;
      rd_cur_r  <= rd_cur_nxt;
      rd_head_r <= rd_head_nxt;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Merge stage: rotate (log shifter, ROT_W levels of 2:1), lane masks, three-way AND-OR
  // ------------------------------------------------------------------------------------------

  logic          [CW-1:0] rot_cur;
  logic          [CW-1:0] rot_head;
  logic          [NL-1:0] mask_carry;
  logic          [NL-1:0] mask_cur;
  logic          [NL-1:0] mask_head;
  logic          [CW-1:0] carry_r;  // rotated word of the previous plan that continues its packet
  logic          [CW-1:0] merged;
  logic                   push;  // the merged word enters the output buffer
  logic                   rot_shared;
  ita_port_t              rot_port;
  ita_bus_side_t          rot_side;

  always_comb begin : p_rotate
    rot_cur    = rotate_lanes(rd_cur_r, rd_slot_r.cur_rot[ROT_W-1:0]);
    rot_head   = rotate_lanes(rd_head_r, rd_slot_r.head_rot[ROT_W-1:0]);
    rot_shared = rd_slot_r.head;
    rot_port   = rd_slot_r.rx_port;
    rot_side   = rd_slot_r.side;
  end

  always_comb begin : p_lane_masks
    for (int unsigned lane = 0; lane < NL; lane++) begin
      mask_carry[lane] = (ita_lane_bound_t'(lane) < rd_slot_r.carry_end);
      mask_cur[lane] = (ita_lane_bound_t'(lane) >= rd_slot_r.carry_end)
                       && (ita_lane_bound_t'(lane) < rd_slot_r.cur_end);
      mask_head[lane] = rd_slot_r.head && (ita_lane_bound_t'(lane) >= rd_slot_r.cur_end);
    end
  end

  always_comb begin : p_merge
    for (int unsigned lane = 0; lane < NL; lane++) begin
      merged[LANE_BITS*lane+:LANE_BITS] =
          (carry_r[LANE_BITS*lane+:LANE_BITS] & {LANE_BITS{mask_carry[lane]}})
        | (rot_cur[LANE_BITS*lane+:LANE_BITS] & {LANE_BITS{mask_cur[lane]}})
        | (rot_head[LANE_BITS*lane+:LANE_BITS] & {LANE_BITS{mask_head[lane]}});
    end
  end

  // After a shared word the packet that continues is the one on the head path.
  always_ff @(posedge i_clk) begin
    if (o_adv && rd_valid_r) begin
      carry_r <= rot_shared ? rot_head : rot_cur;
    end
  end

  assign push = o_adv && rd_valid_r;

  // ------------------------------------------------------------------------------------------
  // Output buffer: entry 0 is the bus register, entry 1 takes the word that arrives while
  // entry 0 waits; o_adv stops the pipeline while entry 1 is occupied.
  // ------------------------------------------------------------------------------------------

  logic                   buf0_valid_r;
  logic                   buf1_valid_r;
  logic                   buf0_valid_nxt;
  logic                   buf1_valid_nxt;
  logic          [CW-1:0] buf0_data_r;
  logic          [CW-1:0] buf1_data_r;
  ita_bus_side_t          buf0_side_r;
  ita_bus_side_t          buf1_side_r;
  ita_port_t              buf0_port_r;
  ita_port_t              buf1_port_r;
  logic                   bus_take;  // the bus takes entry 0
  logic                   load0_new;  // entry 0 loads the merged word
  logic                   load0_from1;  // entry 0 loads entry 1
  logic                   load1_new;  // entry 1 loads the merged word

  assign bus_take = buf0_valid_r && i_bus_ready;
  assign o_adv    = !buf1_valid_r;

  always_comb begin : p_buffer_control
    buf0_valid_nxt = buf0_valid_r;
    buf1_valid_nxt = buf1_valid_r;
    load0_new      = 1'b0;
    load0_from1    = 1'b0;
    load1_new      = 1'b0;
    if (buf1_valid_r) begin
      if (bus_take) begin
        load0_from1    = 1'b1;
        buf1_valid_nxt = 1'b0;
      end
    end else if (buf0_valid_r) begin
      if (bus_take && push) begin
        load0_new = 1'b1;
      end else if (bus_take) begin
        buf0_valid_nxt = 1'b0;
      end else if (push) begin
        load1_new      = 1'b1;
        buf1_valid_nxt = 1'b1;
      end
    end else if (push) begin
      load0_new      = 1'b1;
      buf0_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      buf0_valid_r <= 1'b0;
      buf1_valid_r <= 1'b0;
    end else begin
      buf0_valid_r <= buf0_valid_nxt;
      buf1_valid_r <= buf1_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load0_new) begin
      buf0_data_r <= merged;
      buf0_side_r <= rot_side;
      buf0_port_r <= rot_port;
    end else if (load0_from1) begin
      buf0_data_r <= buf1_data_r;
      buf0_side_r <= buf1_side_r;
      buf0_port_r <= buf1_port_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load1_new) begin
      buf1_data_r <= merged;
      buf1_side_r <= rot_side;
      buf1_port_r <= rot_port;
    end
  end

  assign o_bus_valid = buf0_valid_r;
  assign o_bus_data  = buf0_data_r;
  assign o_bus_side  = buf0_side_r;

  // ------------------------------------------------------------------------------------------
  // Receive event: one per frame, the cycle after its sop word is taken
  // ------------------------------------------------------------------------------------------

  ita_stat_evt_t evt_rx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      evt_rx_r <= '0;
    end else begin
      evt_rx_r <= '0;
      if (bus_take && buf0_side_r.sop) begin
        evt_rx_r.valid  <= 1'b1;
        evt_rx_r.port   <= buf0_port_r;
        evt_rx_r.reason <= DROP_NONE;
        evt_rx_r.bytes  <= buf0_side_r.sop_len;
      end
    end
  end

  assign o_evt_rx = evt_rx_r;

  // The plan's valid bit travels in rd_valid_r (reset); rotations above ROT_W are zero.
  logic unused_slot_valid;
  assign unused_slot_valid = rd_slot_r.valid;

  if (ROT_W < LANE_W) begin : g_unused_rot
    logic unused_rot;
    assign unused_rot = ^{rd_slot_r.cur_rot[LANE_W-1:ROT_W], rd_slot_r.head_rot[LANE_W-1:ROT_W]};
  end

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

  // verilog_format: off
`ifndef SYNTHESIS
  // Each lane of a word comes from at most one source.
  property p_masks_disjoint;
    @(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> ((mask_carry & mask_cur) == '0) && ((mask_carry & mask_head) == '0)
                   && ((mask_cur & mask_head) == '0);
  endproperty
  a_masks_disjoint : assert property (p_masks_disjoint)
  else $error("%m: lane masks overlap");

  // Rotations stay within the word's lanes.
  property p_rot_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    rd_valid_r |-> (32'(rd_slot_r.cur_rot) < NL) && (32'(rd_slot_r.head_rot) < NL);
  endproperty
  a_rot_range : assert property (p_rot_range)
  else $error("%m: rotation beyond the word");

  // A word never leaves the merge stage while the buffer is full.
  property p_push_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    push |-> !buf1_valid_r;
  endproperty
  a_push_room : assert property (p_push_room)
  else $error("%m: output buffer overflow");

  property p_buffer_order;
    @(posedge i_clk) disable iff (!i_rst_n)
    buf1_valid_r |-> buf0_valid_r;
  endproperty
  a_buffer_order : assert property (p_buffer_order)
  else $error("%m: second buffer entry used while the first is empty");

  // Bus rule: valid held and payload stable until taken.
  property p_bus_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_bus_valid && !i_bus_ready |=> o_bus_valid && $stable(o_bus_data) && $stable(o_bus_side);
  endproperty
  a_bus_held : assert property (p_bus_held)
  else $error("%m: bus word changed before it was taken");
`endif
  // verilog_format: on

endmodule
