// ita_test_trace_under_load: a traced frame that waits longer than one wrap of the 12-bit
// packet tag. A bridged frame injected from the CPU port with the trace flag is held in the
// queue of a paused port while 4,400 frames of 64 bytes from the other MAC ports pass the
// parser and the resolver (a permutation of those ports, so no egress port is oversubscribed;
// every fourth frame has a multicast source address and is dropped by the resolver), so at
// least one later frame carries the traced frame's tag at every stage up to the decision.
// While the port is paused the trace must still be in progress; after the pause the record
// (every decision and parse field, verdict, stages, queue, dequeue and transmit fields) must
// equal the reference model's expectation for the traced frame (ita_obs_trace_model), then
// every counter against the model. Set-up (stations, routes, groups) from the tracer test.
class ita_test_trace_under_load extends ita_test_obs_trace;
  localparam int unsigned N_BACKGROUND = 4400;
  localparam int unsigned HELD_PORT = 1;

  function new(ita_env env);
    super.new(env);
    name = "trace_under_load";
  endfunction

  // The next MAC port after p, skipping the held port (a cyclic permutation of the others).
  function automatic int unsigned next_port(int unsigned p);
    int unsigned n;
    n = (p + 1) % env.np;
    if (n == HELD_PORT) n = (n + 1) % env.np;
    return n;
  endfunction

  virtual task body();
    logic                       [31:0] v;
    int unsigned                       n0;
    int unsigned                       sent;
    int unsigned                       src;
    ita_frame                          f;
    int                                tag;
    bit                                have_st;
    bit                                have_dec;
    bit                                have_sop;
    ita_obs_probe::stored_rec_t        st;
    longint                            dec_now;
    longint                            sop_now;
    tag      = -1;
    have_st  = 1'b0;
    have_dec = 1'b0;
    have_sop = 1'b0;
    setup();
    orr.irq_clear(32'h1C0);
    // No timeout during the hold: the trace must end with the transmit report.
    orr.wr(ita_reg_addr_pkg::A_TRACE_TIMEOUT, 32'hFF_FFFF);
    env.ports[HELD_PORT].sink.force_pause = 1'b1;
    cycles(200);
    // A length no background frame has, so that its dequeue is told apart by the probes.
    env.seq[0].fixed_len = 200;
    f                    = to_station(0, station_on(HELD_PORT));
    env.seq[0].fixed_len = 0;
    n0                   = om.traced.size();
    env.cpu.inject(f, hdr(0, 1'b0, 0, 0));
    cycles(2000);
    // The probes key their records by packet tag, and later frames reuse the traced frame's
    // tag: keep the traced frame's own records (seen before any other frame was sent) for the
    // model's expectation.
    if (om.traced.size() != n0 + 1) begin
      ita_log::error("the traced frame did not reach the decision");
    end else begin
      tag      = int'(om.traced_pkt[$].tag);
      have_st  = ita_obs_probe::stored.exists(tag);
      have_dec = ita_obs_probe::dec_now.exists(tag);
      have_sop = ita_obs_probe::sop_now.exists(tag);
      if (have_st) st = ita_obs_probe::stored[tag];
      if (have_dec) dec_now = ita_obs_probe::dec_now[tag];
      if (have_sop) sop_now = ita_obs_probe::sop_now[tag];
    end
    sent = 0;
    src  = 0;
    while (sent < N_BACKGROUND) begin
      ita_frame g;
      env.seq[src].fixed_len = 64;
      g                      = to_station(src, station_on(next_port(src)));
      env.seq[src].fixed_len = 0;
      // A multicast source address: dropped by the resolver (invalid source).
      if (sent % 4 == 3) g.data[6] = 8'h01;
      env.ports[src].send(g);
      sent++;
      src = next_port(src);
      while (env.drivers_pending() > 8 * env.np) cycles(50);
    end
    while (env.drivers_pending() != 0) cycles(100);
    cycles(3000);
    trace_status(v);
    if (v[0] != 1'b1 || v[15:8] != 8'(om.trace.n_traces))
      ita_log::error($sformatf(
                     "after %0d frames, traced frame held: TRACE_STATUS %08x, expected busy, %0d done",
                     sent,
                     v,
                     om.trace.n_traces
                     ));
    env.ports[HELD_PORT].sink.force_pause = 1'b0;
    env.drain(20000, 4000000, 1'b0);
    if (tag >= 0) begin
      if (have_st) ita_obs_probe::stored[tag] = st;
      if (have_dec) ita_obs_probe::dec_now[tag] = dec_now;
      if (have_sop) ita_obs_probe::sop_now[tag] = sop_now;
    end
    traced_check("bridged, held while 4,400 frames pass", f, n0);
    env.drain(20000, 2000000, 1'b1);
    env.check_counters(1'b0, 1'b1);
    if (n_checked != 1)
      ita_log::error($sformatf("%0d trace records were checked, not 1", n_checked));
    figure("trace_record_mismatches", $sformatf("%0d", n_mismatch), "records", "0",
           n_mismatch == 0);
  endtask
endclass
