// ita_buffer_realign: front end of the buffer manager's writer.
// Takes core-bus words and turns each packet (starting at any 8-byte lane, sharing words with
// its neighbours) into cell words that start at byte 0 of the frame, queued for the allocator
// with the packet's marks.
// Stages: bus register (S0, cells of the frame computed on the way in); push into a four-entry
// word FIFO; realignment of the FIFO head into a two-entry write queue. One bus word per cycle
// at every frame length and start lane: a word gives one queue entry of one or two cell words
// (an ending packet's tail cell word and its residue). Latency: three cycles from a bus word
// to its queue entry on o_wq_valid.
// Handshakes: bus valid/ready with o_bus_ready registered (reserved from the FIFO fill and the
// words in flight, so a word accepted is never lost); write queue o_wq_valid/i_wq_pop (FWFT).
module ita_buffer_realign
  import ita_pkg::*;
  import ita_buffer_pkg::*;
#(
    parameter  ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    localparam int unsigned       CW  = ita_core_bits(CFG)
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // core packet bus
    input  logic                      i_bus_valid,
    output logic                      o_bus_ready,  // registered
    input  logic             [CW-1:0] i_bus_data,
    input  ita_bus_side_t             i_bus_side,
    // write queue to the allocator
    output logic                      o_wq_valid,
    output logic             [CW-1:0] o_wq_data0,   // first cell word
    output logic             [CW-1:0] o_wq_data1,   // second cell word (with two)
    output ita_buf_wq_info_t          o_wq_info,
    input  logic                      i_wq_pop
);

  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned NL = ita_num_lanes(CFG);
  localparam int unsigned LANE_IDX_W = $clog2(NL);
  localparam int unsigned LANE_BITS = LANE_BYTES * 8;
  localparam int unsigned WORD_FIFO_DEPTH = 4;
  localparam int unsigned WQ_DEPTH = 2;

  if (!ita_cfg_legal(CFG)) begin : g_check_cfg
    $error("%m: illegal configuration record");
  end
  if (NL < 2) begin : g_check_lanes
    $error("%m: the core word must hold at least two lanes");
  end

  // ------------------------------------------------------------------------------------------
  // S0: bus register
  // ------------------------------------------------------------------------------------------

  // Frame cells: ceil(len / CELL_BYTES).
  function automatic logic [CELL_CNT_W-1:0] frame_cells(ita_len_t len);
    return CELL_CNT_W'(len >> $clog2(CELL_BYTES)) + CELL_CNT_W'(|len[$clog2(CELL_BYTES)-1:0]);
  endfunction

  logic                           bus_ready_r;
  logic                           bus_accept;
  logic                           s0_valid_r;
  logic          [        CW-1:0] s0_data_r;
  ita_bus_side_t                  s0_side_r;
  logic          [CELL_CNT_W-1:0] s0_need_r;

  assign o_bus_ready = bus_ready_r;
  assign bus_accept  = i_bus_valid && bus_ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s0_valid_r <= 1'b0;
    end else begin
      s0_valid_r <= bus_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bus_accept) begin
      s0_data_r <= i_bus_data;
      s0_side_r <= i_bus_side;
      s0_need_r <= frame_cells(i_bus_side.sop_len);
    end
  end

  // ------------------------------------------------------------------------------------------
  // Word FIFO
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [CELL_CNT_W-1:0] need;
    ita_bus_side_t         side;
    logic [CW-1:0]         data;
  } word_entry_t;

  localparam int unsigned WF_COUNT_W = $clog2(WORD_FIFO_DEPTH + 1);

  word_entry_t                  wf_in;
  word_entry_t                  wf_out;
  logic                         wf_valid;
  logic                         wf_pop;
  logic        [WF_COUNT_W-1:0] wf_count;
  logic                         unused_wf_full;
  logic                         unused_wf_almost_full;
  logic                         unused_wf_empty;

  assign wf_in = '{need: s0_need_r, side: s0_side_r, data: s0_data_r};

  ita_fifo_sync #(
      .WIDTH($bits(word_entry_t)),
      .DEPTH(WORD_FIFO_DEPTH)
  ) u_word_fifo (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (s0_valid_r),
      .i_data       (wf_in),
      .o_full       (unused_wf_full),
      .o_almost_full(unused_wf_almost_full),
      .o_valid      (wf_valid),
      .o_data       (wf_out),
      .i_pop        (wf_pop),
      .o_empty      (unused_wf_empty),
      .o_count      (wf_count)
  );

  // Ready for the next cycle: the word accepted then reaches the FIFO a cycle later, behind
  // the words counted now, the one in S0 and the one accepted in this cycle (pops ignored).
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_ready_r <= 1'b0;
    end else begin
      bus_ready_r <= (32'(wf_count) + 32'(s0_valid_r) + 32'(bus_accept)) < WORD_FIFO_DEPTH;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Realignment
  // ------------------------------------------------------------------------------------------

  // Cell word starting at lane "lane" of lo and continuing into hi; lane 0 gives hi itself
  // (a packet at lane 0 needs no shift, its word is its cell word).
  function automatic logic [CW-1:0] funnel(logic [CW-1:0] hi, logic [CW-1:0] lo,
                                           logic [LANE_IDX_W-1:0] lane);
    logic [CW-1:0] out;
    out = hi;
    for (int unsigned l = 1; l < NL; l++) begin
      if (32'(lane) == l) begin
        for (int unsigned j = 0; j < NL; j++) begin
          out[j*LANE_BITS+:LANE_BITS] = (j + l < NL) ? lo[(j+l)*LANE_BITS+:LANE_BITS]
                                                     : hi[(j+l-NL)*LANE_BITS+:LANE_BITS];
        end
      end
    end
    return out;
  endfunction

  // Packet continuing from earlier words (the tail of the word), and its state.
  logic                              e_act_r;  // a packet is open across words
  logic                              e_first_pend_r;  // the open packet has queued no entry yet
  logic             [LANE_IDX_W-1:0] e_lane_r;  // lane where the open packet started
  ita_pkt_tag_t                      e_tag_r;
  ita_port_t                         e_port_r;
  ita_len_t                          e_len_r;
  logic             [CELL_CNT_W-1:0] e_need_r;
  logic             [        CW-1:0] e_prev_r;  // previous word of the open packet

  ita_bus_side_t                     w_side;
  logic             [        CW-1:0] w_data;
  logic             [LANE_IDX_W-1:0] w_sop_lane;
  logic             [LANE_IDX_W-1:0] w_eop_lane;
  logic                              tail;
  logic                              tail_eop;
  logic                              tail_res;
  logic                              head;
  logic                              head_eop;
  ita_buf_entry_e                    kind;
  logic                              is_head_kind;
  logic                              wq_full;
  logic                              e_go;
  logic                              wq_push;
  ita_buf_wq_info_t                  wq_in_info;
  logic             [        CW-1:0] wq_in_data0;
  logic             [        CW-1:0] wq_in_data1;

  // The inject metadata travels with the decision, not with the cells; the start error mark
  // serves the parser, while the buffer aborts on the authoritative eop_err.
  logic                              unused_inject;

  assign unused_inject = ^{w_side.sop_inject, w_side.sop_err};
  assign w_side        = wf_out.side;
  assign w_data        = wf_out.data;
  assign w_sop_lane    = w_side.sop_lane[LANE_IDX_W-1:0];
  assign w_eop_lane    = LANE_IDX_W'(w_side.eop_byte >> $clog2(LANE_BYTES));

  // The open packet owns the word's eop if there is one (a word ends at most one packet). It
  // needs a residue when it started at lane > 0 and its bytes reach past that lane.
  assign tail          = e_act_r;
  assign tail_eop      = tail && w_side.eop;
  assign tail_res      = tail_eop && (e_lane_r != '0) && (w_eop_lane >= e_lane_r);
  assign head          = w_side.sop;
  assign head_eop      = head && w_side.eop && !tail;

  // One entry per word: a head entry (lane 0, or start and end in one word) never shares its
  // word with an open packet, so the tail and head entries never coincide.
  always_comb begin
    if (tail) begin
      kind = tail_res ? ENTRY_TAIL_RES : ENTRY_TAIL;
    end else if (head && w_sop_lane == '0) begin
      kind = ENTRY_HEAD;
    end else if (head && head_eop) begin
      kind = ENTRY_HEAD_END;
    end else begin
      kind = ENTRY_NONE;
    end
  end

  assign is_head_kind = (kind == ENTRY_HEAD) || (kind == ENTRY_HEAD_END);
  assign e_go         = wf_valid && ((kind == ENTRY_NONE) || !wq_full);
  assign wq_push      = e_go && (kind != ENTRY_NONE);
  assign wf_pop       = e_go;

  // Entry data: the open packet's next cell word from the previous word and this one, or a
  // head cell word from this word; the residue is this word rotated by the open packet's lane.
  always_comb begin
    logic [LANE_IDX_W-1:0] lane;
    logic [        CW-1:0] lo;
    lane        = is_head_kind ? w_sop_lane : e_lane_r;
    lo          = is_head_kind ? w_data : e_prev_r;
    wq_in_data0 = funnel(w_data, lo, lane);
    wq_in_data1 = funnel(w_data, w_data, e_lane_r);
  end

  always_comb begin
    unique case (kind)
      ENTRY_TAIL:     wq_in_info.first = e_first_pend_r;
      ENTRY_TAIL_RES: wq_in_info.first = e_first_pend_r;
      ENTRY_HEAD:     wq_in_info.first = 1'b1;
      ENTRY_HEAD_END: wq_in_info.first = 1'b1;
      default:        wq_in_info.first = 1'b0;
    endcase
    unique case (kind)
      ENTRY_TAIL: wq_in_info.last = tail_eop;
      ENTRY_HEAD: wq_in_info.last = head_eop;
      ENTRY_NONE: wq_in_info.last = 1'b0;
      default:    wq_in_info.last = 1'b1;
    endcase
    wq_in_info.two  = (kind == ENTRY_TAIL_RES);
    wq_in_info.err  = w_side.eop_err;
    wq_in_info.tag  = is_head_kind ? w_side.sop_tag : e_tag_r;
    wq_in_info.port = is_head_kind ? w_side.sop_port : e_port_r;
    wq_in_info.len  = is_head_kind ? w_side.sop_len : e_len_r;
    wq_in_info.need = is_head_kind ? wf_out.need : e_need_r;
  end

  // Open-packet state. A packet opens when it starts in a word without ending there; it
  // closes with its eop.
  logic tail_close;
  logic head_open;
  logic prev_load;

  assign tail_close = tail && tail_eop;
  assign head_open = head && !head_eop;
  assign prev_load  = e_go && ((tail && !tail_eop && e_lane_r != '0)
                            || (head_open && w_sop_lane != '0));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e_act_r        <= 1'b0;
      e_first_pend_r <= 1'b0;
      e_lane_r       <= '0;
    end else if (e_go) begin
      if (kind == ENTRY_TAIL || kind == ENTRY_TAIL_RES) begin
        e_first_pend_r <= 1'b0;
      end
      if (head_open) begin
        e_act_r        <= 1'b1;
        e_lane_r       <= w_sop_lane;
        e_first_pend_r <= (w_sop_lane != '0);
      end else if (tail_close) begin
        e_act_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (e_go && head_open) begin
      e_tag_r  <= w_side.sop_tag;
      e_port_r <= w_side.sop_port;
      e_len_r  <= w_side.sop_len;
      e_need_r <= wf_out.need;
    end
  end

  always_ff @(posedge i_clk) begin
    if (prev_load) begin
      e_prev_r <= w_data;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Write queue
  // ------------------------------------------------------------------------------------------

  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);

  localparam int unsigned WQ_W = 2 * CW + $bits(ita_buf_wq_info_t);

  logic [      WQ_W-1:0] wq_out;
  logic                  unused_wq_almost_full;
  logic                  unused_wq_empty;
  logic [WQ_COUNT_W-1:0] unused_wq_count;

  ita_fifo_sync #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_write_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (wq_push),
      .i_data       ({wq_in_info, wq_in_data1, wq_in_data0}),
      .o_full       (wq_full),
      .o_almost_full(unused_wq_almost_full),
      .o_valid      (o_wq_valid),
      .o_data       (wq_out),
      .i_pop        (i_wq_pop),
      .o_empty      (unused_wq_empty),
      .o_count      (unused_wq_count)
  );

  assign o_wq_info  = ita_buf_wq_info_t'(wq_out[2*CW+:$bits(ita_buf_wq_info_t)]);
  assign o_wq_data1 = wq_out[CW+:CW];
  assign o_wq_data0 = wq_out[CW-1:0];

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Bus protocol as fixed by the interface chapter.
  logic bus_stall;

  assign bus_stall = i_bus_valid && !o_bus_ready;

  // The payload of a stalled transfer, one cycle later.
  logic                                bus_stall_q;
  logic [CW+$bits(ita_bus_side_t)-1:0] bus_q;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bus_stall_q <= 1'b0;
    end else begin
      bus_stall_q <= bus_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    bus_q <= {i_bus_data, i_bus_side};
  end

  property p_bus_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    bus_stall_q |-> i_bus_valid && ({i_bus_data, i_bus_side} == bus_q);
  endproperty
  a_bus_stable :
  assert property (p_bus_stable)
  else $error("%m: bus word changed or withdrawn while stalled");

  property p_bus_lane_bits;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_bus_valid |-> (32'(i_bus_side.sop_lane) < NL) && (32'(i_bus_side.eop_byte) < CW / 8);
  endproperty
  a_bus_lane_bits :
  assert property (p_bus_lane_bits)
  else $error("%m: sop_lane or eop_byte beyond the core word");

  property p_bus_port;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_bus_valid && i_bus_side.sop |-> (32'(i_bus_side.sop_port) < NA) && (i_bus_side.sop_len != 0);
  endproperty
  a_bus_port :
  assert property (p_bus_port)
  else $error("%m: packet start with a port beyond the CPU port or a zero length");

  // Every word carries a packet byte; a word starting a packet in a shared word has a tail.
  property p_word_has_packet;
    @(posedge i_clk) disable iff (!i_rst_n) wf_valid |-> tail || head;
  endproperty
  a_word_has_packet :
  assert property (p_word_has_packet)
  else $error("%m: bus word outside any packet");

  property p_shared_word;
    @(posedge i_clk) disable iff (!i_rst_n)
    wf_valid && tail && head |-> w_side.eop && (w_sop_lane != '0)
                               && (w_eop_lane < w_sop_lane);
  endproperty
  a_shared_word :
  assert property (p_shared_word)
  else $error("%m: packet start inside the open packet");

  // The ready reservation holds: S0 always finds room in the FIFO.
  property p_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n)
    s0_valid_r |-> (32'(wf_count) < WORD_FIFO_DEPTH) || wf_pop;
  endproperty
  a_fifo_room :
  assert property (p_fifo_room)
  else $error("%m: word FIFO overflow");

  property p_wq_pop_valid;
    @(posedge i_clk) disable iff (!i_rst_n) i_wq_pop |-> o_wq_valid;
  endproperty
  a_wq_pop_valid :
  assert property (p_wq_pop_valid)
  else $error("%m: write queue popped while empty");
`endif

endmodule
