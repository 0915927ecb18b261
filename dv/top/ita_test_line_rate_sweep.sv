// ita_test_line_rate_sweep: line rate at every frame length (Edge-switch). All eight ports
// send IPv4/UDP frames of one stream length L at exactly 25G wire timing (L + 24 byte-times
// per frame, the driver carrying the fraction of a port cycle), uniform unicast to stations on
// the other ports, pkts_per_len packets per length in all; the lengths run one after the other
// with a drain in between. Per length: the offered rate must reach line rate (the premise of
// the figure: at least 0.99 of 40 / (L + 24) packets per core cycle while the drivers send),
// and every frame must be delivered in order, byte for byte. At the end every counter must
// equal the model's (strict: no drop of any reason).
// Lengths: +sweep_lens=all (every length from 60 to 200 and a spread of lengths above, up to
// 1518, at and just past cell boundaries), +sweep_lens=ci (a sample of those, for make test),
// or a comma-separated list; +sweep_part=<i> +sweep_parts=<n> keep every n-th length from the
// i-th, so that make perf can run the whole sweep in parallel parts.
// Figures: drops_fig (the largest number of packets of one length not delivered) and, when
// len_fig is not empty, len_fig (that length, informative). A subclass sets the switch up in
// prepare() (after the stations are installed), may offer each frame pace_extra byte-times
// more wire time (an egress frame longer than the ingress frame) and may check each length in
// length_start() and length_end().
class ita_test_line_rate_sweep extends ita_test_base;
  string       drops_fig;
  string       len_fig;
  int unsigned pkts_per_len;
  int unsigned lens         [$];
  int unsigned pace_extra        = 0;

  function new(ita_env env, string name, string drops_fig, string len_fig,
               int unsigned pkts_per_len, int unsigned fixed_lens[$]);
    super.new(name, env);
    this.drops_fig    = drops_fig;
    this.len_fig      = len_fig;
    this.pkts_per_len = pkts_per_len;
    lens              = fixed_lens;
    max_core_cycles   = 40000000;
  endfunction

  virtual task automatic prepare();
  endtask

  // Per-length checks of a subclass: before the length's frames are sent, and after they have
  // drained (sent: the frames of the length).
  virtual function void length_start(int unsigned len);
  endfunction

  virtual function void length_end(int unsigned len, int unsigned sent);
  endfunction

  static function void all_lens(ref int unsigned l[$]);
    l.delete();
    for (int unsigned n = 60; n <= 200; n++) l.push_back(n);
    l = {
      l,
      255,
      256,
      257,
      320,
      383,
      384,
      385,
      512,
      513,
      640,
      767,
      768,
      769,
      1024,
      1025,
      1280,
      1400,
      1500,
      1514,
      1518
    };
  endfunction

  // The lengths to run: those given to new(), else from the plusargs.
  function void pick_lens();
    string       s;
    int unsigned part;
    int unsigned parts;
    int unsigned l     [$];
    if (lens.size() != 0) return;
    if (!$value$plusargs("sweep_lens=%s", s)) s = "ci";
    if (s == "all") begin
      all_lens(l);
    end else if (s == "ci") begin
      l = '{60, 64, 65, 66, 128, 129, 192, 193, 1518};
    end else begin
      int unsigned v;
      int          start;
      start = 0;
      for (int i = 0; i <= s.len(); i++) begin
        if (i == s.len() || s[i] == ",") begin
          v = s.substr(start, i - 1).atoi();
          if (v < ita_pkg::FRAME_MIN_BYTES || v > 1518) begin
            ita_log::error($sformatf("sweep length %0d outside 60..1518", v));
          end else begin
            l.push_back(v);
          end
          start = i + 1;
        end
      end
    end
    if (!$value$plusargs("sweep_part=%d", part)) part = 0;
    if (!$value$plusargs("sweep_parts=%d", parts)) parts = 1;
    foreach (l[i]) if (i % parts == part) lens.push_back(l[i]);
  endfunction

  virtual task body();
    int unsigned     worst;
    int unsigned     worst_len;
    longint unsigned drops_sum;
    pick_lens();
    if (lens.size() == 0) begin
      finish("no frame length to run");
      return;
    end
    env.install_stations(4, 0);
    prepare();
    worst     = 0;
    worst_len = lens[0];
    drops_sum = 0;
    foreach (lens[i]) begin
      int unsigned     len;
      int unsigned     per_port;
      int unsigned     sent;
      longint unsigned matched0;
      longint unsigned t0;
      longint unsigned t_sent;
      longint unsigned delivered;
      int unsigned     drops;
      real             offered;
      real             need;
      len      = lens[i];
      per_port = pkts_per_len / env.np;
      sent     = per_port * env.np;
      env.line_rate_unicast(len);
      foreach (env.ports[p]) env.ports[p].drv.pace_extra = pace_extra;
      length_start(len);
      matched0 = env.sb.n_matched;
      t0       = env.ctl.core_cycle;
      foreach (env.ports[p]) env.send_random(p, per_port);
      while (env.drivers_pending() != 0) cycles(50);
      t_sent = env.ctl.core_cycle;
      env.drain(10000, 5000000);
      delivered = env.sb.n_matched - matched0;
      drops     = (delivered >= sent) ? 0 : sent - int'(delivered);
      drops_sum += drops;
      length_end(len, sent);
      if (drops > worst || i == 0) begin
        worst     = drops;
        worst_len = len;
      end
      // The drivers finish when the last frame's first beat leaves; the offered rate counts
      // the frames before it over the time they took.
      offered = real'(sent - env.np) / real'(t_sent - t0);
      need    = 40.0 / real'(len + 24 + pace_extra);
      ita_log::info($sformatf(
                    "sweep length %0d: %0d sent, %0d delivered, offered %0.4f packets per core cycle (line rate %0.4f)",
                    len,
                    sent,
                    delivered,
                    offered,
                    need
                    ));
      if (offered < 0.99 * need) begin
        ita_log::error($sformatf(
                       "length %0d offered at %0.4f packets per cycle, below line rate %0.4f",
                       len,
                       offered,
                       need
                       ));
      end
    end
    env.check_counters(1'b1, 1'b1);
    figure(drops_fig, $sformatf("%0d", worst), "packets", "0", worst == 0);
    if (len_fig != "") figure(len_fig, $sformatf("%0d", worst_len), "bytes", "-", 1'b1);
    ita_log::info($sformatf(
                  "sweep: %0d lengths, %0d packets not delivered in all", lens.size(), drops_sum));
  endtask
endclass
