// ita_env_counters: the methods of ita_env that check the block's counters against the model
// (check_counters, with cmp and drop_count) and print the ports' frame counts (summary); the
// class and its declarations are in ita_env.sv.

// Reads every counter of the block (after a snapshot when use_snapshot) and compares it with
// the model's counts for the verdicts since the last reset.
// Strict: every counter exactly, and no frame missing. Otherwise the missing frames and the
// timing-dependent drop reasons (overflow, buffer full, abort on exhaustion, admission, trap
// overflow) are accounted: totals per port are exact, per-reason counts of deterministic
// reasons may only fall short by frames the block dropped for a timing reason instead, and
// the timing-dependent counters must account for exactly those frames.
task automatic ita_env::check_counters(input bit strict, input bit use_snapshot);
  ita_counter_model                 exp;
  logic                      [63:0] dut         [int unsigned];
  int unsigned                      idx         [$];
  int unsigned                      nq;
  int unsigned                      n_bad;
  longint unsigned                  missing_n;
  longint signed                    det_deficit;
  longint unsigned                  timing_sum;
  ita_pkg::ita_drop_reason_e        timing      [$];
  timing = '{
      ita_pkg::DROP_INGRESS_OVERFLOW,
      ita_pkg::DROP_BUFFER_FULL,
      ita_pkg::DROP_ADMISSION,
      ita_pkg::DROP_ABORT_EXHAUSTED,
      ita_pkg::DROP_TRAP_OVERFLOW,
      ita_pkg::DROP_COPY_ADMISSION
  };
  exp = new();
  rep.settle();
  missing_n = 0;
  foreach (verdicts[i]) begin
    model.count(exp, verdicts[i], verdicts[i].missing);
    missing_n += model.n_missing(verdicts[i]);
  end
  nq = (np + 1) * qpp;
  for (int unsigned p = 0; p <= np; p++) begin
    for (int unsigned k = 0; k < 6; k++) idx.push_back(ita_counter_model::port_idx(p, k));
  end
  for (int unsigned q = 0; q < nq; q++) begin
    for (int unsigned k = 0; k < 6; k++) idx.push_back(ita_counter_model::queue_idx(q, k));
  end
  for (int unsigned r = 0; r < ita_pkg::NUM_DROP_REASONS; r++) begin
    for (int unsigned k = 0; k < 2; k++) idx.push_back(ita_counter_model::drop_idx(r, k));
  end
  read_counters(use_snapshot, idx, dut);
  last_dut = dut;
  // Coverage of the drop reasons the block counted since the last check.
  for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
    int unsigned k;
    k = ita_counter_model::drop_idx(r, 0);
    if (!last_drops.exists(k)) last_drops[k] = 0;
    if (dut.exists(k) && dut[k] != last_drops[k]) cov.sample_counted_drop(r);
    if (dut.exists(k)) last_drops[k] = dut[k];
  end
  last_exp = exp;
  last_idx = idx;
  n_bad    = 0;
  // Every ingress overflow drop the block counted since its last reset was checked against
  // the FIFOs at its last beat (ita_ingress_words_check counts from the simulation's start).
  begin
    int unsigned k;
    k = ita_counter_model::drop_idx(ita_pkg::DROP_INGRESS_OVERFLOW, 0);
    if (dut.exists(k) && dut[k] > 64'(ita_probe::n_overflow_checked)) begin
      ita_log::error($sformatf(
                     "%0d ingress overflow drops counted, %0d checked at their event",
                     dut[k],
                     ita_probe::n_overflow_checked
                     ));
      n_bad++;
    end
  end
  // Every admission refusal the block counted since its last reset was judged against the
  // admission rule (ita_adm_check counts from the simulation's start; outcomes next to a
  // register change are counted there and not judged).
  begin
    longint unsigned           n;
    ita_pkg::ita_drop_reason_e adm[3];
    adm = '{ita_pkg::DROP_ADMISSION, ita_pkg::DROP_TRAP_OVERFLOW, ita_pkg::DROP_COPY_ADMISSION};
    n   = 0;
    foreach (adm[i]) begin
      int unsigned k;
      k = ita_counter_model::drop_idx(adm[i], 0);
      if (dut.exists(k)) n += dut[k];
    end
    if (n > ita_probe::n_adm_refused + ita_probe::n_adm_desc_refused + ita_probe::n_adm_skipped)
    begin
      ita_log::error($sformatf(
                     "%0d admission refusals counted, %0d judged against the rule",
                     n,
                     ita_probe::n_adm_refused + ita_probe::n_adm_desc_refused
                     ));
      n_bad++;
    end
  end
  // Transmitted frames and bytes per port: exactly what the egress monitors saw.
  for (int unsigned p = 0; p <= np; p++) begin
    longint unsigned f;
    longint unsigned b;
    f = (p < np) ? ports[p].tx_mon.frames : cpu.tx_mon.frames;
    b = (p < np) ? ports[p].tx_mon.bytes : cpu.tx_mon.bytes;
    n_bad += cmp(dut, ita_counter_model::port_idx(p, 2), f, "tx frames");
    n_bad += cmp(dut, ita_counter_model::port_idx(p, 3), b, "tx bytes");
  end
  if (strict) begin
    if (missing_n != 0) begin
      ita_log::error($sformatf("%0d frames were not delivered (strict run)", missing_n));
      foreach (verdicts[i]) begin
        if (model.n_missing(verdicts[i]) != 0 && n_bad < 10) begin
          ita_log::info($sformatf("  missing: %s", verdicts[i].sprint()));
          n_bad++;
        end
      end
    end
    foreach (idx[i]) begin
      int unsigned k;
      k = idx[i];
      if (k < ita_counter_model::QUEUE_BASE && (k % 8 == 2 || k % 8 == 3)) continue;
      n_bad += cmp(dut, k, exp.get(k), "");
    end
  end else begin
    // Per port: drops (frames, bytes) exact; rx short by the port's overflow drops.
    longint unsigned ovf_sum;
    longint unsigned ovf_bytes;
    ovf_sum   = 0;
    ovf_bytes = 0;
    for (int unsigned p = 0; p <= np; p++) begin
      longint signed d;
      n_bad += cmp(
          dut,
          ita_counter_model::port_idx(
              p, 4
          ),
          exp.get(
              ita_counter_model::port_idx(p, 4)
          ),
          "drop frames"
      );
      n_bad += cmp(
          dut,
          ita_counter_model::port_idx(
              p, 5
          ),
          exp.get(
              ita_counter_model::port_idx(p, 5)
          ),
          "drop bytes"
      );
      d = longint'(exp.get(ita_counter_model::port_idx(p, 0))) -
          longint'(dut[ita_counter_model::port_idx(p, 0)]);
      if (d < 0) begin
        ita_log::error($sformatf(
                       "port %0d rx frames %0d above the model's %0d",
                       p,
                       dut[ita_counter_model::port_idx(
                           p, 0
                       )],
                       exp.get(
                           ita_counter_model::port_idx(p, 0)
                       )
                       ));
        n_bad++;
      end else begin
        ovf_sum += d;
      end
      ovf_bytes += exp.get(
          ita_counter_model::port_idx(p, 1)
      ) - dut[ita_counter_model::port_idx(
          p, 1
      )];
    end
    n_bad += cmp(
        dut,
        ita_counter_model::drop_idx(
            ita_pkg::DROP_INGRESS_OVERFLOW, 0
        ),
        ovf_sum,
        "overflow frames = rx shortfall"
    );
    n_bad += cmp(
        dut,
        ita_counter_model::drop_idx(
            ita_pkg::DROP_INGRESS_OVERFLOW, 1
        ),
        ovf_bytes,
        "overflow bytes = rx shortfall"
    );
    // Per queue: enqueued and dequeued exact (what was delivered).
    for (int unsigned q = 0; q < nq; q++) begin
      for (int unsigned k = 0; k < 4; k++) begin
        n_bad += cmp(dut, ita_counter_model::queue_idx(q, k),
                     exp.get(ita_counter_model::queue_idx(q, k)), "");
      end
    end
    // Per reason: deterministic reasons may fall short; the timing reasons make up for it.
    det_deficit = 0;
    timing_sum  = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      bit is_timing;
      is_timing = 1'b0;
      foreach (timing[t]) if (r == timing[t]) is_timing = 1'b1;
      if (is_timing) begin
        timing_sum += dut[ita_counter_model::drop_idx(r, 0)];
      end else begin
        longint signed d;
        d = longint'(exp.get(ita_counter_model::drop_idx(r, 0))) -
            longint'(dut[ita_counter_model::drop_idx(r, 0)]);
        if (d < 0) begin
          ita_log::error($sformatf(
                         "drop reason %0d: %0d frames counted, model %0d",
                         r,
                         dut[ita_counter_model::drop_idx(
                             r, 0
                         )],
                         exp.get(
                             ita_counter_model::drop_idx(r, 0)
                         )
                         ));
          n_bad++;
        end
        det_deficit += d;
      end
    end
    if (timing_sum != missing_n + det_deficit) begin
      ita_log::error($sformatf(
                     {
                       "timing-dependent drops %0d do not account for %0d missing ",
                       "frames plus %0d re-attributed drops"
                     },
                     timing_sum,
                     missing_n,
                     det_deficit
                     ));
      n_bad++;
    end
  end
  if (n_bad == 0) begin
    string mode;
    mode = "accounted";
    if (strict) mode = "strict";
    ita_log::info($sformatf("counters: %0d counters match the model (%s)", idx.size(), mode));
  end
endtask

function int unsigned ita_env::cmp(ref logic [63:0] dut[int unsigned], input int unsigned k,
                                   input longint unsigned exp_v, input string what);
  if (!dut.exists(k)) return 0;
  if (dut[k] !== 64'(exp_v)) begin
    ita_log::error($sformatf("counter 0x%03x %s: block %0d, model %0d", k, what, dut[k], exp_v));
    return 1;
  end
  return 0;
endfunction

function longint unsigned ita_env::drop_count(ita_pkg::ita_drop_reason_e r);
  longint unsigned n;
  n = 0;
  foreach (verdicts[i]) if (!verdicts[i].deliver && verdicts[i].drop_reason == r) n++;
  return n;
endfunction

function string ita_env::summary();
  string s;
  string tag;
  s = "";
  for (int unsigned p = 0; p <= np; p++) begin
    longint unsigned ni;
    longint unsigned no;
    ni  = (p < np) ? ports[p].rx_mon.frames : cpu.rx_mon.frames;
    no  = (p < np) ? ports[p].tx_mon.frames : cpu.tx_mon.frames;
    // A string-valued ?: is padded to its longer operand by this simulator.
    tag = "";
    if (p == np) tag = " (CPU)";
    s = {s, $sformatf("  port %0d%s: in %0d out %0d\n", p, tag, ni, no)};
  end
  return s;
endfunction
