// ita_test_idle_latency: latency on an idle Edge-switch. One frame at a time, each after the
// previous one has left and the block has been idle for a while, from every port to a station
// on the next port: 60-byte frames with Ethernet/IPv4/UDP and with the deepest stack that fits
// (two VLAN tags, two MPLS labels, IPv4, UDP), and longer full stacks (IPv6 with two extension
// headers and TCP). Figures: idle_latency_cycles, the largest time from the last ingress beat
// to the first egress beat of a 60-byte frame in core-clock periods (testbench timestamps,
// limit 40); parse_latency_full_stack_cycles, the largest number of core cycles from the
// accepted sop word to the parse result at the parser's interface (bound probe, limit 10). It
// depends on the packet's words within the parse depth; the constant latency from the last
// parse word is asserted by the parser's bound checking model (ita_parser_checker).
// idle_latency_routed: the same with every IPv4 frame routed to the next port through the packet
// editor (MAC rewrite, TTL decrement, checksum update; ita_env::route_to_ports); figure
// idle_latency_routed_cycles (limit 40). The IPv6 full stacks stay bridged.
class ita_test_idle_latency extends ita_test_base;
  bit routed;

  function new(ita_env env, string name = "idle_latency", bit routed = 1'b0);
    super.new(name, env);
    this.routed = routed;
  endfunction

  function ita_frame make(int unsigned p, int unsigned kind, ita_station st);
    ita_hdr_stack h;
    ita_frame     f;
    byte unsigned b [$];
    h           = new();
    h.dmac      = st.mac;
    h.smac      = env.seq[p].own_mac;
    h.vid0      = st.vid;
    h.sip       = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.dip       = {$urandom(), $urandom(), $urandom(), $urandom()};
    h.l3        = ita_hdr_stack::L3_IPV4;
    h.l4        = ita_hdr_stack::L4_UDP;
    h.frame_len = 60;
    if (kind == 1) begin
      h.n_vlan = 2;
      h.n_mpls = 2;
    end else if (kind == 2) begin
      h.n_vlan    = 2;
      h.n_mpls    = 2;
      h.l3        = ita_hdr_stack::L3_IPV6;
      h.n_ext     = 2;
      h.ext_t0    = 0;
      h.ext_t1    = 60;
      h.l4        = ita_hdr_stack::L4_TCP;
      h.frame_len = 128;
    end
    h.build(b);
    f      = new();
    f.data = b;
    f.desc = h.sprint();
    f.port = p;
    if (routed && kind != 2) begin
      ita_pkg::ita_parse_result_t pr;
      pr = ita_parse_model::parse(f.data, p, '0);
      env.route_frame(f, pr, p, {96'h0, 8'd10, 8'd0, 8'((p + 1) % env.np), 8'd1}, 8'd64);
    end
    return f;
  endfunction

  virtual task body();
    real             lat60_max;
    longint unsigned pmin;
    longint unsigned pmax;
    int unsigned     n60;
    if (routed) env.route_to_ports();
    env.install_stations(1, 0);
    env.sb.keep_delivered    = 1'b1;
    ita_probe::keep_results  = 1'b1;
    ita_probe::record_cycles = 1'b1;
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        ita_station      st;
        longint unsigned n_prev;
        st = null;
        foreach (env.stations[i]) begin
          if (env.stations[i].port == (p + 1) % env.np && env.stations[i].vid == 1)
            st = env.stations[i];
        end
        n_prev = env.sb.n_matched;
        env.ports[p].send(make(p, kind, st));
        for (int w = 0; w < 200 && env.sb.n_matched == n_prev; w++) begin
          cycles(10);
        end
        cycles(300);
      end
    end
    env.drain(5000, 100000);
    env.check_counters(1'b1, 1'b0);
    lat60_max = 0;
    n60       = 0;
    foreach (env.sb.delivered[i]) begin
      ita_expect e;
      real       l;
      e = env.sb.delivered[i];
      l = (e.out.t_first - e.in.t_last) / env.sb.core_period;
      if (e.in.len() == 60) begin
        n60++;
        if (l > lat60_max) lat60_max = l;
      end
      // Informative split at the parser and resolver probes (one frame in flight at a time,
      // so the i-th packet start, result and decision belong to the i-th delivered frame):
      // last ingress beat to the sop word accepted by the parser (ingress aggregator), sop to
      // the parse result taken (parser), result to the decision taken (action resolver),
      // decision to the first egress beat (queue manager, scheduler, buffer, editor, egress
      // FIFO and crossing); core cycle c has its rising edge at (c - 0.5) core periods.
      if (i < ita_probe::accept_cycles.size() && i < ita_probe::result_cycles.size()
          && i < ita_probe::dec_cycles.size()) begin
        real t_sop;
        real t_res;
        real t_dec;
        t_sop = real'(ita_probe::accept_cycles[i]) - 0.5;
        t_res = real'(ita_probe::result_cycles[i]) - 0.5;
        t_dec = real'(ita_probe::dec_cycles[i]) - 0.5;
        ita_log::info({
                      $sformatf(
                          "frame %0d (%0d bytes): %0.1f = in %0.1f",
                          i,
                          e.in.len(),
                          l,
                          t_sop - e.in.t_last / env.sb.core_period
                      ),
                      $sformatf(
                          " + parse %0.1f + resolve %0.1f + out %0.1f",
                          t_res - t_sop,
                          t_dec - t_res,
                          e.out.t_first / env.sb.core_period - t_dec
                      )
                      });
      end
    end
    if (n60 == 0) begin
      figure(routed ? "idle_latency_routed_cycles" : "idle_latency_cycles",
             "not-measured(no-frame-delivered)", "cycles", "<=40", 1'b0);
    end else begin
      figure(routed ? "idle_latency_routed_cycles" : "idle_latency_cycles", $sformatf(
             "%0.1f", lat60_max), "cycles", "<=40", lat60_max <= 40.0);
    end
    if (!ita_probe::parser_seen || ita_probe::parse_lat.size() == 0) begin
      figure("parse_latency_full_stack_cycles", "not-measured(no-parser-probe)", "cycles", "<=10",
             1'b0);
    end else begin
      pmin = ita_probe::parse_lat[0];
      pmax = ita_probe::parse_lat[0];
      foreach (ita_probe::parse_lat[i]) begin
        if (ita_probe::parse_lat[i] < pmin) pmin = ita_probe::parse_lat[i];
        if (ita_probe::parse_lat[i] > pmax) pmax = ita_probe::parse_lat[i];
      end
      figure("parse_latency_full_stack_cycles", $sformatf("%0d", pmax), "cycles", "<=10",
             pmax <= 10);
      ita_log::info($sformatf(
                    "parse latency from the sop word on an idle switch: %0d to %0d", pmin, pmax));
    end
  endtask
endclass
