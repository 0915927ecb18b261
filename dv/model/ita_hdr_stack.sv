// ita_hdr_stack: one random header stack and the frame bytes built from it.
// Covers every stack the parser decodes (Ethernet; 0-2 VLAN tags with TPID 0x8100 or 0x88A8;
// 0-2 MPLS labels; IPv4 with options or IPv6 with 0-2 extension headers; TCP, UDP or another
// protocol) and the malformed forms (truncated, wrong IP version, IHL below 5, inconsistent IP
// length, a third tag/label/extension header, headers past the parse depth, bad TCP data
// offset or UDP length). The constraints serve randomize() for a few frames (the solver is
// slow); fast_randomize() draws the same distribution with $urandom for bulk traffic. The
// frame length is chosen after the headers (size class), so it is never below the headers
// except for a deliberate truncation. Addresses and ports are set by the sequence.
class ita_hdr_stack;
  localparam int unsigned L3_NONE = 0;
  localparam int unsigned L3_IPV4 = 1;
  localparam int unsigned L3_IPV6 = 2;
  localparam int unsigned L3_OTHER = 3;
  localparam int unsigned L4_NONE = 0;
  localparam int unsigned L4_TCP = 1;
  localparam int unsigned L4_UDP = 2;
  localparam int unsigned L4_OTHER = 3;
  localparam int unsigned MAL_NONE = 0;
  localparam int unsigned MAL_TRUNC = 1;
  localparam int unsigned MAL_VERSION = 2;
  localparam int unsigned MAL_IHL = 3;
  localparam int unsigned MAL_IPLEN = 4;
  localparam int unsigned MAL_MANY_VLAN = 5;
  localparam int unsigned MAL_MANY_MPLS = 6;
  localparam int unsigned MAL_MANY_EXT = 7;
  localparam int unsigned MAL_DEPTH = 8;
  localparam int unsigned MAL_L4 = 9;
  localparam int unsigned NUM_MAL = 10;

  rand int unsigned         n_vlan;
  rand bit                  qinq0;
  rand bit                  qinq1;
  rand bit          [ 11:0] vid1;
  rand bit          [  2:0] pcp0;
  rand bit          [  2:0] pcp1;
  rand int unsigned         n_mpls;
  rand bit                  mpls_mc;
  rand int unsigned         l3;
  rand int unsigned         ihl;
  rand bit                  frag_mf;
  rand bit          [ 12:0] frag_off;
  rand int unsigned         n_ext;
  rand int unsigned         ext_t0;
  rand int unsigned         ext_t1;
  rand int unsigned         ext_l0;
  rand int unsigned         ext_l1;
  rand int unsigned         l4;
  rand int unsigned         tcp_doff;
  rand int unsigned         mal;
  rand int unsigned         size_class;
  rand bit                  pad_ip;  // IP length covers the headers only, the rest is padding

  // Set by the sequence.
  bit               [ 11:0] vid0;  // outer tag VID (the lookup VLAN when tagged)
  bit               [ 47:0] dmac;
  bit               [ 47:0] smac;
  bit               [127:0] sip;
  bit               [127:0] dip;
  bit               [ 15:0] sport;
  bit               [ 15:0] dport;
  bit               [  7:0] ttl;
  int unsigned              frame_len;  // 0: chosen from size_class by build()
  int unsigned              hdr_len;

  constraint c_shape {
    n_vlan <= 2;
    n_mpls <= 2;
    l3 <= 3;
    ihl inside {[5 : 15]};
    n_ext <= 2;
    ext_t0 inside {0, 43, 44, 60};
    ext_t1 inside {43, 44, 60};
    ext_l0 <= 3;
    ext_l1 <= 3;
    l4 <= 3;
    tcp_doff inside {[5 : 15]};
    size_class <= 3;
    (l3 != L3_IPV6) -> (n_ext == 0);
    (l3 == L3_NONE || l3 == L3_OTHER) -> (l4 == L4_NONE);
  }
  constraint c_dist {
    mal dist {
      MAL_NONE := 85,
      [MAL_TRUNC : MAL_L4] :/ 15
    };
    mal < NUM_MAL;
    size_class dist {
      0 := 40,
      1 := 30,
      2 := 20,
      3 := 10
    };
    ihl dist {
      5 := 70,
      [6 : 15] :/ 30
    };
    tcp_doff dist {
      5 := 70,
      [6 : 15] :/ 30
    };
    l3 dist {
      L3_NONE  := 10,
      L3_IPV4  := 45,
      L3_IPV6  := 35,
      L3_OTHER := 10
    };
    // Fragments in about one frame of ten (the simulator's solver takes no dist on a
    // concatenation).
    frag_off dist {
      0 := 95,
      [1 : 8191] :/ 5
    };
    frag_mf dist {
      0 := 95,
      1 := 5
    };
    pad_ip dist {
      0 := 80,
      1 := 20
    };
  }

  function new();
    vid0       = 12'd1;
    dmac       = 48'h02_00_00_00_00_01;
    smac       = 48'h02_00_00_00_00_02;
    sip        = '0;
    dip        = '0;
    sport      = 16'd1024;
    dport      = 16'd80;
    ttl        = 8'd64;
    frame_len  = 0;
    n_vlan     = 0;
    n_mpls     = 0;
    l3         = L3_IPV4;
    ihl        = 5;
    n_ext      = 0;
    l4         = L4_UDP;
    tcp_doff   = 5;
    mal        = MAL_NONE;
    size_class = 0;
    pad_ip     = 0;
    frag_mf    = 0;
    frag_off   = 0;
    qinq0      = 0;
    qinq1      = 0;
    vid1       = 12'd2;
    pcp0       = 0;
    pcp1       = 0;
    mpls_mc    = 0;
    ext_t0     = 43;
    ext_t1     = 60;
    ext_l0     = 0;
    ext_l1     = 0;
  endfunction

  static function int unsigned pick(int unsigned weights[$]);
    int unsigned total;
    int unsigned r;
    total = 0;
    foreach (weights[i]) total += weights[i];
    r = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (r < weights[i]) return i;
      r -= weights[i];
    end
    return 0;
  endfunction

  // The distribution of the constraints, drawn with $urandom (fast).
  function void fast_randomize();
    int unsigned ext_types[4] = '{0, 43, 44, 60};
    n_vlan     = $urandom_range(2);
    qinq0      = 1'($urandom());
    qinq1      = 1'($urandom());
    vid1       = 12'($urandom_range(4094, 1));
    pcp0       = 3'($urandom());
    pcp1       = 3'($urandom());
    n_mpls     = ($urandom_range(3) == 0) ? $urandom_range(2, 1) : 0;
    mpls_mc    = 1'($urandom());
    l3         = pick('{10, 45, 35, 10});
    ihl        = ($urandom_range(9) < 7) ? 5 : $urandom_range(15, 6);
    n_ext      = (l3 == L3_IPV6) ? $urandom_range(2) : 0;
    ext_t0     = ext_types[$urandom_range(3)];
    ext_t1     = ext_types[$urandom_range(3, 1)];
    ext_l0     = $urandom_range(3);
    ext_l1     = $urandom_range(3);
    l4         = (l3 == L3_IPV4 || l3 == L3_IPV6) ? pick('{5, 45, 40, 10}) : L4_NONE;
    tcp_doff   = ($urandom_range(9) < 7) ? 5 : $urandom_range(15, 6);
    mal        = ($urandom_range(99) < 85) ? MAL_NONE : $urandom_range(NUM_MAL - 1, 1);
    size_class = pick('{40, 30, 20, 10});
    pad_ip     = ($urandom_range(4) == 0);
    if ($urandom_range(9) == 0) begin
      frag_mf  = 1'($urandom());
      frag_off = 13'($urandom());
    end else begin
      frag_mf  = 0;
      frag_off = 0;
    end
  endfunction

  function int unsigned ext_bytes(int unsigned t, int unsigned l);
    return (t == 44) ? 8 : (l + 1) * 8;
  endfunction

  function int unsigned l4_proto();
    if (l4 == L4_TCP) return 6;
    if (l4 == L4_UDP) return 17;
    return (l3 == L3_IPV6) ? 59 : 1;  // no next header / ICMP
  endfunction

  // Number of VLAN tags, MPLS labels and extension headers actually written.
  function int unsigned vlans_written();
    return (mal == MAL_MANY_VLAN) ? 3 : n_vlan;
  endfunction
  function int unsigned mpls_written();
    return (mal == MAL_MANY_MPLS) ? 3 : n_mpls;
  endfunction
  function int unsigned ext_written();
    if (l3 != L3_IPV6) return 0;
    return (mal == MAL_MANY_EXT) ? 3 : ((mal == MAL_DEPTH) ? 2 : n_ext);
  endfunction

  static function void put16(ref byte unsigned b[$], input logic [15:0] v);
    b.push_back(v[15:8]);
    b.push_back(v[7:0]);
  endfunction

  static function void put32(ref byte unsigned b[$], input logic [31:0] v);
    put16(b, v[31:16]);
    put16(b, v[15:0]);
  endfunction

  static function void put_mac(ref byte unsigned b[$], input logic [47:0] v);
    for (int i = 5; i >= 0; i--) b.push_back(v[8*i+:8]);
  endfunction

  static function void set16(ref byte unsigned b[$], input int unsigned at, input logic [15:0] v);
    if (at + 1 < b.size()) begin
      b[at]   = v[15:8];
      b[at+1] = v[7:0];
    end
  endfunction

  // Builds the frame. The frame length (if not preset) follows the size class and is at
  // least the header length, except for MAL_TRUNC, which cuts inside the headers when the
  // headers are longer than the minimum frame.
  function void build(ref byte unsigned b[$]);
    int unsigned        l3_off;
    int unsigned        l4_off;
    int unsigned        len;
    int unsigned        nv;
    int unsigned        nm;
    int unsigned        ne;
    int unsigned        ext_t          [3];
    int unsigned        ext_l          [3];
    logic        [15:0] etype_after_l2;
    b.delete();
    // Make the requested malformation possible on this stack.
    if (mal == MAL_DEPTH || mal == MAL_MANY_EXT) l3 = L3_IPV6;
    if (mal inside {MAL_VERSION, MAL_IPLEN, MAL_L4} && !(l3 inside {L3_IPV4, L3_IPV6})) begin
      l3 = L3_IPV4;
    end
    if (mal == MAL_IHL) l3 = L3_IPV4;
    if (mal == MAL_L4 && !(l4 inside {L4_TCP, L4_UDP})) l4 = L4_UDP;
    if (mal == MAL_TRUNC) begin
      if (l3 == L3_IPV4) begin
        if (ihl < 10) ihl = 10;
      end else begin
        l3 = L3_IPV6;
      end
      l4 = L4_TCP;
    end
    if (!(l3 inside {L3_IPV4, L3_IPV6})) l4 = L4_NONE;
    nv = vlans_written();
    nm = mpls_written();
    ne = ext_written();
    if (mal == MAL_DEPTH) begin
      ext_l0 = 3;
      ext_l1 = 3;
      ext_t0 = 60;
      ext_t1 = 43;
      if (l4 == L4_NONE) l4 = L4_TCP;
    end
    ext_t[0] = ext_t0;
    ext_t[1] = ext_t1;
    ext_t[2] = 60;
    ext_l[0] = ext_l0;
    ext_l[1] = ext_l1;
    ext_l[2] = 0;
    put_mac(b, dmac);
    put_mac(b, smac);
    for (int unsigned i = 0; i < nv; i++) begin
      put16(b, (i == 0 ? qinq0 : qinq1) ? ita_pkg::ETYPE_QINQ : ita_pkg::ETYPE_VLAN);
      put16(b, {(i == 0) ? pcp0 : pcp1, 1'b0, (i == 0) ? vid0 : ((i == 1) ? vid1 : 12'd3)});
    end
    case (l3)
      L3_IPV4:  etype_after_l2 = ita_pkg::ETYPE_IPV4;
      L3_IPV6:  etype_after_l2 = ita_pkg::ETYPE_IPV6;
      L3_OTHER: etype_after_l2 = 16'h88B5;
      default:  etype_after_l2 = 16'h0806;
    endcase
    if (nm > 0) begin
      put16(b, mpls_mc ? ita_pkg::ETYPE_MPLS_MC : ita_pkg::ETYPE_MPLS_UC);
      for (int unsigned i = 0; i < nm; i++) begin
        put32(b, {20'($urandom_range(1048575, 16)), 3'($urandom()), (i == nm - 1), 8'd64});
      end
    end else begin
      put16(b, etype_after_l2);
    end
    l3_off = b.size();
    l4_off = 0;
    if (l3 == L3_IPV4) begin
      int unsigned ihl_field;
      ihl_field = (mal == MAL_IHL) ? $urandom_range(4) : ihl;
      b.push_back({(mal == MAL_VERSION) ? 4'd6 : 4'd4, 4'(ihl_field)});
      b.push_back(8'($urandom()));
      put16(b, 16'h0);  // total length, set below
      put16(b, 16'($urandom()));
      put16(b, {1'b0, 1'b0, frag_mf, frag_off});
      b.push_back(ttl);
      b.push_back(8'(l4_proto()));
      put16(b, 16'h0);  // checksum, set below
      put32(b, sip[31:0]);
      put32(b, dip[31:0]);
      for (int unsigned i = 20; i < ihl * 4; i++) b.push_back(8'(i == 20 ? 1 : $urandom()));
      l4_off = b.size();
    end else if (l3 == L3_IPV6) begin
      put32(b, {(mal == MAL_VERSION) ? 4'd4 : 4'd6, 8'($urandom()), 20'($urandom())});
      put16(b, 16'h0);  // payload length, set below
      b.push_back(8'((ne > 0) ? ext_t[0] : l4_proto()));
      b.push_back(ttl);
      for (int i = 3; i >= 0; i--) put32(b, sip[32*i+:32]);
      for (int i = 3; i >= 0; i--) put32(b, dip[32*i+:32]);
      for (int unsigned e = 0; e < ne; e++) begin
        int unsigned nxt;
        int unsigned nbytes;
        nxt    = (e + 1 < ne) ? ext_t[e+1] : l4_proto();
        nbytes = ext_bytes(ext_t[e], ext_l[e]);
        b.push_back(8'(nxt));
        if (ext_t[e] == 44) begin
          b.push_back(8'h00);
          put16(b, {frag_off, 2'b00, frag_mf});
          put32(b, $urandom());
        end else begin
          b.push_back(8'(ext_l[e]));
          for (int unsigned i = 2; i < nbytes; i++) b.push_back(8'(i == 2 ? 1 : 0));
        end
      end
      l4_off = b.size();
    end else if (l3 == L3_OTHER && nm > 0) begin
      // Something after the labels that is neither IPv4 nor IPv6.
      put32(b, {4'h0, 28'($urandom())});
    end
    if (l4_off != 0 && l4 == L4_TCP) begin
      int unsigned doff_field;
      doff_field = (mal == MAL_L4) ? $urandom_range(4) : tcp_doff;
      put16(b, sport);
      put16(b, dport);
      put32(b, $urandom());
      put32(b, $urandom());
      b.push_back({4'(doff_field), 4'h0});
      b.push_back(8'($urandom()));
      put16(b, 16'($urandom()));
      put32(b, $urandom());
      for (int unsigned i = 20; i < tcp_doff * 4; i++) b.push_back(8'h01);
    end else if (l4_off != 0 && l4 == L4_UDP) begin
      put16(b, sport);
      put16(b, dport);
      put16(b, 16'h0);  // length, set below
      put16(b, 16'($urandom()));
    end else if (l4_off != 0) begin
      put32(b, $urandom());
    end
    hdr_len = b.size();
    // Frame length.
    len     = frame_len;
    if (len == 0) begin
      case (size_class)
        0:       len = ita_pkg::FRAME_MIN_BYTES;
        1:       len = $urandom_range(128, ita_pkg::FRAME_MIN_BYTES);
        2:       len = $urandom_range(512, 129);
        default: len = $urandom_range(ita_pkg::FRAME_MAX_BYTES, 513);
      endcase
      if (len < hdr_len) len = hdr_len;
      if (mal == MAL_TRUNC) begin
        len = (hdr_len > ita_pkg::FRAME_MIN_BYTES + 1) ?
            $urandom_range(hdr_len - 1, ita_pkg::FRAME_MIN_BYTES) : hdr_len - 1;
      end
      frame_len = len;
    end
    while (b.size() < len) b.push_back(8'($urandom()));
    // Length fields.
    if (l3 == L3_IPV4) begin
      int unsigned tl;
      tl = (pad_ip && hdr_len < len) ? hdr_len - l3_off : len - l3_off;
      if (mal == MAL_IPLEN) tl = len - l3_off + $urandom_range(200, 1);
      set16(b, l3_off + 2, 16'(tl));
      set16(b, l3_off + 10, ipv4_checksum(b, l3_off, ihl * 4));
    end else if (l3 == L3_IPV6) begin
      int unsigned pl;
      pl = (pad_ip && hdr_len < len) ? hdr_len - l3_off - 40 : len - l3_off - 40;
      if (mal == MAL_IPLEN) pl = len - l3_off - 40 + $urandom_range(200, 1);
      set16(b, l3_off + 4, 16'(pl));
    end
    if (l4_off != 0 && l4 == L4_UDP) begin
      int unsigned ul;
      ul = (mal == MAL_L4) ? $urandom_range(7) : ((pad_ip && hdr_len < len) ? 8 : len - l4_off);
      set16(b, l4_off + 4, 16'(ul));
    end
    if (b.size() > len) b = b[0:len-1];
  endfunction

  static function logic [15:0] ipv4_checksum(ref byte unsigned b[$], input int unsigned off,
                                             input int unsigned n);
    logic [31:0] sum;
    sum = 0;
    for (int unsigned i = 0; i + 1 < n; i += 2) begin
      if (i != 10 && off + i + 1 < b.size()) sum += {b[off+i], b[off+i+1]};
    end
    while (sum[31:16] != 0) sum = sum[15:0] + sum[31:16];
    return ~sum[15:0];
  endfunction

  function string sprint();
    return $sformatf(
        "vlan %0d mpls %0d l3 %0d ihl %0d ext %0d l4 %0d mal %0d len %0d",
        n_vlan,
        n_mpls,
        l3,
        ihl,
        n_ext,
        l4,
        mal,
        frame_len
    );
  endfunction
endclass
