// ita_hash_model: the flow hash as the load-balancing chapter defines it ("Flow hash"): the
// 40-byte key built field by field in network order, then the CRC-32 of the IEEE 802.3 frame
// check sequence, byte by byte and least significant bit first with the reflected polynomial,
// the register starting at the seed inverted and the result inverted (Python's
// zlib.crc32(key, seed)). The member choice of a group ("ECMP"). No state.
class ita_hash_model;
  localparam int unsigned KEY_BYTES = 40;

  typedef byte unsigned key_t[KEY_BYTES];

  static function void put(ref key_t k, input int unsigned at, input int unsigned n,
                           input logic [127:0] value);
    for (int unsigned i = 0; i < n; i++) k[at+i] = value[8*(n-1-i)+:8];
  endfunction

  static function key_t key_of(ita_pkg::ita_parse_result_t pr, ita_pkg::ita_vid_t vid,
                               ita_lb_pkg::ita_hash_cfg_t cfg);
    key_t         k;
    bit           ip;
    bit           ports;
    logic [127:0] a;
    logic [127:0] b;
    logic [ 15:0] p;
    logic [ 15:0] q;
    ip    = pr.presence[ita_pkg::PRES_IPV4] || pr.presence[ita_pkg::PRES_IPV6];
    ports = (pr.presence[ita_pkg::PRES_TCP] || pr.presence[ita_pkg::PRES_UDP]) && !pr.fragmented;
    foreach (k[i]) k[i] = 8'h00;
    a = !cfg.fields[0] ? '0 : (ip ? pr.src_ip : 128'(pr.smac));
    b = !cfg.fields[1] ? '0 : (ip ? pr.dst_ip : 128'(pr.dmac));
    p = '0;
    q = '0;
    if (ip) begin
      if (ports && cfg.fields[3]) p = pr.l4_src_port;
      if (ports && cfg.fields[4]) q = pr.l4_dst_port;
      if (cfg.fields[2]) k[32] = pr.ip_proto;
      if (cfg.fields[5]) k[37] = 8'(pr.src_port);
    end else if (cfg.fields[7]) begin
      p = pr.ethertype;
    end
    if (cfg.symmetric) begin
      a = a ^ b;
      b = '0;
      p = p ^ q;
      q = '0;
    end
    put(k, 0, 16, a);
    put(k, 16, 16, b);
    put(k, 33, 2, 128'(p));
    put(k, 35, 2, 128'(q));
    if (cfg.fields[6]) put(k, 38, 2, 128'(vid));
    return k;
  endfunction

  static function logic [31:0] crc32(byte unsigned data[], logic [31:0] seed);
    logic [31:0] crc;
    crc = ~seed;
    foreach (data[i]) begin
      crc ^= 32'(data[i]);
      for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
    end
    return ~crc;
  endfunction

  static function logic [31:0] hash(ita_pkg::ita_parse_result_t pr, ita_pkg::ita_vid_t vid,
                                    ita_lb_pkg::ita_hash_cfg_t cfg);
    key_t         k;
    byte unsigned d [];
    k = key_of(pr, vid, cfg);
    d = new[KEY_BYTES];
    foreach (k[i]) d[i] = k[i];
    return crc32(d, cfg.seed);
  endfunction

  // Member choice: the bucket's member when enabled, else the first enabled one after it
  // (modulo the member count); -1 when none is enabled.
  static function int choose(int unsigned member, logic [15:0] enabled, int unsigned members);
    for (int unsigned i = 0; i < members; i++) begin
      int unsigned m;
      m = (member + i) % members;
      if (enabled[m]) return int'(m);
    end
    return -1;
  endfunction
endclass
