// ita_test_mac_fill: how full the MAC table is when an insert first fails, filled through the
// control unit (AXI4-Lite, TBL_MAC INSERT). Random distinct keys (random VID and unicast MAC)
// are inserted until the first TBL_ERR_FULL; the figure
// mac_table_fill_at_first_insert_failure_pct is the number of successful inserts over the
// table's capacity (bucket entries plus CAM entries), in percent, against the exact-match
// chapter's 90 %. Every successful insert must answer an index inside the table, and a search
// of a sample of the inserted keys must find each of them, valid, at its own index inside the
// table (later inserts may have moved it from the index its insert answered).
// A table of more than FULL_FILL_MAX places (Edge-switch: 16,416, about seven register accesses
// each) is not filled whole: its fill figure is measured by the exact-match unit testbench
// (ita_em_fill_tb). Here SAMPLE_INSERTS random keys go in as above, then keys that select the
// same two buckets (the chapter's hash functions, ita_em_hash_model), two buckets that none of
// the random keys can use: exactly their eight ways and the free CAM entries take them, the
// next insert answers TBL_ERR_FULL, and every key inserted before is still found.
class ita_test_mac_fill extends ita_test_base;
  localparam int unsigned FULL_FILL_MAX = 1024;
  localparam int unsigned SAMPLE_INSERTS = 1024;
  localparam int unsigned WAYS = 4;
  real target_pct;

  function new(ita_env env, real target_pct);
    super.new("mac_fill", env);
    this.target_pct = target_pct;
    // The cycle watchdog: Edge-switch's run took 431,600 core cycles, Lab-min's fewer.
    max_core_cycles = 1200000;
  endfunction

  virtual task body();
    if (env.cfg.mac_entries + env.cfg.mac_cam_entries > FULL_FILL_MAX) pair_fill();
    else full_fill();
  endtask

  // A random unicast key that is not in used; added to it.
  function logic [59:0] new_key(ref bit [59:0] used[bit [59:0]]);
    logic [11:0] vid;
    logic [47:0] mac;
    do begin
      vid = 12'($urandom_range(4094, 1));
      mac = {$urandom(), 16'($urandom())} & ~48'h01_00_00_00_00_00;
    end while (used.exists(
        {vid, mac}
    ));
    used[{vid, mac}] = 1;
    return {vid, mac};
  endfunction

  // Searches every key of keys: each found, valid, with its key, at an index inside the table,
  // no two at one index.
  task automatic search_all(string what, logic [59:0] keys[$]);
    bit          found_at[logic [23:0]];
    int unsigned cap;
    cap = env.cfg.mac_entries + env.cfg.mac_cam_entries;
    foreach (keys[i]) begin
      ita_pkg::ita_mac_entry_t         e;
      ita_pkg::ita_tbl_status_e        st;
      logic                     [23:0] ri;
      env.regs.mac_search(keys[i][59:48], keys[i][47:0], st, ri, e);
      if (st != ita_pkg::TBL_OK || ri >= cap || !e.valid || e.key != keys[i] || found_at.exists(
              ri
          )) begin
        ita_log::error($sformatf("search of %s key %0d: status %s index %0d", what, i, st.name(), ri
                       ));
      end
      found_at[ri] = 1'b1;
    end
  endtask

  // The large table: random keys, then one pair of buckets and the CAM filled to TBL_ERR_FULL.
  task automatic pair_fill();
    ita_em_hash_model                hm;
    ita_pkg::ita_tbl_status_e        st;
    logic                     [23:0] index;
    bit                       [59:0] used     [bit            [59:0]];
    bit                       [59:0] pair_used[bit            [59:0]];
    logic                     [59:0] sample   [$];
    logic                     [59:0] pair     [$];
    bit                              busy0    [int unsigned];
    bit                              busy1    [int unsigned];
    ita_pkg::ita_mac_key_t           base;
    int unsigned                     b0;
    int unsigned                     b1;
    int unsigned                     n_cam;
    int unsigned                     n_pair;
    int unsigned                     exp_pair;
    bit                              full;
    hm    = new(env.cfg);
    n_cam = 0;
    env.bulk_begin();
    for (int unsigned i = 0; i < SAMPLE_INSERTS; i++) begin
      logic [59:0] k;
      k = new_key(used);
      env.regs.mac_insert(k[59:48], k[47:0], $urandom_range(env.np - 1), 1'b1, st, index);
      if (st != ita_pkg::TBL_OK || index >= env.cfg.mac_entries + env.cfg.mac_cam_entries) begin
        ita_log::error($sformatf("random insert %0d: status %s index %0d", i, st.name(), index));
      end
      if (index >= env.cfg.mac_entries) n_cam++;
      busy0[hm.bucket_of(ita_pkg::ita_mac_key_t'(k), 0)] = 1'b1;
      busy1[hm.bucket_of(ita_pkg::ita_mac_key_t'(k), 1)] = 1'b1;
      if (i % 8 == 0) sample.push_back(k);
    end
    search_all("random", sample);
    // Two buckets that no random key selects, so no move can bring one of them there.
    do begin
      base = ita_pkg::ita_mac_key_t'(new_key(used));
      b0   = hm.bucket_of(base, 0);
      b1   = hm.bucket_of(base, 1);
    end while (busy0.exists(
        b0
    ) || busy1.exists(
        b1
    ));
    for (int unsigned w = 0; w < WAYS; w++) begin
      logic [127:0] rdata;
      logic [  1:0] resp;
      logic [ 23:0] ri;
      for (int unsigned s = 0; s < 2; s++) begin
        env.regs.tbl(ita_pkg::TBL_MAC, ita_pkg::TBL_OP_READ, 24'(hm.place_index(
                     s, (s == 0) ? b0 : b1, w)), '0, 0, 3, 1'b0, resp, st, ri, rdata);
        if (st != ita_pkg::TBL_OK || rdata[65]) begin
          ita_log::error($sformatf(
                         "place %0d of bucket %0d, sub-table %0d: status %s valid %0b",
                         w,
                         (s == 0) ? b0 : b1,
                         s,
                         st.name(),
                         rdata[65]
                         ));
        end
      end
    end
    exp_pair             = 2 * WAYS + env.cfg.mac_cam_entries - n_cam;
    n_pair               = 0;
    full                 = 1'b0;
    pair_used[60'(base)] = 1'b1;
    pair.push_back(60'(base));
    for (int unsigned i = 0; i <= exp_pair && !full; i++) begin
      logic [59:0] k;
      k = pair[$];
      env.regs.mac_insert(k[59:48], k[47:0], $urandom_range(env.np - 1), 1'b1, st, index);
      if (st == ita_pkg::TBL_ERR_FULL) begin
        full = 1'b1;
        void'(pair.pop_back());
      end else if (st != ita_pkg::TBL_OK) begin
        ita_log::error($sformatf("pair insert %0d: status %s", i, st.name()));
      end else begin
        n_pair++;
        if (index >= env.cfg.mac_entries + env.cfg.mac_cam_entries) begin
          ita_log::error($sformatf("pair insert %0d: index %0d outside the table", i, index));
        end
        do k = 60'(hm.same_buckets(base)); while (pair_used.exists(k));
        pair_used[k] = 1'b1;
        pair.push_back(k);
      end
    end
    if (!full) void'(pair.pop_back());
    if (!full || n_pair != exp_pair) begin
      ita_log::error($sformatf(
                     {
                       "keys of one bucket pair: %0d inserted before TBL_ERR_FULL (%s), ",
                       "expected %0d ",
                       "(8 ways, %0d free CAM entries)"
                     },
                     n_pair,
                     full ? "seen" : "not seen",
                     exp_pair,
                     env.cfg.mac_cam_entries - n_cam
                     ));
    end
    // A full insert overwrites nothing.
    search_all("bucket-pair", pair);
    search_all("random", sample);
    env.bulk_end();
    ita_log::info($sformatf(
                  {
                    "%0d random keys, then %0d keys of buckets %0d and %0d (and the CAM) ",
                    "to TBL_ERR_FULL"
                  },
                  SAMPLE_INSERTS,
                  n_pair,
                  b0,
                  b1
                  ));
  endtask

  // The small table: random keys until the first failed insert, the fill figure.
  task automatic full_fill();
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
      logic [59:0] k;
      logic [11:0] vid;
      logic [47:0] mac;
      k          = new_key(used);
      {vid, mac} = k;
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
