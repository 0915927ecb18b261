// ita_test_core_reset_egress: a core reset while a frame is on every egress stream (egress
// dispatcher chapter, "Core reset under traffic"; integration chapter, "Clocks and resets").
// Idle switch, one station per MAC port and one on the CPU port. Port 0 sends a 1,500-byte
// IPv4/UDP frame to the CPU station, then one to the station on port 1; once the first has
// arrived, every other port p sends one to the station on port p + 1. 40 port cycles after the
// last stream's first beat, i_core_rst_n is held low for 8 control cycles; the sinks of the even
// ports and of the trap stream hold tready low across it (a beat on offer), the odd ones take
// every beat (a frame open with no beat on offer). After the clear sweeps the stations are
// installed again and every port sends a 300-byte frame to the next one, port 0 one more to
// the CPU station. Checks: the interfaces' stream rules across the reset (tvalid held until
// tready, the beat stable while stalled); on each stream the frame open at the reset ends, in
// the next frame seen there, with the whole beats sent before the cut and the closing beat of
// eight zero bytes with tlast (or whole, had its last beat been on offer); the cut frames are
// those of the streams open at the reset, every stream is; and each stream then carries exactly
// its frame sent after the reset, equal to the reference model's.
class ita_test_core_reset_egress extends ita_test_base;
  localparam int unsigned LEN_CUT = 1500;
  localparam int unsigned LEN_AFTER = 300;
  localparam int unsigned RESET_DELAY_PORT_CYCLES = 40;
  localparam int unsigned RESET_CTRL_CYCLES = 8;
  localparam longint unsigned WAIT_LIMIT_CYCLES = 20000;  // core cycles
  localparam int unsigned CLOSE_LIMIT_CYCLES = 2000;  // core cycles
  localparam int unsigned CLOSING_BYTES = 8;

  int unsigned  ns;  // streams: the MAC ports, then the CPU trap stream at index np
  // Beats recorded at each stream's sink, by stream: the open frame's bytes (every kept byte,
  // the trap header beat included), whether a frame is open, whether a beat is on offer not
  // taken, and the frames ended with tlast.
  byte unsigned rec_open_bytes                                                      [] [$];
  bit           rec_open                                                            [];
  bit           rec_offered                                                         [];
  ita_frame     rec_done                                                            [] [$];

  function new(ita_env env);
    super.new("core_reset_egress", env);
  endfunction

  function virtual ita_axis_if stream_vif(int unsigned s);
    if (s == env.np) return env.cpu.tx_mon.vif;
    return env.ports[s].tx_mon.vif;
  endfunction

  function ita_port_sink stream_sink(int unsigned s);
    if (s == env.np) return env.cpu.sink;
    return env.ports[s].sink;
  endfunction

  task automatic record(int unsigned s);
    virtual ita_axis_if vif;
    vif = stream_vif(s);
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n === 1'b1 && vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
        for (int i = 0; i < 8; i++)
        if (vif.tkeep[i]) rec_open_bytes[s].push_back(vif.tdata[8*i+:8]);
        rec_open[s] = 1'b1;
        if (vif.tlast === 1'b1) begin
          ita_frame f;
          f      = new();
          f.port = s;
          f.data = rec_open_bytes[s];
          rec_done[s].push_back(f);
          rec_open_bytes[s].delete();
          rec_open[s] = 1'b0;
        end
      end
      rec_offered[s] = (vif.rst_n === 1'b1) && (vif.tvalid === 1'b1) && (vif.tready !== 1'b1);
    end
  endtask

  // A frame of len bytes from port src to the VLAN 1 station on port dst (the CPU port: np).
  function ita_frame make(int unsigned src, int unsigned dst, int unsigned len);
    ita_station st;
    st = env.station_on(dst);
    if (st == null) begin
      ita_log::error($sformatf("no station on port %0d", dst));
      return null;
    end
    env.seq[src].ipv4_udp  = 1'b1;
    env.seq[src].fixed_len = len;
    env.seq[src].stations  = '{st};
    env.seq[src].w_known   = (dst == env.np) ? 0 : 100;
    env.seq[src].w_cpu     = (dst == env.np) ? 100 : 0;
    env.seq[src].w_unknown = 0;
    env.seq[src].w_same    = 0;
    return env.seq[src].next();
  endfunction

  function void set_ready(int unsigned s, int unsigned pct);
    ita_port_sink k;
    k           = stream_sink(s);
    k.ready_pct = pct;
    k.sync();
  endfunction

  // The frame the model expects on stream s and that has not left yet.
  function ita_frame expected_open(int unsigned s);
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.deliver && !e.matched && e.dst_port == s) return e.out_for(s);
    end
    return null;
  endfunction

  // The frame ended on stream s after a cut: the whole beats sent before it (a prefix of x, the
  // expected frame, in 8-byte beats, shorter than x) and the closing beat; or x whole.
  function void check_cut(int unsigned s, ita_frame got, ita_frame x, output bit cut);
    byte unsigned d    [$];
    int unsigned  head;
    cut = 1'b0;
    d   = got.data;
    // The trap stream's header beat is not part of the frame.
    if (s == env.np) begin
      if (d.size() < 8) begin
        ita_log::error($sformatf("stream %0d: cut frame of %0d bytes, no header", s, d.size()));
        return;
      end
      d = d[8:$];
    end
    if (d.size() == x.data.size()) begin
      bit same;
      same = 1'b1;
      foreach (d[i]) if (d[i] != x.data[i]) same = 1'b0;
      if (same) begin
        ita_log::info($sformatf("stream %0d: the frame open at the reset ended whole", s));
        return;
      end
    end
    cut = 1'b1;
    if (d.size() < CLOSING_BYTES || d.size() % 8 != 0 || d.size() - CLOSING_BYTES >= x.data.size())
    begin
      ita_log::error($sformatf(
                     "stream %0d: the frame open at the reset ended with %0d bytes (frame of %0d)",
                     s,
                     d.size(),
                     x.data.size()
                     ));
      return;
    end
    head = d.size() - CLOSING_BYTES;
    for (int unsigned i = 0; i < head; i++) begin
      if (d[i] != x.data[i]) begin
        ita_log::error(
            $sformatf(
            "stream %0d: cut frame of %0d bytes differs from its frame at byte %0d", s, d.size(), i
            ));
        return;
      end
    end
    for (int unsigned i = head; i < d.size(); i++) begin
      if (d[i] != 8'h00) begin
        ita_log::error($sformatf(
                       "stream %0d: closing beat of the cut frame not zero (byte %0d is %02x)",
                       s,
                       i - head,
                       d[i]
                       ));
        return;
      end
    end
    ita_log::info($sformatf(
                  "stream %0d: cut after %0d of %0d bytes, closing beat", s, head, x.data.size()));
  endfunction

  // Every stream has its frame open or its first beat on offer.
  function bit all_started();
    for (int unsigned s = 0; s < ns; s++) if (!rec_open[s] && !rec_offered[s]) return 1'b0;
    return 1'b1;
  endfunction

  virtual task body();
    ita_frame           x         [];
    ita_frame           f;
    bit                 in_flight [];
    bit                 stalled   [];
    int unsigned        n_done    [];
    int unsigned        n_cut;
    int unsigned        n_stalled;
    int unsigned        n_after;
    longint unsigned    matched0;
    longint unsigned    waited;
    virtual ita_axis_if vin;
    ns             = env.np + 1;
    rec_open_bytes = new[ns];
    rec_open       = new[ns];
    rec_offered    = new[ns];
    rec_done       = new[ns];
    x              = new[ns];
    in_flight      = new[ns];
    stalled        = new[ns];
    n_done         = new[ns];
    for (int unsigned s = 0; s < ns; s++) begin
      automatic int unsigned k = s;
      fork
        record(k);
      join_none
    end
    env.install_stations(1, 1);
    // Slow sinks: every frame is still on its stream when the last one starts.
    for (int unsigned s = 0; s < ns; s++) set_ready(s, (s == env.np) ? 20 : 25);
    f      = make(0, env.np, LEN_CUT);
    f.desc = {f.desc, " cut-cpu"};
    env.ports[0].send(f);
    f      = make(0, 1, LEN_CUT);
    f.desc = {f.desc, " cut"};
    env.ports[0].send(f);
    vin = env.ports[0].drv.vif;
    @(posedge vin.clk iff (vin.tvalid === 1'b1 && vin.tready === 1'b1 && vin.tlast === 1'b1));
    for (int unsigned p = 1; p < env.np; p++) begin
      f      = make(p, (p + 1) % env.np, LEN_CUT);
      f.desc = {f.desc, " cut"};
      env.ports[p].send(f);
    end
    waited = 0;
    while (!all_started() && waited < WAIT_LIMIT_CYCLES) begin
      cycles(10);
      waited += 10;
    end
    if (!all_started()) begin
      for (int unsigned s = 0; s < ns; s++) begin
        if (!rec_open[s] && !rec_offered[s])
          ita_log::error($sformatf("stream %0d: its frame did not start", s));
      end
      return;
    end
    // Even ports and the trap stream hold a beat on offer across the reset; odd ports take
    // every beat.
    for (int unsigned s = 0; s < ns; s++) set_ready(s, (s % 2 == 0 || s == env.np) ? 0 : 100);
    repeat (RESET_DELAY_PORT_CYCLES) @(posedge stream_vif(1).clk);
    env.service();
    env.collect                = 1'b0;
    env.cpu.tx_mon.allow_short = 1'b1;
    @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    n_stalled = 0;
    for (int unsigned s = 0; s < ns; s++) begin
      in_flight[s] = rec_open[s] || rec_offered[s];
      stalled[s]   = rec_offered[s];
      n_done[s]    = rec_done[s].size();
      x[s]         = expected_open(s);
      if (stalled[s]) n_stalled++;
      if (!in_flight[s]) ita_log::error($sformatf("stream %0d: no frame open at the reset", s));
      if (x[s] == null) ita_log::error($sformatf("stream %0d: no frame expected at the reset", s));
    end
    ita_log::info($sformatf("core reset: %0d streams, %0d with a beat on offer", ns, n_stalled));
    if (n_stalled == 0) missing_checks.push_back("a beat on offer at the core reset");
    env.ctl.core_rst_n = 1'b0;
    repeat (RESET_CTRL_CYCLES) @(posedge env.ctl.ctrl_clk);
    #(ita_env::RESET_EDGE_OFFSET);
    env.ctl.core_rst_n = 1'b1;
    repeat (50) @(posedge env.ctl.ctrl_clk);
    for (int unsigned s = 0; s < ns; s++) set_ready(s, 50);
    // The frame open on each stream at the reset ends before anything else is sent there.
    waited = 0;
    while (waited < CLOSE_LIMIT_CYCLES) begin
      bit all_closed;
      all_closed = 1'b1;
      for (int unsigned s = 0; s < ns; s++) begin
        if (in_flight[s] && rec_done[s].size() <= n_done[s]) all_closed = 1'b0;
      end
      if (all_closed) break;
      cycles(10);
      waited += 10;
    end
    for (int unsigned s = 0; s < ns; s++) begin
      if (in_flight[s] && rec_done[s].size() <= n_done[s]) begin
        ita_log::error($sformatf(
                       "stream %0d: the frame open at the core reset did not end within %0d cycles",
                       s,
                       CLOSE_LIMIT_CYCLES
                       ));
      end
    end
    // The model and the scoreboard start over, as the block's core did (the registers are at
    // their reset values throughout); the cut frames never reach the scoreboard.
    env.service();
    env.cpu.tx_mon.allow_short = 1'b0;
    foreach (env.ports[p]) env.ports[p].clear_counts();
    env.cpu.clear_counts();
    env.sb.flush();
    env.verdicts.delete();
    env.awaiting_bus.delete();
    env.model.reset();
    env.last_drops.delete();
    ita_probe::clear();
    env.rep.clear();
    env.collect = 1'b1;
    env.install_stations(1, 1);
    matched0 = env.sb.n_matched;
    for (int unsigned p = 0; p < env.np; p++) begin
      f      = make(p, (p + 1) % env.np, LEN_AFTER);
      f.desc = {f.desc, " after"};
      env.ports[p].send(f);
    end
    f      = make(0, env.np, LEN_AFTER);
    f.desc = {f.desc, " after-cpu"};
    env.ports[0].send(f);
    env.drain(20000, 400000, 1'b1);
    // The cut frames: on the streams open at the reset, one each, ended before the next frame.
    n_cut = 0;
    for (int unsigned s = 0; s < ns; s++) begin
      if (rec_done[s].size() > n_done[s] && x[s] != null) begin
        bit cut;
        if (!in_flight[s]) ita_log::error($sformatf("stream %0d: frame ended, none open", s));
        check_cut(s, rec_done[s][n_done[s]], x[s], cut);
        if (cut) n_cut++;
        n_after = rec_done[s].size() - n_done[s] - 1;
      end else begin
        n_after = rec_done[s].size() - n_done[s];
      end
      if (n_after != 1) begin
        ita_log::error($sformatf(
                       "stream %0d: %0d frames after the one open at the reset, 1 sent", s, n_after
                       ));
      end
    end
    ita_log::info($sformatf(
                  "%0d of %0d streams cut, %0d frames after the reset matched",
                  n_cut,
                  ns,
                  env.sb.n_matched - matched0
                  ));
    if (env.sb.n_matched - matched0 != longint'(ns)) begin
      ita_log::error(
          $sformatf(
          "%0d frames after the reset equal the model's, %0d sent", env.sb.n_matched - matched0, ns
          ));
    end
  endtask
endclass
