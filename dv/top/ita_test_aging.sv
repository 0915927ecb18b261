// ita_test_aging: the aging sweeper at the top level (exact-match chapter, "Aging sweeper").
// Learning on; stations on every MAC port send one frame each and are learned; static
// stations are installed. With AGE_TIME at eight units (8192 cycles; below the Edge-switch
// sweep time, so the sweeps run back to back there) and aging enabled, half of the learned
// stations keep sending a frame every 4000 cycles while the others stay silent. After three
// completed sweeps (AGE_SWEEPS) aging is disabled, the talkers sending on until the sweep in
// progress has ended (AGE_STATUS.busy clear): every silent station is gone, every talker
// and every static entry is still in the table (SEARCH of every model entry and of every
// silent station), AGE_DELETED counts the silent stations, the learned entries per port match
// the model, AGE_STATUS.busy is clear, and a frame to an aged station is a destination miss
// again (checked by the scoreboard against the model). Ten more stations on port 1 select the
// same two buckets (keys from the chapter's hash definition, ita_em_hash_model), so that the
// last of them are learned into the overflow CAM; they alternate between talkers and silent
// ones, and at least one silent station must sit in the CAM (SEARCH index at or above the
// bucket entries) before aging: aging must remove CAM entries as well as bucket entries. One
// more silent station is written straight into a free CAM place by index (TBL_OP_WRITE, a
// learned entry of port 2), so that a CAM entry is aged whatever the spill placed there.
class ita_test_aging extends ita_test_base;
  localparam int unsigned N_COLLIDE = 10;
  int unsigned per_port;

  function new(ita_env env, int unsigned per_port);
    super.new("aging", env);
    this.per_port = per_port;
  endfunction

  function logic [47:0] unknown_dst();
    return {8'h06, 8'($urandom()), $urandom()};
  endfunction

  // Sends one frame of every talker (to unknown destinations, dropped), then waits n core
  // cycles in all: with the port clocks running until the block has taken the frames and
  // TAKE_CYCLES more (their way through the ingress FIFOs, the parser and the lookup, which
  // sets their hit bits), then with the port clocks stopped (an idle block: the sweeper runs on
  // the core clock).
  localparam int unsigned TAKE_CYCLES = 400;
  task automatic talk(ref ita_station talkers[$], input longint unsigned n);
    longint unsigned waited;
    foreach (talkers[i]) begin
      env.ports[talkers[i].port].send(ita_learn_frames::make(
                                      talkers[i].port, talkers[i].mac, unknown_dst(), 12'd1));
    end
    waited = 0;
    while (waited + 100 <= n
           && (env.drivers_pending() != 0 || env.monitors_pending() != 0 || env.sb.pending() != 0))
    begin
      cycles(100);
      waited += 100;
    end
    if (waited + TAKE_CYCLES <= n) begin
      cycles(TAKE_CYCLES);
      waited += TAKE_CYCLES;
      env.port_clocks_stop();
    end
    cycles(n - waited);
    env.port_clocks_run();
  endtask

  // Writes a learned entry of port 2 into the highest free CAM place by index; the station is
  // silent from then on.
  task automatic direct_cam_entry(ref ita_station silent[$]);
    ita_pkg::ita_mac_entry_t          e;
    ita_pkg::ita_tbl_status_e         st;
    ita_station                       s;
    logic                     [  1:0] resp;
    logic                     [ 23:0] idx;
    logic                     [127:0] rd;
    int                               at;
    at = -1;
    for (int k = int'(env.cfg.mac_cam_entries) - 1; k >= 0 && at < 0; k--) begin
      env.regs.tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_READ, 24'(env.cfg.mac_entries + k), '0, 0, 3,
                   1'b0, resp, st, idx, rd);
      e = ita_pkg::ita_mac_entry_t'(rd[$bits(ita_pkg::ita_mac_entry_t)-1:0]);
      if (st == ita_pkg::TBL_OK && !e.valid) at = k;
    end
    if (at < 0) begin
      ita_log::error("no free CAM place for the directly written entry");
      return;
    end
    s = new(12'd1, ita_learn_frames::station_mac(21, 0), 2, 1'b0);
    env.regs.tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_WRITE, 24'(env.cfg.mac_entries + at),
                 ita_regs::mac_entry_bits(s.vid, s.mac, s.port, 1'b0), 3, 0, 1'b0, resp, st, idx,
                 rd);
    if (st != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("write of CAM place %0d: %s", at, st.name()));
      return;
    end
    env.model.mac.insert(s.vid, s.mac, s.port, 1'b0);
    silent.push_back(s);
    ita_log::info($sformatf("station %h written into CAM place %0d", s.mac, at));
  endtask

  virtual task body();
    ita_station                      collide     [$];
    int unsigned                     cam_silent;
    int unsigned                     cam_talkers;
    ita_station                      talkers     [$];
    ita_station                      silent      [$];
    int unsigned                     sweeps0;
    int unsigned                     sweeps;
    int unsigned                     deleted;
    int unsigned                     n;
    logic                     [31:0] v;
    ita_pkg::ita_tbl_status_e        st;
    cam_silent  = 0;
    cam_talkers = 0;
    env.set_miss_policy(ita_pkg::MISS_DROP);
    env.install_stations(1, 0);
    for (int unsigned p = 0; p < env.np; p++) env.set_port(p, 1'b1, 1'b1, 1'b0);
    // One new station per port at a time, then a pause (the learn queue must not overflow).
    for (int unsigned i = 0; i < per_port; i++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        ita_station s;
        s = new(12'd1, ita_learn_frames::station_mac(p, i), p, 1'b0);
        if (i % 2 == 0) talkers.push_back(s);
        else silent.push_back(s);
        env.ports[p].send(ita_learn_frames::make(p, s.mac, unknown_dst(), s.vid));
      end
      cycles(400);
    end
    // Stations of one bucket pair, learned one at a time: the buckets' eight places, then CAM.
    begin
      ita_em_hash_model      hm;
      ita_pkg::ita_mac_key_t k0;
      hm     = new(env.cfg);
      k0.vid = 12'd1;
      k0.mac = ita_learn_frames::station_mac(20, 0);
      for (int unsigned i = 0; i < N_COLLIDE; i++) begin
        ita_pkg::ita_mac_key_t k;
        ita_station            s;
        k = (i == 0) ? k0 : hm.same_buckets(k0);
        s = new(12'd1, k.mac, 1, 1'b0);
        if (i % 2 == 0) talkers.push_back(s);
        else silent.push_back(s);
        collide.push_back(s);
        env.ports[1].send(ita_learn_frames::make(1, s.mac, unknown_dst(), s.vid));
        cycles(400);
      end
    end
    direct_cam_entry(silent);
    env.drain(20000, 2000000, 1'b0);
    cycles(500);
    env.check_learning("learned");
    foreach (collide[i]) begin
      ita_pkg::ita_mac_entry_t        e;
      logic                    [23:0] index;
      env.regs.mac_search(collide[i].vid, collide[i].mac, st, index, e);
      if (st == ita_pkg::TBL_OK && index >= env.cfg.mac_entries) begin
        if (i % 2 == 0) cam_talkers++;
        else cam_silent++;
      end
    end
    ita_log::info(
        $sformatf(
        "stations of one bucket pair in the CAM: %0d silent, %0d talkers", cam_silent, cam_talkers
        ));
    if (cam_silent == 0) ita_log::error("no silent station in the CAM: CAM aging not reached");
    env.regs.learn_event(ita_pkg::LEARN_EVT_AGE_SWEEP, sweeps0);
    env.regs.set_aging(1'b1, 32'd8);
    n = 0;
    do begin
      talk(talkers, 4000);
      env.regs.learn_event(ita_pkg::LEARN_EVT_AGE_SWEEP, sweeps);
      n += 4000;
    end while (sweeps < sweeps0 + 3 && n < 2000000);
    env.regs.set_aging(1'b0, 32'd1);
    if (sweeps < sweeps0 + 3)
      ita_log::error($sformatf("only %0d sweeps in %0d cycles", sweeps - sweeps0, n));
    // The sweep in progress completes after the disable (exact-match chapter, "Aging
    // sweeper"; Edge-switch: about 132,000 cycles, the sweeps run back to back there): it still
    // deletes an entry whose hit bit is clear, so the talkers keep sending until it ends. The
    // entries it visits last (the CAM's) were visited by the previous sweep just before the
    // disable, and a talker silent from the disable on would be aged there.
    n = 0;
    do begin
      talk(talkers, 4000);
      env.regs.rd(ita_reg_addr_pkg::A_AGE_STATUS, v);
      n += 4000;
    end while (v[0] && n < 400000);
    if (v[0]) ita_log::error("AGE_STATUS busy 400,000 cycles after aging was disabled");
    env.drain(20000, 2000000, 1'b0);
    foreach (silent[i]) env.model.mac.remove(silent[i].vid, silent[i].mac);
    env.regs.learn_event(ita_pkg::LEARN_EVT_AGE_DEL, deleted);
    if (deleted != silent.size())
      ita_log::error($sformatf("AGE_DELETED %0d, expected %0d", deleted, silent.size()));
    env.check_mac_table("after aging");
    foreach (silent[i]) begin
      ita_pkg::ita_mac_entry_t        e;
      logic                    [23:0] index;
      env.regs.mac_search(silent[i].vid, silent[i].mac, st, index, e);
      if (st != ita_pkg::TBL_ERR_MISS)
        ita_log::error($sformatf("silent station %h still in the table", silent[i].mac));
    end
    env.check_learning("after aging");
    // Frames to the aged stations miss; the talkers are still known.
    for (int unsigned i = 0; i < silent.size(); i++) begin
      int unsigned src;
      src = (silent[i].port + 1) % env.np;
      env.ports[src].send(ita_learn_frames::make(
                          src, ita_learn_frames::station_mac(30, src), silent[i].mac, 12'd1));
      if (i >= talkers.size()) continue;
      src = (talkers[i].port + 1) % env.np;
      env.ports[src].send(ita_learn_frames::make(
                          src, ita_learn_frames::station_mac(30, src), talkers[i].mac, 12'd1));
    end
    env.drain();
    env.check_counters(1'b1, 1'b0);
    ita_log::info($sformatf(
                  "aging: %0d sweeps in %0d cycles, %0d entries aged, %0d kept",
                  sweeps - sweeps0,
                  n,
                  deleted,
                  talkers.size()
                  ));
  endtask
endclass
