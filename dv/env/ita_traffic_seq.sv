// ita_traffic_seq: constrained-random frames for one ingress port.
// Each frame gets a random header stack (ita_hdr_stack; the first use_solver frames through
// randomize(), the rest through fast_randomize()) and a destination drawn from the mix:
// a known station on another port, an unknown address, a station on the CPU port, a station
// on the ingress port itself; the VLAN tag (when present) carries the station's VID, an
// untagged frame is looked up in the port's default VLAN. Further knobs make runts, oversize
// frames, tuser errors on the last beat or on an earlier beat, invalid source addresses, and
// fix the frame length.
class ita_traffic_seq;
  int unsigned port;
  int unsigned np;
  ita_station stations[$];  // every installed station
  logic [11:0] default_vid = 12'd1;
  int unsigned w_known = 80;
  int unsigned w_unknown = 8;
  int unsigned w_cpu = 6;
  int unsigned w_same = 6;
  int unsigned pct_runt = 0;
  int unsigned pct_oversize = 0;
  int unsigned pct_err = 0;
  int unsigned pct_err_mid = 0;
  int unsigned pct_smac_bad = 0;
  int pct_malformed = -1;  // -1: the stack's own distribution
  int unsigned fixed_len = 0;  // 0: random sizes
  bit l2_only = 1'b0;  // plain Ethernet frames
  bit ipv4_udp = 1'b0;  // Ethernet, IPv4, UDP only (line-rate runs)
  int unsigned use_solver = 0;
  int unsigned made = 0;
  logic [47:0] own_mac;

  function new(int unsigned port, int unsigned np);
    this.port = port;
    this.np   = np;
    own_mac   = 48'h02_00_00_00_00_00 | (48'(port) << 8) | 48'h01;
  endfunction

  function ita_station pick_station(bit want_cpu, bit want_same);
    ita_station c[$];
    foreach (stations[i]) begin
      if (want_cpu && stations[i].port == np) c.push_back(stations[i]);
      else if (want_same && stations[i].port == port) c.push_back(stations[i]);
      else if (!want_cpu && !want_same && stations[i].port != port && stations[i].port != np)
        c.push_back(stations[i]);
    end
    if (c.size() == 0) return null;
    return c[$urandom_range(c.size()-1)];
  endfunction

  function logic [47:0] unknown_mac();
    return {8'h06, 8'($urandom()), $urandom()};
  endfunction

  function ita_frame next();
    ita_frame     f;
    ita_hdr_stack h;
    ita_station   st;
    int unsigned  cat;
    byte unsigned b   [$];
    f = new();
    h = new();
    if (l2_only) begin
      h.l3  = ita_hdr_stack::L3_NONE;
      h.l4  = ita_hdr_stack::L4_NONE;
      h.mal = ita_hdr_stack::MAL_NONE;
    end else if (ipv4_udp) begin
      h.l3  = ita_hdr_stack::L3_IPV4;
      h.l4  = ita_hdr_stack::L4_UDP;
      h.mal = ita_hdr_stack::MAL_NONE;
    end else if (made < use_solver) begin
      if (!h.randomize()) ita_log::error("header stack randomize() failed");
    end else begin
      h.fast_randomize();
    end
    if (pct_malformed != -1 && !l2_only && !ipv4_udp) begin
      if ($urandom_range(99) < pct_malformed) begin
        if (h.mal == 0) h.mal = $urandom_range(ita_hdr_stack::NUM_MAL - 1, 1);
      end else begin
        h.mal = 0;
      end
    end
    made++;
    cat = ita_hdr_stack::pick('{w_known, w_unknown, w_cpu, w_same});
    st  = null;
    if (cat == 0) st = pick_station(1'b0, 1'b0);
    else if (cat == 2) st = pick_station(1'b1, 1'b0);
    else if (cat == 3) st = pick_station(1'b0, 1'b1);
    if (st != null) begin
      h.dmac = st.mac;
      if (st.vid != default_vid) begin
        if (h.n_vlan == 0) h.n_vlan = 1;
        h.vid0 = st.vid;
      end else begin
        h.vid0 = st.vid;
      end
    end else begin
      h.dmac = unknown_mac();
      h.vid0 = default_vid;
    end
    h.smac = own_mac;
    if (pct_smac_bad != 0 && $urandom_range(99) < pct_smac_bad) begin
      h.smac = ($urandom_range(1) == 0) ? 48'h0 : {8'h01, 8'h00, 8'h5E, 24'($urandom())};
    end
    h.sip   = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.dip   = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.sport = 16'($urandom());
    h.dport = 16'($urandom());
    h.ttl   = 8'($urandom_range(255, 2));
    if (fixed_len != 0) h.frame_len = fixed_len;
    h.build(b);
    f.data = b;
    f.desc = h.sprint();
    if (pct_runt != 0 && $urandom_range(99) < pct_runt) begin
      int unsigned n;
      n      = ($urandom_range(4) == 0) ? $urandom_range(13, 1) : $urandom_range(59, 14);
      f.data = f.data[0:n-1];
      f.desc = "runt";
    end else if (pct_oversize != 0 && $urandom_range(99) < pct_oversize) begin
      int unsigned n;
      n = $urandom_range(1600, ita_pkg::FRAME_MAX_BYTES + 1);
      while (f.data.size() < n) f.data.push_back(8'($urandom()));
      f.desc = "oversize";
    end
    if (pct_err != 0 && $urandom_range(99) < pct_err) f.err = 1'b1;
    if (pct_err_mid != 0 && f.data.size() > 8 && $urandom_range(99) < pct_err_mid) begin
      f.err_mid  = 1'b1;
      f.err_beat = $urandom_range((f.data.size() - 1) / 8 - 1);
    end
    f.port = port;
    return f;
  endfunction
endclass
