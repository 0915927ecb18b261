// ita_test_learn_rate: learning at line rate and a learn-queue overrun. Back-to-back 64-byte
// frames on every MAC port, each from a new source address, to an unknown destination
// (MISS_DROP, so every frame is a destination-miss drop in the model and the block), with
// learning on. Which learns are lost depends on timing, so the model does not learn here;
// the checks are the accounting of the exact-match chapter: every learn request is created,
// filtered or lost (LEARN_NEW + LEARN_FILTERED + LEARN_LOST_QUEUE + LEARN_LOST_FULL equals the
// frames sent), the learned entries of every port sum to LEARN_NEW, a SEARCH of a sample of
// the sources finds each one learned on its port or counted lost, IRQ_RAW.learn_lost is set
// exactly when LEARN_LOST_QUEUE is not zero, and the counters are exact. The figure
// learn_rate_mstations_per_s is the growth of LEARN_NEW between two reads inside the
// line-rate period (from 3,000 to 13,000 core cycles after the start; each read's time is
// the middle of its register access), in millions of stations per second (target 50).
class ita_test_learn_rate extends ita_test_base;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("learn_rate", env);
    this.per_port = per_port;
  endfunction

  virtual task body();
    int unsigned                     n_new;
    int unsigned                     n_filt;
    int unsigned                     n_lostq;
    int unsigned                     n_full;
    int unsigned                     n_limit;
    int unsigned                     sum;
    int unsigned                     n;
    int unsigned                     prev;
    int unsigned                     found;
    int unsigned                     n1;
    int unsigned                     n2;
    realtime                         ta;
    realtime                         tb;
    logic                     [31:0] v;
    real                             rate;
    ita_pkg::ita_tbl_status_e        st;
    env.model.learning = 1'b0;
    env.set_miss_policy(ita_pkg::MISS_DROP);
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1, 1'b0);
    for (int unsigned i = 0; i < per_port; i++) begin
      foreach (env.ports[p]) begin
        env.ports[p].send(
            ita_learn_frames::make(
            p, ita_learn_frames::station_mac(p, i), 48'h06_00_00_00_00_01, 12'd1, 1'b0, 60));
      end
    end
    cycles(3000);
    ta = $realtime;
    env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, n1);
    ta = (ta + $realtime) / 2.0;
    cycles(10000);
    tb = $realtime;
    env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, n2);
    tb = (tb + $realtime) / 2.0;
    if (env.drivers_pending() == 0) ita_log::error("the traffic ended inside the measurement");
    // The last learn: LEARN_NEW stops changing once the frames have drained.
    env.drain(20000, 4000000, 1'b0);
    n = 0;
    do begin
      prev = n;
      cycles(200);
      env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, n);
    end while (n != prev);
    env.regs.learn_event(ita_pkg::LEARN_EVT_NEW, n_new);
    env.regs.learn_event(ita_pkg::LEARN_EVT_FILTERED, n_filt);
    env.regs.learn_event(ita_pkg::LEARN_EVT_LOST_QUEUE, n_lostq);
    env.regs.learn_event(ita_pkg::LEARN_EVT_LOST_FULL, n_full);
    env.regs.learn_event(ita_pkg::LEARN_EVT_LOST_LIMIT, n_limit);
    if (n_new + n_filt + n_lostq + n_full != per_port * env.np || n_limit != 0)
      ita_log::error($sformatf(
                     "learns: %0d new, %0d filtered, %0d lost at the queue, %0d without room, %0d at the limit; %0d frames",
                     n_new,
                     n_filt,
                     n_lostq,
                     n_full,
                     n_limit,
                     per_port * env.np
                     ));
    sum = 0;
    for (int unsigned p = 0; p <= env.np; p++) begin
      env.regs.learned(p, n);
      sum += n;
    end
    if (sum != n_new) ita_log::error($sformatf("learned entries %0d, LEARN_NEW %0d", sum, n_new));
    found = 0;
    for (int unsigned i = 0; i < per_port; i += 17) begin
      foreach (env.ports[p]) begin
        ita_pkg::ita_mac_entry_t        e;
        logic                    [23:0] index;
        env.regs.mac_search(12'd1, ita_learn_frames::station_mac(p, i), st, index, e);
        if (st == ita_pkg::TBL_OK) begin
          found++;
          if (e.port != p || e.is_static)
            ita_log::error($sformatf("station %0d of port %0d learned on port %0d", i, p, e.port));
        end
      end
    end
    if (found == 0) ita_log::error("no sampled station was learned");
    env.regs.rd(ita_reg_addr_pkg::A_IRQ_RAW, v);
    if (v[5] != (n_lostq != 0))
      ita_log::error($sformatf(
                     "IRQ_RAW.learn_lost %0d with %0d learns lost at the queue", v[5], n_lostq));
    env.drain();
    env.check_counters(1'b1, 1'b0);
    rate = real'(n2 - n1) / ((tb - ta) / 1s) / 1.0e6;
    ita_log::info($sformatf(
                  "%0d frames: %0d learned, %0d filtered, %0d lost at the queue, %0d without room",
                  per_port * env.np,
                  n_new,
                  n_filt,
                  n_lostq,
                  n_full
                  ));
    figure("learn_rate_mstations_per_s", $sformatf("%.1f", rate), "Mstations/s", "50",
           rate >= 50.0);
  endtask
endclass
