// ita_edit_model: the packet editor of the reference model (packet editor chapter, "Edit
// semantics", rules 1 to 6), on frame bytes. It holds what the editor reads besides the frame:
// the next-hop entries as written through TBL_NEXTHOP (raw 128-bit table layout; an entry never
// written, or cleared by a reset, is zero) and EDIT_PORT[p].untag_default of every port; the
// router MACs and default VIDs come from the routing and resolver models. edit() turns one
// frame copy into the frame the egress port must send: MAC rewrite, VLAN push, pop and rewrite,
// egress untagging, MPLS push, swap and pop, TTL and hop-limit decrement with the IPv4 header
// checksum updated by RFC 1624 ("Computation of the Internet Checksum via Incremental Update")
// equation 3, the DSCP rewrite of an ACL rule (rule 7, ECN kept, the IPv4 checksum by the same
// equation), and padding to 60 bytes. The header positions follow the chapter's "Input stack":
// v tags, the ethertype, m labels, the L3 header at 14 + 4v + 4m. One reading of the chapter is
// taken where it says nothing: a label pushed with its TTL copied from the IP header onto a copy
// without an IP header gets TTL 0. EDIT_CTRL.mpls_ttl_uniform selects the MPLS TTL model of a
// pop (rule 4: pipe, or uniform with the popped label's TTL, decremented, copied below it).
class ita_edit_model;
  localparam int unsigned NH_VLAN_OP = 2;
  localparam int unsigned NH_VID = 8;
  localparam int unsigned NH_MPLS_OP = 20;
  localparam int unsigned NH_MPLS_TWO = 22;
  localparam int unsigned NH_VLAN_TPID = 23;
  localparam int unsigned NH_LABEL0 = 24;
  localparam int unsigned NH_LABEL1 = 44;
  localparam int unsigned NH_DMAC = 64;
  localparam int unsigned NH_PCP = 112;
  localparam int unsigned NH_DEI = 115;
  localparam int unsigned NH_MPLS_TC = 116;
  localparam int unsigned NH_MPLS_TTL_SET = 119;
  localparam int unsigned NH_MPLS_TTL = 120;

  int unsigned next_hops;
  logic [127:0] entry[int unsigned];  // written next-hop entries
  bit untag_default[ita_pkg::MAX_PORTS + 1];
  bit mpls_ttl_uniform;  // EDIT_CTRL
  // Copies edited since the last reset, by kind (for the tests' coverage checks).
  int unsigned n_routed;
  int unsigned n_untagged;
  int unsigned n_changed_len;
  int unsigned n_vlan_pushed;  // 802.1Q tags pushed by the VLAN table
  int unsigned n_dscp;  // DSCP rewrites (rule 7)

  function new(ita_pkg::ita_cfg_t cfg);
    next_hops = cfg.next_hops;
    reset();
  endfunction

  // Reset: EDIT_PORT at 0, and the next-hop table's clear sweep zeroes every entry.
  function void reset();
    entry.delete();
    foreach (untag_default[p]) untag_default[p] = 1'b0;
    mpls_ttl_uniform = 1'b0;
    n_routed         = 0;
    n_untagged       = 0;
    n_changed_len    = 0;
    n_vlan_pushed    = 0;
    n_dscp           = 0;
  endfunction

  // Extra slots of the egress read port that a copy of l stream bytes leaving with l_out takes
  // (packet editor chapter, "Slots"), for a core word of cb bytes: one that flushes the
  // look-ahead when the word is narrower than a cell, and one for the end step of a copy that
  // grows into one more word. A copy that keeps or loses length takes no end step.
  static function int unsigned extra_slots(int unsigned cb, int unsigned l, int unsigned l_out);
    int unsigned n;
    int unsigned n_out;
    n     = (l + cb - 1) / cb;
    n_out = (l_out + cb - 1) / cb;
    return ((cb < ita_pkg::CELL_BYTES) ? 1 : 0) + ((n_out > n) ? 1 : 0);
  endfunction

  // The entry an edit index reads (the upper index bits are ignored).
  function logic [127:0] entry_of(int unsigned edit_idx);
    int unsigned i;
    i = edit_idx % next_hops;
    if (entry.exists(i)) return entry[i];
    return '0;
  endfunction

  // The header summary the queue manager stores for the editor, from the parse result.
  static function void hdr_of(ita_pkg::ita_parse_result_t pr, output int unsigned v,
                              output int unsigned m, output int unsigned l3);
    v = int'(pr.presence[ita_pkg::PRES_VLAN0]) + int'(pr.presence[ita_pkg::PRES_VLAN1]);
    m = int'(pr.presence[ita_pkg::PRES_MPLS0]) + int'(pr.presence[ita_pkg::PRES_MPLS1]);
    l3 = pr.presence[ita_pkg::PRES_IPV4] ? ita_pkg::L3_IPV4 :
        (pr.presence[ita_pkg::PRES_IPV6] ? ita_pkg::L3_IPV6 : ita_pkg::L3_NONE);
  endfunction

  static function logic [31:0] get32(ref byte unsigned b[$], input int unsigned at);
    return {b[at], b[at+1], b[at+2], b[at+3]};
  endfunction

  static function void put32(ref byte unsigned b[$], input logic [31:0] w);
    for (int i = 3; i >= 0; i--) b.push_back(w[8*i+:8]);
  endfunction

  // One's-complement 16-bit add with the end-around carry.
  static function logic [15:0] ones_add(logic [15:0] a, logic [15:0] b);
    logic [16:0] s;
    s = {1'b0, a} + {1'b0, b};
    return s[15:0] + 16'(s[16]);
  endfunction

  // Rule 7: the DSCP of the L3 header at byte h of b becomes dscp (ECN kept); the IPv4 header
  // checksum by RFC 1624 equation 3 with m = {version and IHL, TOS}.
  static function void dscp_rewrite(ref byte unsigned b[$], input int unsigned h,
                                    input int unsigned l3, input logic [5:0] dscp);
    if (l3 == ita_pkg::L3_IPV4 && b.size() >= h + 12) begin
      logic [ 7:0] tos;
      logic [15:0] hc;
      tos     = {dscp, b[h+1][1:0]};
      hc      = ~ones_add(~{b[h+10], b[h+11]}, ones_add(~{8'h00, b[h+1]}, {8'h00, tos}));
      b[h+1]  = tos;
      b[h+10] = hc[15:8];
      b[h+11] = hc[7:0];
    end else if (l3 == ita_pkg::L3_IPV6 && b.size() >= h + 2) begin
      b[h]   = {b[h][7:4], dscp[5:2]};
      b[h+1] = {dscp[1:0], b[h+1][5:0]};
    end
  endfunction

  // TTL decrement of rules 4 and 5: 0 stays 0.
  static function logic [7:0] ttl_dec(logic [7:0] ttl);
    return (ttl == 8'd0) ? 8'd0 : ttl - 8'd1;
  endfunction

  // The output frame of one copy. edit_idx > 0: a routed copy of next-hop entry nh; rmac,
  // untag and default_vid are the egress port's. v, m, l3: the stored header summary. dscp:
  // the packet's DSCP rewrite (-1: none). uniform: EDIT_CTRL.mpls_ttl_uniform.
  static function void edit(ref byte unsigned in[$], input int unsigned edit_idx,
                            input logic [127:0] nh, input logic [47:0] rmac, input bit untag,
                            input logic [11:0] default_vid, input int unsigned v,
                            input int unsigned m, input int unsigned l3, ref byte unsigned out[$],
                            input int dscp = -1, input bit uniform = 1'b0);
    bit                  routed;
    int unsigned         h;
    int unsigned         vlan_op;
    int unsigned         mpls_op;
    logic         [31:0] tags                                                            [$];
    logic         [31:0] labels                                                          [$];
    logic         [15:0] etype;
    logic         [ 7:0] ip_ttl;
    byte unsigned        rest                                                            [$];
    bit                  pop;  // a pop that takes place (rule 4)
    logic         [ 7:0] pop_ttl;  // the popped label's TTL, decremented (uniform model)
    routed  = (edit_idx != 0);
    vlan_op = routed ? int'(nh[NH_VLAN_OP+:2]) : ita_pkg::VLAN_OP_NONE;
    mpls_op = routed ? int'(nh[NH_MPLS_OP+:2]) : ita_pkg::MPLS_OP_NONE;
    h       = 14 + 4 * (v + m);
    out.delete();
    for (int unsigned i = 0; i < v; i++) tags.push_back(get32(in, 12 + 4 * i));
    etype = {in[12+4*v], in[13+4*v]};
    for (int unsigned i = 0; i < m; i++) labels.push_back(get32(in, 14 + 4 * v + 4 * i));
    for (int unsigned i = h; i < in.size(); i++) rest.push_back(in[i]);
    pop     = (mpls_op == ita_pkg::MPLS_OP_POP) && (m == 2 || (m == 1 && l3 != ita_pkg::L3_NONE));
    pop_ttl = (m > 0) ? ttl_dec(labels[0][7:0]) : 8'd0;
    // Rule 1: MAC rewrite.
    if (routed) begin
      for (int i = 0; i < 6; i++) out.push_back(nh[NH_DMAC+8*(5-i)+:8]);
      for (int i = 0; i < 6; i++) out.push_back(rmac[8*(5-i)+:8]);
    end else begin
      for (int i = 0; i < 12; i++) out.push_back(in[i]);
    end
    // Rule 2: VLAN operation.
    case (vlan_op)
      ita_pkg::VLAN_OP_PUSH: begin
        tags.push_front({
                        nh[NH_VLAN_TPID] ? ita_pkg::ETYPE_QINQ : ita_pkg::ETYPE_VLAN,
                        nh[NH_PCP+:3],
                        nh[NH_DEI],
                        nh[NH_VID+:12]
                        });
      end
      ita_pkg::VLAN_OP_POP: if (tags.size() > 0) void'(tags.pop_front());
      ita_pkg::VLAN_OP_REWRITE: begin
        if (tags.size() > 0) tags[0] = {tags[0][31:16], nh[NH_PCP+:3], tags[0][12], nh[NH_VID+:12]};
      end
      default:              ;
    endcase
    // Rule 3: egress untagging, never after a pop.
    if (untag && vlan_op != ita_pkg::VLAN_OP_POP && tags.size() > 0 && tags[0][11:0] == default_vid)
      void'(tags.pop_front());
    // Rule 5 (before rule 4, whose TTL copy takes the TTL as sent); not under a swap that
    // takes place (a label switch: the IP header is not touched).
    // Under the uniform model a pop of one of two labels leaves the IP header alone, and the pop
    // of the last label sets the IP TTL to pop_ttl (the checksum by equation 3 with m =
    // {TTL, protocol}, whose protocol byte cancels).
    ip_ttl = 8'd0;
    if (mpls_op == ita_pkg::MPLS_OP_SWAP && m > 0) begin
      ip_ttl = 8'd0;
    end else if (uniform && pop && m == 2) begin
      ip_ttl = 8'd0;
    end else if (uniform && pop && l3 == ita_pkg::L3_IPV4 && rest.size() >= 12) begin
      logic [15:0] hc;
      hc       = ~ones_add(~{rest[10], rest[11]}, ones_add({~rest[8], 8'hFF}, {pop_ttl, 8'h00}));
      rest[8]  = pop_ttl;
      rest[10] = hc[15:8];
      rest[11] = hc[7:0];
    end else if (uniform && pop && l3 == ita_pkg::L3_IPV6 && rest.size() >= 8) begin
      rest[7] = pop_ttl;
    end else if (routed && l3 == ita_pkg::L3_IPV4 && rest.size() >= 12) begin
      ip_ttl = rest[8];
      if (rest[8] != 0) begin
        logic [15:0] hc;
        ip_ttl   = rest[8] - 8'd1;
        rest[8]  = ip_ttl;
        hc       = ~ones_add(~{rest[10], rest[11]}, 16'hFEFF);
        rest[10] = hc[15:8];
        rest[11] = hc[7:0];
      end
    end else if (routed && l3 == ita_pkg::L3_IPV6 && rest.size() >= 8) begin
      if (rest[7] != 0) rest[7] = rest[7] - 8'd1;
      ip_ttl = rest[7];
    end
    // Rule 7 after rule 5: the checksum takes the TTL term first.
    if (dscp >= 0) dscp_rewrite(rest, 0, l3, 6'(dscp));
    // Rule 4: MPLS operation.
    case (mpls_op)
      ita_pkg::MPLS_OP_PUSH: begin
        logic [ 7:0] ttl;
        logic [31:0] inner;
        ttl   = nh[NH_MPLS_TTL_SET] ? nh[NH_MPLS_TTL+:8] : ip_ttl;
        inner = {nh[NH_LABEL1+:20], nh[NH_MPLS_TC+:3], 1'b0, ttl};
        if (nh[NH_MPLS_TWO]) begin
          inner[8] = (m == 0);
          labels.push_front(inner);
          labels.push_front({nh[NH_LABEL0+:20], nh[NH_MPLS_TC+:3], 1'b0, ttl});
        end else begin
          labels.push_front({nh[NH_LABEL0+:20], nh[NH_MPLS_TC+:3], m == 0, ttl});
        end
        if (m == 0) etype = ita_pkg::ETYPE_MPLS_UC;
      end
      ita_pkg::MPLS_OP_SWAP: begin
        if (m > 0) begin
          labels[0][31:12] = nh[NH_LABEL0+:20];
          if (labels[0][7:0] != 0) labels[0][7:0] = labels[0][7:0] - 8'd1;
        end
      end
      ita_pkg::MPLS_OP_POP: begin
        if (m == 2) begin
          if (uniform) labels[1][7:0] = pop_ttl;
          void'(labels.pop_front());
        end else if (m == 1 && l3 != ita_pkg::L3_NONE) begin
          void'(labels.pop_front());
          etype = (l3 == ita_pkg::L3_IPV4) ? ita_pkg::ETYPE_IPV4 : ita_pkg::ETYPE_IPV6;
        end
      end
      default: ;
    endcase
    foreach (tags[i]) put32(out, tags[i]);
    out.push_back(etype[15:8]);
    out.push_back(etype[7:0]);
    foreach (labels[i]) put32(out, labels[i]);
    foreach (rest[i]) out.push_back(rest[i]);
    // Rule 6: padding.
    while (out.size() < ita_pkg::FRAME_MIN_BYTES) out.push_back(8'h00);
  endfunction

  // Rule 2b on frame bytes: a bridged copy of VLAN vid tagged by the VLAN table for a port that
  // is an untagged member (untagged: the outer tag removed) or a tagged one ({0x8100, PCP 0,
  // DEI 0, vid} pushed onto an untagged frame); then rule 7 (dscp, -1: none) and rule 6.
  static function void vlan_table_edit(
      ref byte unsigned in[$], input int unsigned v, input int unsigned m, input int unsigned l3,
      input logic [11:0] vid, input bit untagged, ref byte unsigned out[$], input int dscp = -1);
    int unsigned v_out;
    out.delete();
    for (int unsigned i = 0; i < 12; i++) out.push_back(in[i]);
    if (v == 0 && !untagged) put32(out, {ita_pkg::ETYPE_VLAN, 4'h0, vid});
    for (int unsigned i = (v > 0 && untagged) ? 16 : 12; i < in.size(); i++) out.push_back(in[i]);
    v_out = (v > 0 && untagged) ? v - 1 : ((v == 0 && !untagged) ? 1 : v);
    if (dscp >= 0) dscp_rewrite(out, 14 + 4 * (v_out + m), l3, 6'(dscp));
    while (out.size() < ita_pkg::FRAME_MIN_BYTES) out.push_back(8'h00);
  endfunction

  // The frame a bridged copy of VLAN vid leaves with on egress port p under 802.1Q bridging
  // (rule 2b, vlan_table_edit), with its packet's DSCP rewrite dscp (rule 7, -1: none).
  function ita_frame vlan_tagged(ita_expect e, int unsigned p, logic [11:0] vid, bit untagged,
                                 int dscp = -1);
    ita_frame    f;
    int unsigned v;
    int unsigned m;
    int unsigned l3;
    f = e.in.copy();
    hdr_of(e.pr, v, m, l3);
    vlan_table_edit(e.in.data, v, m, l3, vid, untagged, f.data, dscp);
    f.port = p;
    if (f.len() != e.in.len()) n_changed_len++;
    if (v > 0 && untagged) n_untagged++;
    if (v == 0 && !untagged) n_vlan_pushed++;
    if (dscp >= 0 && l3 != ita_pkg::L3_NONE) n_dscp++;
    return f;
  endfunction

  // The frame a delivered copy must leave with on egress port p, through next-hop entry
  // edit_idx (0: not routed). The resolver and routing models give the port's default VID and
  // router MAC.
  function ita_frame edited(ita_expect e, int unsigned p, int unsigned edit_idx, logic [47:0] rmac,
                            logic [11:0] default_vid, int dscp = -1);
    ita_frame    f;
    int unsigned v;
    int unsigned m;
    int unsigned l3;
    f = e.in.copy();
    hdr_of(e.pr, v, m, l3);
    edit(e.in.data, edit_idx, entry_of(edit_idx), rmac, untag_default[p], default_vid, v, m, l3,
         f.data, dscp, mpls_ttl_uniform);
    if (dscp >= 0 && l3 != ita_pkg::L3_NONE) n_dscp++;
    f.port = p;
    if (edit_idx != 0) n_routed++;
    if (f.len() != e.in.len()) n_changed_len++;
    if (untag_default[p] && v > 0 && f.len() < e.in.len() && edit_idx == 0) n_untagged++;
    return f;
  endfunction
endclass
