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
    logic                             ttl_edit;      // routed, an IP header, no swap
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

  // RFC 1624 equation 3 for the DSCP rewrite: the word {version and IHL, TOS} changes in its
  // TOS byte only, so ~m + m' = ~{0x00, TOS} + {0x00, TOS'}.
  function automatic logic [15:0] cksum_tos_term(logic [7:0] tos_old, logic [7:0] tos_new);
    return ones_add(~{8'h00, tos_old}, {8'h00, tos_new});
  endfunction

  // RFC 1624 equation 3, HC' = ~(~HC + ~m + m'), for a TTL decrement (ttl: m' = m - 0x0100,
  // so ~m + m' = 0xFEFF) and a TOS change (tos, with tos_term from cksum_tos_term), each term
  // added where it applies. The TOS term is formed beside the TTL addition, so that two
  // additions are in series.
  function automatic logic [15:0] cksum_update(logic [15:0] hc, logic ttl, logic tos,
                                               logic [15:0] tos_term);
    logic [15:0] sum;
    sum = ttl ? ones_add(~hc, 16'hFEFF) : ~hc;
    return tos ? ~ones_add(sum, tos_term) : ~sum;
  endfunction

endpackage
