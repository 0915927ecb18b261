// ita_edit_overlay: the output header of a frame that inserts or removes bytes.
// i_word is output word i_word_idx as the rotator and the carry merge made it: every byte
// holds the stream byte moved by the whole length change, right for the remaining labels, the
// L3 header and the payload. Below the end of the pushed labels (14 + 4 * tags sent + 4 *
// labels pushed, at most 34 bytes) the output is rebuilt instead: bytes 0-11 from the header
// copy (in-place edited MACs), the pushed tag at 12-15, the kept tags and the ethertype from
// the header copy moved by the VLAN change (-4, 0 or +4 bytes), then the pushed labels with
// their TTL (mpls_ttl, or the IP TTL as sent). A frame that keeps its layout passes unchanged.
// Latency: combinational. Handshakes: none.
module ita_edit_overlay
  import ita_pkg::*;
  import ita_edit_pkg::*;
#(
    parameter  ita_cfg_t    CFG = ITA_CFG_EDGE_SWITCH,
    localparam int unsigned CW  = ita_core_bits(CFG)
) (
    input  logic        [         CW-1:0] i_word,
    input  ita_len_t                      i_word_idx,
    input  logic        [HDR_BYTES*8-1:0] i_hdr,       // edited stream bytes 0 .. HDR_BYTES-1
    input  edit_frame_t                   i_frm,
    input  edit_push_t                    i_push,
    input  logic        [            7:0] i_ttl_sent,  // IP TTL or hop limit as sent
    output logic        [         CW-1:0] o_word
);

  localparam int unsigned CB = CW / 8;
  localparam int unsigned NBW = $clog2(CB);
  // Output words that the overlay can reach.
  localparam int unsigned OVL_WORDS = (OVERLAY_BYTES + CB - 1) / CB;
  localparam int unsigned POS_W = SPAN_POS_W + 1;

  logic [       CB-1:0][7:0] in_b;
  logic [       CB-1:0][7:0] out_b;
  logic [HDR_BYTES-1:0][7:0] hdr_b;
  logic [    POS_W-1:0]      tags_end;  // first byte after the kept tags and the ethertype
  logic [    POS_W-1:0]      tags_start;  // first byte of the kept tags
  logic [    POS_W-1:0]      push_end;  // first byte after the pushed labels
  logic [          7:0]      lbl_ttl;
  logic                      word_ok;

  assign in_b       = i_word;
  assign hdr_b      = i_hdr;
  assign tags_start = POS_W'(12) + (i_frm.push_v ? POS_W'(4) : POS_W'(0));
  assign tags_end   = POS_W'(14) + POS_W'({i_frm.v_out, 2'b00});
  assign push_end   = tags_end + POS_W'({i_frm.n_push, 2'b00});
  assign lbl_ttl    = i_push.ttl_set ? i_push.ttl : i_ttl_sent;
  assign word_ok    = i_frm.moved && (i_word_idx < LEN_W'(OVL_WORDS));

  always_comb begin
    for (int b = 0; b < CB; b++) begin
      logic [POS_W-1:0] j;
      logic [      4:0] src;  // header copy byte
      logic [      2:0] k;  // byte of the pushed labels
      j        = POS_W'((32'(i_word_idx) << NBW) + b);
      out_b[b] = in_b[b];
      if (word_ok && (j < POS_W'(12))) begin
        out_b[b] = hdr_b[j[4:0]];
      end else if (word_ok && (j < tags_start)) begin
        out_b[b] = i_push.tag[31-8*(j-12)-:8];
      end else if (word_ok && (j < tags_end)) begin
        src      = 5'(i_frm.push_v ? j - POS_W'(4) : (i_frm.del_v ? j + POS_W'(4) : j));
        out_b[b] = hdr_b[src];
      end else if (word_ok && (j < push_end)) begin
        k = 3'(j - tags_end);
        unique case (k[1:0])
          2'd0:    out_b[b] = i_push.label[k[2]][23:16];
          2'd1:    out_b[b] = i_push.label[k[2]][15:8];
          2'd2:    out_b[b] = i_push.label[k[2]][7:0];
          default: out_b[b] = lbl_ttl;
        endcase
      end
    end
  end

  assign o_word = out_b;

  // The length and rotation are the merge's business.
  logic unused_frm;
  assign unused_frm = ^{i_frm.shrink, i_frm.fold, i_frm.tail, i_frm.rot, i_frm.len_out,
                        i_frm.last_out};

endmodule
