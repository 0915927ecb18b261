// ita_learn_frames: frames with a chosen source and destination for the learning and aging
// tests: Ethernet, IPv4, UDP, untagged in the port's default VLAN (1) or with one 802.1Q tag
// carrying the VID, 60 to 124 bytes, optionally ending with a tuser error. No state.
class ita_learn_frames;
  static function ita_frame make(int unsigned port, logic [47:0] smac, logic [47:0] dmac,
                                 logic [11:0] vid, bit err = 1'b0, int unsigned len = 0);
    ita_frame     f;
    ita_hdr_stack h;
    byte unsigned b [$];
    f = new();
    h = new();
    h.fast_randomize();
    h.n_vlan    = (vid == 12'd1) ? 0 : 1;
    h.qinq0     = 1'b0;
    h.vid0      = vid;
    h.n_mpls    = 0;
    h.l3        = ita_hdr_stack::L3_IPV4;
    h.l4        = ita_hdr_stack::L4_UDP;
    h.mal       = ita_hdr_stack::MAL_NONE;
    h.ihl       = 5;
    h.frag_mf   = 1'b0;
    h.frag_off  = '0;
    h.dmac      = dmac;
    h.smac      = smac;
    h.sip       = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.dip       = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.sport     = 16'($urandom());
    h.dport     = 16'($urandom());
    h.ttl       = 8'($urandom_range(255, 2));
    h.frame_len = (len != 0) ? len : $urandom_range(124, 60);
    h.build(b);
    f.data = b;
    f.desc = h.sprint();
    f.err  = err;
    f.port = port;
    return f;
  endfunction

  // A locally administered unicast address: a = 0x02 | (group << 8) | index.
  static function logic [47:0] station_mac(int unsigned group, int unsigned index);
    return 48'h02_5A_00_00_00_00 | (48'(group) << 24) | 48'(index);
  endfunction
endclass
