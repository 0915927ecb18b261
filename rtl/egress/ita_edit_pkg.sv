// ita_edit_pkg: records and constants of the packet editor (doc/units/packet_editor.rst).
// The edit record of a frame copy (built from its next-hop entry, header summary and egress
// port settings), the frame values decided at the first step (length change, rotation, output
// length), the slot context passed from the egress reader, and the byte positions of the
// edited fields in the stream.
// No logic, no latency, no handshake: types, constants and constant functions only.
package ita_edit_pkg;

  // Bytes of the frame start that the header overlay reads (MACs, tags, ethertype).
  localparam int unsigned HDR_BYTES = 32;
  // Every edited field lies in the first 64 stream bytes (the output header ends by byte 34,
  // the IPv4 checksum by byte 41).
  localparam int unsigned EDIT_SPAN_BYTES = 64;
  localparam int unsigned SPAN_POS_W = 6;
  // Output bytes the overlay can write: 14 + 4 * 3 tags + 4 * 2 pushed labels.
  localparam int unsigned OVERLAY_BYTES = 34;
  localparam int unsigned LEN_CHANGE_W = 5;  // signed, -8 .. +12 bytes

  localparam logic [15:0] ETYPE_PUSH_MPLS = ita_pkg::ETYPE_MPLS_UC;

  // Edit record of one frame copy, per egress port (ita_edit_rec). The operations are the
  // effective ones: an operation that does not apply to the received stack is NONE.
  typedef struct packed {
    logic                             routed;        // MAC rewrite and TTL (edit index > 0)
    logic                             ttl_edit;      // routed, an IP header, no swap, not
                                                     // a uniform pop of one of two labels
    logic                             ttl_copy;      // uniform pop of the last label: the IP
                                                     // TTL takes the label's, decremented
    logic                             lttl_copy;     // uniform pop of one of two labels: the
                                                     // new top label takes its TTL
    ita_pkg::ita_mac_t                dmac;
    ita_pkg::ita_mac_t                smac;          // router MAC of the egress port
    ita_pkg::ita_vlan_op_e            vlan_op;
    logic                             vlan_tpid;     // pushed TPID: 0 0x8100, 1 0x88A8
    logic [2:0]                       vlan_pcp;
    logic                             vlan_dei;
    ita_pkg::ita_vid_t                vlan_vid;
    ita_pkg::ita_mpls_op_e            mpls_op;
    logic                             mpls_two;
    logic [ita_pkg::MPLS_LABEL_W-1:0] label0;
    logic [ita_pkg::MPLS_LABEL_W-1:0] label1;
    logic [2:0]                       mpls_tc;
    logic                             mpls_ttl_set;
    logic [7:0]                       mpls_ttl;
    logic [1:0]                       vlan_tags;     // received stack (header summary)
    logic [1:0]                       mpls_labels;
    ita_pkg::ita_l3_kind_e            l3;
    ita_pkg::ita_len_t                frame_len;     // stored length
    logic                             untag_en;      // EDIT_PORT.untag_default
    ita_pkg::ita_vid_t                default_vid;   // PORT_VLAN.default_vid
    logic [1:0]                       extra;         // extra slots after the last read
    // ternary ACL: DSCP rewrite (rule 7)
    logic                             dscp_edit;     // not a mirror copy, an IP header
    logic [ita_pkg::DSCP_W-1:0]       dscp;
  } edit_rec_t;

  // Values decided at step 0 (ita_editor stage E1), held for the rest of the frame.
  typedef struct packed {
    logic                           moved;     // bytes inserted or removed
    logic                           shrink;    // length change below zero
    logic                           fold;      // shrinks within its one word (no end step)
    logic                           tail;      // shrinks, two words or more, keeps its word
                                               // count: the last word is a tail entry
    logic [ita_pkg::BYTE_IDX_W-1:0] rot;       // length change modulo the word bytes
    logic                           push_v;    // a tag is pushed
    logic                           del_v;     // the outer tag is removed
    logic [1:0]                     v_out;     // tags sent
    logic [1:0]                     n_push;    // labels pushed
    ita_pkg::ita_len_t              len_out;   // edited length, at least 60
    ita_pkg::ita_len_t              last_out;  // index of the last output word
  } edit_frame_t;

  // Constant bytes of the overlay: the pushed tag and the pushed labels (TTL excluded).
  typedef struct packed {
    logic [31:0]      tag;      // TPID and TCI, network order
    logic [1:0][23:0] label;    // [0] outer: label, TC, S
    logic             ttl_set;
    logic [7:0]       ttl;
  } edit_push_t;

  // Context of one slot, from the egress reader's read context FIFO.
  typedef struct packed {
    logic [ita_pkg::PORT_W-1:0]     port;
    logic                           phantom;     // extra slot, no buffer read
    logic                           first;       // the frame's first slot
    ita_pkg::ita_cell_ptr_t         head_cell;
    logic [ita_pkg::CELL_CNT_W-1:0] cell_count;
    logic [63:0]                    trap_hdr;    // CPU port, else zero
  } edit_slot_t;

  // Stream positions of the edited fields for a stack of v tags and m labels.
  function automatic logic [SPAN_POS_W:0] l3_pos(logic [1:0] v, logic [1:0] m);
    return (SPAN_POS_W + 1)'(ita_pkg::ETH_HDR_BYTES) + (SPAN_POS_W + 1)'({v, 2'b00})
         + (SPAN_POS_W + 1)'({m, 2'b00});
  endfunction

  function automatic logic [SPAN_POS_W:0] etype_pos(logic [1:0] v);
    return (SPAN_POS_W + 1)'(12) + (SPAN_POS_W + 1)'({v, 2'b00});
  endfunction

  function automatic logic [SPAN_POS_W:0] label_pos(logic [1:0] v);
    return (SPAN_POS_W + 1)'(ita_pkg::ETH_HDR_BYTES) + (SPAN_POS_W + 1)'({v, 2'b00});
  endfunction

  // TTL decrement as the editor applies it: 0 stays 0.
  function automatic logic [7:0] ttl_dec(logic [7:0] ttl);
    return (ttl == 8'd0) ? 8'd0 : ttl - 8'd1;
  endfunction

  // One's-complement 16-bit addition with the end-around carry.
  function automatic logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[15:0] + {15'd0, sum[16]};
  endfunction

  // Checksum difference of a TTL decrement, ~m + m' with m' = m - 0x0100 (RFC 1624 eq. 3).
  localparam logic [15:0] CKSUM_TTL_TERM = 16'hFEFF;

  // The sum of the checksum differences (RFC 1624 equation 3, ~m + m' of each changed word) of a
  // TTL decrement (ttl) and of a DSCP change from dscp_old to dscp_new (dscp, ECN kept), as the
  // one value in 1 .. 0xFFFF that their one's-complement sum takes (0 when neither applies).
  // Modulo 0xFFFF the TOS word's difference is 4 (dscp_new - dscp_old) and the TTL word's
  // -0x0100. With s = dscp_new + ~dscp_old = dscp_new - dscp_old + 63 (one bit wider than the
  // DSCP), each case is s or the DSCP difference between constant bits:
  //   TTL and DSCP:            0xFFFF + 4 (s - 63) - 0x0100 = {1...1, s, 11}
  //   DSCP only, s >= 64:      4 (dscp_new - dscp_old)      = {0...0, diff, 00}
  //   DSCP only, s < 64:       0xFFFF + 4 (s - 63)          = {1...1, s[5:0], 11}
  // so the sum takes a 6-bit addition, not a 16-bit one's-complement addition of its own. An
  // unchanged DSCP gives 0xFEFF with the TTL and 0xFFFF alone, as adding the terms one by one.
  localparam int unsigned CK_HI_W = 16 - ita_pkg::DSCP_W - 2;  // bits above the DSCP field

  function automatic logic [15:0] cksum_term(logic ttl, logic dscp,
                                             logic [ita_pkg::DSCP_W-1:0] dscp_old,
                                             logic [ita_pkg::DSCP_W-1:0] dscp_new);
    logic [  ita_pkg::DSCP_W:0] s;
    logic [ita_pkg::DSCP_W-1:0] diff;
    logic [               15:0] term;
    s    = {1'b0, dscp_new} + {1'b0, ~dscp_old};
    diff = dscp_new - dscp_old;
    if (!dscp) begin
      term = ttl ? CKSUM_TTL_TERM : 16'h0000;
    end else if (ttl) begin
      term = {{(CK_HI_W - 1) {1'b1}}, s, 2'b11};
    end else if (s[ita_pkg::DSCP_W]) begin
      term = {{CK_HI_W{1'b0}}, diff, 2'b00};
    end else begin
      term = {{CK_HI_W{1'b1}}, s[ita_pkg::DSCP_W-1:0], 2'b11};
    end
    return term;
  endfunction

  // One's-complement sum of four 16-bit words in one carry-save addition: the 18-bit sum is
  // folded twice (the first fold's carry is at most 1). The result equals that of three
  // additions with the end-around carry one by one (0 only when every word is 0, a nonzero
  // multiple of 0xFFFF gives 0xFFFF).
  function automatic logic [15:0] ones_add4(logic [15:0] a, logic [15:0] b, logic [15:0] c,
                                            logic [15:0] d);
    logic [17:0] sum;
    logic [16:0] fold;
    sum  = 18'(a) + 18'(b) + 18'(c) + 18'(d);
    fold = 17'(sum[15:0]) + 17'(sum[17:16]);
    return fold[15:0] + 16'(fold[16]);
  endfunction

  // The checksum after a TTL change from ttl_old to ttl_new (the uniform MPLS TTL model's copy)
  // and the DSCP term dscp_term (cksum_term without the TTL), RFC 1624 equation 3: ~m + m' with
  // m = {ttl_old, protocol} and m' = {ttl_new, protocol} is {~ttl_old, 0xFF} +' {ttl_new, 0x00}
  // (the protocol byte cancels: ~p + p = 0xFF with no carry), so HC' = ~(~HC +' {~ttl_old,
  // 0xFF} +' {ttl_new, 0x00} +' dscp_term), one four-word sum.
  function automatic logic [15:0] cksum_copy(logic [15:0] hc, logic [7:0] ttl_old,
                                             logic [7:0] ttl_new, logic [15:0] dscp_term);
    return ~ones_add4(~hc, {~ttl_old, 8'hFF}, {ttl_new, 8'h00}, dscp_term);
  endfunction

  // RFC 1624 equation 3, HC' = ~(~HC + ~m + m'), with the differences summed first (term, from
  // cksum_term): one's-complement addition is associative and commutative, and term is the
  // value that the sum of the differences takes, so the result is that of adding them one by
  // one. A zero term leaves the checksum unchanged.
  function automatic logic [15:0] cksum_update(logic [15:0] hc, logic [15:0] term);
    return ~ones_add(~hc, term);
  endfunction

endpackage
