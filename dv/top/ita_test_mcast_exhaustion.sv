// ita_test_mcast_exhaustion: buffer exhaustion in the middle of multicast frames, and tuser
// errors on the last beat of multicast frames (Lab-min, 256 cells). A group names every MAC
// port and the CPU port (ingress pruned); every egress port is paused and every port sends long
// frames, four in ten to the group and the others to unicast stations (one in ten with a tuser
// error on its last beat), so the buffer runs out: frames that find no free cell at their
// start are dropped as DROP_BUFFER_FULL, frames that run out in the middle as
// DROP_ABORT_EXHAUSTED (both must occur over the two rounds), copies the admission refuses are
// dropped alone. An errored frame is
// aborted by the buffer manager once its cells are allocated: it must make no copy and no
// hand-off. When pause is released every copy of every packet the block kept is delivered in
// order; the replicator's hand-offs show which group frames the join dropped (ita_rep_check),
// and the counters account for every drop. The round is repeated (nothing leaked: the buffer's
// free count is back at its reset value after each), then unpaused group traffic must pass
// with no drop. Admission's global, trap and port limits are set to the largest value of their
// fields, so that the buffer runs out before admission refuses a copy (a copy charges its
// cells once per copy: at the reset limits the sum of the charges reaches the number of cells
// first); in Edge-switch the group names one MAC port and the CPU port, so that the charges of
// a full buffer stay within those fields (admission chapter, "Rule").
class ita_test_mcast_exhaustion extends ita_test_base;
  localparam int unsigned GROUP = 3;
  localparam logic [47:0] GROUP_MAC = 48'h01_00_5E_00_00_33;
  // The largest value of the admission limit fields (15 bits).
  localparam logic [31:0] ADM_LIMIT_MAX = 32'h7FFF;

  function new(ita_env env);
    super.new("mcast_exhaustion", env);
    max_core_cycles = 20000000;
  endfunction

  task automatic check_free(string when);
    logic [31:0] v;
    env.regs.rd(ita_reg_addr_pkg::A_FREE_CELLS, v);
    if (v != ita_pkg::ita_num_cells(env.cfg)) begin
      ita_log::error($sformatf(
                     "%s: %0d cells free, reset value %0d", when, v, ita_pkg::ita_num_cells(env.cfg)
                     ));
    end
  endtask

  // to_group: the frame goes to the group whatever the draw (each round sends one errored
  // group frame per port so that the corner is reached on every seed).
  function ita_frame group_frame(int unsigned p, int unsigned len, bit err, bit to_group = 1'b0);
    ita_frame f;
    env.seq[p].fixed_len = len;
    f                    = env.seq[p].next();
    // Four in ten to the group; the unicast frames hold cells but no copy descriptor, so the
    // buffer (not the copy-descriptor pool) runs out.
    if ($urandom_range(9) < 4 || to_group) begin
      for (int unsigned b = 0; b < 6; b++) f.data[b] = GROUP_MAC[47-8*b-:8];
    end
    f.err = err;
    return f;
  endfunction

  task automatic round(int unsigned n);
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b1;
    env.cpu.sink.ready_pct = 0;
    cycles(200);
    foreach (env.ports[p]) begin
      for (int unsigned i = 0; i < n; i++) begin
        // The second frame of each port: a group frame with a tuser error on its last beat,
        // sent while the buffer still has room for its cells and copy references.
        env.ports[p].send(group_frame(
                          p,
                          $urandom_range(
                              ita_pkg::FRAME_MAX_BYTES, 700
                          ),
                          i == 1 || $urandom_range(
                              9
                          ) == 0,
                          i == 1
                          ));
      end
    end
    while (env.drivers_pending() > 0) cycles(100);
    cycles(3000);
    foreach (env.ports[p]) env.ports[p].sink.force_pause = 1'b0;
    env.cpu.sink.ready_pct = 100;
    env.drain(20000, 2000000, 1'b1);
  endtask

  virtual task body();
    ita_mcast_cfg    mcfg;
    int unsigned     ports      [$];
    int unsigned     queues     [$];
    longint unsigned full;
    longint unsigned abort;
    longint unsigned rx_err;
    longint unsigned miss0;
    int unsigned     n;
    int unsigned     err_copies;
    mcfg = new(env);
    mcfg.wait_ready();
    env.install_stations(2, 0);
    env.regs.wr(ita_reg_addr_pkg::A_ADM_GLOBAL_LIMIT, ADM_LIMIT_MAX);
    env.regs.wr(ita_reg_addr_pkg::A_ADM_TRAP_LIMIT, ADM_LIMIT_MAX);
    for (int unsigned p = 0; p < env.np; p++) begin
      env.regs.wr(ita_reg_addr_pkg::A_ADM_PORT_LIMIT + 16'(4 * p), ADM_LIMIT_MAX);
    end
    for (int unsigned p = 0; p <= env.np; p++) begin
      if (env.np > 4 && p != 1 && p != env.np) continue;
      ports.push_back(p);
      queues.push_back($urandom_range(env.qpp - 1));
    end
    mcfg.set_group(GROUP, ports, queues, 1'b1);
    mcfg.mac_entry(12'd1, GROUP_MAC, GROUP, 0, 1'b0);
    foreach (env.seq[p]) begin
      env.seq[p].w_known       = 100;
      env.seq[p].w_unknown     = 0;
      env.seq[p].w_cpu         = 0;
      env.seq[p].w_same        = 0;
      env.seq[p].pct_malformed = 0;
    end
    n = env.cfg.buffer_bytes / 1000 / env.np + 6;
    for (int k = 0; k < 2; k++) begin
      round(n);
      env.check_counters(1'b0, 1'b1);
      ita_log::info($sformatf(
                    "round %0d: %0d copies missing; block drops:%s",
                    k + 1,
                    env.sb.missing.size(),
                    mcfg.drop_summary()
                    ));
      check_free($sformatf("after round %0d", k + 1));
    end
    full   = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_BUFFER_FULL, 0)];
    abort  = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_ABORT_EXHAUSTED, 0)];
    rx_err = env.last_dut[ita_counter_model::drop_idx(ita_pkg::DROP_RX_ERROR, 0)];
    ita_log::info($sformatf(
                  "two rounds: %0d buffer-full, %0d aborted, %0d tuser errors, %0d %s",
                  full,
                  abort,
                  rx_err,
                  env.rep.n_join_drops,
                  "group frames dropped at the join"
                  ));
    if (abort == 0) ita_log::error("no frame hit exhaustion in its middle (corner not reached)");
    if (full == 0) ita_log::error("no frame found the buffer full at its start");
    if (env.rep.n_join_drops == 0) ita_log::error("no group frame was dropped at the join");
    // No errored frame made a copy (a copy of one would be unexpected at the scoreboard, and its
    // hand-off a hand-off the model does not replicate); count the errored group frames sent.
    err_copies = 0;
    foreach (env.verdicts[i]) begin
      if (env.verdicts[i].in.err && env.verdicts[i].in.data[0] == GROUP_MAC[47:40]) err_copies++;
    end
    if (err_copies == 0 || rx_err == 0) begin
      ita_log::error("no group frame with a tuser error on its last beat was sent and counted");
    end
    // Unpaused group traffic after recovery, a few frames (the CPU port's copies must fit its
    // trap queue): no further drop.
    miss0 = env.sb.missing.size();
    foreach (env.ports[p]) begin
      for (int unsigned i = 0; i < 6; i++) begin
        env.ports[p].send(group_frame(p, $urandom_range(300, 60), 1'b0));
      end
    end
    env.drain();
    if (env.sb.missing.size() != miss0) begin
      ita_log::error($sformatf("%0d copies lost after recovery", env.sb.missing.size() - miss0));
    end
    env.check_counters(1'b0, 1'b1);
    check_free("at the end");
    // Every admission outcome was judged against the rule.
    require_adm_checks(1'b0, 1'b0);
  endtask
endclass
