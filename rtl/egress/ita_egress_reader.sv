// ita_egress_reader: per-port packet state, cell reads and the packet editor's slots (core
// clock). Each port holds at most one frame: a dequeued descriptor loads it, and the port issues
// one read per core word of the frame, walking the cell chain (the next cell arrives with a
// cell's last word, so a port waits for it), then the extra slots that the frame's edit record
// asks for (0 to 2, known three cycles after the descriptor). An extra slot takes the read
// request register like a read but sends no o_rd_valid; a delay line of RD_LATENCY returns it
// into the hole its missing read leaves, so reads and extra slots share the context FIFO in
// request order. One slot per cycle, round robin among the ports with one to issue and a credit
// (more free FIFO entries than slots in flight; the editor returns each slot's credit on
// i_slot_done). A frame's first slot waits while the request register holds a slot of its port,
// so two frames of a port are a cycle apart in the responses (the editor's tail entry).
// A port may read in the cycle its descriptor arrives (it bypasses the state). A descriptor
// arrives DEQ_LATENCY cycles after its grant, so its port is known from a delay line of the
// grants: the read arbitration sees no descriptor input, whose fields enter 2:1 selects behind it.
// Latency: descriptor to o_rd_valid one cycle (the request register); response to slot none.
// Handshakes: o_rd_valid/i_rd_ready (registered valid and request, held until ready); read
// responses, descriptors, grants and slots valid only; responses come in request order.
module ita_egress_reader #(
    parameter ita_pkg::ita_cfg_t CFG = ita_pkg::ITA_CFG_EDGE_SWITCH,
    parameter int unsigned FIFO_DEPTH = 8,
    parameter int unsigned RD_LATENCY = 3,  // the buffer manager's read latency
    parameter int unsigned DEQ_LATENCY = ita_pkg::DEQ_LATENCY,  // grant to descriptor, fixed
    localparam int unsigned NA = ita_pkg::ita_num_all_ports(CFG),
    localparam int unsigned CW = ita_pkg::ita_core_bits(CFG),
    localparam int unsigned FREE_W = $clog2(FIFO_DEPTH) + 1
) (
    input logic i_clk,
    input logic i_rst_n,
    // dequeue grants (scheduler) and descriptors (queue manager)
    input logic i_grant_valid,
    input logic [NA-1:0] i_grant_port,  // one-hot
    input logic i_deq_valid,
    input ita_pkg::ita_deq_desc_t i_deq,
    // per-port state for the scheduler
    output logic [NA-1:0] o_port_idle,  // no frame, no dequeue pending
    output logic [NA-1:0] o_port_credit,  // a FIFO entry beyond the reads in flight
    // cell reads from the buffer manager
    output logic o_rd_valid,
    input logic i_rd_ready,
    output ita_pkg::ita_cell_rd_req_t o_rd_req,
    input logic i_rd_rsp_valid,
    input logic [CW-1:0] i_rd_rsp_data,
    input ita_pkg::ita_cell_rd_rsp_t i_rd_rsp,
    // edit records: loaded three cycles after the descriptor, with the frame's extra slots
    input logic [NA-1:0] i_rec_load,
    input logic [1:0] i_rec_extra,
    // slots to the packet editor (response word, zero for an extra slot)
    output logic o_slot_valid,
    output ita_edit_pkg::edit_slot_t o_slot,
    output logic [CW-1:0] o_slot_data,
    input logic [NA-1:0] i_slot_done,  // a slot of the port has ended: its credit is back
    input logic [NA-1:0] i_discard,  // the editor drops the rest of the port's frame
    // egress FIFO write sides
    input logic [NA-1:0][FREE_W-1:0] i_fifo_free,  // free entries, conservative
    input logic [NA-1:0] i_fifo_in_reset  // the FIFO drops what is written
);

  import ita_pkg::*;

  localparam int unsigned CB = CW / 8;  // bytes per core word
  localparam int unsigned CELL_WORDS = ita_cell_words(CFG);
  localparam int unsigned QPP_LOG2 = $clog2(CFG.queues_per_port);
  localparam int unsigned CPU = ita_cpu_port(CFG);
  localparam int unsigned PORT_IDX_W = $clog2(NA);
  localparam int unsigned CTX_DEPTH = 8;
  localparam int unsigned CTX_COUNT_W = $clog2(CTX_DEPTH + 1);
  // Read context: cell's last word, frame's last word, and the editor's slot record (port,
  // extra slot, frame's first slot, head cell, cell count, trap header).
  localparam int unsigned CTX_W = 1 + 1 + $bits(ita_edit_pkg::edit_slot_t);

  // ------------------------------------------------------------------------------------------
  // Parameter checks
  // ------------------------------------------------------------------------------------------

  if (!ita_is_pow2(CB) || CB < 8 || CB > CELL_BYTES) begin : g_check_width
    $error("%m: core word of %0d bytes not supported", CB);
  end
  if (CELL_WORDS > 4) begin : g_check_cell_words
    $error("%m: %0d words per cell do not fit the read request", CELL_WORDS);
  end
  if (NA > (1 << PORT_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the read tag", NA);
  end
  if (RD_LATENCY < 1) begin : g_check_latency
    $error("%m: read latency of %0d cycles not supported", RD_LATENCY);
  end
  if (DEQ_LATENCY < 1) begin : g_check_deq_latency
    $error("%m: dequeue latency of %0d cycles not supported", DEQ_LATENCY);
  end

  // ------------------------------------------------------------------------------------------
  // Per-port frame state
  // ------------------------------------------------------------------------------------------

  logic [NA-1:0] act_r;  // reads of a frame remain
  logic [NA-1:0] wait_r;  // the next cell pointer is awaited
  logic [NA-1:0] first_r;  // the next read is the frame's first
  logic [NA-1:0] pend_r;  // dequeue granted, descriptor not yet here
  ita_cell_ptr_t [NA-1:0] cell_r;
  logic [NA-1:0][1:0] word_r;
  ita_len_t [NA-1:0] rem_r;  // frame bytes not yet read
  ita_cell_ptr_t [NA-1:0] head_r;
  logic [NA-1:0][CELL_CNT_W-1:0] count_r;
  ita_len_t [NA-1:0] len_r;
  ita_trap_hdr_t hdr_r;  // CPU port only
  logic [NA-1:0][FREE_W-1:0] inflight_r;  // slots issued, not yet ended (ita_egress_credit)
  logic [NA-1:0] rec_wait_r;  // the frame's edit record is not yet loaded
  logic [NA-1:0][1:0] extra_r;  // extra slots still to issue

  // Effective state: the stored state, or the descriptor arriving this cycle.
  logic [NA-1:0] arrive;  // the port's descriptor arrives this cycle (from the grants' delay)
  logic [NA-1:0] eff_act;
  logic [NA-1:0] eff_first;
  ita_cell_ptr_t [NA-1:0] eff_cell;
  logic [NA-1:0][1:0] eff_word;
  ita_len_t [NA-1:0] eff_rem;
  ita_cell_ptr_t [NA-1:0] eff_head;
  logic [NA-1:0][CELL_CNT_W-1:0] eff_count;
  ita_len_t [NA-1:0] eff_len;
  ita_trap_hdr_t eff_hdr;
  ita_trap_hdr_t deq_hdr;
  logic [PORT_W-1:0] deq_port;
  logic [NA-1:0] rd_req;  // requests to the read arbiter
  logic [NA-1:0] pick;  // read issued for the port this cycle
  logic [NA-1:0] rsp_here;  // read response for the port
  logic [NA-1:0] rsp_next;  // response carries the port's next cell
  logic [NA-1:0] extra_req;  // an extra slot to issue
  logic [NA-1:0] rd_busy;  // the read request register holds a slot of the port
  logic [NA-1:0] rd_held;  // a slot to issue from the held state (no descriptor arriving)
  logic rd_valid_r;
  ita_cell_rd_req_t rd_req_r;

  assign deq_port = PORT_W'(i_deq.qid >> QPP_LOG2);

  // Trap header from the descriptor (used by the CPU port only).
  always_comb begin
    deq_hdr             = '0;
    deq_hdr.timestamp   = i_deq.timestamp;
    deq_hdr.frame_len   = i_deq.frame_len;
    deq_hdr.trace       = i_deq.trace;
    deq_hdr.mirror      = i_deq.mirror;
    deq_hdr.trap_reason = 5'(i_deq.trap_reason);
    deq_hdr.src_port    = i_deq.src_port;
  end

  // Arrivals: a granted port's descriptor comes exactly DEQ_LATENCY cycles after the grant (the
  // queue manager's fixed latency; a_deq_expected checks i_deq_valid and the port against it),
  // so the arriving port is a register and not decoded from the descriptor's queue.
  logic [DEQ_LATENCY-1:0][NA-1:0] grant_dly_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      grant_dly_r <= '0;
    end else begin
      grant_dly_r <= (DEQ_LATENCY * NA)'({grant_dly_r, i_grant_port & {NA{i_grant_valid}}});
    end
  end

  assign arrive = grant_dly_r[DEQ_LATENCY-1];

  for (genvar p = 0; p < NA; p++) begin : g_eff
    assign eff_act[p]   = arrive[p] || act_r[p];
    assign eff_first[p] = arrive[p] || first_r[p];
    assign eff_cell[p]  = arrive[p] ? i_deq.head_cell : cell_r[p];
    assign eff_word[p]  = arrive[p] ? 2'd0 : word_r[p];
    assign eff_rem[p]   = arrive[p] ? i_deq.frame_len : rem_r[p];
    assign eff_head[p]  = arrive[p] ? i_deq.head_cell : head_r[p];
    assign eff_count[p] = arrive[p] ? i_deq.cell_count : count_r[p];
    assign eff_len[p]   = arrive[p] ? i_deq.frame_len : len_r[p];
    // Extra slots follow the frame's last read, once the record has given their number.
    assign extra_req[p] = !eff_act[p] && !rec_wait_r[p] && (extra_r[p] != 2'd0);
    // A frame's first read waits while the request register holds the port's previous slot.
    // The arriving descriptor only selects between two terms formed from registers.
    assign rd_busy[p]   = rd_valid_r && (rd_req_r.tag == PORT_W'(p));
    assign rd_held[p]   = (act_r[p] && !wait_r[p] && !(first_r[p] && rd_busy[p])) || extra_req[p];
    assign rd_req[p]    = o_port_credit[p] && (arrive[p] ? !rd_busy[p] : rd_held[p]);
  end

  assign eff_hdr = arrive[CPU] ? deq_hdr : hdr_r;

  // ------------------------------------------------------------------------------------------
  // Read arbitration and the read request register
  // ------------------------------------------------------------------------------------------

  logic [        NA-1:0] arb_grant;
  logic                  arb_valid;
  logic [PORT_IDX_W-1:0] arb_idx;
  logic                  arb_locked;
  logic                  issue_ok;  // the request register and the context FIFO have room
  logic                  accept;
  logic                  rd_extra_r;  // the request register holds an extra slot
  logic                  ctx_full;
  logic                  sel_extra;

  assign issue_ok = !ctx_full && (!rd_valid_r || i_rd_ready);
  assign accept   = arb_valid && issue_ok;
  assign pick     = arb_grant & {NA{issue_ok}};

  ita_rr_arbiter #(
      .N              (NA),
      .HOLD_FOR_PACKET(1'b0)
  ) u_read_arb (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_req        (rd_req),
      .o_grant      (arb_grant),
      .o_grant_valid(arb_valid),
      .o_grant_idx  (arb_idx),
      .i_accept     (accept),
      .i_last       (1'b1),
      .o_locked     (arb_locked)
  );

  // Each port's word: its byte count and whether it ends the cell or the frame, formed from the
  // port's own state (or its arriving descriptor, a late input that enters a 2:1 select at the
  // end) beside the arbitration. The grant only enables a port's update and selects the
  // request and context fields; no compare or subtract follows it.
  logic          [NA-1:0]      port_frame_last;
  logic          [NA-1:0]      port_cell_last;
  ita_len_t      [NA-1:0]      port_adv_rem;
  logic          [NA-1:0][1:0] port_adv_word;
  logic                        deq_frame_last;
  ita_len_t                    deq_adv_rem;
  ita_cell_ptr_t               sel_cell;
  logic          [   1:0]      sel_word;
  logic                        sel_first;
  logic                        sel_frame_last;
  logic                        sel_cell_last;

  assign deq_frame_last = (i_deq.frame_len <= LEN_W'(CB));
  assign deq_adv_rem    = i_deq.frame_len - LEN_W'(CB);

  for (genvar p = 0; p < NA; p++) begin : g_word
    assign port_frame_last[p] = arrive[p] ? deq_frame_last : (rem_r[p] <= LEN_W'(CB));
    assign port_cell_last[p]  = port_frame_last[p] || (32'(eff_word[p]) == CELL_WORDS - 1);
    assign port_adv_rem[p]    = arrive[p] ? deq_adv_rem : rem_r[p] - LEN_W'(CB);
    assign port_adv_word[p]   = port_cell_last[p] ? 2'd0 : eff_word[p] + 1'b1;
  end

  // The granted port's fields (arb_grant is one-hot or zero; nothing is taken without a grant).
  assign sel_extra      = (arb_grant & eff_act) == '0;
  assign sel_frame_last = (arb_grant & port_frame_last) != '0;
  assign sel_cell_last  = (arb_grant & port_cell_last) != '0;
  assign sel_cell       = eff_cell[arb_idx];
  assign sel_word       = eff_word[arb_idx];
  assign sel_first      = eff_first[arb_idx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else if (!rd_valid_r || i_rd_ready) begin
      rd_valid_r <= accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (accept) begin
      rd_extra_r        <= sel_extra;
      rd_req_r.cell_ptr <= sel_cell;
      rd_req_r.word     <= sel_word;
      rd_req_r.tag      <= PORT_W'(arb_idx);
    end
  end

  assign o_rd_valid = rd_valid_r && !rd_extra_r;
  assign o_rd_req   = rd_req_r;

  // An extra slot leaves the request register as a read would and comes back RD_LATENCY
  // cycles later, where no read response can be (no read was sent in its cycle).
  logic [RD_LATENCY-1:0] extra_dly_r;
  logic                  extra_rsp;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      extra_dly_r <= '0;
    end else begin
      extra_dly_r <= RD_LATENCY'({extra_dly_r, rd_valid_r && rd_extra_r && i_rd_ready});
    end
  end

  assign extra_rsp = extra_dly_r[RD_LATENCY-1];

  // ------------------------------------------------------------------------------------------
  // Read context FIFO (request order = response order)
  // ------------------------------------------------------------------------------------------

  logic                     [      CTX_W-1:0] ctx_push_data;
  logic                                       ctx_valid;
  logic                     [      CTX_W-1:0] ctx_data;
  logic                                       ctx_almost_full;
  logic                                       ctx_empty;
  logic                     [CTX_COUNT_W-1:0] ctx_count;
  logic                     [ PORT_IDX_W-1:0] ctx_port;
  logic                                       ctx_cell_last;
  logic                                       ctx_frame_last;
  ita_edit_pkg::edit_slot_t                   ctx_slot;
  ita_edit_pkg::edit_slot_t                   sel_slot;
  logic                                       ctx_pop;

  // Only the CPU port's frames carry a header. An extra slot walks no cell chain.
  always_comb begin
    sel_slot            = '0;
    sel_slot.port       = PORT_W'(arb_idx);
    sel_slot.phantom    = sel_extra;
    sel_slot.first      = sel_first && !sel_extra;
    sel_slot.head_cell  = eff_head[arb_idx];
    sel_slot.cell_count = eff_count[arb_idx];
    sel_slot.trap_hdr   = arb_grant[CPU] ? 64'(eff_hdr) : '0;
  end

  assign ctx_push_data = {sel_cell_last && !sel_extra, sel_frame_last && !sel_extra, sel_slot};
  assign {ctx_cell_last, ctx_frame_last, ctx_slot} = ctx_data;
  assign ctx_port = PORT_IDX_W'(ctx_slot.port);
  assign ctx_pop = i_rd_rsp_valid || extra_rsp;

  ita_fifo_sync #(
      .WIDTH(CTX_W),
      .DEPTH(CTX_DEPTH)
  ) u_ctx (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push       (accept),
      .i_data       (ctx_push_data),
      .o_full       (ctx_full),
      .o_almost_full(ctx_almost_full),
      .o_valid      (ctx_valid),
      .o_data       (ctx_data),
      .i_pop        (ctx_pop),
      .o_empty      (ctx_empty),
      .o_count      (ctx_count)
  );

  // ------------------------------------------------------------------------------------------
  // Responses and extra slots: the editor's slots, the next cell
  // ------------------------------------------------------------------------------------------

  for (genvar p = 0; p < NA; p++) begin : g_rsp
    assign rsp_here[p] = i_rd_rsp_valid && (ctx_port == PORT_IDX_W'(p));
    assign rsp_next[p] = rsp_here[p] && ctx_cell_last && !ctx_frame_last;
  end

  assign o_slot_valid = ctx_pop;
  assign o_slot       = ctx_slot;
  assign o_slot_data  = i_rd_rsp_data;

  // ------------------------------------------------------------------------------------------
  // Per-port state registers
  // ------------------------------------------------------------------------------------------

  for (genvar p = 0; p < NA; p++) begin : g_state
    // Control: a pick advances the frame; a descriptor loads it; a response with the next
    // cell releases the wait (never in a cycle the port picks or loads: it is waiting).
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        act_r[p]   <= 1'b0;
        wait_r[p]  <= 1'b0;
        first_r[p] <= 1'b0;
        pend_r[p]  <= 1'b0;
      end else begin
        if (pick[p] && eff_act[p]) begin
          act_r[p]   <= !port_frame_last[p];
          wait_r[p]  <= port_cell_last[p] && !port_frame_last[p];
          first_r[p] <= 1'b0;
        end else if (arrive[p]) begin
          act_r[p]   <= 1'b1;
          wait_r[p]  <= 1'b0;
          first_r[p] <= 1'b1;
        end else if (rsp_next[p]) begin
          wait_r[p] <= 1'b0;
        end
        if (arrive[p]) begin
          pend_r[p] <= 1'b0;
        end else if (i_grant_valid && i_grant_port[p]) begin
          pend_r[p] <= 1'b1;
        end
      end
    end

    // Edit record: awaited from the descriptor on; it gives the extra slots.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rec_wait_r[p] <= 1'b0;
        extra_r[p]    <= '0;
      end else begin
        if (i_rec_load[p]) begin
          rec_wait_r[p] <= 1'b0;
        end else if (arrive[p]) begin
          rec_wait_r[p] <= 1'b1;
        end
        if (i_rec_load[p]) begin
          extra_r[p] <= i_rec_extra;
        end else if (pick[p] && !eff_act[p]) begin
          extra_r[p] <= extra_r[p] - 1'b1;
        end
      end
    end

    // Egress FIFO credit: slots in flight against the free entries; while words are dropped,
    // reads need no FIFO space.
    ita_egress_credit #(
        .FIFO_DEPTH(FIFO_DEPTH),
        .CTX_DEPTH (CTX_DEPTH)
    ) u_credit (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_pick     (pick[p]),
        .i_slot_done(i_slot_done[p]),
        .i_free     (i_fifo_free[p]),
        .i_drop     (i_fifo_in_reset[p] || i_discard[p]),
        .o_credit   (o_port_credit[p]),
        .o_inflight (inflight_r[p])
    );

    // Datapath.
    always_ff @(posedge i_clk) begin
      if (rsp_next[p]) begin
        cell_r[p] <= i_rd_rsp.next_cell;
      end else if (arrive[p]) begin
        cell_r[p] <= i_deq.head_cell;
      end
    end

    always_ff @(posedge i_clk) begin
      if (pick[p] && eff_act[p]) begin
        word_r[p] <= port_adv_word[p];
        rem_r[p]  <= port_adv_rem[p];
      end else if (arrive[p]) begin
        word_r[p] <= eff_word[p];
        rem_r[p]  <= eff_rem[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (arrive[p]) begin
        head_r[p]  <= eff_head[p];
        count_r[p] <= eff_count[p];
        len_r[p]   <= eff_len[p];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive[CPU]) begin
      hdr_r <= deq_hdr;
    end
  end

  for (genvar p = 0; p < NA; p++) begin : g_idle
    assign o_port_idle[p] = !act_r[p] && !pend_r[p] && !rec_wait_r[p] && (extra_r[p] == 2'd0);
  end

  logic unused_signals;
  assign unused_signals = ^{arb_locked, ctx_almost_full, ctx_empty, ctx_count, i_rd_rsp.tag,
                            i_deq.edit_idx, i_deq.hdr, i_deq.copy, i_deq.action, len_r,
                            i_deq.bridged, i_deq.vid, i_deq.dscp};

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_rd_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_rd_valid && !i_rd_ready |=> o_rd_valid && $stable(
        o_rd_req
    );
  endproperty
  a_rd_held :
  assert property (p_rd_held)
  else $error("%m: read request changed before i_rd_ready");

  property p_rsp_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_rd_rsp_valid |-> ctx_valid && (i_rd_rsp.tag == PORT_W'(ctx_port));
  endproperty
  a_rsp_expected :
  assert property (p_rsp_expected)
  else $error("%m: read response without a matching request (tag %0d)", i_rd_rsp.tag);

  property p_extra_hole;
    @(posedge i_clk) disable iff (!i_rst_n)
    extra_rsp |-> !i_rd_rsp_valid && ctx_valid && ctx_slot.phantom;
  endproperty
  a_extra_hole :
  assert property (p_extra_hole)
  else $error("%m: extra slot returned with a read response or out of order");

  property p_rsp_real;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> !ctx_slot.phantom;
  endproperty
  a_rsp_real :
  assert property (p_rsp_real)
  else $error("%m: read response paired with an extra slot's context");

  // The edit record is loaded before the frame's first slot reaches the editor.
  property p_rec_before_slot;
    @(posedge i_clk) disable iff (!i_rst_n) ctx_pop |-> !rec_wait_r[ctx_port];
  endproperty
  a_rec_before_slot :
  assert property (p_rec_before_slot)
  else $error("%m: port %0d slot before its edit record", ctx_port);

  property p_pick_onehot;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        pick
    ) && ((pick & ~rd_req) == '0);
  endproperty
  a_pick_onehot :
  assert property (p_pick_onehot)
  else $error("%m: read pick %b not one-hot or not requested", pick);

  // A descriptor comes exactly when the grants' delay line expects it, for the expected port.
  property p_deq_expected;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_deq_valid == (arrive != '0)) && (!i_deq_valid || ((32'(deq_port) < NA)
    && arrive[PORT_IDX_W'(deq_port)] && pend_r[PORT_IDX_W'(deq_port)]
    && !act_r[PORT_IDX_W'(deq_port)]));
  endproperty
  a_deq_expected :
  assert property (p_deq_expected)
  else $error("%m: descriptor for port %0d not DEQ_LATENCY after its grant", deq_port);

  property p_grant_idle;
    @(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> $onehot(
        i_grant_port
    ) && ((i_grant_port & ~o_port_idle) == '0);
  endproperty
  a_grant_idle :
  assert property (p_grant_idle)
  else $error("%m: dequeue granted to a busy port (%b)", i_grant_port);

  for (genvar p = 0; p < NA; p++) begin : g_port_checks
    // Credits: reads in flight never exceed the free entries, which never exceed the depth.
    property p_credit_range;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_fifo_in_reset[p] || i_discard[p] || (inflight_r[p] <= i_fifo_free[p]))
      && (32'(i_fifo_free[p]) <= FIFO_DEPTH) && (32'(inflight_r[p]) <= CTX_DEPTH);
    endproperty
    a_credit_range :
    assert property (p_credit_range)
    else
      $error(
          "%m: port %0d has %0d reads in flight for %0d free entries",
          p,
          inflight_r[p],
          i_fifo_free[p]
      );

    // Two frames of a port are a cycle apart in the responses (the editor's tail entry).
    property p_first_gap;
      @(posedge i_clk) disable iff (!i_rst_n) pick[p] && eff_act[p] && eff_first[p] |-> !rd_busy[p];
    endproperty
    a_first_gap :
    assert property (p_first_gap)
    else $error("%m: port %0d first read picked behind its previous slot", p);

    property p_next_exclusive;
      @(posedge i_clk) disable iff (!i_rst_n) rsp_next[p] |-> wait_r[p] && !pick[p] && !arrive[p];
    endproperty
    a_next_exclusive :
    assert property (p_next_exclusive)
    else $error("%m: port %0d next cell arrived while not waiting", p);
  end
`endif

endmodule
