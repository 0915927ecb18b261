// ita_editor: the packet editor's slot pipeline, between the cell-read responses and the
// egress FIFO writes (doc/units/packet_editor.rst). Every slot (a read response, or an extra
// slot of the reader with no buffer read behind it) of any port enters stage E1; responses of
// different ports interleave, so every frame state is kept per port.
// E1: the slot's step (a core narrower than a cell holds one word of look-ahead per port, so
// there step k is slot k + 1); same-position edits of the step's word (ita_edit_inplace); at
// step 0 the untag decision, the length change, the edited length and the rotation, and the
// header copy; the frame's last slot reports done and the transmit event.
// E2: the rotation (ita_edit_shift), the merge with the port's carry register, the header
// overlay (ita_edit_overlay) and the FIFO entry of the output word, if the step yields one.
// E0 registers the slot with its port's edit record. Stage T (the tail entry of a frame that
// shrinks and keeps its word count) and the output registers, one per port, with the FIFO
// write and the slot's credit back to the reader, are ita_edit_out.
// Latency: slot to FIFO write 3 cycles (a tail entry 4); last slot to o_done_valid/o_evt_tx 2.
// Handshakes: slots valid only, one per cycle; FIFO writes only where the reader reserved a
// credit for the slot (a tail entry takes the credit of its frame's step-0 slot).
module ita_editor
  import ita_pkg::*;
  import ita_edit_pkg::*;
#(
    parameter  ita_cfg_t    CFG           = ITA_CFG_EDGE_SWITCH,
    parameter  int unsigned START_ENTRIES = 2,
    localparam int unsigned NA            = ita_num_all_ports(CFG),
    localparam int unsigned CW            = ita_core_bits(CFG),
    localparam int unsigned NBW           = $clog2(CW / 8),
    localparam int unsigned START_W       = $clog2(START_ENTRIES + 1),
    localparam int unsigned ENTRY_W       = 1 + 64 + START_W + 1 + NBW + CW
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    // slots from the reader's read context, with the response word (zero for an extra slot)
    input  logic                                  i_slot_valid,
    input  edit_slot_t                            i_slot,
    input  logic            [CW-1:0]              i_slot_data,
    // edit records (ita_edit_rec), loaded before the frame's first slot
    input  edit_rec_t       [NA-1:0]              i_rec,
    // egress FIFO write sides; the entries {hdr valid, hdr, start, last, bytes - 1, word}, one
    // output register per port; a slot of the port has ended; the rest of the frame is dropped
    input  logic            [NA-1:0]              i_fifo_ready,
    input  logic            [NA-1:0]              i_fifo_in_reset,
    output logic            [NA-1:0]              o_fifo_write,
    output logic            [NA-1:0][ENTRY_W-1:0] o_fifo_entry,
    output logic            [NA-1:0]              o_slot_done,
    output logic            [NA-1:0]              o_discard,
    // completion
    output logic                                  o_done_valid,
    output ita_tx_done_t                          o_done,
    output ita_stat_evt_t                         o_evt_tx,
    // trace tap: the edits of every frame copy at step 0 (registered)
    output ita_trace_edit_t                       o_trace_edit
);

  localparam int unsigned CB = CW / 8;
  localparam int unsigned PORT_IDX_W = $clog2(NA);
  localparam bit LOOK = (CB < CELL_BYTES);
  localparam int unsigned MAX_LEN_OUT = FRAME_MAX_BYTES + 12;
  localparam int unsigned HDR_W = HDR_BYTES * 8;

  if (CB < 16 || !ita_is_pow2(CB) || CB > CELL_BYTES) begin : g_check_width
    $error("%m: core word of %0d bytes not supported", CB);
  end
  if (NA > (1 << PORT_W)) begin : g_check_ports
    $error("%m: %0d ports do not fit the slot's port field", NA);
  end

  // ------------------------------------------------------------------------------------------
  // E0: slot register, with the port's edit record selected
  // ------------------------------------------------------------------------------------------

  // The record is static for the frame (loaded before its first slot), so it is selected here
  // and the wide port multiplexer stays out of E1. The port's slot count, look-ahead word, IP
  // TTL values, TOS and label TTL are selected here too, so that the E1 slot's port register
  // does not drive their per-port selects in front of the in-place edits and the checksum
  // addition; the slot in E1 may be updating them for the same port in this cycle, so its new
  // values are forwarded. The slot index, the step index, its valid bit and its step-0 test
  // are formed here from that slot count and the slot's first bit, so that the word-index
  // compares of the in-place edits in E1 start at a register. An extra slot's word is zeroed
  // here, so that the phantom bit's fan-out to every data bit is not in front of E1's edits.
  logic                e1_valid_r;
  edit_slot_t          e1_slot_r;
  logic       [CW-1:0] e1_data_r;
  edit_rec_t           e1_rec_r;
  logic                e1_ttl_zero_r;
  logic       [   7:0] e1_ttl_rx_r;
  logic       [   7:0] e1_ttl_sent_r;
  logic       [   7:0] e1_tos_r;
  logic       [   7:0] e1_lbl_ttl_r;
  ita_len_t            e1_slot_idx_r;
  ita_len_t            e1_step_idx_r;
  logic                e1_step_valid_r;
  logic                e1_step_first_r;
  logic       [CW-1:0] e1_hold_r;
  logic                e0_fwd;  // the slot in E1 is of the same port
  ita_len_t            e0_slot_cnt;
  ita_len_t            e0_slot_idx;
  ita_len_t            e0_step_idx;
  logic                e0_step_valid;
  logic       [CW-1:0] e0_hold;
  logic                e0_ttl_zero;
  logic       [   7:0] e0_ttl_rx;
  logic       [   7:0] e0_ttl_sent;
  logic       [   7:0] e0_tos;
  logic       [   7:0] e0_lbl_ttl;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e1_valid_r <= 1'b0;
    end else begin
      e1_valid_r <= i_slot_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_slot_valid) begin
      e1_slot_r       <= i_slot;
      e1_data_r       <= i_slot.phantom ? '0 : i_slot_data;
      e1_rec_r        <= i_rec[PORT_IDX_W'(i_slot.port)];
      e1_ttl_zero_r   <= e0_ttl_zero;
      e1_ttl_rx_r     <= e0_ttl_rx;
      e1_ttl_sent_r   <= e0_ttl_sent;
      e1_tos_r        <= e0_tos;
      e1_lbl_ttl_r    <= e0_lbl_ttl;
      e1_slot_idx_r   <= e0_slot_idx;
      e1_step_idx_r   <= e0_step_idx;
      e1_step_valid_r <= e0_step_valid;
      e1_step_first_r <= e0_step_valid && (e0_step_idx == '0);
      e1_hold_r       <= e0_hold;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E1: slot and step
  // ------------------------------------------------------------------------------------------

  logic        [PORT_IDX_W-1:0]            port;
  edit_rec_t                               rec;
  ita_len_t                                slot_idx;  // slot of the frame
  ita_len_t                                last_in;  // index of the frame's last stored word
  logic        [       NBW-1:0]            len_low;
  logic                                    final_slot;
  logic                                    step_valid;
  ita_len_t                                step_idx;  // word of the frame that this step processes
  logic                                    step0;
  logic        [        CW-1:0]            data;
  logic        [        CW-1:0]            cur_raw;
  logic        [        CW-1:0]            nxt_raw;

  ita_len_t    [        NA-1:0]            slot_cnt_r;
  edit_frame_t [        NA-1:0]            frm_r;
  logic        [        NA-1:0][HDR_W-1:0] hdr_r;
  logic        [        NA-1:0][      7:0] ttl_r;  // IP TTL as sent
  logic        [        NA-1:0]            ttl_zero_r;  // its received value was 0
  logic        [        NA-1:0][      7:0] ttl_rx_r;  // its received value
  logic        [        NA-1:0][      7:0] lbl_ttl_r;  // the top label's TTL as received
  logic        [        NA-1:0][      7:0] tos_r;  // IPv4 TOS as received (DSCP rewrite)

  assign port        = PORT_IDX_W'(e1_slot_r.port);
  assign rec         = e1_rec_r;
  assign slot_idx    = e1_slot_idx_r;
  assign e0_slot_idx = i_slot.first ? '0 : e0_slot_cnt;
  assign last_in     = LEN_W'((rec.frame_len - 1'b1) >> NBW);
  assign len_low     = NBW'(rec.frame_len - 1'b1);  // bytes in the last stored word, minus one
  assign final_slot  = (slot_idx == last_in + LEN_W'(rec.extra));
  assign data        = e1_data_r;
  // The slot's first and phantom bits have served at E0 (slot index, zeroed word).
  logic unused_first;
  assign unused_first = ^{e1_slot_r.first, e1_slot_r.phantom};

  if (LOOK) begin : g_look
    logic [NA-1:0][CW-1:0] hold_r;  // look-ahead word of each port

    assign e0_step_valid = (e0_slot_idx != '0);
    assign e0_step_idx   = e0_slot_idx - 1'b1;
    assign cur_raw       = e1_hold_r;
    assign nxt_raw       = data;
    assign e0_hold       = e0_fwd ? data : hold_r[PORT_IDX_W'(i_slot.port)];

    for (genvar p = 0; p < NA; p++) begin : g_hold
      always_ff @(posedge i_clk) begin
        if (e1_valid_r && (port == PORT_IDX_W'(p))) hold_r[p] <= data;
      end
    end
  end else begin : g_no_look
    assign e0_step_valid = 1'b1;
    assign e0_step_idx   = e0_slot_idx;
    assign cur_raw       = data;
    assign nxt_raw       = '0;
    assign e0_hold       = '0;

    logic unused_hold;
    assign unused_hold = ^e1_hold_r;
  end

  assign step_valid = e1_step_valid_r;
  assign step_idx   = e1_step_idx_r;
  assign step0      = e1_valid_r && e1_step_first_r;

  // Same-position edits of the step's word, and of the look-ahead word for the header copy
  // and the IP TTL. The look-ahead word's checksum bytes lie past the header bytes the overlay
  // reads, so its TTL-zero and TOS inputs need not wait for the step word's TTL and TOS.
  logic [CW-1:0] cur_ed;
  logic [CW-1:0] nxt_ed;
  logic [CW-1:0] cur_hdr;  // the edited words without the checksum update, for the header copy
  logic [CW-1:0] nxt_hdr;
  logic          cur_ttl_seen;
  logic [   7:0] cur_ttl_sent;
  logic          cur_ttl_zero;
  logic [   7:0] cur_ttl_rx;
  logic          cur_lbl_seen;
  logic [   7:0] cur_lbl_ttl;
  logic          nxt_ttl_seen;
  logic [   7:0] nxt_ttl_sent;
  logic          nxt_ttl_zero;
  logic [   7:0] nxt_ttl_rx;
  logic          nxt_lbl_seen;
  logic [   7:0] nxt_lbl_ttl;
  logic          cur_tos_seen;
  logic [   7:0] cur_tos;
  logic          nxt_tos_seen;
  logic [   7:0] nxt_tos;

  ita_edit_inplace #(
      .CFG(CFG)
  ) u_inplace_cur (
      .i_word    (cur_raw),
      .i_word_idx(step_idx),
      .i_rec     (rec),
      .i_ttl_zero(e1_ttl_zero_r),
      .i_ttl_rx  (e1_ttl_rx_r),
      .i_ttl_sent(e1_ttl_sent_r),
      .i_tos     (e1_tos_r),
      .i_lbl_ttl (e1_lbl_ttl_r),
      .o_word    (cur_ed),
      .o_hdr_word(cur_hdr),
      .o_ttl_seen(cur_ttl_seen),
      .o_ttl_sent(cur_ttl_sent),
      .o_ttl_zero(cur_ttl_zero),
      .o_ttl_rx  (cur_ttl_rx),
      .o_lbl_seen(cur_lbl_seen),
      .o_lbl_ttl (cur_lbl_ttl),
      .o_tos_seen(cur_tos_seen),
      .o_tos     (cur_tos)
  );

  if (LOOK) begin : g_inplace_next
    ita_edit_inplace #(
        .CFG(CFG)
    ) u_inplace_next (
        .i_word    (nxt_raw),
        .i_word_idx(slot_idx),       // step_idx + 1
        .i_rec     (rec),
        .i_ttl_zero(e1_ttl_zero_r),
        .i_ttl_rx  (e1_ttl_rx_r),
        .i_ttl_sent(e1_ttl_sent_r),
        .i_tos     (e1_tos_r),
        .i_lbl_ttl (e1_lbl_ttl_r),
        .o_word    (nxt_ed),
        .o_hdr_word(nxt_hdr),
        .o_ttl_seen(nxt_ttl_seen),
        .o_ttl_sent(nxt_ttl_sent),
        .o_ttl_zero(nxt_ttl_zero),
        .o_ttl_rx  (nxt_ttl_rx),
        .o_lbl_seen(nxt_lbl_seen),
        .o_lbl_ttl (nxt_lbl_ttl),
        .o_tos_seen(nxt_tos_seen),
        .o_tos     (nxt_tos)
    );
  end else begin : g_no_inplace_next
    assign nxt_ed       = '0;
    assign nxt_hdr      = '0;
    assign nxt_ttl_seen = 1'b0;
    assign nxt_ttl_sent = '0;
    assign nxt_ttl_zero = 1'b0;
    assign nxt_ttl_rx   = '0;
    assign nxt_lbl_seen = 1'b0;
    assign nxt_lbl_ttl  = '0;
    assign nxt_tos_seen = 1'b0;
    assign nxt_tos      = '0;

    logic unused_next;
    assign unused_next = ^nxt_raw;
  end

  // The IP TTL as sent, for the pushed labels: 0 until the frame's TTL has been seen (a copy
  // without an IP header keeps 0).
  logic       ttl_seen;
  logic       ttl_first;  // the frame's first step
  logic [7:0] ttl_prev;
  logic       ttl_zero_prev;
  logic [7:0] ttl_rx_prev;
  logic [7:0] ttl_eff;
  logic       ttl_zero_eff;
  logic [7:0] ttl_rx_eff;

  assign ttl_first     = e1_step_first_r;
  assign ttl_prev      = ttl_first ? 8'd0 : e1_ttl_sent_r;
  assign ttl_zero_prev = ttl_first ? 1'b0 : e1_ttl_zero_r;
  assign ttl_rx_prev   = ttl_first ? 8'd0 : e1_ttl_rx_r;
  assign ttl_seen      = step_valid && (cur_ttl_seen || nxt_ttl_seen);
  assign ttl_eff       = !ttl_seen ? ttl_prev : (cur_ttl_seen ? cur_ttl_sent : nxt_ttl_sent);
  assign ttl_zero_eff  = !ttl_seen ? ttl_zero_prev : (cur_ttl_seen ? cur_ttl_zero : nxt_ttl_zero);
  assign ttl_rx_eff    = !ttl_seen ? ttl_rx_prev : (cur_ttl_seen ? cur_ttl_rx : nxt_ttl_rx);

  // ------------------------------------------------------------------------------------------
  // E1: frame values at step 0 (untag decision, length change, rotation)
  // ------------------------------------------------------------------------------------------

  edit_frame_t                    frm_new;
  edit_frame_t                    frm_eff;
  logic        [       HDR_W-1:0] hdr_new;
  logic                           has_tag;  // an outer tag after the VLAN operation
  ita_vid_t                       vid_after;  // its VID
  logic                           untag;
  logic                           push;
  logic                           pop_m;
  logic signed [LEN_CHANGE_W-1:0] delta;
  logic        [         LEN_W:0] len_sum;

  assign push = (rec.vlan_op == VLAN_OP_PUSH);
  assign pop_m = (rec.mpls_op == MPLS_OP_POP);
  assign has_tag = push || (rec.vlan_op == VLAN_OP_REWRITE)
                || ((rec.vlan_op == VLAN_OP_NONE) && (rec.vlan_tags != 2'd0));
  // The received outer VID: stream bytes 14 and 15 (word 0, which holds at least 16 bytes).
  assign vid_after = (rec.vlan_op == VLAN_OP_NONE) ? {cur_raw[115:112], cur_raw[127:120]}
                                                   : rec.vlan_vid;
  assign untag = rec.untag_en && has_tag && (vid_after == rec.default_vid);

  always_comb begin
    frm_new.push_v = push && !untag;
    frm_new.del_v = (rec.vlan_op == VLAN_OP_POP) || (untag && !push);
    frm_new.n_push = (rec.mpls_op != MPLS_OP_PUSH) ? 2'd0 : (rec.mpls_two ? 2'd2 : 2'd1);
    frm_new.v_out = rec.vlan_tags + 2'(frm_new.push_v) - 2'(frm_new.del_v);
    frm_new.moved = frm_new.push_v || frm_new.del_v || (frm_new.n_push != 2'd0) || pop_m;
    delta = LEN_CHANGE_W'({frm_new.push_v, 2'b00}) - LEN_CHANGE_W'({frm_new.del_v, 2'b00})
          + LEN_CHANGE_W'({frm_new.n_push, 2'b00}) - LEN_CHANGE_W'({pop_m, 2'b00});
    frm_new.shrink = delta[LEN_CHANGE_W-1];
    // A one-word frame that shrinks has no next word to wait for: its output word is written
    // at step 0, with no end step (a core as wide as a cell; a narrower one holds every frame
    // in four words or more).
    frm_new.fold = !LOOK && frm_new.shrink && (last_in == '0);
    // A frame of two words or more that shrinks by 4 or 8 bytes keeps its word count when its
    // last word holds more than that many bytes (then the edited length needs no padding): its
    // last two output words both come from its last step, the last one as the tail entry. The
    // test reads the record's length, not the edited one, so it stays beside the untag compare.
    frm_new.tail = frm_new.shrink && (last_in != '0)
                && ((delta == LEN_CHANGE_W'(-4)) ? (len_low >= NBW'(4)) : (len_low >= NBW'(8)));
    frm_new.rot = BYTE_IDX_W'(NBW'(delta));
    len_sum = {1'b0, rec.frame_len} + {{(LEN_W + 1 - LEN_CHANGE_W) {delta[LEN_CHANGE_W-1]}}, delta};
    frm_new.len_out = (len_sum < (LEN_W + 1)'(FRAME_MIN_BYTES)) ? LEN_W'(FRAME_MIN_BYTES)
                                                                 : LEN_W'(len_sum);
    frm_new.last_out = LEN_W'((frm_new.len_out - 1'b1) >> NBW);
  end

  // Header copy: the edited stream bytes 0 .. HDR_BYTES - 1 (step word and look-ahead word).
  // The checksum bytes are left out of it: the overlay reads the copy below 14 + 4v only (at
  // most byte 21), the checksum lies at byte 24 or later, and its addition stays out of the
  // copy's paths (the per-port copy register and, in Lab-min, the look-ahead word's edits).
  assign hdr_new = HDR_W'({nxt_hdr, cur_hdr});
  // The look-ahead word serves the header copy only (its step comes one slot later).
  logic unused_nxt_ed;
  assign unused_nxt_ed = ^nxt_ed;

  assign frm_eff       = step0 ? frm_new : frm_r[port];

  // Pushed tag and labels.
  edit_push_t push_new;

  always_comb begin
    push_new.tag = {
      rec.vlan_tpid ? ETYPE_QINQ : ETYPE_VLAN, rec.vlan_pcp, rec.vlan_dei, rec.vlan_vid
    };
    // S bit: on the innermost pushed label when nothing was below.
    push_new.label[0] = {rec.label0, rec.mpls_tc, !rec.mpls_two && (rec.mpls_labels == 2'd0)};
    push_new.label[1] = {rec.label1, rec.mpls_tc, rec.mpls_labels == 2'd0};
    push_new.ttl_set = rec.mpls_ttl_set;
    push_new.ttl = rec.mpls_ttl;
  end

  // ------------------------------------------------------------------------------------------
  // E1: per-port registers
  // ------------------------------------------------------------------------------------------

  // The TOS is seen before the checksum word: in the step word or the look-ahead word.
  logic       ttl_wr;
  logic       tos_wr;
  logic       lbl_wr;
  logic [7:0] lbl_eff;
  logic [7:0] tos_eff;

  assign ttl_wr  = ttl_seen || ttl_first;
  assign tos_wr  = step_valid && (cur_tos_seen || nxt_tos_seen);
  // The top label's TTL, for the uniform model's copy into an IP TTL of a later word. With the
  // look-ahead, a copy computed in the look-ahead word may take a stale label TTL (the label
  // is then in the step word of the same slot); that copy only reaches ttl_r, which the step
  // word's own copy overwrites one slot later, before any checksum or label reads it.
  assign lbl_wr  = step_valid && (cur_lbl_seen || nxt_lbl_seen);
  assign lbl_eff = cur_lbl_seen ? cur_lbl_ttl : nxt_lbl_ttl;
  assign tos_eff = cur_tos_seen ? cur_tos : nxt_tos;

  for (genvar p = 0; p < NA; p++) begin : g_e1_state
    logic slot_here;
    assign slot_here = e1_valid_r && (port == PORT_IDX_W'(p));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        slot_cnt_r[p] <= '0;
      end else if (slot_here) begin
        slot_cnt_r[p] <= slot_idx + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (slot_here && step0) begin
        frm_r[p] <= frm_new;
        hdr_r[p] <= hdr_new;
      end
      if (slot_here && ttl_wr) begin
        ttl_r[p]      <= ttl_eff;
        ttl_zero_r[p] <= ttl_zero_eff;
        ttl_rx_r[p]   <= ttl_rx_eff;
      end
      if (slot_here && lbl_wr) begin
        lbl_ttl_r[p] <= lbl_eff;
      end
      if (slot_here && tos_wr) begin
        tos_r[p] <= tos_eff;
      end
    end
  end

  // E0 selects of the per-port slot count, TTL values, TOS and label TTL, with the E1 slot's
  // writes forwarded.
  assign e0_fwd      = e1_valid_r && (port == PORT_IDX_W'(i_slot.port));
  assign e0_slot_cnt = e0_fwd ? slot_idx + 1'b1 : slot_cnt_r[PORT_IDX_W'(i_slot.port)];
  assign e0_ttl_zero = (e0_fwd && ttl_wr) ? ttl_zero_eff : ttl_zero_r[PORT_IDX_W'(i_slot.port)];
  assign e0_tos      = (e0_fwd && tos_wr) ? tos_eff : tos_r[PORT_IDX_W'(i_slot.port)];
  assign e0_ttl_rx   = (e0_fwd && ttl_wr) ? ttl_rx_eff : ttl_rx_r[PORT_IDX_W'(i_slot.port)];
  assign e0_ttl_sent = (e0_fwd && ttl_wr) ? ttl_eff : ttl_r[PORT_IDX_W'(i_slot.port)];
  assign e0_lbl_ttl  = (e0_fwd && lbl_wr) ? lbl_eff : lbl_ttl_r[PORT_IDX_W'(i_slot.port)];

  // Completion: the frame's last slot.
  logic          done_valid_r;
  ita_tx_done_t  done_r;
  ita_stat_evt_t evt_tx_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r   <= 1'b0;
      evt_tx_r.valid <= 1'b0;
    end else begin
      done_valid_r   <= e1_valid_r && final_slot;
      evt_tx_r.valid <= e1_valid_r && final_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_valid_r && final_slot) begin
      done_r.head_cell  <= e1_slot_r.head_cell;
      done_r.cell_count <= e1_slot_r.cell_count;
      evt_tx_r.port     <= e1_slot_r.port;
      evt_tx_r.qid      <= '0;
      evt_tx_r.has_qid  <= 1'b0;
      evt_tx_r.reason   <= DROP_NONE;
      evt_tx_r.bytes    <= STAT_BYTES_W'(frm_eff.len_out);
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done       = done_r;
  assign o_evt_tx     = evt_tx_r;

  // Trace tap: the frame values of step 0 with the record's effective operations.
  ita_trace_edit_t trace_edit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_edit_r.valid <= 1'b0;
    end else begin
      trace_edit_r.valid <= step0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step0) begin
      trace_edit_r.port         <= e1_slot_r.port;
      trace_edit_r.head_cell    <= e1_slot_r.head_cell;
      trace_edit_r.mac          <= rec.routed;
      trace_edit_r.ttl          <= rec.ttl_edit;
      trace_edit_r.cksum        <= rec.ttl_edit && (rec.l3 == L3_IPV4);
      trace_edit_r.vlan_push    <= frm_new.push_v;
      trace_edit_r.vlan_pop     <= frm_new.del_v;
      trace_edit_r.vlan_rewrite <= (rec.vlan_op == VLAN_OP_REWRITE) && !untag;
      trace_edit_r.untag        <= untag;
      trace_edit_r.mpls_op      <= rec.mpls_op;
      trace_edit_r.mpls_push    <= frm_new.n_push;
      trace_edit_r.len          <= frm_new.len_out;
    end
  end

  assign o_trace_edit = trace_edit_r;

  // ------------------------------------------------------------------------------------------
  // E1 to E2 register
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic [PORT_IDX_W-1:0] port;
    logic                  step_valid;
    ita_len_t              step_idx;
    logic                  final_slot;
    edit_frame_t           frm;
    edit_push_t            push;
    logic [7:0]            ttl;
    logic [63:0]           trap_hdr;
    logic                  step0;       // hdr holds the header copy (later steps: hdr_r)
    logic [HDR_W-1:0]      hdr;
    logic [CW-1:0]         word;
  } e2_t;

  logic e2_valid_r;
  e2_t  e2_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      e2_valid_r <= 1'b0;
    end else begin
      e2_valid_r <= e1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (e1_valid_r) begin
      e2_r.port       <= port;
      e2_r.step_valid <= step_valid;
      e2_r.step_idx   <= step_idx;
      e2_r.final_slot <= final_slot;
      e2_r.frm        <= frm_eff;
      e2_r.push       <= push_new;
      e2_r.ttl        <= ttl_eff;
      e2_r.trap_hdr   <= e1_slot_r.trap_hdr;
      e2_r.hdr        <= hdr_new;
      e2_r.step0      <= step0;
      e2_r.word       <= cur_ed;
    end
  end

  // ------------------------------------------------------------------------------------------
  // E2: rotation, carry merge, overlay, FIFO entry
  // ------------------------------------------------------------------------------------------

  logic          [     CW-1:0]         rotated;
  logic          [     CW-1:0]         merged;
  logic          [     CW-1:0]         edited;
  logic          [     NA-1:0][CW-1:0] carry_r;  // previous step's rotated word, per port
  logic          [     CW-1:0]         carry;
  ita_len_t                            out_idx;  // output word of this step
  logic                                emit;
  logic                                out_first;
  logic                                out_last;
  logic          [    NBW-1:0]         out_nbm1;
  logic          [START_W-1:0]         out_start;
  ita_trap_hdr_t                       trap_hdr;

  ita_edit_shift #(
      .BYTES(CB),
      .STEP (4)
  ) u_shift (
      .i_word  (e2_r.word),
      .i_amount(NBW'(e2_r.frm.rot)),
      .o_word  (rotated)
  );

  assign carry = carry_r[e2_r.port];

  // Header copy: made at step 0, kept per port for the later output words.
  logic [HDR_W-1:0] hdr_e2;
  assign hdr_e2 = e2_r.step0 ? e2_r.hdr : hdr_r[e2_r.port];

  // Output bytes below the rotation come from the previous word of the port. A folded frame
  // (one word that shrinks) takes them from its own rotated word, and the bytes from the
  // rotation on are past its end (zero: the padding of a frame that lost eight bytes).
  logic [CW-1:0] low_src;
  logic [CW-1:0] high_src;

  assign low_src  = e2_r.frm.fold ? rotated : carry;
  assign high_src = e2_r.frm.fold ? '0 : rotated;

  always_comb begin
    for (int b = 0; b < CB; b++) begin
      merged[8*b+:8] = (NBW'(b) < NBW'(e2_r.frm.rot)) ? low_src[8*b+:8] : high_src[8*b+:8];
    end
  end

  for (genvar p = 0; p < NA; p++) begin : g_carry
    always_ff @(posedge i_clk) begin
      if (e2_valid_r && e2_r.step_valid && (e2_r.port == PORT_IDX_W'(p))) begin
        carry_r[p] <= rotated;
      end
    end
  end

  // A growing or same-length frame writes output word k at step k, a shrinking one word k - 1
  // (a folded one its word 0 at step 0).
  logic late;

  assign late = e2_r.frm.shrink && !e2_r.frm.fold;
  assign out_idx = e2_r.step_idx - LEN_W'(late);
  assign emit = e2_valid_r && e2_r.step_valid && (e2_r.step_idx >= LEN_W'(late))
             && (out_idx <= e2_r.frm.last_out);

  ita_edit_overlay #(
      .CFG(CFG)
  ) u_overlay (
      .i_word    (merged),
      .i_word_idx(out_idx),
      .i_hdr     (hdr_e2),
      .i_frm     (e2_r.frm),
      .i_push    (e2_r.push),
      .i_ttl_sent(e2_r.ttl),
      .o_word    (edited)
  );

  assign out_first = (out_idx == '0);
  assign out_last = (out_idx == e2_r.frm.last_out);
  assign out_nbm1 = out_last ? NBW'(e2_r.frm.len_out - 1'b1) : NBW'(CB - 1);
  // Start threshold: the frame's output words, at most START_ENTRIES.
  assign out_start = (32'(e2_r.frm.last_out) + 1 >= START_ENTRIES)
      ? START_W'(START_ENTRIES) : START_W'(e2_r.frm.last_out + 1'b1);

  // The CPU port's trap header gives the edited length.
  always_comb begin
    trap_hdr           = ita_trap_hdr_t'(e2_r.trap_hdr);
    trap_hdr.frame_len = e2_r.frm.len_out;
  end

  logic [ENTRY_W-1:0] out_entry;

  assign out_entry = {out_first, 64'(trap_hdr), out_start, out_last, out_nbm1, edited};

  // ------------------------------------------------------------------------------------------
  // T and the output registers (ita_edit_out)
  // ------------------------------------------------------------------------------------------

  ita_edit_out #(
      .CFG          (CFG),
      .START_ENTRIES(START_ENTRIES)
  ) u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_e2_valid     (e2_valid_r),
      .i_port         (e2_r.port),
      .i_step0        (e2_r.step0),
      .i_final_slot   (e2_r.final_slot),
      .i_tail         (e2_r.frm.tail),
      .i_rot          (NBW'(e2_r.frm.rot)),
      .i_len_out      (e2_r.frm.len_out),
      .i_last_out     (e2_r.frm.last_out),
      .i_emit         (emit),
      .i_entry        (out_entry),
      .i_carry        (carry_r),
      .i_fifo_ready   (i_fifo_ready),
      .i_fifo_in_reset(i_fifo_in_reset),
      .o_fifo_write   (o_fifo_write),
      .o_fifo_entry   (o_fifo_entry),
      .o_slot_done    (o_slot_done),
      .o_discard      (o_discard)
  );

  // ------------------------------------------------------------------------------------------
  // Assertions
  // ------------------------------------------------------------------------------------------

`ifndef SYNTHESIS
  property p_len_range;
    @(posedge i_clk) disable iff (!i_rst_n)
    step0 |-> (32'(frm_new.len_out) >= FRAME_MIN_BYTES) && (32'(frm_new.len_out) <= MAX_LEN_OUT);
  endproperty
  a_len_range :
  assert property (p_len_range)
  else $error("%m: edited length %0d outside 60 .. %0d", frm_new.len_out, MAX_LEN_OUT);

  property p_slot_port;
    @(posedge i_clk) disable iff (!i_rst_n) i_slot_valid |-> (32'(i_slot.port) < NA);
  endproperty
  a_slot_port :
  assert property (p_slot_port)
  else $error("%m: slot for port %0d beyond the ports", i_slot.port);

  // Slots of a frame: its words and its extra slots, no more.
  property p_slot_count;
    @(posedge i_clk) disable iff (!i_rst_n)
    e1_valid_r |-> (slot_idx <= last_in + LEN_W'(rec.extra));
  endproperty
  a_slot_count :
  assert property (p_slot_count)
  else $error("%m: port %0d slot %0d past the frame's last slot", port, slot_idx);

  // A frame with a tail entry has no end step.
  property p_tail_no_end;
    @(posedge i_clk) disable iff (!i_rst_n) step0 && frm_new.tail |-> (rec.extra == 2'(LOOK));
  endproperty
  a_tail_no_end :
  assert property (p_tail_no_end)
  else $error("%m: port %0d frame with a tail entry takes %0d extra slots", port, rec.extra);

`endif

endmodule
