// ita_test_sim: the main simulation run (make sim). Without +PCAP: mixed random traffic on
// every port and the CPU port (all stacks, all destination kinds, a few faults) with mild
// back-pressure, checked against the scoreboard and the counters, followed by a summary:
// frames in and out per port, drops by reason (block counters), latency min/mean/max.
// With +PCAP=<hex file> [+PORT=<n>] [+OUT=<dir>]: the frames of the file (one frame per line,
// hex bytes, from a pcap by ita_pcap.py) go into port n (or are spread over the ports when
// PORT is absent or -1) after a forwarding entry is installed for every destination (the
// port is chosen from the address, never the ingress port); every egress frame is written to
// <dir>/egress_port<n>.hex and one JSON object per input frame, in input order, to
// <dir>/decisions.jsonl (the parse fields and the decision as observed at the block's parser
// and resolver interfaces, falling back to the model where no probe is bound).
class ita_test_sim extends ita_test_base;
  string   pcap;
  string   out_dir;
  int      port_sel;
  realtime t_start;

  function new(ita_env env);
    super.new("sim", env);
    if (!$value$plusargs("PCAP=%s", pcap)) pcap = "";
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("PORT=%d", port_sel)) port_sel = -1;
    max_core_cycles = 20000000;
  endfunction

  virtual task body();
    if (pcap == "") random_run();
    else pcap_run();
    print_summary();
  endtask

  task automatic random_run();
    env.install_stations(4, 2);
    foreach (env.seq[p]) begin
      env.seq[p].pct_err      = 1;
      env.seq[p].pct_runt     = 1;
      env.seq[p].pct_oversize = 1;
    end
    foreach (env.ports[p]) env.ports[p].sink.ready_pct = 90;
    t_start = $realtime;
    foreach (env.ports[p]) env.send_random(p, 400);
    env.drain();
    env.check_counters(1'b0, 1'b1);
  endtask

  static function string ip_text(logic [127:0] a, bit v6);
    string        s;
    int           best_lo;
    int           best_n;
    int           lo;
    int           n;
    logic  [15:0] g       [8];
    if (!v6) return $sformatf("%0d.%0d.%0d.%0d", a[31:24], a[23:16], a[15:8], a[7:0]);
    for (int i = 0; i < 8; i++) g[i] = a[127-16*i-:16];
    best_lo = -1;
    best_n  = 1;
    for (int i = 0; i < 8; i++) begin
      if (g[i] != 0) continue;
      lo = i;
      n  = 0;
      while (i < 8 && g[i] == 0) begin
        n++;
        i++;
      end
      if (n > best_n) begin
        best_n  = n;
        best_lo = lo;
      end
    end
    s = "";
    for (int i = 0; i < 8; i++) begin
      if (i == best_lo) begin
        s = {s, "::"};
        i += best_n - 1;
        continue;
      end
      if (s != "" && s.substr(s.len() - 1, s.len() - 1) != ":") s = {s, ":"};
      s = {s, $sformatf("%0h", g[i])};
    end
    return s;
  endfunction

  task automatic pcap_run();
    int                              fd;
    int                              n_frames;
    string                           line;
    ita_frame                        frames   [$];
    ita_pkg::ita_tbl_status_e        st;
    bit                       [59:0] done_keys[bit [59:0]];
    fd = $fopen(pcap, "r");
    if (fd == 0) begin
      ita_log::error($sformatf("cannot open %s", pcap));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      ita_frame    f;
      int unsigned v;
      if (line.len() < 2) continue;
      f = new();
      for (int i = 0; i + 1 < line.len(); i += 2) begin
        string h;
        h = line.substr(i, i + 1);
        if (h == "\n" || h[0] == "\n") break;
        v = h.atohex();
        f.data.push_back(8'(v));
      end
      f.port = (port_sel >= 0) ? port_sel : frames.size() % env.np;
      frames.push_back(f);
    end
    $fclose(fd);
    ita_log::info($sformatf("%0d frames read from %s", frames.size(), pcap));
    // A forwarding entry for every destination seen.
    foreach (frames[i]) begin
      ita_pkg::ita_parse_result_t        pr;
      logic                       [11:0] vid;
      bit                         [59:0] k;
      int unsigned                       dst;
      if (frames[i].len() < 14) continue;
      pr = ita_parse_model::parse(frames[i].data, frames[i].port, '0);
      if (pr.dmac[40]) continue;
      vid = env.model.res.lookup_vid(pr, frames[i].port);
      k   = ita_mac_table_model::key(vid, pr.dmac);
      if (done_keys.exists(k)) continue;
      done_keys[k] = k;
      dst          = (pr.dmac[15:0] ^ pr.dmac[31:16]) % env.np;
      if (dst == frames[i].port) dst = (dst + 1) % env.np;
      env.mac_insert(vid, pr.dmac, dst, 1'b1, st);
    end
    env.sb.keep_delivered   = 1'b1;
    ita_probe::keep_results = 1'b1;
    t_start                 = $realtime;
    foreach (frames[i]) env.ports[frames[i].port].send(frames[i]);
    env.drain();
    env.check_counters(1'b0, 1'b1);
    write_outputs();
  endtask

  task automatic write_outputs();
    int          fds  [int unsigned];
    int          fd;
    string       names[11];
    int unsigned res_i[int unsigned];
    names = '{
        "eth",
        "vlan",
        "vlan",
        "mpls",
        "mpls",
        "ipv4",
        "ipv6",
        "ipv6_ext",
        "ipv6_ext",
        "tcp",
        "udp"
    };
    for (int unsigned p = 0; p <= env.np; p++) begin
      fds[p] = $fopen($sformatf("%s/egress_port%0d.hex", out_dir, p), "w");
    end
    foreach (env.sb.delivered[i]) begin
      ita_frame f;
      f = env.sb.delivered[i].out;
      $fdisplay(fds[f.port], "%s", f.hex(100000));
    end
    foreach (fds[p]) $fclose(fds[p]);
    fd = $fopen($sformatf("%s/decisions.jsonl", out_dir), "w");
    foreach (env.verdicts[i]) begin
      ita_expect                  e;
      ita_pkg::ita_parse_result_t pr;
      string                      pres;
      string                      offs;
      string                      dec;
      string                      line;
      string                      s_payload;
      string                      s_src;
      string                      s_dst;
      string                      s_proto;
      string                      s_sport;
      string                      s_dport;
      string                      s_mal;
      string                      s_frag;
      string                      s_reason;
      bit                         v4;
      bit                         v6;
      bit                         l4;
      e    = env.verdicts[i];
      pr   = e.pr;
      pres = "";
      offs = "";
      for (int b = 0; b < ita_pkg::PRES_W; b++) begin
        if (e.parsed && pr.presence[b]) begin
          pres = {pres, (pres == "") ? "" : ", ", "\"", names[b], "\""};
          offs = {offs, (offs == "") ? "" : ", ", $sformatf("%0d", pr.hdr_offset[b])};
        end
      end
      v4 = e.parsed && pr.presence[ita_pkg::PRES_IPV4];
      v6 = e.parsed && pr.presence[ita_pkg::PRES_IPV6];
      l4 = e.parsed && (pr.presence[ita_pkg::PRES_TCP] || pr.presence[ita_pkg::PRES_UDP]);
      if (e.matched) dec = e.trap ? "trap" : $sformatf("forward:%0d", e.out_port);
      else if (e.deliver) dec = "lost";
      else dec = "drop";
      s_payload = e.parsed ? $sformatf("%0d", pr.payload_offset) : "null";
      s_src = (v4 || v6) ? {"\"", ip_text(pr.src_ip, v6), "\""} : "null";
      s_dst = (v4 || v6) ? {"\"", ip_text(pr.dst_ip, v6), "\""} : "null";
      s_proto = (v4 || v6) ? $sformatf("%0d", pr.ip_proto) : "null";
      s_sport = l4 ? $sformatf("%0d", pr.l4_src_port) : "null";
      s_dport = l4 ? $sformatf("%0d", pr.l4_dst_port) : "null";
      s_mal = (e.parsed && pr.malformed) ? "true" : "false";
      s_frag = (e.parsed && pr.fragmented) ? "true" : "false";
      s_reason = e.deliver ? "null" : {"\"", e.drop_reason.name(), "\""};
      // One string variable per line part: a concatenation of literals used directly as a
      // format would be a packed vector, not a string.
      line = $sformatf("{\"frame\": %0d, \"presence\": [%s], \"header_offsets\": [%s], ", i, pres,
                       offs);
      line = {
        line,
        $sformatf(
            "\"payload_offset\": %s, \"src_ip\": %s, \"dst_ip\": %s, ", s_payload, s_src, s_dst
        )
      };
      line = {
        line,
        $sformatf(
            "\"protocol\": %s, \"src_port\": %s, \"dst_port\": %s, ", s_proto, s_sport, s_dport
        )
      };
      line = {
        line,
        $sformatf(
            "\"malformed\": %s, \"fragmented\": %s, \"decision\": \"%s\", ", s_mal, s_frag, dec
        )
      };
      line = {line, $sformatf("\"drop_reason\": %s}", s_reason)};
      $fdisplay(fd, "%s", line);
    end
    $fclose(fd);
  endtask

  function void print_summary();
    string cfg_name;
    cfg_name = "Lab-min";
    if (env.cfg.num_ports == 8) cfg_name = "Edge-switch";
    $display("SUMMARY configuration %s", cfg_name);
    $write("%s", env.summary());
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      int unsigned               k;
      ita_pkg::ita_drop_reason_e rr;
      k  = ita_counter_model::drop_idx(r, 0);
      rr = ita_pkg::ita_drop_reason_e'(r);
      if (env.last_dut.exists(k) && env.last_dut[k] != 0) begin
        $display("  drops %s: %0d", rr.name(), env.last_dut[k]);
      end
    end
    $display("  %s", env.sb.latency_summary());
    print_throughput();
  endfunction

  // Delivered stream bytes (and the same frames on the wire: 24 bytes of preamble, FCS and
  // gap each) over the time from the first frame queued to the last frame matched.
  function void print_throughput();
    longint unsigned frames;
    longint unsigned bytes;
    real             secs;
    real             cyc;
    frames = 0;
    bytes  = 0;
    foreach (env.ports[p]) begin
      frames += env.ports[p].tx_mon.frames;
      bytes += env.ports[p].tx_mon.bytes;
    end
    frames += env.cpu.tx_mon.frames;
    bytes += env.cpu.tx_mon.bytes;
    secs = (env.sb.last_match_time - t_start) / 1s;
    cyc  = (env.sb.last_match_time - t_start) / env.sb.core_period;
    if (frames == 0 || secs <= 0.0) begin
      $display("  throughput: no frame delivered");
      return;
    end
    $display("%s", $sformatf(
                       {"  throughput: %0d frames, %0d bytes in %0.0f core cycles: %0.2f Gb/s of ",
                        "stream bytes, %0.2f Gb/s on the wire, %0.3f frames per core cycle"},
                         frames, bytes, cyc, 8.0 * bytes / secs / 1.0e9,
                         8.0 * (bytes + 24.0 * frames) / secs / 1.0e9, frames / cyc));
  endfunction
endclass
