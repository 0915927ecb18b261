// ita_test_mcast_desc_exhaustion: copy descriptors run out and come back while the egress
// dequeues (queue manager chapter, "Copy descriptor free list"; admission chapter, "Copy
// descriptors"). Every admission register at its reset value (the descriptor rule refuses no
// copy while one is left). Port 0 sends LEN-byte frames at 25G wire pacing to a group of one
// node on every MAC port. While it sends, the egress sinks alternate between slow phases
// (tready high in SLOW_PCT of the cycles, slow to 2 * slow core cycles long), in which the
// copies queue faster than they leave and the pool of copy descriptors runs out (copies that
// find none are dropped with DROP_BUFFER_FULL), and fast phases (every beat taken, fast to
// 2 * fast cycles), in which every port dequeues at its line rate: the descriptors come back in
// bursts while copies keep taking them, recycled through the free list's ring. Then the sinks
// take every beat and the queues drain. Checks: every copy the block kept leaves in order,
// byte for byte; every refusal is judged against the rule by ita_adm_check (a copy refused
// as DROP_BUFFER_FULL must find every descriptor in use but those released in the last cycles;
// a copy kept must find one), and refusals by it are required; copies kept after a refused
// one on their port (the pool recovered under dequeue) are required, MIN_RECOVERIES in all and
// one on every port at least; the counters account for every refused copy as DROP_BUFFER_FULL
// (required) or DROP_COPY_ADMISSION (a port holding every descriptor, its discharge seen one
// cycle late) and count no other drop; after the drain every copy descriptor is free again,
// with the cells and the admission usage (the leak check).
class ita_test_mcast_desc_exhaustion extends ita_test_base;
  localparam int unsigned LEN = 64;
  localparam int unsigned GROUP = 5;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_7F_00_05;
  localparam int unsigned SLOW_PCT = 5;
  // Recoveries required: in all, and on every port (a returned descriptor goes to the next
  // copy the replicator offers, most often the copy to the list's first port).
  localparam int unsigned MIN_RECOVERIES = 20;
  localparam int unsigned MIN_PORT_RECOVERIES = 1;
  int unsigned total;
  int unsigned slow;  // core cycles of a slow phase, at least
  int unsigned fast;  // of a fast phase
  int unsigned n_phases;

  function new(ita_env env, int unsigned total, int unsigned slow, int unsigned fast);
    super.new("mcast_desc_exhaustion", env);
    this.total      = total;
    this.slow       = slow;
    this.fast       = fast;
    max_core_cycles = 8000000;
  endfunction

  function void set_ready(int unsigned pct);
    foreach (env.ports[p]) begin
      env.ports[p].sink.ready_pct = pct;
      env.ports[p].sink.sync();
    end
  endfunction

  // Slow and fast phases while port 0 still has frames to send.
  task automatic phases();
    n_phases = 0;
    while (env.drivers_pending() > 0) begin
      set_ready(SLOW_PCT);
      cycles($urandom_range(2 * slow, slow));
      set_ready(100);
      cycles($urandom_range(2 * fast, fast));
      n_phases++;
    end
  endtask

  virtual task body();
    ita_mcast_cfg    mcfg;
    int unsigned     ports         [$];
    ita_expect       sent          [$];
    int unsigned     ncd;
    int unsigned     n_kept        [int unsigned];
    int unsigned     n_refused     [int unsigned];
    int unsigned     n_recovered   [int unsigned];
    int unsigned     refused_sum;
    int unsigned     recovered_sum;
    longint unsigned drops;
    longint unsigned full_drops;
    longint unsigned adm_drops;
    ncd  = ita_pkg::ita_num_copy_descs(env.cfg);
    mcfg = new(env);
    mcfg.wait_ready();
    for (int unsigned p = 0; p < env.np; p++) ports.push_back(p);
    mcfg.group_every_port(GROUP, GROUP_MAC, env.np);
    env.line_rate_unicast(LEN);
    mcfg.send_to_group(0, GROUP_MAC, total);
    phases();
    set_ready(100);
    env.drain(20000, 4000000, 1'b1);
    foreach (env.verdicts[i])
      if (env.verdicts[i].ingress_port == 0) sent.push_back(env.verdicts[i]);
    if (sent.size() != total)
      ita_log::error($sformatf("%0d verdicts for %0d frames", sent.size(), total));
    // Per port, in frame order: copies kept (delivered), refused, and kept right after a
    // refused one.
    foreach (ports[i]) begin
      n_kept[ports[i]]      = 0;
      n_refused[ports[i]]   = 0;
      n_recovered[ports[i]] = 0;
    end
    begin
      bit last_refused[int unsigned];
      foreach (ports[i]) last_refused[ports[i]] = 1'b0;
      foreach (sent[i]) begin
        foreach (sent[i].copies[c]) begin
          ita_expect   cp;
          int unsigned p;
          cp = sent[i].copies[c];
          p  = cp.dst_port;
          if (cp.matched) begin
            n_kept[p]++;
            if (last_refused[p]) n_recovered[p]++;
            last_refused[p] = 1'b0;
          end else begin
            n_refused[p]++;
            last_refused[p] = 1'b1;
          end
        end
      end
    end
    refused_sum   = 0;
    recovered_sum = 0;
    foreach (ports[i]) begin
      int unsigned p;
      p = ports[i];
      refused_sum += n_refused[p];
      ita_log::info($sformatf(
                    "port %0d: %0d copies kept, %0d refused, %0d kept right after a refused one",
                    p,
                    n_kept[p],
                    n_refused[p],
                    n_recovered[p]
                    ));
      recovered_sum += n_recovered[p];
      if (n_recovered[p] < MIN_PORT_RECOVERIES)
        ita_log::error($sformatf(
                       {
                         "check did not run: port %0d recovered from the ",
                         "exhaustion %0d times, %0d required"
                       },
                       p,
                       n_recovered[p],
                       MIN_PORT_RECOVERIES
                       ));
    end
    if (recovered_sum < MIN_RECOVERIES)
      ita_log::error($sformatf(
                     "check did not run: %0d recoveries from the exhaustion, %0d required",
                     recovered_sum,
                     MIN_RECOVERIES
                     ));
    // The refused copies are accounted as timing-dependent drops (DROP_BUFFER_FULL here).
    env.check_counters(1'b0, 1'b1);
    // A copy refused at the pool's edge may also be DROP_COPY_ADMISSION: a port that holds
    // every descriptor is at its DPORT_LIMIT (NCD) until its discharge, seen one cycle late
    // (admission chapter, "Timing of the values used"); ita_adm_check judges each one.
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      if (r != ita_pkg::DROP_BUFFER_FULL && r != ita_pkg::DROP_COPY_ADMISSION)
        drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    full_drops = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_BUFFER_FULL, 0)];
    adm_drops  = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_COPY_ADMISSION, 0)];
    if (full_drops + adm_drops != longint'(refused_sum))
      ita_log::error($sformatf(
                     "DROP_BUFFER_FULL %0d and DROP_COPY_ADMISSION %0d, %0d copies refused",
                     full_drops,
                     adm_drops,
                     refused_sum
                     ));
    if (drops != 0) ita_log::error($sformatf("%0d drops of other reasons", drops));
    if (full_drops == 0) ita_log::error("check did not run: no DROP_BUFFER_FULL");
    if (refused_sum == 0) ita_log::error("check did not run: no copy found the pool empty");
    cycles(2000);
    if (ita_queue_occ::copy_descs_free != ncd)
      ita_log::error(
          $sformatf(
          "after the drain: %0d of %0d copy descriptors free", ita_queue_occ::copy_descs_free, ncd
          ));
    ita_log::info($sformatf(
                  {
                    "%0d frames 1-to-%0d into %0d copy descriptors, %0d slow and fast ",
                    "phases: %0d copies refused (%0d DROP_BUFFER_FULL, %0d DROP_COPY_ADMISSION)"
                  },
                  total,
                  env.np,
                  ncd,
                  n_phases,
                  refused_sum,
                  full_drops,
                  adm_drops
                  ));
    // Every outcome judged against the rule, descriptor refusals among them.
    require_adm_checks(1'b0, 1'b1);
  endtask
endclass
