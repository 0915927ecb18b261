// ita_edit_inplace: the packet editor's same-position edits of one core word of a frame.
// i_word is word i_word_idx of the stored frame (stream bytes i_word_idx * CB and up; byte 0 in
// bits 7:0). The edits of the record that fall into the word are applied at their stream
// positions: MAC rewrite (bytes 0-11), outer TCI rewrite (14-15), swap of the top label
// (label field, TTL decrement), the ethertype of an MPLS push onto an unlabelled frame or of
// the pop of the last label, the IPv4 TTL or IPv6 hop-limit decrement, the DSCP rewrite
// (IPv4 TOS or IPv6 traffic class, ECN kept) and the IPv4 checksum update (RFC 1624
// equation 3); bytes at or past the frame's length are set to zero. The moves of inserted and
// removed bytes are not done here (rotator and overlay).
// o_hdr_word, for the editor's header copy, is o_word with the checksum bytes left as received:
// the copy's bytes from the L3 header on (the checksum lies at byte 24 or later) are never read.
// The IPv4 checksum follows its TTL by two bytes and its TOS by nine; when the TTL or the TOS
// lies in an earlier word, its zero test, its received and sent values and the received TOS
// come from i_ttl_zero, i_ttl_rx, i_ttl_sent and i_tos (kept by the caller from that word's
// outputs). The uniform MPLS TTL model's pop copies the popped label's TTL, decremented, into
// the IP TTL (it can lie a word before the IP TTL: i_lbl_ttl, kept from o_lbl_ttl) or into the
// next label's TTL (same word).
// Latency: combinational. Handshakes: none.
module ita_edit_inplace
  import ita_pkg::*;
  import ita_edit_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned CW  = ita_core_bits(CFG)
) (
    input  logic      [CW-1:0] i_word,
    input  ita_len_t           i_word_idx,
    input  edit_rec_t          i_rec,
    input  logic               i_ttl_zero,  // the IP TTL, in an earlier word, was 0
    input  logic      [   7:0] i_ttl_rx,    // that TTL as received
    input  logic      [   7:0] i_ttl_sent,  // and as sent
    input  logic      [   7:0] i_tos,       // the IPv4 TOS as received, in an earlier word
    input  logic      [   7:0] i_lbl_ttl,   // the top label's TTL as received, earlier word
    output logic      [CW-1:0] o_word,
    output logic      [CW-1:0] o_hdr_word,  // o_word but the checksum bytes, as received
    output logic               o_ttl_seen,  // the IP TTL or hop limit is in this word
    output logic      [   7:0] o_ttl_sent,  // its value as sent
    output logic               o_ttl_zero,  // its received value was 0
    output logic      [   7:0] o_ttl_rx,    // its received value
    output logic               o_lbl_seen,  // the top label's TTL is in this word
    output logic      [   7:0] o_lbl_ttl,   // its received value
    output logic               o_tos_seen,  // the IPv4 TOS of a DSCP rewrite is in this word
    output logic      [   7:0] o_tos        // its received value
);

  localparam int unsigned CB = CW / 8;
  localparam int unsigned NBW = $clog2(CB);
  localparam int unsigned POS_W = SPAN_POS_W + 1;
  localparam int unsigned CK_TOS_BYTES = 9;  // IPv4 checksum offset minus TOS offset

  if (CB < 16 || CB > EDIT_SPAN_BYTES) begin : g_check_width
    $error("%m: core word of %0d bytes not supported (MACs and TCI must lie in word 0)", CB);
  end

  // ------------------------------------------------------------------------------------------
  // Positions of the edits in this word
  // ------------------------------------------------------------------------------------------

  logic [POS_W-1:0] l3p;
  logic [POS_W-1:0] lblp;
  logic [POS_W-1:0] etp;
  logic [POS_W-1:0] ttlp;
  logic [POS_W-1:0] ckp;
  logic [POS_W-1:0] tosp;  // IPv4 TOS; IPv6 traffic class bits 7:2 in bytes l3p and l3p + 1
  logic             word0;

  assign l3p   = l3_pos(i_rec.vlan_tags, i_rec.mpls_labels);
  assign lblp  = label_pos(i_rec.vlan_tags);
  assign etp   = etype_pos(i_rec.vlan_tags);
  assign ttlp  = (i_rec.l3 == L3_IPV6) ? l3p + POS_W'(7) : l3p + POS_W'(8);
  assign ckp   = l3p + POS_W'(10);
  assign tosp  = l3p + POS_W'(1);
  assign word0 = (i_word_idx == '0);

  // A stream position inside this word, and its byte index in the word.
  function automatic logic in_word(logic [POS_W-1:0] pos, ita_len_t idx);
    return (LEN_W'(pos >> NBW) == idx);
  endfunction

  // The word index bits of pos are in_word's business.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [NBW-1:0] local_idx(logic [POS_W-1:0] pos);
    return pos[NBW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ------------------------------------------------------------------------------------------
  // Values
  // ------------------------------------------------------------------------------------------

  logic     [ CB-1:0][7:0] in_b;
  logic     [   15:0]      new_etype;
  logic                    etype_edit;
  logic                    swap;
  logic     [    7:0]      ttl_orig;
  logic                    ttl_here;
  logic     [   15:0]      ck_orig;
  logic                    ck_edit;
  logic                    ck_here;
  logic                    ck_ttl_zero;
  logic     [    7:0]      ck_ttl;
  logic     [    7:0]      lttl_orig;  // swapped label's TTL
  logic                    lttl_here;
  ita_len_t                last_idx;  // index of the frame's last stored word
  logic     [NBW-1:0]      last_byte;  // its last byte

  assign in_b    = i_word;
  // The IPv4 checksum changes with the TTL (rule 5) and the DSCP (rule 7).
  assign ck_edit = (i_rec.ttl_edit || i_rec.dscp_edit) && (i_rec.l3 == L3_IPV4);
  assign swap    = (i_rec.mpls_op == MPLS_OP_SWAP);

  always_comb begin
    etype_edit = 1'b0;
    new_etype  = ETYPE_PUSH_MPLS;
    if ((i_rec.mpls_op == MPLS_OP_PUSH) && (i_rec.mpls_labels == 2'd0)) begin
      etype_edit = 1'b1;
    end else if ((i_rec.mpls_op == MPLS_OP_POP) && (i_rec.mpls_labels == 2'd1)) begin
      etype_edit = 1'b1;
      new_etype  = (i_rec.l3 == L3_IPV6) ? ETYPE_IPV6 : ETYPE_IPV4;
    end
  end

  assign ttl_here = i_rec.ttl_edit && in_word(ttlp, i_word_idx);
  assign ttl_orig = in_b[local_idx(ttlp)];
  // The popped label's TTL (uniform model): from this word, else from the earlier one.
  logic       lbl_here;
  logic [7:0] lbl_ttl;
  logic [7:0] ttl_new;  // the IP TTL as sent

  assign lbl_here    = in_word(lblp + POS_W'(3), i_word_idx);
  assign lbl_ttl     = lbl_here ? in_b[local_idx(lblp+POS_W'(3))] : i_lbl_ttl;
  assign ttl_new     = i_rec.ttl_copy ? ttl_dec(lbl_ttl) : ttl_dec(ttl_orig);
  assign lttl_here   = swap && in_word(lblp + POS_W'(3), i_word_idx);
  assign lttl_orig   = in_b[local_idx(lblp+POS_W'(3))];
  assign ck_here     = ck_edit && in_word(ckp, i_word_idx);
  assign ck_orig     = {in_b[local_idx(ckp)], in_b[local_idx(ckp+POS_W'(1))]};
  // The checksum is even and the TTL two bytes before it: same word unless ckp is word-aligned.
  assign ck_ttl      = in_b[local_idx(ckp-POS_W'(2))];
  assign ck_ttl_zero = (local_idx(ckp) == '0) ? i_ttl_zero : (ck_ttl == 8'd0);

  assign last_idx    = LEN_W'((i_rec.frame_len - 1'b1) >> NBW);
  assign last_byte   = NBW'(i_rec.frame_len - 1'b1);

  assign o_ttl_seen  = ttl_here;
  assign o_ttl_sent  = ttl_new;
  assign o_ttl_zero  = (ttl_orig == 8'd0);
  assign o_ttl_rx    = ttl_orig;
  assign o_lbl_seen  = lbl_here;
  assign o_lbl_ttl   = in_b[local_idx(lblp+POS_W'(3))];

  // DSCP rewrite. The IPv6 traffic class lies in bytes l3p (bits 3:0: DSCP 5:2) and l3p + 1
  // (bits 7:6: DSCP 1:0), both in one word (l3p is even, the word holds 16 bytes or more).
  logic       tos_here;  // IPv4 TOS in this word
  logic       tc_here;  // IPv6 traffic class in this word
  logic [7:0] tos_orig;
  logic [7:0] tos_new;
  logic [7:0] tos_ck;  // the received TOS, for the checksum

  assign tos_here   = i_rec.dscp_edit && (i_rec.l3 == L3_IPV4) && in_word(tosp, i_word_idx);
  assign tc_here    = i_rec.dscp_edit && (i_rec.l3 == L3_IPV6) && in_word(l3p, i_word_idx);
  assign tos_orig   = in_b[local_idx(tosp)];
  assign tos_new    = {i_rec.dscp, tos_orig[1:0]};
  // The TOS lies 9 bytes before the checksum: in the checksum's word unless the checksum is in
  // the word's first 9 bytes (Lab-min only). Chosen by position, not by the word index, so the
  // checksum arithmetic does not wait for the step's word index (the per-port slot count).
  assign tos_ck     = (local_idx(ckp) >= NBW'(CK_TOS_BYTES)) ? tos_orig : i_tos;
  assign o_tos_seen = tos_here;
  assign o_tos      = tos_orig;

  // ------------------------------------------------------------------------------------------
  // Byte multiplexers
  // ------------------------------------------------------------------------------------------

  logic [CB-1:0][7:0] out_b;
  logic [CB-1:0][7:0] hdr_b;  // out_b without the checksum update
  logic [  15:0]      ck_new;

  logic [  15:0]      ck_term;  // the TTL and DSCP differences, summed beside the byte selects
  logic [  15:0]      ck_dec;  // the checksum with the TTL decremented (rule 5)
  logic [  15:0]      ck_copy;  // with the TTL copied from the popped label (uniform model)
  logic [   7:0]      ck_ttl_rx;  // the IP TTL before the checksum, as received
  logic [   7:0]      ck_ttl_sent;  // and as sent

  // The TTL is in the checksum's word unless the checksum is word-aligned (Lab-min only). The
  // copy's checksum is a four-word sum beside the decrement's, chosen at the end, so the
  // decrement's path keeps its one addition.
  assign ck_ttl_rx = (local_idx(ckp) == '0) ? i_ttl_rx : ck_ttl;
  assign ck_ttl_sent = (local_idx(ckp) == '0) ? i_ttl_sent : ttl_dec(lbl_ttl);
  assign ck_term = cksum_term(
      i_rec.ttl_edit && !ck_ttl_zero, i_rec.dscp_edit, tos_ck[7:2], i_rec.dscp
  );
  assign ck_dec = cksum_update(ck_orig, ck_term);
  assign ck_copy = cksum_copy(
      ck_orig, ck_ttl_rx, ck_ttl_sent, cksum_term(1'b0, i_rec.dscp_edit, tos_ck[7:2], i_rec.dscp)
  );
  assign ck_new = i_rec.ttl_copy ? ck_copy : ck_dec;

  // The ECN bits are kept, so they cancel in the checksum difference.
  logic unused_ecn;
  assign unused_ecn = ^tos_ck[1:0];

  always_comb begin
    for (int b = 0; b < CB; b++) begin
      out_b[b] = in_b[b];
      // MAC rewrite: word 0 only (the word holds at least 16 bytes).
      if (word0 && i_rec.routed && (b < 6)) out_b[b] = i_rec.dmac[47-8*b-:8];
      if (word0 && i_rec.routed && (b >= 6) && (b < 12)) out_b[b] = i_rec.smac[47-8*(b-6)-:8];
      // Outer TCI rewrite: PCP and VID, DEI kept.
      if (word0 && (i_rec.vlan_op == VLAN_OP_REWRITE) && (b == 14)) begin
        out_b[b] = {i_rec.vlan_pcp, in_b[b][4], i_rec.vlan_vid[11:8]};
      end
      if (word0 && (i_rec.vlan_op == VLAN_OP_REWRITE) && (b == 15)) begin
        out_b[b] = i_rec.vlan_vid[7:0];
      end
      // Ethertype after the tags.
      if (etype_edit && in_word(etp, i_word_idx) && (NBW'(b) == local_idx(etp))) begin
        out_b[b] = new_etype[15:8];
      end
      if (etype_edit && in_word(
              etp + POS_W'(1), i_word_idx
          ) && (NBW'(b) == local_idx(
              etp + POS_W'(1)
          ))) begin
        out_b[b] = new_etype[7:0];
      end
      // Top label swap: label field, TC and S kept, TTL decremented.
      if (swap && in_word(lblp, i_word_idx) && (NBW'(b) == local_idx(lblp))) begin
        out_b[b] = i_rec.label0[19:12];
      end
      if (swap && in_word(
              lblp + POS_W'(1), i_word_idx
          ) && (NBW'(b) == local_idx(
              lblp + POS_W'(1)
          ))) begin
        out_b[b] = i_rec.label0[11:4];
      end
      if (swap && in_word(
              lblp + POS_W'(2), i_word_idx
          ) && (NBW'(b) == local_idx(
              lblp + POS_W'(2)
          ))) begin
        out_b[b] = {i_rec.label0[3:0], in_b[b][3:0]};
      end
      if (lttl_here && (NBW'(b) == local_idx(lblp + POS_W'(3)))) out_b[b] = ttl_dec(lttl_orig);
      // Uniform pop of one of two labels: the next label takes the popped one's TTL.
      if (i_rec.lttl_copy && in_word(
              lblp + POS_W'(7), i_word_idx
          ) && (NBW'(b) == local_idx(
              lblp + POS_W'(7)
          ))) begin
        out_b[b] = ttl_dec(lbl_ttl);
      end
      // IP TTL or hop limit, IPv4 checksum.
      if (ttl_here && (NBW'(b) == local_idx(ttlp))) out_b[b] = ttl_new;
      // DSCP, ECN kept.
      if (tos_here && (NBW'(b) == local_idx(tosp))) out_b[b] = tos_new;
      if (tc_here && (NBW'(b) == local_idx(l3p))) out_b[b] = {in_b[b][7:4], i_rec.dscp[5:2]};
      if (tc_here && (NBW'(b) == local_idx(tosp))) out_b[b] = {i_rec.dscp[1:0], in_b[b][5:0]};
      hdr_b[b] = out_b[b];
      if (ck_here && (NBW'(b) == local_idx(ckp))) out_b[b] = ck_new[15:8];
      if (ck_here && (NBW'(b) == local_idx(ckp + POS_W'(1)))) out_b[b] = ck_new[7:0];
      // Bytes at or past the frame's end are zero (padding comes from them).
      if ((i_word_idx > last_idx) || ((i_word_idx == last_idx) && (NBW'(b) > last_byte))) begin
        out_b[b] = 8'd0;
        hdr_b[b] = 8'd0;
      end
    end
  end

  assign o_word     = out_b;
  assign o_hdr_word = hdr_b;

  // Push, untag and slot fields are the overlay's and the reader's.
  logic unused_rec;
  assign unused_rec = ^{i_rec.vlan_tpid, i_rec.vlan_dei, i_rec.mpls_two, i_rec.label1,
                        i_rec.mpls_tc, i_rec.mpls_ttl_set, i_rec.mpls_ttl, i_rec.untag_en,
                        i_rec.default_vid, i_rec.extra};

endmodule
