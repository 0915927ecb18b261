// ita_test_parse_depth: frames past the parse depth and IPv4 headers with a bad checksum
// (header parser chapter, "Result rules"; action resolver chapter, rules 3 and 5), each from
// the scapy corpus (dv/tests/cases/parser_corpus.hex): a third VLAN tag, MPLS label or IPv6
// extension header, headers past the 128-byte window, bad IPv4 checksums with and without
// options, and the malformed frames of the new length checks (UDP length and TCP data offset
// past the IP payload, extension headers past the IPv6 payload). Every frame is sent bridged
// (an unknown destination, flooded) and routed (the ingress port's router MAC, both families
// enabled) with PARSE_CTRL.depth_drop 0 (trap) and then 1 (drop). Every frame and counter is
// checked against the reference model by the environment; the model's parse of every frame
// is also checked against scapy's dissection in the corpus; PARSE_DEPTH_COUNT and
// PARSE_CKSUM_COUNT must equal the frames with those flags; each kind of outcome must occur.
class ita_test_parse_depth extends ita_test_l3_base;
  localparam string CORPUS = "dv/tests/cases/parser_corpus.hex";

  // The selected corpus frames and scapy's flags for them.
  typedef struct {
    string        name;
    byte unsigned data[$];
    logic [10:0]  presence;
    logic [7:0]   payload_offset;
    bit           malformed;
    logic [3:0]   cause;
    bit           fragmented;
    bit           depth;
    bit           cksum_bad;
  } corpus_frame_t;

  corpus_frame_t   frames       [$];
  longint unsigned n_depth_sent;
  longint unsigned n_cksum_sent;
  longint unsigned n_smac;

  function new(ita_env env);
    super.new("parse_depth", env);
    n_depth_sent = 0;
    n_cksum_sent = 0;
    n_smac       = 0;
  endfunction

  // Not used: this test sends its own routed frames.
  virtual function ita_frame routed_frame(int unsigned p);
    return null;
  endfunction

  static function bit selected(string name);
    string prefixes[$] = '{
        "depth_",
        "cksum_bad_",
        "ex_three_vlan",
        "ok_depth_",
        "mal_udp_len_past",
        "mal_tcp_doff_past",
        "mal_ext",
        "ipv4_first_frag_udp_long",
        "tcp_doff8_options",
        "full_ipv6_",
        "simple_l2_ipv4_"
    };
    foreach (prefixes[i]) begin
      if (name.len() >= prefixes[i].len() && name.substr(0, prefixes[i].len() - 1) == prefixes[i])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Reads the corpus records this test uses (the file's layout is in its header).
  function automatic void load();
    int            fd;
    int            code;
    int            idx;
    int            len;
    string         tok;
    logic  [127:0] v    [47];
    fd = $fopen(CORPUS, "r");
    if (fd == 0) begin
      ita_log::error($sformatf("cannot open %s", CORPUS));
      return;
    end
    while (!$feof(
        fd
    )) begin
      corpus_frame_t c;
      code = $fscanf(fd, "%s", tok);
      if (code != 1) break;
      if (tok == "#") begin
        code = $fgets(tok, fd);
        continue;
      end
      if (tok != "pkt") break;
      code = $fscanf(fd, "%d %s %d", idx, c.name, len);
      for (int i = 0; i < len; i++) begin
        code = $fscanf(fd, "%h", v[0]);
        c.data.push_back(v[0][7:0]);
      end
      code = $fscanf(fd, "%s", tok);
      for (int i = 0; i < 47; i++) code = $fscanf(fd, "%h", v[i]);
      if (code != 1) begin
        ita_log::error($sformatf("corpus record %0d unreadable", idx));
        break;
      end
      c.presence       = v[0][10:0];
      c.payload_offset = v[12][7:0];
      c.malformed      = v[42][0];
      c.cause          = v[43][3:0];
      c.fragmented     = v[44][0];
      c.depth          = v[45][0];
      c.cksum_bad      = v[46][0];
      if (selected(c.name)) frames.push_back(c);
    end
    $fclose(fd);
    ita_log::info($sformatf("parse_depth: %0d corpus frames selected", frames.size()));
  endfunction

  // The reference model's parse of a frame against scapy's dissection (corpus).
  function automatic void check_scapy(corpus_frame_t c);
    ita_pkg::ita_parse_result_t r;
    byte unsigned               b [$];
    b = c.data;
    r = ita_parse_model::parse(b, 0, '0);
    if (r.presence !== c.presence || r.payload_offset !== c.payload_offset
        || r.malformed !== c.malformed || r.malformed_cause !== c.cause
        || r.fragmented !== c.fragmented || r.depth_exceeded !== c.depth
        || r.ipv4_cksum_bad !== c.cksum_bad)
      ita_log::error($sformatf(
                     "%s: model presence %h payload %0d malformed %0d/%0d depth %0d cksum %0d; %s",
                     c.name,
                     r.presence,
                     r.payload_offset,
                     r.malformed,
                     r.malformed_cause,
                     r.depth_exceeded,
                     r.ipv4_cksum_bad,
                     $sformatf(
                         "scapy %h %0d %0d/%0d %0d %0d",
                         c.presence,
                         c.payload_offset,
                         c.malformed,
                         c.cause,
                         c.depth,
                         c.cksum_bad
                     )
                     ));
  endfunction

  // One copy of a corpus frame from port p to dmac, with a source MAC of its own (no station
  // moves between the copies).
  function automatic void send_copy(corpus_frame_t c, int unsigned p, logic [47:0] dmac);
    ita_frame        f;
    logic     [47:0] smac;
    f      = new();
    f.data = c.data;
    smac   = 48'h02_BB_00_00_00_00 | 48'(n_smac++);
    for (int i = 0; i < 6; i++) begin
      f.data[i]   = dmac[8*(5-i)+:8];
      f.data[6+i] = smac[8*(5-i)+:8];
    end
    f.desc = c.name;
    if (!c.malformed && c.depth) n_depth_sent++;
    if (!c.malformed && c.cksum_bad) n_cksum_sent++;
    env.ports[p].send(f);
  endfunction

  // Every selected frame bridged and routed, one port after the other, a few at a time: the
  // flooded copies of long frames must not meet a full buffer (a drop the strict counters
  // would not explain).
  task automatic send_all(bit bridged);
    foreach (frames[i]) begin
      int unsigned p;
      p = i % env.np;
      if (bridged) send_copy(frames[i], p, 48'h02_DD_00_00_00_00 | 48'(i));
      send_copy(frames[i], p, env.model.l3.router_mac[p]);
      if (i % 4 == 3) env.drain(20000, 2000000, 1'b0);
    end
    env.drain(20000, 2000000, 1'b1);
  endtask

  task automatic check_count(logic [15:0] a, string what, longint unsigned want);
    logic [31:0] v;
    env.regs.rd(a, v);
    if (64'(v) != want) ita_log::error($sformatf("%s: %0d counted, %0d sent", what, v, want));
    else ita_log::info($sformatf("%s: %0d", what, v));
  endtask

  virtual task body();
    longint unsigned        traps;
    int                     rc;
    logic            [31:0] v;
    load();
    if (frames.size() < 20) ita_log::error("too few corpus frames of the kinds this test needs");
    foreach (frames[i]) check_scapy(frames[i]);
    wait_l3_ready();
    for (int unsigned p = 0; p < env.np; p++) begin
      set_router_mac(p, 48'h02_EE_00_00_00_00 | 48'(p));
    end
    configure(32'h3);  // both families routed, no router-address or options traps, miss drops
    env.set_miss_policy(ita_pkg::MISS_FLOOD);
    // Trap policy (the reset value), then the drop policy, set through the driver.
    ita_sw_port::call(env, ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK) ita_log::error($sformatf("ita_init: %s", ita_sw_rc_name(rc)));
    ita_sw_port::call(env, ita_sw_port::SW_PARSE_DEPTH, 0, 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK)
      ita_log::error($sformatf("ita_parse_depth_policy(0): %s", ita_sw_rc_name(rc)));
    env.regs.rd(A_PARSE_CTRL, v);
    if (v !== 32'h0) ita_log::error($sformatf("PARSE_CTRL %08h after the trap policy", v));
    env.model.l3.parse_depth_drop = 1'b0;
    send_all(1'b1);
    ita_sw_port::call(env, ita_sw_port::SW_PARSE_DEPTH, 1, 0, 0, 0, 0, rc);
    if (rc != ita_sw_port::ITA_OK)
      ita_log::error($sformatf("ita_parse_depth_policy(1): %s", ita_sw_rc_name(rc)));
    env.regs.rd(A_PARSE_CTRL, v);
    if (v !== 32'h1) ita_log::error($sformatf("PARSE_CTRL %08h after the drop policy", v));
    env.model.l3.parse_depth_drop = 1'b1;
    send_all(1'b0);
    env.check_counters(1'b1, 1'b1);
    check_count(A_PARSE_DEPTH_COUNT, "PARSE_DEPTH_COUNT", n_depth_sent);
    check_count(A_PARSE_CKSUM_COUNT, "PARSE_CKSUM_COUNT", n_cksum_sent);
    // Each outcome must have happened, so that no check above was vacuous.
    traps = 0;
    foreach (env.verdicts[i]) begin
      if (env.verdicts[i].trap_reason == ita_pkg::TRAP_PARSE_DEPTH) traps++;
    end
    if (traps == 0) ita_log::error("no frame was trapped with TRAP_PARSE_DEPTH");
    if (env.drop_count(ita_pkg::DROP_PARSE_DEPTH) == 0)
      ita_log::error("no frame was dropped with DROP_PARSE_DEPTH");
    if (env.drop_count(ita_pkg::DROP_IPV4_CHECKSUM) == 0)
      ita_log::error("no frame was dropped with DROP_IPV4_CHECKSUM");
    if (env.drop_count(ita_pkg::DROP_MALFORMED) == 0)
      ita_log::error("no frame was dropped as malformed");
    ita_log::info($sformatf(
                  "parse_depth: %0d traps, %0d depth drops, %0d checksum drops, %0d malformed",
                  traps,
                  env.drop_count(
                      ita_pkg::DROP_PARSE_DEPTH
                  ),
                  env.drop_count(
                      ita_pkg::DROP_IPV4_CHECKSUM
                  ),
                  env.drop_count(
                      ita_pkg::DROP_MALFORMED
                  )
                  ));
  endtask
endclass
