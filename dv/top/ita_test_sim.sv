// ita_test_sim: the main simulation run (make sim). Without +PCAP: mixed random traffic on
// every port and the CPU port (all stacks, all destination kinds, a few faults) with mild
// back-pressure, checked against the scoreboard and the counters, followed by a summary:
// frames in and out per port, drops by reason (block counters), latency min/mean/max.
// With +PCAP=<hex file> [+PORT=<n>] [+OUT=<dir>]: the frames of the file (one frame per line,
// hex bytes, from a pcap by ita_pcap.py; a frame of a pcap of another link type is recorded
// and not sent) go into port n (or are spread over the ports when PORT is absent or -1) after
// a forwarding entry is installed for every destination (the port is chosen from the
// address, never the ingress port); every frame the block sent (matched or not) is written to
// <dir>/egress_port<n>.hex and one JSON object per input frame, in input order, to
// <dir>/decisions.jsonl (the parse fields and the decision as the block produced them at its
// parser and resolver interfaces, the copies, and the fields in which the model's view
// differs). With +SCENARIO=<command file>: a scenario (scenario_run).
// name: "sim" (make sim), "sim_scenario" or "scenario_<area>" (the suite's runs of the
// committed scenarios).
class ita_test_sim extends ita_test_base;
  string    pcap;
  string    out_dir;
  int       port_sel;
  realtime  t_start;
  ita_frame pcap_frames            [$];  // the input file's frames, in file order
  // Input frames not sent (by index in pcap_frames): why the block cannot take them.
  string    rejected[int unsigned];

  string    scenario;

  function new(ita_env env, string name);
    super.new(name, env);
    if (!$value$plusargs("SCENARIO=%s", scenario)) scenario = "";
    if (!$value$plusargs("PCAP=%s", pcap)) pcap = "";
    if (!$value$plusargs("OUT=%s", out_dir)) out_dir = ".";
    if (out_dir != ".") void'($system($sformatf("mkdir -p '%s'", out_dir)));
    if (!$value$plusargs("PORT=%d", port_sel)) port_sel = -1;
    max_core_cycles = 20000000;
  endfunction

  // A progress line every five seconds of wall time, checked every 20,000 core cycles.
  task automatic progress();
    longint last_ms;
    last_ms = ita_tb_wall_ms();
    forever begin
      cycles(20000);
      if (ita_tb_wall_ms() - last_ms >= 5000) begin
        last_ms = ita_tb_wall_ms();
        $display("progress: %0d frames in, %0d delivered, %0.0f core cycles", env.n_in,
                 env.sb.n_matched, $realtime / env.sb.core_period);
      end
    end
  endtask

  virtual task body();
    fork
      progress();
    join_none
    if (scenario != "") scenario_run();
    else if (pcap == "") random_run();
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

  // The scenario's ingress_load: the gap after every frame (byte-times on the 25G wire, the
  // drivers' pace_extra) that keeps all MAC ports, each sending its longest frames, at or
  // under pct percent of the core bus's bytes. A frame of L bytes takes L + 24 byte-times on
  // the wire (8 bytes per 390.625 MHz port cycle) and at most L + LANE_BYTES - 1 bytes of the
  // bus (its start aligned to a lane; core_bytes per 625 MHz core cycle). Shorter frames take
  // a smaller share; no gap where the ports stay within the share at line rate.
  function automatic void ingress_load(int unsigned pct);
    real         port_rate;
    real         bus_rate;
    real         wire_bytes;
    int unsigned extra;
    port_rate = 8.0 * 390.625;
    bus_rate = real'(pct) / 100.0 * real'(ita_probe::core_bytes) * 625.0;
    wire_bytes = real'(env.np) * port_rate * real'(ita_pkg::FRAME_MAX_BYTES
        + ita_pkg::LANE_BYTES - 1) / bus_rate;
    extra = 0;
    if (wire_bytes > real'(ita_pkg::FRAME_MAX_BYTES + 24)) begin
      extra = int'($ceil(wire_bytes)) - (ita_pkg::FRAME_MAX_BYTES + 24);
    end
    foreach (env.ports[p]) env.ports[p].drv.pace_extra = extra;
    ita_log::info($sformatf(
                  "ingress load %0d %% of the core bus: %0d byte-times after each frame", pct, extra
                  ));
  endfunction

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

  // A scenario (make sim SCENARIO=<file>; dv/sim/ita_scenario.py turns the JSON file into
  // one command per line): the set-up goes through the software driver over DPI-C, as an
  // integrator's software would do it, and the model follows each step (ita_scenario_cfg
  // applies the routing, multicast, scheduler, admission and learning commands); then the
  // traffic of every port is sent together, the run drains and the outputs are written as for
  // a pcap run, with counters.json beside them, and both files are read back and checked:
  // one record per input frame, none with a model mismatch, and (check exact) every counter
  // equal to the model's.
  //   miss_policy <value>                  port <p> <enable> <learn> <default vid>
  //   mac <vid> <mac, 12 hex digits> <port> <static>
  //   egress <p> <ready percent> <pause 0|1>          check <exact 0|1>
  //   ingress_load <percent of the core bus>
  //   pcap <p, or -1 to spread> <frame file>   random <p> <frames>   routed <p> <frames>
  task automatic scenario_run();
    int              fd;
    string           line;
    int              line_no;
    ita_frame        frames  [$];
    int              n_random[int unsigned];
    int              n_routed[int unsigned];
    bit              exact;
    ita_scenario_cfg scfg;
    fd = $fopen(scenario, "r");
    if (fd == 0) begin
      ita_log::error($sformatf("cannot open the scenario %s", scenario));
      return;
    end
    scfg  = new(env);
    exact = 1'b0;
    sw(ita_sw_port::SW_INIT, 0, 0, 0, 0, 0, "init");
    line_no = 0;
    while ($fgets(
        line, fd
    )) begin
      string  cmd;
      int     a;
      int     b;
      int     c;
      int     d;
      longint mac;
      string  file;
      bit     known;
      line_no++;
      if (line.len() < 2 || line.getc(0) == "#") continue;
      void'($sscanf(line, "%s", cmd));
      case (cmd)
        "miss_policy": begin
          void'($sscanf(line, "%s %d", cmd, a));
          sw(ita_sw_port::SW_REG_WRITE, ita_reg_addr_pkg::A_MISS_POLICY, a, 0, 0, 0, line);
          env.model.res.miss_policy = ita_pkg::ita_miss_policy_e'(a);
        end
        "port": begin
          void'($sscanf(line, "%s %d %d %d %d", cmd, a, b, c, d));
          sw(ita_sw_port::SW_PORT_CONFIG, a, b, c, d, 0, line);
          env.model.res.port_cfg[a].enable       = b[0];
          env.model.res.port_cfg[a].learn_enable = c[0];
          env.model.res.port_cfg[a].move_trap    = 1'b0;
          env.model.res.port_cfg[a].default_vid  = 12'(d);
          if (a < int'(env.np)) env.seq[a].default_vid = 12'(d);
        end
        "mac": begin
          void'($sscanf(line, "%s %d %h %d %d", cmd, a, mac, b, c));
          sw(ita_sw_port::SW_MAC_INSERT, {1'b1, c[0]}, a, b, 0, mac, line);
          if (ita_sw_out(1) == ita_pkg::TBL_OK) begin
            ita_station st;
            env.model.mac.insert(12'(a), 48'(mac), b, c[0]);
            // The random traffic addresses the scenario's stations.
            st = new(12'(a), 48'(mac), b);
            env.stations.push_back(st);
          end else begin
            ita_log::error($sformatf("scenario line %0d: the insert was refused", line_no));
          end
        end
        "egress": begin
          void'($sscanf(line, "%s %d %d %d", cmd, a, b, c));
          if (a < int'(env.np)) begin
            env.ports[a].sink.ready_pct = b;
            env.ports[a].sink.pause_en  = c[0];
          end else begin
            env.cpu.sink.ready_pct = b;
          end
        end
        "check": begin
          void'($sscanf(line, "%s %d", cmd, a));
          exact = a[0];
        end
        "ingress_load": begin
          void'($sscanf(line, "%s %d", cmd, a));
          ingress_load(a);
        end
        "pcap": begin
          void'($sscanf(line, "%s %d %s", cmd, a, file));
          port_sel = a;
          read_frames(file, frames);
        end
        "random": begin
          void'($sscanf(line, "%s %d %d", cmd, a, b));
          n_random[a] = b;
        end
        "routed": begin
          void'($sscanf(line, "%s %d %d", cmd, a, b));
          n_routed[a] = b;
        end
        default: begin
          scfg.apply(line, known);
          if (!known)
            ita_log::error($sformatf("scenario line %0d: unknown command '%s'", line_no, cmd));
        end
      endcase
    end
    $fclose(fd);
    foreach (scfg.group_stations[i]) env.stations.push_back(scfg.group_stations[i]);
    foreach (env.seq[p]) env.seq[p].stations = env.stations;
    // Routed frames are drawn from the port's sequence and made routed; they go first.
    foreach (n_routed[p]) scfg.routed_frames(p, n_routed[p], frames);
    pcap_frames             = frames;
    env.sb.keep_delivered   = 1'b1;
    ita_probe::keep_results = 1'b1;
    t_start                 = $realtime;
    foreach (frames[i]) if (!rejected.exists(i)) env.ports[frames[i].port].send(frames[i]);
    foreach (n_random[p]) begin
      for (int unsigned i = 0; i < n_random[p]; i++) begin
        ita_frame f;
        f      = env.seq[p].next();
        f.port = p;
        pcap_frames.push_back(f);
        env.ports[p].send(f);
      end
    end
    env.drain();
    env.check_counters(exact, 1'b1);
    // With learning on a port: the learned entries and the learn counters against the model.
    foreach (env.model.res.port_cfg[p]) begin
      if (p <= env.np && env.model.res.port_cfg[p].learn_enable) begin
        cycles(500);
        env.check_learning("end of the scenario");
        env.check_mac_table("end of the scenario");
        break;
      end
    end
    write_outputs();
    write_counters();
    check_outputs(exact);
  endtask

  // decisions.jsonl and counters.json as written, read back: one record per input frame, in
  // input order, each saying whether the model agreed, and no record with a model mismatch or
  // a parsed one the model disagrees with; with exact, every counter in
  // counters.json equal to the model's count.
  task automatic check_outputs(bit exact);
    int          fd;
    string       line;
    int unsigned n;
    int unsigned n_bad;
    fd    = $fopen($sformatf("%s/decisions.jsonl", out_dir), "r");
    n     = 0;
    n_bad = 0;
    if (fd == 0) begin
      ita_log::error("decisions.jsonl cannot be read back");
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      longint v[$];
      if (line.len() < 2) continue;
      numbers(line, v);
      if (!has(line, "{\"frame\": ") || v.size() == 0 || v[0] != longint'(n)) begin
        ita_log::error($sformatf("decisions.jsonl line %0d: not the record of frame %0d", n + 1, n
                       ));
        n_bad++;
      end
      // Every record says whether the model agreed; a parsed one must agree (a mismatch fails
      // the run as well), except, in a run whose counters are accounted (not exact), a frame
      // the block lost to a timing-dependent drop (buffer full, admission), which the counter
      // check has explained: the model cannot foresee those drops.
      if (!has(
              line, "\"model_agrees\": "
          ) || (has(
              line, "\"parsed\": true"
          ) && !has(
              line, "\"model_agrees\": true"
          ) && (exact || !has(
              line, "\"outcome\": \"lost\""
          )))) begin
        if (n_bad < 5) ita_log::error($sformatf("decisions.jsonl: no model agreement: %s", line));
        n_bad++;
      end
      // A frame the block took no decision on has a reason instead (the frame's verdict was
      // checked against the model's when it was dropped).
      if (has(
              line, "\"parsed\": false"
          ) ? !has(
              line, "\"reason\": "
          ) : !has(
              line, "\"model_mismatch\": \"\"}"
          )) begin
        if (n_bad < 5) ita_log::error($sformatf("decisions.jsonl: model mismatch: %s", line));
        n_bad++;
      end
      n++;
    end
    $fclose(fd);
    if (n != pcap_frames.size())
      ita_log::error($sformatf("decisions.jsonl: %0d records for %0d frames", n, pcap_frames.size()
                     ));
    fd = $fopen($sformatf("%s/counters.json", out_dir), "r");
    if (fd == 0) begin
      ita_log::error("counters.json cannot be read back");
      return;
    end
    n = 0;
    while ($fgets(
        line, fd
    )) begin
      longint v[$];
      if (!has(line, "\"index\": ")) continue;
      numbers(line, v);
      if (v.size() != 3) begin
        ita_log::error($sformatf("counters.json: unreadable line %s", line));
        continue;
      end
      n++;
      if (exact && v[1] != v[2]) begin
        ita_log::error($sformatf("counters.json: counter %0d block %0d, model %0d", v[0], v[1], v[2]
                       ));
      end
    end
    $fclose(fd);
    if (n != env.last_idx.size())
      ita_log::error($sformatf("counters.json: %0d counters, %0d read", n, env.last_idx.size()));
    ita_log::info($sformatf(
                  "outputs checked: %0d records, %0d counters%s",
                  pcap_frames.size(),
                  n,
                  sep(
                      exact, ", every counter equal to the model's"
                  )
                  ));
  endtask

  // The whole numbers in a line, in order.
  static function void numbers(string s, ref longint v[$]);
    longint cur;
    bit     in_num;
    v.delete();
    in_num = 1'b0;
    cur    = 0;
    for (int i = 0; i <= s.len(); i++) begin
      byte c;
      c = (i < s.len()) ? s.getc(i) : 8'h20;
      if (c >= "0" && c <= "9") begin
        cur    = cur * 10 + longint'(c - "0");
        in_num = 1'b1;
      end else if (in_num) begin
        v.push_back(cur);
        cur    = 0;
        in_num = 1'b0;
      end
    end
  endfunction

  static function bit has(string s, string sub);
    for (int i = 0; i + sub.len() <= s.len(); i++) begin
      if (s.substr(i, i + sub.len() - 1) == sub) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One driver call of the scenario; a failing call is an error naming the scenario line.
  task automatic sw(input int fn, input int a0, input int a1, input int a2, input int a3,
                    input longint a64, input string what);
    int rc;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, a64, rc);
    if (rc != ita_sw_port::ITA_OK)
      ita_log::error($sformatf("driver call failed (%0d): %s", rc, what));
  endtask

  // counters.json: every counter the block keeps, read through the driver from the snapshot
  // taken at the end of the run, beside the count the model gives for it (transmitted frames
  // and bytes: the egress monitors' counts).
  task automatic write_counters();
    int fd;
    fd = $fopen($sformatf("%s/counters.json", out_dir), "w");
    $fdisplay(fd, "[");
    foreach (env.last_idx[i]) begin
      int unsigned     k;
      longint unsigned exp_v;
      int              rc;
      k = env.last_idx[i];
      ita_sw_port::call(env, ita_sw_port::SW_COUNTER_READ, 1, k, 0, 0, 0, rc);
      if (rc != ita_sw_port::ITA_OK)
        ita_log::error($sformatf("counter %0d: driver read failed", k));
      exp_v = env.last_exp.get(k);
      if (k < 'h400 && (k % 8 == 2 || k % 8 == 3)) begin
        int unsigned p;
        p = k / 8;
        exp_v = (k % 8 == 2) ? ((p < env.np) ? env.ports[p].tx_mon.frames : env.cpu.tx_mon.frames)
                             : ((p < env.np) ? env.ports[p].tx_mon.bytes : env.cpu.tx_mon.bytes);
      end
      $fdisplay(fd, "  {\"index\": %0d, \"block\": %0d, \"model\": %0d}%s", k, ita_sw_out64(),
                exp_v, sep(i + 1 < env.last_idx.size(), ","));
    end
    $fdisplay(fd, "]");
    $fclose(fd);
  endtask

  // Frames of a frame file (one frame per line, hex bytes) onto port port_sel, or spread over
  // the ports when it is negative.
  task automatic read_frames(string file, ref ita_frame frames[$]);
    int    fd;
    string line;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      ita_log::error($sformatf("cannot open %s", file));
      return;
    end
    while ($fgets(
        line, fd
    )) begin
      ita_frame    f;
      int unsigned v;
      int          at;
      if (line.len() < 2) continue;
      f  = new();
      at = 0;
      // A frame of a pcap of another link type than Ethernet: recorded, never sent.
      if (line.substr(0, 4) == "link ") begin
        int lt;
        void'($sscanf(line, "link %d", lt));
        rejected[frames.size()] = $sformatf("not an Ethernet frame (pcap link type %0d)", lt);
        at                      = 5;
        while (at < line.len() && line.getc(at) != " ") at++;
        at++;
      end
      for (int i = at; i + 1 < line.len(); i += 2) begin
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
    ita_log::info($sformatf("%0d frames read from %s", frames.size(), file));
  endtask

  task automatic pcap_run();
    ita_frame                        frames   [$];
    ita_pkg::ita_tbl_status_e        st;
    bit                       [59:0] done_keys[bit [59:0]];
    read_frames(pcap, frames);
    pcap_frames = frames;
    // A forwarding entry for every destination seen.
    foreach (frames[i]) begin
      ita_pkg::ita_parse_result_t        pr;
      logic                       [11:0] vid;
      bit                         [59:0] k;
      int unsigned                       dst;
      if (frames[i].len() < 14 || rejected.exists(i)) continue;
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
    foreach (frames[i]) if (!rejected.exists(i)) env.ports[frames[i].port].send(frames[i]);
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
    // Every frame the block sent, as it sent it, matched by the scoreboard or not.
    foreach (env.sb.sent[i]) begin
      ita_frame f;
      f = env.sb.sent[i];
      $fdisplay(fds[f.port], "%s", f.hex(100000));
    end
    foreach (fds[p]) $fclose(fds[p]);
    if (env.sb.sent.size() < env.sb.delivered.size())
      ita_log::error($sformatf(
                     "egress files: %0d frames, fewer than the %0d delivered",
                     env.sb.sent.size(),
                     env.sb.delivered.size()
                     ));
    write_decisions(names);
  endtask

  // One JSON record per input frame, in the order of the input file ("frame" is the frame's
  // index there): the parse fields and the decision as the block produced them (the parser and
  // resolver probes), the copy's egress port, queue and latency, and "model_mismatch", the
  // fields in which the model's view differs (empty when they agree; a difference also fails
  // the run). A frame the block took no decision on (dropped before the parser, or lost at
  // the ingress FIFO) carries its reason and "parsed": false. The frames of one ingress port
  // are observed in the order they were sent, which binds each input frame to its verdict.
  task automatic write_decisions(ref string names[11]);
    int          fd;
    int unsigned seen   [int unsigned];
    ita_expect   by_port[int unsigned] [$];
    foreach (env.verdicts[i]) begin
      int unsigned p;
      p = env.verdicts[i].ingress_port;
      if (!by_port.exists(p)) begin
        ita_expect none[$];
        by_port[p] = none;
      end
      by_port[p].push_back(env.verdicts[i]);
    end
    fd = $fopen($sformatf("%s/decisions.jsonl", out_dir), "w");
    foreach (pcap_frames[i]) begin
      int unsigned p;
      int unsigned k;
      ita_expect   e;
      if (rejected.exists(i)) begin
        $fdisplay(fd, "{\"frame\": %0d, \"ingress_port\": null, \"length\": %0d, %s%s%s", i,
                  pcap_frames[i].len(), "\"parsed\": false, \"reason\": \"", rejected[i],
                  "\", \"model_agrees\": null}");
        continue;
      end
      p       = pcap_frames[i].port;
      k       = seen.exists(p) ? seen[p] : 0;
      seen[p] = k + 1;
      e       = (by_port.exists(p) && k < by_port[p].size()) ? by_port[p][k] : null;
      $fdisplay(fd, "%s", record(i, pcap_frames[i], e, names));
    end
    $fclose(fd);
  endtask

  function string record(int unsigned idx, ita_frame f, ita_expect e, ref string names[11]);
    ita_pkg::ita_parse_result_t pr;
    ita_pkg::ita_decision_t     d;
    string                      line;
    string                      pres;
    string                      offs;
    string                      s_out;
    bit                         v4;
    bit                         v6;
    bit                         l4;
    line = $sformatf("{\"frame\": %0d, \"ingress_port\": %0d, \"length\": %0d, ", idx, f.port,
                     f.len());
    if (e == null) begin
      return {
        line,
        "\"parsed\": false, \"reason\": \"not observed at ingress\", ",
        "\"model_agrees\": false}"
      };
    end
    if (!e.blk_seen) begin
      string reason;
      reason = e.ingress_drop ? e.drop_reason.name() : "DROP_INGRESS_OVERFLOW";
      // The model agrees where it drops the frame at ingress too.
      return {
        line,
        $sformatf(
            "\"parsed\": false, \"reason\": \"%s\", \"model_agrees\": %s}",
            reason,
            jbool(
                e.ingress_drop
            )
        )
      };
    end
    pr   = e.blk_pr;
    d    = e.blk_dec;
    pres = "";
    offs = "";
    for (int b = 0; b < ita_pkg::PRES_W; b++) begin
      if (pr.presence[b]) begin
        pres = {pres, sep(pres != "", ", "), "\"", names[b], "\""};
        offs = {offs, sep(offs != "", ", "), $sformatf("%0d", pr.hdr_offset[b])};
      end
    end
    v4 = pr.presence[ita_pkg::PRES_IPV4];
    v6 = pr.presence[ita_pkg::PRES_IPV6];
    l4 = pr.presence[ita_pkg::PRES_TCP] || pr.presence[ita_pkg::PRES_UDP];
    line = {
      line, $sformatf("\"parsed\": true, \"tag\": %0d, \"presence\": [%s], ", e.blk_tag, pres)
    };
    line = {
      line,
      $sformatf("\"header_offsets\": [%s], \"payload_offset\": %0d, ", offs, pr.payload_offset)
    };
    line = {
      line,
      $sformatf(
          "\"src_ip\": %s, \"dst_ip\": %s, ",
          (v4 || v6) ? {"\"", ip_text(
              pr.src_ip, v6
          ), "\""} : "null",
          (v4 || v6) ? {"\"", ip_text(
              pr.dst_ip, v6
          ), "\""} : "null"
      )
    };
    line = {
      line,
      $sformatf(
          "\"protocol\": %s, \"src_port\": %s, \"dst_port\": %s, ",
          (v4 || v6) ? $sformatf(
              "%0d", pr.ip_proto
          ) : "null",
          l4 ? $sformatf(
              "%0d", pr.l4_src_port
          ) : "null",
          l4 ? $sformatf(
              "%0d", pr.l4_dst_port
          ) : "null"
      )
    };
    line = {
      line,
      $sformatf(
          "\"malformed\": %s, \"fragmented\": %s, ", jbool(pr.malformed), jbool(pr.fragmented)
      )
    };
    line = {
      line,
      $sformatf(
          "\"action\": \"%s\", \"egress_port\": %0d, \"queue\": %0d, ",
          d.action.name(),
          d.dst_port,
          d.queue_id
      )
    };
    line = {
      line,
      $sformatf(
          "\"drop_reason\": \"%s\", \"trap_reason\": \"%s\", ",
          d.drop_reason.name(),
          d.trap_reason.name()
      )
    };
    // Replication and edits of the decision: the group, flood and mirror fields, and the
    // next hop with its edit instructions of a routed frame.
    line = {
      line,
      $sformatf(
          "\"mcast_group\": %s, \"flood\": %s, \"mirror_port\": %s, ",
          d.mcast ? $sformatf(
              "%0d", d.mcast_group
          ) : "null",
          jbool(
              d.flood
          ),
          d.mirror ? $sformatf(
              "%0d", d.mirror_port
          ) : "null"
      )
    };
    if (d.edit.l3_routed) begin
      line = {
        line,
        $sformatf(
            "\"next_hop\": %0d, \"edit\": {\"vlan_op\": \"%s\", \"vid\": %0d, ",
            d.edit.nexthop,
            d.edit.vlan_op.name(),
            d.edit.vlan_vid
        ),
        $sformatf(
            "\"mpls_op\": \"%s\", \"label\": %0d}, ", d.edit.mpls_op.name(), d.edit.mpls_label
        )
      };
    end else begin
      line = {line, "\"next_hop\": null, \"edit\": null, "};
    end
    // What became of each copy (one for a unicast decision, the replicator's copies of a
    // group, flood or mirror decision): its egress port and queue, edit index, and the egress
    // port and latency where it was delivered, else the reason it was not.
    s_out = "";
    if (e.replicated) begin
      foreach (e.copies[i]) begin
        if (e.copies[i].optional && !e.copies[i].matched) continue;
        s_out = {s_out, sep(s_out != "", ", "), copy_text(e.copies[i])};
      end
    end else if (e.deliver || e.matched) begin
      s_out = copy_text(e);
    end
    line = {line, $sformatf("\"copies\": [%s], \"outcome\": \"%s\", ", s_out, outcome(e))};
    line = {
      line, $sformatf("\"model_agrees\": %s, ", jbool((e.blk_diff == "") && (outcome(e) != "lost")))
    };
    line = {line, $sformatf("\"model_mismatch\": \"%s\"}", e.blk_diff)};
    return line;
  endfunction

  // A JSON truth value, and a separator s where put is set, else nothing (functions: this
  // simulator pads the shorter of two string literals in a conditional).
  static function string jbool(bit b);
    if (b) return "true";
    return "false";
  endfunction

  static function string sep(bit put, string s);
    if (put) return s;
    return "";
  endfunction

  // One copy: the queue and edit index the model gives it, and where and when it left.
  function string copy_text(ita_expect c);
    string t;
    t = $sformatf(
        "{\"port\": %0d, \"queue\": %0d, \"edit_index\": %0d, ",
        c.dst_port,
        c.queue_id,
        c.l3_forward ? c.nexthop : 0
    );
    if (c.matched) begin
      return {
        t,
        $sformatf(
            "\"egress_port\": %0d, \"latency_cycles\": %0.1f}",
            c.out_port,
            (c.out.t_first - c.in.t_last) / env.sb.core_period
        )
      };
    end
    return {t, $sformatf("\"egress_port\": null, \"outcome\": \"%s\"}", outcome(c))};
  endfunction

  function string outcome(ita_expect e);
    if (e.matched) return "delivered";
    if (e.replicated) begin
      foreach (e.copies[i]) if (e.copies[i].matched) return "delivered";
    end
    if (e.deliver) return "lost";
    return e.drop_reason.name();
  endfunction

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
