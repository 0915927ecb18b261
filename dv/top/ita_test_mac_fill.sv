// ita_test_mac_fill: how full the MAC table is when an insert first fails, filled through the
// control unit (AXI4-Lite, TBL_MAC INSERT). Random distinct keys (random VID and unicast MAC)
// are inserted until the first TBL_ERR_FULL; the figure
// mac_table_fill_at_first_insert_failure_pct is the number of successful inserts over the
// table's capacity (bucket entries plus CAM entries), in percent, against the exact-match
// chapter's 90 %. Every successful insert must answer an index inside the table, and a search
// of a sample of the inserted keys must find each of them, valid, at its own index inside the
// table (later inserts may have moved it from the index its insert answered). Run in Lab-min:
// Edge-switch's 16,416 places take about seven register accesses each, far beyond a test's
// time budget at the Edge-switch simulation speed (its fill is measured by the exact-match
// unit testbench).
class ita_test_mac_fill extends ita_test_base;
  real target_pct;

  function new(ita_env env, real target_pct);
    super.new("mac_fill", env);
    this.target_pct = target_pct;
    max_core_cycles = 60000000;
  endfunction

  virtual task body();
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] index;
    int unsigned                     cap;
    int unsigned                     n_ok;
    bit                       [59:0] used    [bit   [59:0]];
    logic                     [59:0] keys    [$];
    logic                     [23:0] idxs    [$];
    bit                              found_at[logic [23:0]];
    int unsigned                     n_moved;
    real                             pct;
    cap     = env.cfg.mac_entries + env.cfg.mac_cam_entries;
    n_ok    = 0;
    n_moved = 0;
    // No traffic: the port clocks stop and the master runs without delays (ita_env::bulk_begin).
    env.bulk_begin();
    for (int unsigned i = 0; i < cap + 1; i++) begin
      logic [11:0] vid;
      logic [47:0] mac;
      do begin
        vid = 12'($urandom_range(4094, 1));
        mac = {$urandom(), 16'($urandom())} & ~48'h01_00_00_00_00_00;
      end while (used.exists(
          {vid, mac}
      ));
      used[{vid, mac}] = 1;
      env.regs.mac_insert(vid, mac, $urandom_range(env.np - 1), 1'b1, st, index);
      if (st == ita_pkg::TBL_ERR_FULL) break;
      if (st != ita_pkg::TBL_OK) begin
        ita_log::error($sformatf("insert %0d: status %s", i, st.name()));
        break;
      end
      if (index >= cap)
        ita_log::error($sformatf("insert %0d: index %0d outside the table", i, index));
      n_ok++;
      if (i % 97 == 0) begin
        keys.push_back({vid, mac});
        idxs.push_back(index);
      end
      if (n_ok % 2048 == 0) ita_log::info($sformatf("%0d entries inserted", n_ok));
    end
    // Later inserts may have moved a sampled entry (exact-match chapter, "Moves"): the search
    // must find it by key, valid and inside the table, and no two sampled keys at one index.
    foreach (keys[i]) begin
      ita_pkg::ita_mac_entry_t        e;
      logic                    [23:0] ri;
      env.regs.mac_search(keys[i][59:48], keys[i][47:0], st, ri, e);
      if (st != ita_pkg::TBL_OK || ri >= cap || !e.valid || e.key != keys[i] || found_at.exists(
              ri
          )) begin
        ita_log::error($sformatf(
                       "search of inserted key %0d: status %s index %0d (inserted at %0d)",
                       i,
                       st.name(),
                       ri,
                       idxs[i]
                       ));
      end
      found_at[ri] = 1'b1;
      if (ri != idxs[i]) n_moved++;
    end
    env.bulk_end();
    ita_log::info(
        $sformatf(
        "%0d sampled keys searched, %0d found at another index than inserted", keys.size(), n_moved
        ));
    pct = 100.0 * n_ok / cap;
    if (n_ok == cap + 1 || n_ok == 0) begin
      figure("mac_table_fill_at_first_insert_failure_pct", $sformatf(
             "not-measured(%0d-inserts-no-full)", n_ok), "%", $sformatf(">=%0.1f", target_pct),
             1'b0);
    end else begin
      figure("mac_table_fill_at_first_insert_failure_pct", $sformatf("%0.1f", pct), "%", $sformatf(
             ">=%0.1f", target_pct), pct >= target_pct);
    end
  endtask
endclass
