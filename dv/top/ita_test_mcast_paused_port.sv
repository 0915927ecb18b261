// ita_test_mcast_paused_port: copy descriptor admission (admission chapter, "Copy
// descriptors") with one egress port paused. 256-byte frames from port 0 at 25G wire pacing to
// a group of one node on every MAC port (1-to-8); port PAUSED is paused from the start, so
// none of its copies leaves and its descriptors are never returned; ADM_DESC_PORT_LIMIT of
// that port is set to LIMIT, every other register at reset. More frames are sent than there
// are copy descriptors. The rule predicts the outcome: the paused port's first LIMIT copies are
// admitted and every later one is refused with DROP_COPY_ADMISSION; every copy to the other
// seven ports is delivered, in order, byte for byte. After the run the pause is lifted and the
// held copies leave; then the drop counter of DROP_COPY_ADMISSION equals the predicted
// refusals, no other drop reason counts, every counter matches the model, and the free cells,
// the free copy descriptors and the admission usage are back at their reset values. Every
// copy's enqueue timestamp is checked by the bound ita_copy_ts_check against the cycle of its
// enqueue event: at least the copies of the seven running ports must have been checked.
class ita_test_mcast_paused_port extends ita_test_base;
  localparam int unsigned LEN = 256;
  localparam int unsigned GROUP = 6;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_7F_00_06;
  localparam int unsigned PAUSED = 3;
  localparam int unsigned LIMIT = 300;
  int unsigned total;

  function new(ita_env env, int unsigned total);
    super.new("mcast_paused_port", env);
    this.total      = total;
    max_core_cycles = 6000000;
  endfunction

  virtual task body();
    ita_mcast_cfg           mcfg;
    ita_expect              sent      [$];
    logic            [31:0] v;
    int unsigned            n_paused;
    int unsigned            n_refused;
    int unsigned            n_bad;
    longint unsigned        drops;
    int unsigned            ncd;
    ncd = ita_pkg::ita_num_copy_descs(env.cfg);
    if (total <= ncd) ita_log::error("fewer frames than copy descriptors");
    mcfg = new(env);
    mcfg.wait_ready();
    mcfg.group_every_port(GROUP, GROUP_MAC, 8);
    env.regs.wr(A_ADM_DESC_PORT_LIMIT + 16'(4 * PAUSED), 32'(LIMIT));
    env.regs.rd(A_ADM_DESC_PORT_LIMIT + 16'(4 * PAUSED), v);
    if (v != LIMIT) ita_log::error($sformatf("ADM_DESC_PORT_LIMIT[%0d] reads %0d", PAUSED, v));
    env.ports[PAUSED].sink.force_pause = 1'b1;
    env.line_rate_unicast(LEN);
    mcfg.send_to_group(0, GROUP_MAC, total);
    env.drain(20000, 3000000, 1'b0);
    // The model's verdicts of the group frames, in the order sent.
    foreach (env.verdicts[i])
      if (env.verdicts[i].ingress_port == 0) sent.push_back(env.verdicts[i]);
    if (sent.size() != total)
      ita_log::error($sformatf("%0d verdicts for %0d frames", sent.size(), total));
    // Nothing of the paused port has left yet; every other copy has.
    n_bad = 0;
    foreach (sent[i]) begin
      foreach (sent[i].copies[c]) begin
        ita_expect cp;
        cp = sent[i].copies[c];
        if (cp.dst_port == PAUSED ? cp.matched : !cp.matched) begin
          if (n_bad < 10)
            ita_log::error($sformatf(
                           "frame %0d, copy to port %0d: delivered %0d while port %0d is paused",
                           i,
                           cp.dst_port,
                           cp.matched,
                           PAUSED
                           ));
          n_bad++;
        end
      end
    end
    env.ports[PAUSED].sink.force_pause = 1'b0;
    env.drain();
    // The rule: the paused port's first LIMIT copies admitted, the rest refused.
    n_paused  = 0;
    n_refused = 0;
    foreach (sent[i]) begin
      foreach (sent[i].copies[c]) begin
        ita_expect cp;
        cp = sent[i].copies[c];
        if (cp.dst_port != PAUSED) continue;
        if (cp.matched != (n_paused < LIMIT)) begin
          if (n_bad < 10)
            ita_log::error($sformatf(
                           "frame %0d: copy %0d to the paused port delivered %0d, rule %0d",
                           i,
                           n_paused,
                           cp.matched,
                           n_paused < LIMIT
                           ));
          n_bad++;
        end
        if (n_paused >= LIMIT) n_refused++;
        n_paused++;
      end
    end
    if (n_paused != total) ita_log::error($sformatf("%0d copies to port %0d", n_paused, PAUSED));
    env.check_counters(1'b0, 1'b1);
    drops = 0;
    for (int unsigned r = 1; r < ita_pkg::NUM_DROP_REASONS; r++) begin
      if (r != ita_pkg::DROP_COPY_ADMISSION)
        drops += env.last_dut[ita_counter_model::drop_idx(r, 0)];
    end
    if (env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_COPY_ADMISSION, 0)] != n_refused)
      ita_log::error($sformatf(
                     "DROP_COPY_ADMISSION counts %0d, predicted %0d",
                     env.last_dut[ita_counter_model::drop_idx(
                         ita_pkg::DROP_COPY_ADMISSION, 0
                     )],
                     n_refused
                     ));
    if (drops != 0) ita_log::error($sformatf("%0d drops of other reasons", drops));
    cycles(2000);
    env.regs.rd(A_FREE_CELLS, v);
    if (v != env.cfg.buffer_bytes / ita_pkg::CELL_BYTES)
      ita_log::error($sformatf("after the drain: FREE_CELLS %0d", v));
    env.regs.rd(A_ADM_USED_CELLS, v);
    if (v != 0) ita_log::error($sformatf("after the drain: ADM_USED_CELLS %0d", v));
    if (ita_queue_occ::copy_descs_free != ncd)
      ita_log::error(
          $sformatf(
          "after the drain: %0d of %0d copy descriptors free", ita_queue_occ::copy_descs_free, ncd
          ));
    // Every dequeued copy's enqueue timestamp was compared with its enqueue event's cycle.
    if (ita_queue_occ::copy_ts_checked < 7 * total)
      ita_log::error(
          $sformatf(
          "%0d copy timestamps checked for %0d frames", ita_queue_occ::copy_ts_checked, total));
    ita_log::info($sformatf(
                  "%0d frames 1-to-8, port %0d paused: %0d copies held, %0d refused",
                  total,
                  PAUSED,
                  n_paused - n_refused,
                  n_refused
                  ));
    // Every admission outcome was judged against the rule, the descriptor refusals included.
    require_adm_checks(1'b0, 1'b1);
  endtask
endclass
