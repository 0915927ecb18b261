// ita_exact_match_tb: unit testbench of the exact-match engine (ita_exact_match), written
// from the exact-match chapter and the interfaces chapter ("Exact-match lookup", "Table
// access", table TBL_MAC). The expected table is an associative array keyed by {VID, MAC}.
// Random destination and source lookups in most cycles (a fraction of the cycles left idle so
// that table accesses find slots), CPU INSERT (new keys and updates), DELETE, SEARCH, READ
// and WRITE by index, one access outstanding at a time, issued while lookups run.
// Checks: every response exactly EM_LATENCY = 4 cycles after its request, hit, port, static
// bit and source index as the model has them (index in one of the key's eight bucket places,
// computed with the chapter's CRC definition, or in the CAM); a lookup of the key being
// written returns what the chapter's read-after-write rule names for its request cycle and
// the cycles of the access's deposits (the bench watches the deposits into the key's buckets
// and the CAM writes), including lookups in the request cycle and the cycles right after it;
// keys not being written never change
// (cuckoo moves never lose an entry); CAM overflow with keys that all select the same two
// buckets (found from the CRC's kernel): bucket places, then CAM entries, then TBL_ERR_FULL,
// after which both buckets and the CAM are read back full and every key still hits; READ by
// the index SEARCH returned gives the entry; out-of-range indices give TBL_ERR_RANGE; hit bits
// (placement, a source hit committed as the action resolver commits it and one not committed,
// read and clear, write); learning (new key, station move, static and
// same-port learns left alone) with the LEARN_NEW and LEARN_MOVES counts and the learned
// entries per port (chapter "Hardware learning"); a port's learn limit (learns refused and
// counted, a raised limit lets them in); a CPU insert or write naming a port past the CPU port
// refused with TBL_ERR_RANGE; one MAC under several VLANs in every bucket way and the CAM never
// answered across VLANs; the aging sweeper (chapter "Aging sweeper") with a short age
// time: every non-static entry deleted, in the buckets and the CAM, except one kept alive by
// source hits, static entries kept, AGE_DELETED and AGE_SWEEPS counted; a burst of learns of
// one station filtered to one (counted two cycles after each pulse); a learn queue overflow
// (o_learn_lost with LEARN_LOST_QUEUE in every cycle); reset under traffic empties the table.
// Configuration: parameter CONFIG_SEL (0 Edge-switch, 1 Lab-min). Plusargs: +SEED=<n> (else
// +verilator+seed+<n>), +test_name=<name> (the verdict line: PASS <name> / FAIL <name>: ...).
module ita_exact_match_tb #(
    parameter int unsigned CONFIG_SEL = 0
);
  import ita_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned N = CFG.mac_entries;
  localparam int unsigned C = CFG.mac_cam_entries;
  localparam int unsigned BUCKETS = N / 8;
  localparam int unsigned BUCKET_W = $clog2(BUCKETS);
  localparam int unsigned LATENCY = 4;  // EM_LATENCY of the chapter
  localparam int unsigned OP_TIMEOUT = 4096;
  localparam logic [31:0] POLY0 = 32'h04C1_1DB7;
  localparam logic [31:0] POLY1 = 32'h1EDC_6F41;

  import "DPI-C" function void ita_tb_exit(int code);

  // Name of the verdict line: +test_name=<name> from the test list, else the module name.
  string       test_name = "ita_exact_match_tb";

  logic        clk;
  logic        rst_n;
  logic        req_valid;
  ita_em_req_t req;
  logic        rsp_valid;
  ita_em_rsp_t rsp;
  localparam int unsigned NA = CFG.num_ports + 1;

  logic                               learn_valid;
  ita_learn_req_t                     learn;
  ita_port_cfg_t    [         NA-1:0] port_cfg;
  ita_age_cfg_t                       age_cfg;
  ita_learn_stats_t                   stats;
  logic                               learn_lost;
  ita_tbl_req_t                       tbl_req;
  ita_tbl_rsp_t                       tbl_rsp;
  logic                               insert_fail;
  logic                               hit_set_valid;
  logic             [MAC_INDEX_W-1:0] hit_set_index;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_exact_match #(
      .CFG(CFG)
  ) dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_req_valid    (req_valid),
      .i_req          (req),
      .o_rsp_valid    (rsp_valid),
      .o_rsp          (rsp),
      .i_learn_valid  (learn_valid),
      .i_learn        (learn),
      .i_hit_set_valid(hit_set_valid),
      .i_hit_set_index(hit_set_index),
      .i_port_cfg     (port_cfg),
      .i_age_cfg      (age_cfg),
      .o_learn_stats  (stats),
      .o_learn_lost   (learn_lost),
      .i_tbl_req      (tbl_req),
      .o_tbl_rsp      (tbl_rsp),
      .o_insert_fail  (insert_fail)
  );

  int errors = 0;
  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR %0t: %s", $time, msg);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Hash model (chapter "Hash functions")
  // ------------------------------------------------------------------------------------------

  // The chapter's CRC, shared with the top-level environment's hash model.
  `include "ita_em_hash_model.sv"
  function automatic logic [31:0] crc60(ita_mac_key_t key, logic [31:0] poly);
    return ita_em_hash_model::crc60(60'(key), poly, 32'hFFFF_FFFF);
  endfunction

  function automatic int unsigned bucket_of(ita_mac_key_t key, int unsigned sub);
    logic [31:0] crc;
    crc = crc60(key, (sub == 0) ? POLY0 : POLY1);
    return int'(crc) & (BUCKETS - 1);
  endfunction

  function automatic int unsigned place(int unsigned sub, int unsigned bucket, int unsigned way);
    return sub * (N / 2) + bucket * 4 + way;
  endfunction

  function automatic bit index_allowed(ita_mac_key_t key, int unsigned index);
    if (index >= N && index < N + C) return 1'b1;
    for (int s = 0; s < 2; s++)
    for (int w = 0; w < 4; w++) if (index == place(s, bucket_of(key, s), w)) return 1'b1;
    return 1'b0;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Table model and the access in flight
  // ------------------------------------------------------------------------------------------

  typedef struct packed {
    logic      hit;
    ita_port_t port;
    logic      is_static;
  } val_t;

  val_t model[ita_mac_key_t];
  ita_mac_key_t keys[$];  // keys in the model (for hits)

  bit op_busy = 1'b0;  // an access that changes op_key is between its request and response
  ita_mac_key_t op_key;
  val_t op_new;
  val_t op_old;
  int unsigned op_id = 0;
  longint cycle = 0;
  longint op_rsp_cycle = -100;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic val_t lookup_model(ita_mac_key_t key);
    if (model.exists(key)) return model[key];
    return '0;
  endfunction

  function automatic void model_set(ita_mac_key_t key, val_t v);
    if (v.hit) begin
      if (!model.exists(key)) keys.push_back(key);
      model[key] = v;
    end else if (model.exists(key)) begin
      model.delete(key);
      foreach (keys[i])
      if (keys[i] == key) begin
        keys.delete(i);
        break;
      end
    end
  endfunction

  // ------------------------------------------------------------------------------------------
  // Lookups: driver and checker
  // ------------------------------------------------------------------------------------------

  typedef struct {
    longint      cycle;
    ita_em_req_t req;
    val_t        dst_exp;
    val_t        src_exp;
    bit          dst_window;   // dst key is op_key with the access in flight
    bit          src_window;
    int unsigned op_id;        // the access of the window
    val_t        op_old_full;
    val_t        op_new_full;
    val_t        op_old;       // as compared (destination: without the static bit)
    val_t        op_new;
  } lk_t;
  bit switched[int unsigned];  // accesses whose new entry a judged lookup has seen
  bit seen_new[int unsigned];  // accesses whose new entry a response has carried
  lk_t lk_q[$];
  int unsigned lookup_pct = 60;
  int unsigned hit_pct = 70;
  int unsigned hot_pct = 0;  // lookups of op_key while an access is in flight
  bit lookups_on = 1'b0;
  int unsigned n_lookups = 0;
  int unsigned n_hits = 0;
  int unsigned n_window = 0;

  function automatic ita_mac_key_t random_key();
    ita_mac_key_t k;
    k.vid = VID_W'($urandom);
    k.mac = {16'($urandom), 32'($urandom)};
    return k;
  endfunction

  // Keys of a directed phase that lookups pick in probe_pct percent of their draws.
  ita_mac_key_t probe_keys    [$];
  int unsigned  probe_pct = 0;

  function automatic ita_mac_key_t pick_key();
    if (op_busy && $urandom_range(99) < hot_pct) return op_key;
    if (probe_keys.size() != 0 && $urandom_range(99) < probe_pct)
      return probe_keys[$urandom_range(probe_keys.size()-1)];
    if (keys.size() != 0 && $urandom_range(99) < hit_pct)
      return keys[$urandom_range(keys.size()-1)];
    return random_key();
  endfunction

  bit           one_lookup = 1'b0;  // directed: one request with one_src_key as the source key
  ita_mac_key_t one_src_key;

  // The action resolver's hit-bit commit (chapter "Hit bits"), as it comes for a packet that
  // ended before its merge: the response's source index one register later. commit_on = 0
  // stands for a packet cut by a port reset: the lookup happens, the commit does not.
  bit           commit_on = 1'b1;

  always @(posedge clk) begin
    hit_set_valid <= rst_n && commit_on && rsp_valid && rsp.src_hit;
    if (rsp_valid && rsp.src_hit) hit_set_index <= rsp.src_index;
  end

  always @(negedge clk) begin
    if (one_lookup && rst_n) begin
      one_lookup = 1'b0;
      req_valid    <= 1'b1;
      req.dst_key  <= random_key();
      req.src_key  <= one_src_key;
      req.src_port <= '0;
    end else if (lookups_on && rst_n && $urandom_range(99) < lookup_pct) begin
      req_valid    <= 1'b1;
      req.dst_key  <= pick_key();
      req.src_key  <= pick_key();
      req.src_port <= ita_port_t'($urandom_range(CFG.num_ports));
    end else begin
      req_valid <= 1'b0;
      req       <= ita_em_req_t'({$urandom, $urandom, $urandom, $urandom});
    end
  end

  // Request capture: expected values as of the request cycle.
  always @(posedge clk) begin
    if (rst_n && req_valid) begin
      lk_t l;
      l.cycle       = cycle;
      l.req         = req;
      l.dst_exp     = lookup_model(req.dst_key);
      l.src_exp     = lookup_model(req.src_key);
      // Lookups up to the cycle after the access's response are judged by its deposits.
      l.dst_window  = (op_busy || cycle <= op_rsp_cycle + 1) && req.dst_key == op_key;
      l.src_window  = (op_busy || cycle <= op_rsp_cycle + 1) && req.src_key == op_key;
      l.op_id       = op_id;
      l.op_old_full = op_old;
      l.op_new_full = op_new;
      lk_q.push_back(l);
    end
  end

  // Destination lookups carry no static bit: compare {hit, port} only.
  function automatic val_t dst_view(val_t v);
    v.is_static = 1'b0;
    return v;
  endfunction

  // Read-after-write (chapter "Idle-slot writes and read-after-write forwarding"): a deposit
  // or CAM write in cycle d is seen by every request presented in cycle d - 1 or later (read
  // cycle d or later) and by none presented before. The bench records, per access, the first
  // and the last deposit that touches the access's key (a row deposit into one of its two
  // buckets, or a CAM write); a lookup of the key is judged once the access has ended: the
  // old entry before the first deposit's read cycle, the new one from the last deposit's read
  // cycle on (the old one when the access did not commit), and between the two (an insert that
  // moves entries) the old one until it first returns the new one.
  longint dep_first[int unsigned];
  longint dep_last[int unsigned];
  bit op_done[int unsigned];
  bit op_commit[int unsigned];
  int unsigned n_raw_exact = 0;  // window lookups judged by the rule's exact cycle
  int unsigned n_raw_near = 0;  // of them, read within 3 cycles after the deciding deposit

  typedef struct {
    string which;
    lk_t   l;
    val_t  got;
  } raw_t;
  raw_t raw_q[$];

  always @(posedge clk) begin
    if (rst_n && op_busy) begin
      bit touches;
      touches = dut.cam_wr_valid;
      for (int unsigned sb = 0; sb < 2; sb++) begin
        if (dut.dep_valid[sb] && int'(dut.dep_bucket[sb]) == bucket_of(op_key, sb)) touches = 1'b1;
      end
      if (touches) begin
        if (!dep_first.exists(op_id)) dep_first[op_id] = cycle;
        dep_last[op_id] = cycle;
      end
    end
  end

  function automatic void judge(raw_t r);
    lk_t    l;
    longint rd;
    bit     has;
    val_t   exp;
    l   = r.l;
    rd  = l.cycle + 1;
    has = dep_first.exists(l.op_id);
    if (!has || rd < dep_first[l.op_id] || !op_commit[l.op_id]) begin
      exp = l.op_old;
    end else if (rd >= dep_last[l.op_id]) begin
      exp = l.op_new;
    end else begin
      if (r.got == l.op_new && r.got != l.op_old) switched[l.op_id] = 1'b1;
      else if (r.got != l.op_old || (switched.exists(l.op_id) && l.op_new != l.op_old))
        fail($sformatf(
             "%s lookup of the key being written (cycle %0d, between its deposits): got %p, old %p, new %p",
             r.which,
             l.cycle,
             r.got,
             l.op_old,
             l.op_new
             ));
      return;
    end
    n_raw_exact++;
    if (has && rd >= dep_first[l.op_id] && rd <= dep_last[l.op_id] + 3) n_raw_near++;
    if (r.got != exp)
      fail($sformatf(
           "%s lookup of the key being written (request cycle %0d, deposits %0d..%0d): got %p, old %p, new %p, the rule names %p",
           r.which,
           l.cycle,
           has ? dep_first[l.op_id] : -1,
           has ? dep_last[l.op_id] : -1,
           r.got,
           l.op_old,
           l.op_new,
           exp
           ));
  endfunction

  function automatic void check_one(string which, lk_t l, ita_mac_key_t key, val_t exp, bit window,
                                    val_t got);
    if (window) begin
      raw_t r;
      n_window++;
      r = '{which, l, got};
      if (got == l.op_new && got != l.op_old) seen_new[l.op_id] = 1'b1;
      if (op_done.exists(l.op_id)) judge(r);
      else raw_q.push_back(r);
    end else if (got != exp) begin
      fail($sformatf(
           "%s lookup of %h (cycle %0d): got %p, expected %p", which, key, l.cycle, got, exp));
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) lk_q.delete();
    else if (rsp_valid) begin
      if (lk_q.size() == 0) fail("response without a request");
      else begin
        lk_t l;
        l = lk_q.pop_front();
        n_lookups++;
        if (cycle != l.cycle + LATENCY)
          fail($sformatf(
               "response %0d cycles after its request, expected %0d", cycle - l.cycle, LATENCY));
        if (rsp.dst_hit) n_hits++;
        l.op_old = dst_view(l.op_old_full);
        l.op_new = dst_view(l.op_new_full);
        check_one("destination", l, l.req.dst_key, dst_view(l.dst_exp), l.dst_window,
                  '{rsp.dst_hit, rsp.dst_port, 1'b0});
        l.op_old = l.op_old_full;
        l.op_new = l.op_new_full;
        check_one("source", l, l.req.src_key, l.src_exp, l.src_window,
                  '{rsp.src_hit, rsp.src_port, rsp.src_static});
        if (rsp.src_hit && !index_allowed(l.req.src_key, int'(rsp.src_index)))
          fail($sformatf("source index %0d is not a place of key %h", rsp.src_index, l.req.src_key
               ));
        if (!rsp.src_hit && rsp.src_index != '0) fail("source miss with a non-zero index");
      end
    end else if (lk_q.size() != 0 && cycle > lk_q[0].cycle + LATENCY) begin
      fail("request without a response");
      void'(lk_q.pop_front());
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  function automatic logic [TBL_DATA_W-1:0] entry_data(logic valid, logic st, ita_mac_key_t key,
                                                       ita_port_t port);
    ita_mac_entry_t e;
    e           = '0;
    e.valid     = valid;
    e.is_static = st;
    e.key       = key;
    e.port      = port;
    return TBL_DATA_W'(e);
  endfunction

  task automatic tbl_access(ita_table_e tbl, ita_tbl_op_e op, int unsigned index,
                            logic [TBL_DATA_W-1:0] wdata, output ita_tbl_rsp_t answer);
    int unsigned n;
    @(negedge clk);
    tbl_req.valid    <= 1'b1;
    tbl_req.table_id <= tbl;
    tbl_req.op       <= op;
    tbl_req.index    <= TBL_INDEX_W'(index);
    tbl_req.wdata    <= wdata;
    @(negedge clk);
    tbl_req <= '0;
    n      = 0;
    answer = '0;
    while (n < OP_TIMEOUT) begin
      @(posedge clk);
      if (tbl_rsp.valid) begin
        answer = tbl_rsp;
        break;
      end
      n++;
    end
    if (!answer.valid) begin
      $display("FAIL %s: table access %s not answered within %0d cycles", test_name, op.name(),
               OP_TIMEOUT);
      ita_tb_exit(1);
    end
  endtask

  // One response pulse per access: a second pulse is an error.
  int unsigned n_rsp_pulses = 0;
  int unsigned n_req_pulses = 0;
  always @(posedge clk) begin
    if (rst_n && tbl_rsp.valid) n_rsp_pulses++;
    if (rst_n && tbl_req.valid) n_req_pulses++;
  end

  // Starts a key-changing access: the window for read-after-write checks opens with the
  // request pulse.
  function automatic void open_window(ita_mac_key_t key, val_t v);
    op_key = key;
    op_old = lookup_model(key);
    op_new = v;
    op_id++;
    op_busy = 1'b1;
  endfunction

  function automatic void close_window(bit commit);
    raw_t keep[$];
    if (commit) model_set(op_key, op_new);
    op_busy          = 1'b0;
    op_rsp_cycle     = cycle;
    op_done[op_id]   = 1'b1;
    op_commit[op_id] = commit;
    foreach (raw_q[i]) begin
      if (raw_q[i].l.op_id == op_id) judge(raw_q[i]);
      else keep.push_back(raw_q[i]);
    end
    raw_q = keep;
  endfunction

  int unsigned n_ins = 0;
  int unsigned n_insert_fail = 0;  // o_insert_fail pulses
  always @(posedge clk) if (rst_n && insert_fail) n_insert_fail++;
  int unsigned n_full = 0;
  int unsigned n_cam = 0;
  int unsigned n_del = 0;
  int unsigned n_upd = 0;
  int unsigned n_search = 0;

  task automatic cpu_insert(ita_mac_key_t key, ita_port_t port, logic st, output bit ok,
                            output int unsigned index);
    ita_tbl_rsp_t a;
    val_t         v;
    bit           existed;
    int unsigned  fails;
    existed = model.exists(key);
    v       = '{1'b1, port, st};
    open_window(key, v);
    fails = n_insert_fail;
    tbl_access(TBL_MAC, TBL_OP_INSERT, 0, entry_data(1'b0, st, key, port), a);
    repeat (2) @(negedge clk);
    if (n_insert_fail - fails != ((a.status == TBL_ERR_FULL) ? 1 : 0))
      fail(
          $sformatf(
          "insert answered %s with %0d o_insert_fail pulses", a.status.name(), n_insert_fail - fails
          ));
    ok    = (a.status == TBL_OK);
    index = int'(a.index);
    if (a.status == TBL_OK) begin
      if (!index_allowed(key, index))
        fail($sformatf("insert placed key %h at index %0d, not one of its places", key, index));
      if (a.rdata[65:0] != entry_data(1'b1, st, key, port) [65:0])
        fail($sformatf("insert answered rdata %h", a.rdata));
      if (index >= N) n_cam++;
      if (existed) n_upd++;
      else n_ins++;
      close_window(1'b1);
    end else if (a.status == TBL_ERR_FULL) begin
      if (existed) fail("insert of an existing key answered TBL_ERR_FULL");
      if (a.index != '0 || a.rdata != '0) fail("TBL_ERR_FULL with non-zero index or rdata");
      n_full++;
      close_window(1'b0);
    end else begin
      fail($sformatf("insert answered status %s", a.status.name()));
      close_window(1'b0);
    end
  endtask

  task automatic cpu_delete(ita_mac_key_t key);
    ita_tbl_rsp_t a;
    bit           existed;
    val_t         old;
    existed = model.exists(key);
    old     = lookup_model(key);
    open_window(key, '0);
    tbl_access(TBL_MAC, TBL_OP_DELETE, 0, entry_data(1'b0, 1'b0, key, '0), a);
    if (existed) begin
      if (a.status != TBL_OK) fail($sformatf("delete of a present key: %s", a.status.name()));
      else if (a.rdata[65:0] != entry_data(1'b1, old.is_static, key, old.port) [65:0])
        fail($sformatf("delete answered rdata %h", a.rdata));
      else if (!index_allowed(key, int'(a.index))) fail("delete answered a foreign index");
      n_del++;
    end else if (a.status != TBL_ERR_MISS || a.index != '0 || a.rdata != '0) begin
      fail($sformatf("delete of an absent key: %s index %0d", a.status.name(), a.index));
    end
    close_window(existed);
  endtask

  // SEARCH, then READ by the index found: both give the model's entry.
  task automatic cpu_search(ita_mac_key_t key);
    ita_tbl_rsp_t a;
    ita_tbl_rsp_t r;
    val_t         v;
    v = lookup_model(key);
    tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, key, '0), a);
    n_search++;
    if (v.hit) begin
      if (a.status != TBL_OK || a.rdata[65:0] != entry_data(1'b1, v.is_static, key, v.port) [65:0])
        fail($sformatf("search of %h: %s rdata %h", key, a.status.name(), a.rdata));
      else begin
        tbl_access(TBL_MAC, TBL_OP_READ, int'(a.index), '0, r);
        if (r.status != TBL_OK || r.rdata != a.rdata || r.index != a.index)
          fail($sformatf(
               "read of index %0d after search: %s rdata %h", a.index, r.status.name(), r.rdata));
      end
    end else if (a.status != TBL_ERR_MISS || a.rdata != '0) begin
      fail($sformatf("search of an absent key: %s", a.status.name()));
    end
  endtask

  // Reads one place by index.
  task automatic cpu_read(int unsigned index, output ita_mac_entry_t e, output bit ok);
    ita_tbl_rsp_t r;
    tbl_access(TBL_MAC, TBL_OP_READ, index, '0, r);
    ok = (r.status == TBL_OK) && (r.index == TBL_INDEX_W'(index));
    e  = ita_mac_entry_t'(r.rdata[65:0]);
    if (index >= N + C) begin
      if (r.status != TBL_ERR_RANGE || r.rdata != '0)
        fail($sformatf("read of index %0d beyond the table: %s", index, r.status.name()));
    end else if (!ok) begin
      fail($sformatf("read of index %0d: %s", index, r.status.name()));
    end else if (r.rdata[TBL_DATA_W-1:$bits(ita_mac_entry_t)] != '0) begin
      fail($sformatf("read with non-zero rdata above bit %0d", $bits(ita_mac_entry_t) - 1));
    end else if (e.valid && !(model.exists(
            e.key
        ) && model[e.key].port == e.port && model[e.key].is_static == e.is_static)) begin
      if (!(op_busy && e.key == op_key))
        fail($sformatf("read of index %0d gives entry %p, not in the model", index, e));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Keys that select the same two buckets: kernel of the combined index map
  // ------------------------------------------------------------------------------------------

  ita_mac_key_t kernel[$];

  // The index map is affine over GF(2): index(k ^ d) = index(k) ^ M d. Gaussian elimination of
  // the 2 * BUCKET_W x 60 matrix M gives the key differences d with M d = 0.
  function automatic void build_kernel();
    logic         [2*BUCKET_W-1:0] col      [        60];
    ita_mac_key_t                  zero_key;
    logic         [2*BUCKET_W-1:0] base;
    logic         [2*BUCKET_W-1:0] red      [        60];
    ita_mac_key_t                  comb     [        60];
    int                            pivot_of [2*BUCKET_W];
    zero_key = '0;
    base     = {BUCKET_W'(bucket_of(zero_key, 1)), BUCKET_W'(bucket_of(zero_key, 0))};
    for (int i = 0; i < 60; i++) begin
      ita_mac_key_t unit;
      unit    = '0;
      unit[i] = 1'b1;
      col[i]  = {BUCKET_W'(bucket_of(unit, 1)), BUCKET_W'(bucket_of(unit, 0))} ^ base;
      red[i]  = col[i];
      comb[i] = unit;
    end
    foreach (pivot_of[b]) pivot_of[b] = -1;
    for (int i = 0; i < 60; i++) begin
      for (int b = 0; b < 2 * BUCKET_W; b++) begin
        if (red[i][b]) begin
          if (pivot_of[b] < 0) begin
            pivot_of[b] = i;
            break;
          end else begin
            red[i] ^= red[pivot_of[b]];
            comb[i] ^= comb[pivot_of[b]];
          end
        end
      end
      if (red[i] == '0) kernel.push_back(comb[i]);
    end
  endfunction

  // A key that selects the same buckets as key k.
  function automatic ita_mac_key_t twin_of(ita_mac_key_t k);
    ita_mac_key_t d;
    d = '0;
    while (d == '0) begin
      foreach (kernel[i]) if ($urandom_range(1)) d ^= kernel[i];
    end
    return k ^ d;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Phases
  // ------------------------------------------------------------------------------------------

  // Random accesses while lookups run.
  task automatic phase_random(int unsigned ops);
    bit             ok;
    int unsigned    index;
    ita_mac_entry_t e;
    for (int unsigned i = 0; i < ops; i++) begin
      int unsigned pick;
      pick    = $urandom_range(99);
      hot_pct = $urandom_range(1) ? 60 : 0;
      if (pick < 45 || keys.size() < 4) begin
        cpu_insert(random_key(), ita_port_t'($urandom_range(CFG.num_ports)), 1'($urandom), ok,
                   index);
      end else if (pick < 60) begin
        cpu_insert(keys[$urandom_range(keys.size()-1)], ita_port_t'($urandom_range(CFG.num_ports)),
                   1'($urandom), ok, index);
      end else if (pick < 75) begin
        cpu_delete((pick < 72) ? keys[$urandom_range(keys.size()-1)] : random_key());
      end else if (pick < 92) begin
        cpu_search((pick < 88) ? keys[$urandom_range(keys.size()-1)] : random_key());
      end else begin
        cpu_read($urandom_range(N + C + 3), e, ok);
      end
      repeat ($urandom_range(3)) @(negedge clk);
    end
  endtask

  // Read-after-write: accesses on the key that lookups hit in every cycle they can.
  task automatic phase_raw(int unsigned ops);
    bit           ok;
    int unsigned  index;
    ita_mac_key_t k;
    hot_pct    = 90;
    lookup_pct = 75;
    for (int unsigned i = 0; i < ops; i++) begin
      k = random_key();
      cpu_insert(k, ita_port_t'($urandom_range(CFG.num_ports)), 1'b0, ok, index);
      cpu_insert(k, ita_port_t'($urandom_range(CFG.num_ports)), 1'b1, ok, index);
      cpu_delete(k);
    end
    hot_pct    = 0;
    lookup_pct = 60;
  endtask

  // CAM overflow: keys of one bucket pair fill 8 bucket places and C CAM entries; the next
  // insert fails and changes nothing.
  task automatic phase_overflow();
    ita_mac_key_t   base;
    ita_mac_key_t   k;
    ita_mac_key_t   set      [$];
    bit             ok;
    int unsigned    index;
    int unsigned    placed;
    int unsigned    in_cam;
    ita_mac_entry_t e;
    int unsigned    b0;
    int unsigned    b1;
    int unsigned    free_cam;
    // Start from an empty table so that the bucket pair and the CAM are free.
    while (keys.size() != 0) cpu_delete(keys[0]);
    base     = random_key();
    b0       = bucket_of(base, 0);
    b1       = bucket_of(base, 1);
    // Places already taken in these buckets by earlier keys, and free CAM entries.
    free_cam = 0;
    for (int c = 0; c < C; c++) begin
      cpu_read(N + c, e, ok);
      if (!e.valid) free_cam++;
    end
    placed = 0;
    in_cam = 0;
    k      = base;
    for (int unsigned i = 0; i < 8 + C + 2; i++) begin
      if (bucket_of(k, 0) != b0 || bucket_of(k, 1) != b1) fail("kernel key in other buckets");
      cpu_insert(k, ita_port_t'($urandom_range(CFG.num_ports)), 1'b0, ok, index);
      if (!ok) break;
      set.push_back(k);
      placed++;
      if (index >= N) in_cam++;
      k = twin_of(base);
    end
    $display("overflow: %0d keys of buckets %0d/%0d placed (%0d in the CAM, %0d CAM entries",
             placed, b0, b1, in_cam, free_cam);
    $display("overflow: were free) before TBL_ERR_FULL");
    if (ok) fail("no TBL_ERR_FULL after filling both buckets and the CAM");
    if (placed != 8 + free_cam || in_cam != free_cam)
      fail($sformatf(
           "overflow: %0d placed (%0d in the CAM), expected %0d (%0d)",
           placed,
           in_cam,
           8 + free_cam,
           free_cam
           ));
    // Both buckets and the whole CAM must be full now.
    for (int w = 0; w < 4; w++) begin
      cpu_read(place(0, b0, w), e, ok);
      if (!e.valid) fail($sformatf("TBL_ERR_FULL with sub-table 0 way %0d free", w));
      cpu_read(place(1, b1, w), e, ok);
      if (!e.valid) fail($sformatf("TBL_ERR_FULL with sub-table 1 way %0d free", w));
    end
    for (int c = 0; c < C; c++) begin
      cpu_read(N + c, e, ok);
      if (!e.valid) fail($sformatf("TBL_ERR_FULL with CAM entry %0d free", c));
    end
    // The failed insert overwrote nothing: every key still searches and looks up.
    foreach (set[i]) cpu_search(set[i]);
    repeat (200) @(negedge clk);
    // Free the CAM for later phases.
    foreach (set[i]) cpu_delete(set[i]);
  endtask

  // WRITE by index into a free CAM entry: found by lookups; WRITE of an invalid entry frees it.
  task automatic phase_write_index();
    ita_mac_entry_t e;
    bit             ok;
    ita_tbl_rsp_t   a;
    ita_mac_key_t   k;
    ita_port_t      p;
    for (int c = 0; c < C; c++) begin
      cpu_read(N + c, e, ok);
      if (e.valid) continue;
      k = random_key();
      p = ita_port_t'($urandom_range(CFG.num_ports));
      open_window(k, '{1'b1, p, 1'b1});
      tbl_access(TBL_MAC, TBL_OP_WRITE, N + c, entry_data(1'b1, 1'b1, k, p), a);
      if (a.status != TBL_OK) fail($sformatf("write of CAM entry %0d: %s", c, a.status.name()));
      close_window(a.status == TBL_OK);
      hot_pct = 80;
      repeat (50) @(negedge clk);
      cpu_search(k);
      open_window(k, '0);
      tbl_access(TBL_MAC, TBL_OP_WRITE, N + c, '0, a);
      close_window(a.status == TBL_OK);
      repeat (50) @(negedge clk);
      hot_pct = 0;
      cpu_read(N + c, e, ok);
      if (e.valid) fail("CAM entry still valid after writing an invalid entry");
      break;
    end
    tbl_access(TBL_MAC, TBL_OP_WRITE, N + C, '0, a);
    if (a.status != TBL_ERR_RANGE) fail("write beyond the table not TBL_ERR_RANGE");
  endtask

  // WRITE by index of one entry; a key that lookups can find there (a place its hashes select,
  // or the CAM) goes through the read-after-write window and the model.
  task automatic raw_write(int unsigned index, ita_mac_key_t key, ita_port_t port, logic valid,
                           bit findable);
    ita_tbl_rsp_t a;
    val_t         v;
    v           = '0;
    v.hit       = valid;
    v.port      = valid ? port : ita_port_t'(0);
    v.is_static = 1'b0;
    if (findable) open_window(key, v);
    tbl_access(TBL_MAC, TBL_OP_WRITE, index, entry_data(valid, 1'b0, key, port), a);
    if (a.status != TBL_OK) fail($sformatf("write of index %0d: %s", index, a.status.name()));
    if (findable) close_window(a.status == TBL_OK);
  endtask

  // One MAC under several VLANs in every table position (each way of both sub-tables, and the
  // CAM): an entry of one VLAN must never answer a lookup of the same MAC in another VLAN. In
  // the buckets, (m, va) is written into way w of the home bucket of (m, vb) (its own hashes
  // select other buckets, so it is never found there): lookups of (m, vb) miss; then (m, vb)
  // itself is written into the next way: lookups of (m, vb) return its own port. In the CAM,
  // (m, vb) in entry 0 alone (lookups of (m, va) miss), then (m, va) in entry 1 with another
  // port; (m, vc) is never written. Lookups of the three keys run meanwhile.
  task automatic phase_vlans();
    ita_mac_key_t ka;
    ita_mac_key_t kb;
    ita_mac_key_t kc;
    ita_port_t    pa;
    ita_port_t    pb;
    int unsigned  bkt;
    int unsigned  idx_a;
    int unsigned  idx_b;
    while (keys.size() != 0) cpu_delete(keys[0]);
    ka        = random_key();
    kb        = ka;
    kc        = ka;
    pa        = ita_port_t'(0);
    pb        = ita_port_t'(CFG.num_ports);
    kc.vid    = ka.vid ^ VID_W'(12'h800);
    probe_pct = 40;
    for (int unsigned pos = 0; pos < 2 * 4; pos++) begin
      int unsigned sub;
      int unsigned way;
      sub = pos / 4;
      way = pos % 4;
      // A second VLAN whose bucket in this sub-table differs from that of the first.
      do begin
        kb.vid = VID_W'($urandom);
      end while (kb.vid == ka.vid || kb.vid == kc.vid || bucket_of(
          kb, sub
      ) == bucket_of(
          ka, sub
      ));
      bkt        = bucket_of(kb, sub);
      idx_a      = place(sub, bkt, way);
      idx_b      = place(sub, bkt, (way + 1) % 4);
      probe_keys = '{ka, kb, kc};
      raw_write(idx_a, ka, pa, 1'b1, 1'b0);
      one_src_key = kb;
      one_lookup  = 1'b1;
      repeat (100) @(negedge clk);
      raw_write(idx_b, kb, pb, 1'b1, 1'b1);
      one_src_key = kb;
      one_lookup  = 1'b1;
      repeat (100) @(negedge clk);
      raw_write(idx_b, kb, pb, 1'b0, 1'b1);
      raw_write(idx_a, ka, pa, 1'b0, 1'b0);
    end
    probe_keys = '{ka, kb, kc};
    raw_write(N, kb, pb, 1'b1, 1'b1);
    one_src_key = ka;
    one_lookup  = 1'b1;
    repeat (100) @(negedge clk);
    raw_write(N + 1, ka, pa, 1'b1, 1'b1);
    one_src_key = ka;
    one_lookup  = 1'b1;
    repeat (100) @(negedge clk);
    raw_write(N + 1, ka, pa, 1'b0, 1'b1);
    raw_write(N, kb, pb, 1'b0, 1'b1);
    probe_keys.delete();
    probe_pct = 0;
    $display("VLANs: one MAC under VLANs %0d, %0d, %0d in every bucket way and the CAM", ka.vid,
             kb.vid, kc.vid);
  endtask

  // Learning while lookups of the learned key run in most cycles: a new key is learned as a
  // non-static entry, a non-static entry with another port takes the new port, a static entry
  // and an entry with the same port are left alone. The learn has no response: its window
  // closes once a lookup has returned the new entry (old until then, new from then on).
  int unsigned n_learn = 0;
  int unsigned n_learn_fail = 0;
  int unsigned exp_new = 0;  // expected LEARN_NEW
  int unsigned exp_moves = 0;  // expected LEARN_MOVES

  // Valid non-static entries per port in the model against the engine's learned entries.
  task automatic check_learned(string when);
    int unsigned cnt[NA];
    repeat (4) @(negedge clk);
    foreach (cnt[p]) cnt[p] = 0;
    foreach (model[k]) if (!model[k].is_static && model[k].port < NA) cnt[model[k].port]++;
    foreach (cnt[p]) begin
      if (32'(stats.learned[p]) != cnt[p])
        fail($sformatf(
             "%s: learned entries of port %0d: %0d, model %0d", when, p, stats.learned[p], cnt[p]));
    end
  endtask

  function automatic int unsigned evt(ita_learn_evt_e e);
    return int'(stats.events[e]);
  endfunction

  // Learn timing (chapter "Learn input: duplicate filter and queue"): o_learn_lost pulses in
  // the cycle in which LEARN_LOST_QUEUE shows the loss, two cycles after the learn's pulse.
  // Sampled at the rising edge: the values of the cycle that ends there.
  int unsigned                   n_learn_lost = 0;  // o_learn_lost pulses
  logic        [            1:0] learn_hist = '0;  // learn_valid one and two cycles back
  bit                            lostq_seen = 1'b0;
  logic        [LEARN_EVT_W-1:0] lostq_prev;
  logic        [LEARN_EVT_W-1:0] lostq_step;

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_hist <= '0;
      lostq_seen <= 1'b0;
    end else begin
      lostq_step = stats.events[LEARN_EVT_LOST_QUEUE] - lostq_prev;
      if (lostq_seen && lostq_step != LEARN_EVT_W'(learn_lost))
        fail($sformatf(
             "LEARN_LOST_QUEUE stepped by %0d in a cycle with o_learn_lost %0d",
             lostq_step,
             learn_lost
             ));
      if (learn_lost && !learn_hist[1])
        fail("o_learn_lost without a learn pulse two cycles before");
      if (learn_lost) n_learn_lost++;
      lostq_prev <= stats.events[LEARN_EVT_LOST_QUEUE];
      lostq_seen <= 1'b1;
      learn_hist <= {learn_hist[0], learn_valid};
    end
  end

  task automatic learn_one(ita_mac_key_t key, ita_port_t port);
    val_t        old;
    val_t        nv;
    int unsigned n;
    int unsigned fails;
    bit          seen;
    old = lookup_model(key);
    nv  = old.is_static || (old.hit && old.port == port) ? old : '{1'b1, port, 1'b0};
    @(negedge clk);
    open_window(key, nv);
    learn_valid <= 1'b1;
    learn.key   <= key;
    learn.port  <= port;
    @(negedge clk);
    learn_valid <= 1'b0;
    n_learn++;
    if (nv == old) begin
      // Nothing may change: lookups in the next cycles must all see the old entry.
      repeat (300) @(negedge clk);
      close_window(1'b0);
      return;
    end
    n     = 0;
    fails = n_insert_fail;
    seen  = 1'b0;
    while (!seen && n_insert_fail == fails && n < 3000) begin
      @(negedge clk);
      seen = seen_new.exists(op_id);
      n++;
    end
    if (n_insert_fail != fails) begin
      // No room: the learn is dropped and nothing changes.
      if (old.hit) fail("learn of a present key pulsed o_insert_fail");
      if (seen) fail("a dropped learn was seen by a lookup");
      n_learn_fail++;
      repeat (8) @(negedge clk);
      close_window(1'b0);
      return;
    end
    if (!seen) fail($sformatf("learn of %h never seen by a lookup", key));
    if (old.hit) exp_moves++;
    else exp_new++;
    close_window(1'b1);
  endtask

  task automatic phase_learn(int unsigned n);
    ita_mac_key_t k;
    hot_pct    = 90;
    lookup_pct = 70;
    for (int unsigned i = 0; i < n; i++) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (pick < 40 || keys.size() == 0) k = random_key();
      else k = keys[$urandom_range(keys.size()-1)];
      learn_one(k, (pick >= 40 && pick < 55) ? lookup_model(k).port : ita_port_t'($urandom_range(
                CFG.num_ports)));
    end
    hot_pct    = 0;
    lookup_pct = 60;
    repeat (20) @(negedge clk);
    if (evt(LEARN_EVT_NEW) != exp_new || evt(LEARN_EVT_MOVE) != exp_moves)
      fail($sformatf(
           "LEARN_NEW %0d LEARN_MOVES %0d, expected %0d and %0d",
           evt(
               LEARN_EVT_NEW
           ),
           evt(
               LEARN_EVT_MOVE
           ),
           exp_new,
           exp_moves
           ));
    if (evt(LEARN_EVT_LOST_FULL) != n_learn_fail)
      fail($sformatf("LEARN_LOST_FULL %0d, expected %0d", evt(LEARN_EVT_LOST_FULL), n_learn_fail));
    check_learned("after learning");
    $display("learning: %0d learns checked, %0d dropped for want of room, %0d new, %0d moves",
             n_learn, n_learn_fail, exp_new, exp_moves);
  endtask

  // A learned station's hit bit (chapter "Hit bits": a placement sets the bit of the place it
  // fills): lookups of random keys only, so that no source hit sets it, and at most half the
  // table in use, one learn of a new key; once LEARN_NEW has counted it, the key's place
  // (SEARCH) must read its hit bit set.
  task automatic phase_learn_hit();
    ita_mac_key_t k;
    ita_port_t    p;
    ita_tbl_rsp_t a;
    int unsigned  new0;
    int unsigned  waited;
    int unsigned  hit0;
    // Lookups of random keys only (none of the table's, none of the learned key's).
    hit0    = hit_pct;
    hit_pct = 0;
    hot_pct = 0;
    repeat (10) @(negedge clk);
    // Room for the learn: at most half the bucket places in use.
    while (keys.size() > N / 2) cpu_delete(keys[0]);
    k    = random_key();
    p    = ita_port_t'($urandom_range(CFG.num_ports - 1));
    new0 = evt(LEARN_EVT_NEW);
    if (lookup_model(k).hit) fail("learn hit bit: random key already in the table");
    @(negedge clk);
    learn_valid <= 1'b1;
    learn.key   <= k;
    learn.port  <= p;
    @(negedge clk);
    learn_valid <= 1'b0;
    waited = 0;
    while (evt(
        LEARN_EVT_NEW
    ) == new0 && waited < OP_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if (evt(LEARN_EVT_NEW) == new0) begin
      fail($sformatf(
           "learn hit bit: the learn was not counted new (filtered %0d, lost %0d/%0d/%0d)",
           evt(
               LEARN_EVT_FILTERED
           ),
           evt(
               LEARN_EVT_LOST_QUEUE
           ),
           evt(
               LEARN_EVT_LOST_LIMIT
           ),
           evt(
               LEARN_EVT_LOST_FULL
           )
           ));
    end else begin
      model_set(k, '{1'b1, p, 1'b0});
      tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, k, '0), a);
      if (a.status != TBL_OK) fail($sformatf("learn hit bit: search %s", a.status.name()));
      else hit_read(int'(a.index), 1'b1, "after its placement by a learn");
      cpu_delete(k);
    end
    hit_pct = hit0;
  endtask

  // Learn limit of one port: at the limit a new station is refused and counted, nothing
  // changes; a raised limit lets the next learn in. A burst of learns of one station while its
  // first learn waits is filtered to one. CPU inserts and writes past the CPU port are refused.
  task automatic phase_limit();
    ita_mac_key_t k;
    ita_port_t    p;
    int unsigned  lost0;
    int unsigned  filt0;
    int unsigned  new0;
    int unsigned  full0;
    ita_tbl_rsp_t a;
    p = ita_port_t'(1);
    check_learned("before the limit");
    port_cfg[p].learn_limit = stats.learned[p];
    repeat (4) @(negedge clk);
    lost0 = evt(LEARN_EVT_LOST_LIMIT);
    k     = random_key();
    @(negedge clk);
    learn_valid <= 1'b1;
    learn.key   <= k;
    learn.port  <= p;
    @(negedge clk);
    learn_valid <= 1'b0;
    repeat (300) @(negedge clk);
    if (evt(LEARN_EVT_LOST_LIMIT) != lost0 + 1)
      fail($sformatf(
           "learn at the limit: LEARN_LOST_LIMIT %0d, expected %0d",
           evt(
               LEARN_EVT_LOST_LIMIT
           ),
           lost0 + 1
           ));
    // The learn was refused: the station is unknown (the filter slot expires meanwhile).
    if (lookup_model(k).hit) fail("limit phase: random key already in the table");
    port_cfg[p].learn_limit = '1;
    repeat (4) @(negedge clk);
    hot_pct = 90;
    learn_one(k, p);
    hot_pct = 0;
    // Burst: the same learn in eight consecutive cycles gives one learn and seven filtered;
    // learn i (cycle t + i) is filtered from i = 1 on and shows in LEARN_FILTERED from cycle
    // t + i + 2, so in cycle t + c the count has grown by c - 2 (c = 2 to 9).
    filt0   = evt(LEARN_EVT_FILTERED);
    new0    = evt(LEARN_EVT_NEW);
    full0   = evt(LEARN_EVT_LOST_FULL);
    k       = random_key();
    @(negedge clk);
    open_window(k, '{1'b1, p, 1'b0});
    for (int c = 1; c <= 9; c++) begin
      learn_valid <= (c <= 8);
      learn.key   <= k;
      learn.port  <= p;
      @(negedge clk);
      if (c >= 2 && evt(LEARN_EVT_FILTERED) - filt0 != c - 2)
        fail($sformatf(
             "burst of 8 learns: LEARN_FILTERED grown by %0d in cycle t + %0d, expected %0d",
             evt(
                 LEARN_EVT_FILTERED
             ) - filt0,
             c,
             c - 2
             ));
    end
    learn_valid <= 1'b0;
    // The learn ends as a new entry or without room; in a full table the search of every path
    // of up to three moves takes several hundred cycles under lookups.
    begin
      int unsigned waited;
      waited = 0;
      while (evt(
          LEARN_EVT_NEW
      ) == new0 && evt(
          LEARN_EVT_LOST_FULL
      ) == full0 && waited < OP_TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
    end
    repeat (20) @(negedge clk);
    // In a full table (Lab-min) the one learn that passes the filter finds no room.
    if (evt(LEARN_EVT_LOST_FULL) != full0) begin
      close_window(1'b0);
      n_learn_fail++;
    end else begin
      close_window(1'b1);
      exp_new++;
    end
    if (evt(
            LEARN_EVT_FILTERED
        ) != filt0 + 7 || evt(
            LEARN_EVT_NEW
        ) + evt(
            LEARN_EVT_LOST_FULL
        ) != new0 + full0 + 1)
      fail($sformatf(
           "burst of 8 learns: %0d filtered, %0d new, %0d without room",
           evt(
               LEARN_EVT_FILTERED
           ) - filt0,
           evt(
               LEARN_EVT_NEW
           ) - new0,
           evt(
               LEARN_EVT_LOST_FULL
           ) - full0
           ));
    check_learned("after the limit");
    // Ports past the CPU port.
    tbl_access(TBL_MAC, TBL_OP_INSERT, 0, entry_data(1'b1, 1'b0, random_key(), ita_port_t'(NA)), a);
    if (a.status != TBL_ERR_RANGE) fail("insert with a port past the CPU port not refused");
    tbl_access(TBL_MAC, TBL_OP_WRITE, 0, entry_data(1'b1, 1'b0, random_key(), ita_port_t'(15)), a);
    if (a.status != TBL_ERR_RANGE) fail("write with a port past the CPU port not refused");
    $display("learn limit, duplicate filter and port range checked");
  endtask

  // Learn queue overflow: NQ learns of new stations in consecutive cycles on a port whose learn
  // limit is 0, so that each queued learn is lost at the limit and the table does not change.
  // The queue (16) fills faster than the sequencer takes learns: every learn is queued or lost
  // at the queue (none filtered), each loss pulses o_learn_lost in the cycle LEARN_LOST_QUEUE
  // counts it (the monitor above), and at least one is lost.
  localparam int unsigned NQ = 32;

  task automatic phase_learn_queue();
    ita_port_t   p;
    int unsigned filt0;
    int unsigned lostq0;
    int unsigned limit0;
    int unsigned new0;
    int unsigned pulses0;
    int unsigned waited;
    p                       = ita_port_t'(2);
    port_cfg[p].learn_limit = '0;
    // Past the life of every filter slot of the learns before.
    repeat (200) @(negedge clk);
    filt0   = evt(LEARN_EVT_FILTERED);
    lostq0  = evt(LEARN_EVT_LOST_QUEUE);
    limit0  = evt(LEARN_EVT_LOST_LIMIT);
    new0    = evt(LEARN_EVT_NEW);
    pulses0 = n_learn_lost;
    for (int unsigned i = 0; i < NQ; i++) begin
      ita_mac_key_t k;
      k = random_key();
      if (lookup_model(k).hit) fail("learn queue phase: random key already in the table");
      learn_valid <= 1'b1;
      learn.key   <= k;
      learn.port  <= p;
      @(negedge clk);
    end
    learn_valid <= 1'b0;
    waited = 0;
    while ((evt(
        LEARN_EVT_LOST_LIMIT
    ) - limit0) + (evt(
        LEARN_EVT_LOST_QUEUE
    ) - lostq0) < NQ && waited < OP_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    repeat (20) @(negedge clk);
    if ((evt(
            LEARN_EVT_LOST_LIMIT
        ) - limit0) + (evt(
            LEARN_EVT_LOST_QUEUE
        ) - lostq0) != NQ || evt(
            LEARN_EVT_FILTERED
        ) != filt0 || evt(
            LEARN_EVT_NEW
        ) != new0)
      fail($sformatf(
           "learn queue: %0d learns, at the limit %0d, at the queue %0d, filtered %0d, new %0d",
           NQ,
           evt(
               LEARN_EVT_LOST_LIMIT
           ) - limit0,
           evt(
               LEARN_EVT_LOST_QUEUE
           ) - lostq0,
           evt(
               LEARN_EVT_FILTERED
           ) - filt0,
           evt(
               LEARN_EVT_NEW
           ) - new0
           ));
    if (evt(LEARN_EVT_LOST_QUEUE) == lostq0) fail("learn queue: no learn lost at the full queue");
    if (n_learn_lost - pulses0 != evt(LEARN_EVT_LOST_QUEUE) - lostq0)
      fail($sformatf(
           "learn queue: %0d o_learn_lost pulses for %0d learns lost at the queue",
           n_learn_lost - pulses0,
           evt(
               LEARN_EVT_LOST_QUEUE
           ) - lostq0
           ));
    port_cfg[p].learn_limit = '1;
    check_learned("after the learn queue");
    $display("learn queue: %0d learns, %0d lost at the full queue, %0d at the limit", NQ, evt(
             LEARN_EVT_LOST_QUEUE) - lostq0, evt(LEARN_EVT_LOST_LIMIT) - limit0);
  endtask

  // Aging with a short age time and no other lookups: the non-static keys kept alive by source
  // hits (one key every 100 cycles in turn: a bucket entry and a CAM entry) survive, every
  // other non-static entry (buckets and CAM) is deleted and counted, static entries stay.
  bit           ping_on = 1'b0;
  ita_mac_key_t ping_keys      [$];

  initial begin
    int unsigned turn;
    turn = 0;
    forever begin
      repeat (100) @(negedge clk);
      if (ping_on && ping_keys.size() != 0) begin
        one_src_key = ping_keys[turn%ping_keys.size()];
        one_lookup  = 1'b1;
        turn++;
      end
    end
  end

  task automatic phase_age();
    int unsigned  n_dyn;
    int unsigned  n_cam_dyn;
    int unsigned  del0;
    int unsigned  sweeps0;
    int unsigned  n;
    ita_mac_key_t dyn_keys  [$];
    bit           have_ping;
    ita_tbl_rsp_t a;
    lookups_on = 1'b0;
    repeat (20) @(negedge clk);
    // The first two CAM entries are made free for the two written below, whatever the phases
    // before left there: a valid one is written invalid by index, and its key leaves the model
    // unless a SEARCH still finds it at another place.
    for (int unsigned c = 0; c < 2 && c < C; c++) begin
      ita_mac_entry_t e;
      bit             ok;
      cpu_read(N + c, e, ok);
      if (ok && e.valid) begin
        tbl_access(TBL_MAC, TBL_OP_WRITE, N + c, entry_data(1'b0, 1'b0, '0, '0), a);
        if (a.status != TBL_OK) fail("aging: CAM entry cleared by index not TBL_OK");
        tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, e.key, '0), a);
        if (a.status != TBL_OK) model_set(e.key, '0);
      end
    end
    have_ping = 1'b0;
    n_dyn     = 0;
    ping_keys.delete();
    foreach (model[k]) begin
      if (!model[k].is_static) begin
        if (!have_ping) begin
          ping_keys.push_back(k);
          have_ping = 1'b1;
        end else begin
          dyn_keys.push_back(k);
          n_dyn++;
        end
      end
    end
    if (!have_ping || n_dyn == 0) begin
      fail("aging: no non-static entries to age");
      lookups_on = 1'b1;
      return;
    end
    // Two non-static CAM entries written by index into free CAM entries: the first is aged,
    // the second is kept alive by source hits (a CAM entry that keeps sending).
    for (int unsigned c = 0, w = 0; c < C && w < 2; c++) begin
      ita_mac_entry_t e;
      bit             ok;
      cpu_read(N + c, e, ok);
      if (ok && !e.valid) begin
        ita_mac_key_t k;
        k = random_key();
        tbl_access(TBL_MAC, TBL_OP_WRITE, N + c, entry_data(1'b1, 1'b0, k, ita_port_t'(2)), a);
        if (a.status != TBL_OK) fail("aging: CAM write by index not TBL_OK");
        model_set(k, '{1'b1, ita_port_t'(2), 1'b0});
        if (w == 0) begin
          dyn_keys.push_back(k);
          n_dyn++;
        end else begin
          ping_keys.push_back(k);
        end
        w++;
      end
    end
    // CAM entries among them (their place is found by SEARCH). Without a second free CAM
    // entry, a non-static CAM entry other than the one just written is kept alive instead.
    n_cam_dyn = 0;
    for (int i = 0; i < dyn_keys.size(); i++) begin
      tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, dyn_keys[i], '0), a);
      if (a.status != TBL_OK || 32'(a.index) < N) continue;
      if (ping_keys.size() < 2 && i + 1 < dyn_keys.size()) begin
        ping_keys.push_back(dyn_keys[i]);
        dyn_keys.delete(i);
        n_dyn--;
        i--;
      end else begin
        n_cam_dyn++;
      end
    end
    if (ping_keys.size() < 2) fail("aging: no CAM entry to keep alive");
    ping_on = 1'b1;
    repeat (1000) @(negedge clk);
    del0               = evt(LEARN_EVT_AGE_DEL);
    sweeps0            = evt(LEARN_EVT_AGE_SWEEP);
    age_cfg.time_units = 2;
    age_cfg.enable     = 1'b1;
    n                  = 0;
    while (evt(
        LEARN_EVT_AGE_SWEEP
    ) < sweeps0 + 3 && n < 2000000) begin
      @(negedge clk);
      n++;
    end
    age_cfg.enable = 1'b0;
    ping_on        = 1'b0;
    repeat (200) @(negedge clk);
    if (n >= 2000000) fail("aging: three sweeps did not complete");
    if (evt(LEARN_EVT_AGE_DEL) - del0 != n_dyn)
      fail($sformatf(
           "aging: %0d entries deleted, expected %0d", evt(LEARN_EVT_AGE_DEL) - del0, n_dyn));
    foreach (dyn_keys[i]) model_set(dyn_keys[i], '0);
    // Every key as the model has it now (the pinged key and static entries still present).
    foreach (model[k]) begin
      tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, k, '0), a);
      if (a.status != TBL_OK) fail($sformatf("aging: entry %h deleted, expected kept", k));
    end
    foreach (dyn_keys[i]) begin
      tbl_access(TBL_MAC, TBL_OP_SEARCH, 0, entry_data(1'b0, 1'b0, dyn_keys[i], '0), a);
      if (a.status != TBL_ERR_MISS)
        fail($sformatf("aging: entry %h kept, expected deleted", dyn_keys[i]));
    end
    check_learned("after aging");
    if (n_cam_dyn == 0) fail("aging: no non-static CAM entry was aged");
    $display("aging: %0d entries deleted (%0d in the CAM) in %0d cycles of three sweeps", n_dyn,
             n_cam_dyn, n);
    lookups_on = 1'b1;
  endtask

  // Hit bits (TBL_MAC_HIT) with no other lookups: a placement sets the bit, a read returns and
  // clears it, a source hit sets it, WRITE sets or clears it, a place without a valid entry
  // reads 0, an index beyond the table is TBL_ERR_RANGE.
  task automatic hit_read(int unsigned index, logic expect_bit, string what);
    ita_tbl_rsp_t a;
    tbl_access(TBL_MAC_HIT, TBL_OP_READ, index, '0, a);
    if (a.status != TBL_OK || a.rdata != TBL_DATA_W'(expect_bit))
      fail($sformatf(
           "hit bit of index %0d %s: %s rdata %h, expected %0d",
           index,
           what,
           a.status.name(),
           a.rdata,
           expect_bit
           ));
  endtask

  task automatic phase_hit_bits();
    bit           ok;
    int unsigned  index;
    ita_tbl_rsp_t a;
    ita_mac_key_t k;
    lookups_on = 1'b0;
    repeat (10) @(negedge clk);
    k = random_key();
    cpu_insert(k, ita_port_t'(1), 1'b0, ok, index);
    if (!ok) begin
      fail("hit bits: insert into the table failed");
      lookups_on = 1'b1;
      return;
    end
    hit_read(index, 1'b1, "after the placement");
    hit_read(index, 1'b0, "after a read");
    one_src_key = k;
    commit_on   = 1'b0;
    one_lookup  = 1'b1;
    repeat (12) @(negedge clk);
    commit_on = 1'b1;
    hit_read(index, 1'b0, "after a source hit without its commit");
    one_lookup = 1'b1;
    repeat (12) @(negedge clk);
    hit_read(index, 1'b1, "after a source hit");
    hit_read(index, 1'b0, "after a read");
    tbl_access(TBL_MAC_HIT, TBL_OP_WRITE, index, TBL_DATA_W'(1), a);
    if (a.status != TBL_OK) fail("hit bit write: not TBL_OK");
    hit_read(index, 1'b1, "after a write of 1");
    tbl_access(TBL_MAC_HIT, TBL_OP_WRITE, index, TBL_DATA_W'(1), a);
    tbl_access(TBL_MAC_HIT, TBL_OP_WRITE, index, '0, a);
    hit_read(index, 1'b0, "after a write of 0");
    tbl_access(TBL_MAC_HIT, TBL_OP_READ, N + C, '0, a);
    if (a.status != TBL_ERR_RANGE) fail("hit bit read beyond the table: not TBL_ERR_RANGE");
    tbl_access(TBL_MAC_HIT, TBL_OP_WRITE, index, TBL_DATA_W'(1), a);
    cpu_delete(k);
    hit_read(index, 1'b0, "of a place without a valid entry");
    lookups_on = 1'b1;
    $display("hit bits: placement, read-clear, committed and uncommitted source hit, write, range");
  endtask

  initial begin
    int          seed;
    int unsigned ops;
    void'($value$plusargs("test_name=%s", test_name));
    // The test list passes its seed as +verilator+seed+<n>; +SEED=<n> overrides it.
    if (!$value$plusargs("SEED=%d", seed) && !$value$plusargs("verilator+seed+%d", seed)) seed = 1;
    void'($urandom(seed));
    ops = (CONFIG_SEL == 0) ? 1500 : 600;
    $display("%s: seed %0d, %0d bucket entries, %0d CAM entries", test_name, seed, N, C);
    rst_n       = 1'b0;
    req_valid   = 1'b0;
    req         = '0;
    learn_valid = 1'b0;
    learn       = '0;
    tbl_req     = '0;
    age_cfg     = '0;
    for (int unsigned p = 0; p < NA; p++) begin
      port_cfg[p]             = '0;
      port_cfg[p].learn_limit = '1;
    end
    build_kernel();
    $display("kernel of the bucket index map: %0d key differences", kernel.size());
    repeat (10) @(negedge clk);
    rst_n      = 1'b1;
    lookups_on = 1'b1;
    phase_random(ops);
    phase_raw(40);
    phase_overflow();
    phase_vlans();
    phase_write_index();
    phase_hit_bits();
    phase_random(ops / 5);
    phase_learn(60);
    phase_learn_hit();
    phase_limit();
    phase_random(ops / 3);
    check_learned("after random accesses");
    phase_age();
    phase_learn_queue();
    // Reset under traffic: the table is empty afterwards.
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    model.delete();
    keys.delete();
    raw_q.delete();
    op_busy = 1'b0;
    rst_n   = 1'b1;
    hit_pct = 0;
    repeat ((CONFIG_SEL == 0) ? 2200 : 50) @(negedge clk);
    phase_random(100);
    lookups_on = 1'b0;
    repeat (20) @(negedge clk);
    $display("lookups %0d (%0d destination hits, %0d keys in a write window); inserts %0d,",
             n_lookups, n_hits, n_window, n_ins);
    $display("updates %0d, CAM placements %0d, TBL_ERR_FULL %0d, deletes %0d, searches %0d", n_upd,
             n_cam, n_full, n_del, n_search);
    if (n_rsp_pulses != n_req_pulses)
      fail($sformatf("%0d table responses for %0d requests", n_rsp_pulses, n_req_pulses));
    $display("read-after-write: %0d lookups of a key judged by its deposit cycles, %0d read %s",
             n_raw_exact, n_raw_near, "within 3 cycles of the deciding deposit");
    if (n_window == 0 || n_cam == 0 || n_full == 0) fail("a corner case was not reached");
    if (n_raw_near == 0) fail("no lookup read the key within 3 cycles of its deposit");
    if (errors != 0) begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $display("PASS %s", test_name);
    ita_tb_exit(0);
  end

  initial begin
    #200ms;
    $display("FAIL %s: simulation time limit", test_name);
    ita_tb_exit(1);
  end

endmodule
