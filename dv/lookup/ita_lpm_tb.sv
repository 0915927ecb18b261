// ita_lpm_tb: unit testbench of the prefix-match engine (ita_lpm), written from the
// prefix-match chapter ("Keys and prefixes", "Lookup pipeline", "Update sequencer", "Table
// access"). Expected results come from ita_route_model, a plain longest-prefix search over the
// installed prefixes; route sets come from ita_route_gen.
// Lookups: random and targeted keys (inside an installed route, with a random suffix, so that
// nested routes compete; random unicast; any key) of both families, at one per cycle while no
// update runs and at a random rate while one does; every response must come exactly LATENCY
// cycles after its request and equal the model's result for the route set before or after the
// update whose request-to-response window overlaps the lookup's (the testbench starts the
// next update only after the previous one's lookups have left the pipeline).
// Table access: INSERT (the route count returned in the result index, TBL_ERR_FULL leaves the
// set unchanged), DELETE and SEARCH of installed and absent routes, the range errors (length
// past /32 or /64, next hop past the table), WRITE answered TBL_ERR_OP, every response with the
// request's tag.
// Route sets: every length mix of ita_route_gen at random sizes up to the configured count,
// filled, looked up, deleted in random order, a reset under traffic once; the clustered sets
// (consecutive /24s, host routes four per /24, /64s in one /48) at the configured count with a
// lookup in every other cycle; node merge: fill, delete 90 %, fill again, and chains of
// host-route pairs. Every access must be answered within the control unit's table timeout.
// PERF = 1 measures the figures (each set up to twice the configured count, a lookup in every
// other cycle): lpm_{v4,v6}_prefixes_at_first_insert_failure (realistic mix),
// lpm_v4_sequential_24_, lpm_v4_host_routes_, lpm_v6_clustered_64_at_first_insert_failure,
// lpm_update_max_cycles (longest INSERT or DELETE) and lpm_lookup_accept_per_cycle.
// Parameters: CONFIG_SEL (0 Edge-switch, 1 Lab-min), PERF. Plusargs: +test_name=<name>;
// +short: the realistic mix at the configured count in both families and the worst
// internal-prefix ranges only (the suite's Edge-switch run; the clustered sets at Edge-switch
// are measured by the PERF build in make perf); +rand_init: the reset out of the random
// initial state alone (no assertion from the first edge on, the clear sweep, every level's
// free count, lookups missing meanwhile and after), for the suite's runs over many seeds.
module ita_lpm_tb #(
    parameter int unsigned CONFIG_SEL = 0,
    parameter bit          PERF       = 1'b0
);
  import ita_pkg::*;
  import ita_lpm_pkg::*;

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned LATENCY = lpm_latency(CFG);
  // An access answered later than the control unit's table timeout is an error (software
  // would see SLVERR); the testbench still waits for the late answer, up to TBL_WAIT_MAX
  // cycles, to measure it and to go on.
  localparam int unsigned TBL_TIMEOUT = ita_ctrl_pkg::TBL_TIMEOUT_CYCLES;
  localparam int unsigned TBL_WAIT_MAX = 60000;
  // The update-time target of the chapter's cycle budget, a quarter of the timeout.
  localparam int unsigned UPD_TARGET = 1024;
  // Lookups back to back after the clear sweep of a +rand_init run.
  localparam int unsigned RAND_INIT_LOOKUPS = 200;
  // Longest wait for the clear sweep after reset: the longer family's sweep and a margin.
  localparam int unsigned INIT_WAIT = ((lpm_init_cycles(
      CFG, 1'b1
  ) > lpm_init_cycles(
      CFG, 1'b0
  )) ? lpm_init_cycles(
      CFG, 1'b1
  ) : lpm_init_cycles(
      CFG, 1'b0
  )) + 1000;

  import "DPI-C" function void ita_tb_exit(int code);

  `include "ita_route_model.sv"
  `include "ita_route_gen.sv"

  string              test_name = "ita_lpm_tb";

  logic               clk;
  logic               rst_n;
  logic               lkp_valid;
  ita_lpm_req_t       lkp;
  logic               rsp_valid;
  ita_lpm_rsp_t       rsp;
  ita_tbl_req_t       tbl_req;
  ita_tbl_rsp_t       tbl_rsp;
  logic         [1:0] ready;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ita_lpm #(
      .CFG(CFG)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_lkp_valid(lkp_valid),
      .i_lkp      (lkp),
      .o_rsp_valid(rsp_valid),
      .o_rsp      (rsp),
      .i_tbl_req  (tbl_req),
      .o_tbl_rsp  (tbl_rsp),
      .o_ready    (ready)
  );

  int    errors = 0;
  string first_miss = "";  // the first capacity figure missed: "<figure> <value>"

  function automatic void fail(string msg);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  longint         cycle = 0;
  ita_route_model model;

  // ------------------------------------------------------------------------------------------
  // The update in progress or last done, for the before-or-after check
  // ------------------------------------------------------------------------------------------

  // The model takes an update when its request is issued; undo puts back the set before it.
  typedef struct {
    bit          valid;
    bit          v6;
    bit [63:0]   prefix;
    int unsigned len;
    bit          had;         // the route was installed before, with old_nh
    int unsigned old_nh;
    bit          is_insert;
    int unsigned new_nh;
    longint      start;
    longint      stop;        // cycle of the response; -1 while in flight
    bit          after_seen;  // a lookup has seen the set after it, where the sets differ
    longint      after_at;    // the first such lookup's cycle
    bit          mixed;       // a later lookup has seen the set before it again
  } update_t;
  update_t upd = '{valid: 1'b0, default: 0};

  function automatic void model_apply(update_t u);
    if (u.is_insert) model.add(u.v6, u.prefix, u.len, u.new_nh);
    else model.remove(u.v6, u.prefix, u.len);
  endfunction

  function automatic void model_undo(update_t u);
    if (u.had) model.add(u.v6, u.prefix, u.len, u.old_nh);
    else model.remove(u.v6, u.prefix, u.len);
  endfunction

  // ------------------------------------------------------------------------------------------
  // Lookups
  // ------------------------------------------------------------------------------------------

  typedef struct {
    longint    cycle;
    bit        v6;
    bit [63:0] key;
    bit        window;  // issued in the measuring window of the accept figure
  } lkp_t;
  lkp_t                   lkp_q                                                             [$];
  int unsigned            lkp_pct = 100;  // chance of a lookup in a cycle
  bit                     lkp_alt = 1'b0;  // instead: a lookup in every other cycle
  bit                     lkp_on = 1'b0;
  int                     lkp_family = -1;  // the family of every lookup, -1: random
  longint unsigned        n_lookups = 0;
  longint unsigned        n_checked = 0;
  longint unsigned        n_hits = 0;
  longint unsigned        n_either = 0;  // responses where the sets before and after differ
  // The update rule: a lookup sees the whole update or none of it, so once one lookup has seen
  // the set after an update, no lookup issued later sees the set before it.
  longint unsigned        n_mixed_lookups = 0;  // lookups that saw the set before too late
  longint unsigned        n_mixed_updates = 0;  // updates with such a lookup
  longint unsigned        n_correct = 0;
  bit                     in_window = 1'b0;
  longint unsigned        n_window = 0;  // lookups issued in the window
  longint unsigned        n_window_correct = 0;  // their correct responses
  // Installed routes, for targeted keys (kept in step with the model).
  bit              [63:0] inst_prefix                                                       [2] [$];
  int unsigned            inst_len                                                          [2] [$];

  function automatic bit [63:0] pick_key(bit v6);
    int unsigned r;
    r = $urandom_range(99);
    if (r < 55 && inst_prefix[v6].size() > 0) begin
      int unsigned i;
      i = $urandom_range(inst_prefix[v6].size() - 1);
      return ita_route_gen::target_addr(v6, inst_prefix[v6][i], inst_len[v6][i]);
    end
    if (r < 80) return ita_route_gen::random_unicast(v6);
    return v6 ? {$urandom(), $urandom()} : {32'h0, $urandom()};
  endfunction

  function automatic string result_s(bit hit, int unsigned nh);
    return hit ? $sformatf("hit nh %0d", nh) : "miss";
  endfunction

  // The response of a lookup against the model: the set now, or the set before the update
  // whose window [start, stop] overlaps the lookup's [cycle, cycle + LATENCY].
  function automatic void check_response(lkp_t l, bit hit, int unsigned nh);
    bit          h_a;
    bit          h_b;
    int unsigned len_a;
    int unsigned nh_a;
    int unsigned len_b;
    int unsigned nh_b;
    bit          overlap;
    bit          match_a;
    bit          match_b;
    h_a = model.lookup(l.v6, l.key, len_a, nh_a);
    h_b = h_a;
    nh_b = nh_a;
    overlap = upd.valid && upd.start <= l.cycle + longint'(LATENCY) &&
        (upd.stop < 0 || upd.stop >= l.cycle);
    if (overlap) begin
      model_undo(upd);
      h_b = model.lookup(l.v6, l.key, len_b, nh_b);
      model_apply(upd);
      if (h_b != h_a || nh_b != nh_a) n_either++;
    end
    n_checked++;
    if (hit) n_hits++;
    match_a = (hit == h_a) && (!hit || nh == nh_a);
    match_b = (hit == h_b) && (!hit || nh == nh_b);
    // Responses come in issue order: a lookup that saw the set before the update after an
    // earlier one saw the set after it read a mix of the update's old and new entries.
    if (overlap && match_a && !match_b && !upd.after_seen) begin
      upd.after_seen = 1'b1;
      upd.after_at   = l.cycle;
    end else if (overlap && match_b && !match_a && upd.after_seen) begin
      n_mixed_lookups++;
      if (!upd.mixed) begin
        upd.mixed = 1'b1;
        n_mixed_updates++;
        if (n_mixed_updates <= 5)
          $display(
              "MIXED %s %s of /%0d %016x: the lookup of %016x (cycle %0d) saw the set %s",
              l.v6 ? "IPv6" : "IPv4",
              upd.is_insert ? "INSERT" : "DELETE",
              upd.len,
              upd.prefix,
              l.key,
              l.cycle,
              $sformatf(
                  "before it, the lookup of cycle %0d the set after it", upd.after_at
              )
          );
      end
    end
    if (match_a || match_b) begin
      n_correct++;
      if (l.window) n_window_correct++;
      return;
    end
    fail($sformatf(
         "%s lookup of %016x (cycle %0d): %s, model %s%s",
         l.v6 ? "IPv6" : "IPv4",
         l.key,
         l.cycle,
         result_s(
             hit, nh
         ),
         result_s(
             h_a, nh_a
         ),
         overlap ? $sformatf(
             " or (before the update) %s", result_s(h_b, nh_b)
         ) : ""
         ));
  endfunction

  // Issue and response check, at every falling edge: the response of the lookup issued
  // LATENCY cycles ago must be there, and nothing else.
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      cycle++;
      if (rsp_valid === 1'b1) begin
        if (lkp_q.size() == 0 || lkp_q[0].cycle + longint'(LATENCY) != cycle) begin
          fail("response without a lookup LATENCY cycles before");
        end else begin
          check_response(lkp_q.pop_front(), rsp.hit, int'(rsp.nexthop));
        end
      end else if (lkp_q.size() > 0 && lkp_q[0].cycle + longint'(LATENCY) <= cycle) begin
        fail($sformatf(
             "no response LATENCY = %0d cycles after the lookup of cycle %0d",
             LATENCY,
             lkp_q[0].cycle
             ));
        void'(lkp_q.pop_front());
      end
      lkp_valid <= 1'b0;
      if (lkp_on && (lkp_alt ? cycle[0] : ($urandom_range(99) < lkp_pct))) begin
        lkp_t l;
        l.cycle  = cycle;
        l.v6     = (lkp_family < 0) ? 1'($urandom_range(1)) : 1'(lkp_family);
        l.key    = pick_key(l.v6);
        l.window = in_window;
        if (in_window) n_window++;
        lkp_q.push_back(l);
        n_lookups++;
        lkp_valid <= 1'b1;
        lkp.ipv6  <= l.v6;
        lkp.key   <= l.key;
      end
    end else begin
      lkp_q.delete();
      lkp_valid <= 1'b0;
    end
  end

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  logic        [TBL_TAG_W-1:0] tag = '0;
  // Request-to-response cycles of the INSERTs and DELETEs so far: the longest, and where.
  int unsigned                 upd_cycles_max = 0;
  string                       upd_cycles_max_at = "-";
  int unsigned                 n_over_timeout = 0;

  task automatic tbl(input ita_table_e table_id, input ita_tbl_op_e op, input logic [127:0] wdata,
                     output ita_tbl_status_e status, output int unsigned index,
                     output logic [127:0] rdata, input logic [TBL_INDEX_W-1:0] req_index = '0);
    int unsigned waited;
    tag = tag + 1'b1;
    @(negedge clk);
    tbl_req.valid    <= 1'b1;
    tbl_req.tag      <= tag;
    tbl_req.table_id <= table_id;
    tbl_req.op       <= op;
    tbl_req.index    <= req_index;
    tbl_req.wdata    <= wdata;
    @(negedge clk);
    tbl_req.valid <= 1'b0;
    waited = 1;
    while (!(tbl_rsp.valid === 1'b1)) begin
      @(negedge clk);
      if (++waited > TBL_WAIT_MAX) begin
        fail($sformatf("%s %s: no response in %0d cycles", table_id.name(), op.name(), TBL_WAIT_MAX
             ));
        status = TBL_ERR_TIMEOUT;
        index  = 0;
        rdata  = '0;
        return;
      end
    end
    if (waited > TBL_TIMEOUT) begin
      n_over_timeout++;
      fail($sformatf(
           "%s %s answered after %0d cycles, past the table timeout of %0d",
           table_id.name(),
           op.name(),
           waited,
           TBL_TIMEOUT
           ));
    end
    if ((op == TBL_OP_INSERT || op == TBL_OP_DELETE) && waited > upd_cycles_max) begin
      upd_cycles_max = waited;
      upd_cycles_max_at = $sformatf(
          "%s %s /%0d, %0d routes installed",
          table_id.name(),
          op.name(),
          wdata[70:64],
          model.size(
              table_id == TBL_ROUTE_V6
          )
      );
    end
    if (tbl_rsp.tag !== tag) fail($sformatf("response tag %0d, request %0d", tbl_rsp.tag, tag));
    status = tbl_rsp.status;
    index  = int'(tbl_rsp.index);
    rdata  = tbl_rsp.rdata;
  endtask

  function automatic logic [127:0] route_bits(bit [63:0] key, int unsigned len, int unsigned nh);
    logic [127:0] w;
    w        = '0;
    w[63:0]  = key;
    w[70:64] = 7'(len);
    w[91:80] = 12'(nh);
    return w;
  endfunction

  function automatic ita_table_e table_of(bit v6);
    return v6 ? TBL_ROUTE_V6 : TBL_ROUTE_V4;
  endfunction

  // Waits until the lookups issued during the last update have left the pipeline, so that
  // each lookup overlaps at most one update.
  task automatic settle();
    repeat (LATENCY + 2) @(negedge clk);
  endtask

  // Inserts a route: the model takes it at the request; TBL_OK keeps it, TBL_ERR_FULL puts
  // the set back. Returns the status; the result index must be the family's route count.
  task automatic insert(input ita_route_gen::route_t r, output ita_tbl_status_e st);
    int unsigned         idx;
    logic        [127:0] rd;
    int unsigned         old_nh;
    int unsigned         l;
    update_t             u;
    u.valid      = 1'b1;
    u.v6         = r.v6;
    u.prefix     = r.prefix;
    u.len        = r.len;
    u.had        = model.exists(r.v6, r.prefix, r.len);
    u.old_nh     = 0;
    u.is_insert  = 1'b1;
    u.new_nh     = r.nexthop;
    u.after_seen = 1'b0;
    u.after_at   = 0;
    u.mixed      = 1'b0;
    if (u.had) u.old_nh = model.routes[r.v6][r.len][ita_route_model::mask(r.v6, r.prefix, r.len)];
    u.start = cycle + 1;
    u.stop  = -1;
    upd     = u;
    model_apply(u);
    tbl(table_of(r.v6), TBL_OP_INSERT, route_bits(r.prefix, r.len, r.nexthop), st, idx, rd);
    upd.stop = cycle;
    if (st == TBL_OK) begin
      if (!u.had) begin
        inst_prefix[r.v6].push_back(r.prefix);
        inst_len[r.v6].push_back(r.len);
      end
      if (idx != model.size(r.v6))
        fail($sformatf("insert: result index %0d, %0d routes installed", idx, model.size(r.v6)));
    end else begin
      model_undo(u);
      upd.valid = 1'b0;
      if (st != TBL_ERR_FULL)
        fail($sformatf("insert /%0d of %s: status %s", r.len, r.v6 ? "IPv6" : "IPv4", st.name()));
    end
    settle();
  endtask

  // Deletes installed route i of a family (its place in inst_*).
  task automatic delete_route(bit v6, int unsigned i);
    ita_tbl_status_e         st;
    int unsigned             idx;
    logic            [127:0] rd;
    update_t                 u;
    u.valid      = 1'b1;
    u.v6         = v6;
    u.prefix     = inst_prefix[v6][i];
    u.len        = inst_len[v6][i];
    u.had        = 1'b1;
    u.old_nh     = model.routes[v6][u.len][u.prefix];
    u.is_insert  = 1'b0;
    u.new_nh     = 0;
    u.after_seen = 1'b0;
    u.after_at   = 0;
    u.mixed      = 1'b0;
    u.start      = cycle + 1;
    u.stop       = -1;
    upd          = u;
    model_apply(u);
    tbl(table_of(v6), TBL_OP_DELETE, route_bits(u.prefix, u.len, 0), st, idx, rd);
    upd.stop = cycle;
    if (st != TBL_OK) begin
      fail($sformatf("delete of installed /%0d %016x: status %s", u.len, u.prefix, st.name()));
      model_undo(u);
      upd.valid = 1'b0;
    end else begin
      inst_prefix[v6].delete(i);
      inst_len[v6].delete(i);
      if (idx != model.size(v6))
        fail($sformatf("delete: result index %0d, %0d routes installed", idx, model.size(v6)));
    end
    settle();
  endtask

  // SEARCH of an installed route (its next hop) and of an absent one (TBL_ERR_MISS); DELETE
  // of an absent one (TBL_ERR_MISS); the range and operation errors.
  task automatic probe_access(bit v6);
    ita_tbl_status_e         st;
    int unsigned             idx;
    logic            [127:0] rd;
    bit              [ 63:0] a;
    int unsigned             l;
    int unsigned             nh;
    int unsigned             w;
    w = ita_route_model::max_len(v6);
    if (inst_prefix[v6].size() > 0) begin
      int unsigned i;
      i = $urandom_range(inst_prefix[v6].size() - 1);
      tbl(table_of(v6), TBL_OP_SEARCH, route_bits(inst_prefix[v6][i], inst_len[v6][i], 0), st, idx,
          rd);
      nh = model.routes[v6][inst_len[v6][i]][inst_prefix[v6][i]];
      if (st != TBL_OK || int'(rd[91:80]) != nh)
        fail($sformatf(
             "search of an installed route: %s, next hop %0d, model %0d", st.name(), rd[91:80], nh
             ));
    end
    // An absent route: a random prefix not installed.
    do begin
      l = $urandom_range(w);
      a = ita_route_model::mask(v6, ita_route_gen::random_unicast(v6), l);
    end while (model.exists(
        v6, a, l
    ));
    tbl(table_of(v6), TBL_OP_SEARCH, route_bits(a, l, 0), st, idx, rd);
    if (st != TBL_ERR_MISS) fail($sformatf("search of an absent route: %s", st.name()));
    tbl(table_of(v6), TBL_OP_DELETE, route_bits(a, l, 0), st, idx, rd);
    if (st != TBL_ERR_MISS) fail($sformatf("delete of an absent route: %s", st.name()));
    tbl(table_of(v6), TBL_OP_INSERT, route_bits(a, w + 1 + $urandom_range(20), 0), st, idx, rd);
    if (st != TBL_ERR_RANGE) fail($sformatf("insert of /%0d: %s", w + 1, st.name()));
    // A next hop past the table, where the 12-bit field can name one.
    if (CFG.next_hops < (1 << NEXTHOP_W)) begin
      tbl(table_of(v6), TBL_OP_INSERT, route_bits(
          a, l, CFG.next_hops + $urandom_range((1 << NEXTHOP_W) - 1 - CFG.next_hops)), st, idx, rd);
      if (st != TBL_ERR_RANGE)
        fail($sformatf("insert with next hop past the table: %s", st.name()));
    end
    tbl(table_of(v6), TBL_OP_WRITE, '0, st, idx, rd);
    if (st != TBL_ERR_OP) fail($sformatf("write: %s", st.name()));
    settle();
  endtask

  // ------------------------------------------------------------------------------------------
  // Abort ("Table access": TBL_OP_ABORT of the control unit after a timeout)
  // ------------------------------------------------------------------------------------------

  // Sends one request pulse.
  task automatic tbl_send(input ita_table_e table_id, input ita_tbl_op_e op,
                          input logic [127:0] wdata, input logic [TBL_TAG_W-1:0] req_tag);
    @(negedge clk);
    tbl_req.valid    <= 1'b1;
    tbl_req.tag      <= req_tag;
    tbl_req.table_id <= table_id;
    tbl_req.op       <= op;
    tbl_req.index    <= '0;
    tbl_req.wdata    <= wdata;
    @(negedge clk);
    tbl_req.valid <= 1'b0;
  endtask

  // Waits up to n cycles for a response; returns whether one came, and counts the responses.
  task automatic tbl_watch(input int unsigned n, output int unsigned got, output ita_tbl_rsp_t r);
    got = 0;
    r   = '0;
    repeat (n) begin
      @(negedge clk);
      if (tbl_rsp.valid === 1'b1) begin
        got++;
        r = tbl_rsp;
      end
    end
  endtask

  // The abort's answer: one response, TBL_OK, the abort's tag, no data, within a few cycles.
  task automatic abort_expect(string what, logic [TBL_TAG_W-1:0] req_tag, int unsigned limit);
    int unsigned  got;
    ita_tbl_rsp_t r;
    tbl_send(TBL_ROUTE_V4, TBL_OP_ABORT, '0, req_tag);
    tbl_watch(limit, got, r);
    if (got != 1 || r.tag !== req_tag || r.status != TBL_OK || r.rdata != '0)
      fail($sformatf(
           "abort %s: %0d responses in %0d cycles (last: tag %0d of %0d, %s, data %0h)",
           what,
           got,
           limit,
           r.tag,
           req_tag,
           r.status.name(),
           r.rdata
           ));
    // Nothing more comes for it.
    tbl_watch(LATENCY + 20, got, r);
    if (got != 0) fail($sformatf("abort %s: %0d further responses", what, got));
  endtask

  // Abort of an idle engine; of an INSERT held during the clear sweep after reset (dropped:
  // the route is not installed); of a SEARCH and an INSERT whose walk waits for the root,
  // which an IPv4 lookup in every cycle holds (dropped; the engine is ready again and the
  // INSERT is not installed).
  task automatic abort_cases();
    ita_route_gen::route_t         r;
    ita_tbl_status_e               st;
    int unsigned                   idx;
    logic                  [127:0] rd;
    int unsigned                   got;
    ita_tbl_rsp_t                  rsp_w;
    r.v6      = 1'b0;
    r.len     = 32;
    r.prefix  = 64'(32'h0a01_0203);
    r.nexthop = 1;
    // Idle.
    tag       = tag + 1'b1;
    abort_expect("while idle", tag, 3);
    // Held during the clear sweep.
    reset_pulse(3);
    tag = tag + 1'b1;
    tbl_send(TBL_ROUTE_V4, TBL_OP_INSERT, route_bits(r.prefix, r.len, r.nexthop), tag);
    tbl_watch(20, got, rsp_w);
    if (got != 0) fail("insert answered during the clear sweep");
    abort_expect("during the clear sweep", tag, 3);
    for (int i = 0; i < INIT_WAIT && ready !== 2'b11; i++) @(negedge clk);
    if (ready !== 2'b11) fail("tables not ready after the abort in the sweep");
    tbl(TBL_ROUTE_V4, TBL_OP_SEARCH, route_bits(r.prefix, r.len, 0), st, idx, rd);
    if (st != TBL_ERR_MISS) fail($sformatf("insert aborted in the sweep: search %s", st.name()));
    // Walks held at the root by IPv4 lookups in every cycle.
    lkp_family = 0;
    lkp_pct    = 100;
    for (int unsigned c = 0; c < 2; c++) begin
      ita_tbl_op_e op;
      op  = c ? TBL_OP_INSERT : TBL_OP_SEARCH;
      tag = tag + 1'b1;
      repeat (LATENCY) @(negedge clk);
      tbl_send(TBL_ROUTE_V4, op, route_bits(r.prefix, r.len, r.nexthop), tag);
      tbl_watch(200, got, rsp_w);
      if (got != 0) fail($sformatf("%s answered while lookups hold the root", op.name()));
      abort_expect($sformatf("of a %s held at the root", op.name()), tag, 6);
    end
    lkp_family = -1;
    lkp_pct    = 30;
    settle();
    tbl(TBL_ROUTE_V4, TBL_OP_SEARCH, route_bits(r.prefix, r.len, 0), st, idx, rd);
    if (st != TBL_ERR_MISS) fail($sformatf("aborted insert: search %s", st.name()));
    insert(r, st);
    if (st != TBL_OK) fail($sformatf("insert after the aborts: %s", st.name()));
    delete_route(1'b0, inst_prefix[0].size() - 1);
    $display("abort cases run: idle, held in the clear sweep, SEARCH and INSERT held at the root");
  endtask

  // ------------------------------------------------------------------------------------------
  // Route sets
  // ------------------------------------------------------------------------------------------

  // Fills a family with a mix until n routes are installed (or the mix has no new route, or
  // 2n + 100 inserts were made); stops at the first TBL_ERR_FULL when stop_full. Returns the
  // routes installed at the first TBL_ERR_FULL (or -1 when none).
  task automatic fill(bit v6, ita_route_gen::mix_e mix, int unsigned n, bit stop_full,
                      output int first_full);
    ita_route_gen g;
    g          = new(mix, CFG.next_hops);
    first_full = -1;
    for (int unsigned i = 0; model.size(v6) < n && i < 2 * n + 100; i++) begin
      ita_route_gen::route_t r;
      ita_tbl_status_e       st;
      if (!g.next(v6, r)) break;
      // A few repeats of installed routes: the next hop is replaced.
      if (inst_prefix[v6].size() > 0 && $urandom_range(99) < 3) begin
        int unsigned k;
        k        = $urandom_range(inst_prefix[v6].size() - 1);
        r.prefix = inst_prefix[v6][k];
        r.len    = inst_len[v6][k];
      end
      insert(r, st);
      if (st == TBL_ERR_FULL && first_full < 0) begin
        first_full = model.size(v6);
        if (stop_full) break;
      end
      if ($urandom_range(99) < 2) probe_access(v6);
    end
  endtask

  // Deletes every installed route of a family in random order; then every node is free again.
  task automatic empty_family(bit v6);
    while (inst_prefix[v6].size() > 0) delete_route(v6, $urandom_range(inst_prefix[v6].size() - 1));
    if (model.size(v6) != 0) fail("model not empty after deleting every route");
    check_free(v6);
  endtask

  // Node reclaim ("Table access", status READ): with no route installed every level below the
  // root has all of its nodes free, exactly the plan's count; a level past the plan is refused.
  task automatic check_free(bit v6);
    ita_tbl_status_e         st;
    int unsigned             idx;
    logic            [127:0] rd;
    for (int unsigned k = 1; k <= lpm_levels(CFG, v6); k++) begin
      tbl(table_of(v6), TBL_OP_READ, '0, st, idx, rd,
          TBL_INDEX_W'((LPM_LEVEL_FREE << TBL_ROUTE_LEVEL_LSB) | k));
      if (k == lpm_levels(CFG, v6)) begin
        if (st != TBL_ERR_RANGE) fail($sformatf("free-node READ past the levels: %s", st.name()));
      end else if (st != TBL_OK || rd != 128'(1 << lpm_node_log2(CFG, v6, k))) begin
        fail($sformatf(
             "%s level %0d after deleting every route: %s, %0d nodes free of %0d",
             v6 ? "IPv6" : "IPv4",
             k,
             st.name(),
             rd,
             1 << lpm_node_log2(
                 CFG, v6, k
             )
             ));
      end
    end
  endtask

  // Fills a family to its configured count with the realistic mix, deletes 90 % of the routes
  // in random order, and fills it to the count again: a table after deletes holds as many
  // routes as a fresh one (the chapter's node merge).
  task automatic refill(bit v6);
    ita_route_gen          g;
    int unsigned           cap;
    int                    first_full;
    ita_route_gen::route_t r;
    ita_tbl_status_e       st;
    cap = v6 ? CFG.ipv6_prefixes : CFG.ipv4_prefixes;
    fill(v6, ita_route_gen::MIX_REALISTIC, cap, 1'b0, first_full);
    if (first_full >= 0) fail($sformatf("refill: first fill refused at %0d routes", first_full));
    while (inst_prefix[v6].size() > cap / 10) begin
      delete_route(v6, $urandom_range(inst_prefix[v6].size() - 1));
    end
    g = new(ita_route_gen::MIX_REALISTIC, CFG.next_hops);
    while (model.size(
        v6
    ) < cap) begin
      if (!g.next(v6, r)) break;
      insert(r, st);
      if (st != TBL_OK) begin
        fail($sformatf(
             "refill: %s at %0d routes after deletes, configured count %0d",
             st.name(),
             model.size(
                 v6
             ),
             cap
             ));
        break;
      end
    end
    $display("%s refill: %0d routes installed again after deleting down to %0d",
             v6 ? "IPv6" : "IPv4", model.size(v6), cap / 10);
    empty_family(v6);
  endtask

  // A host route (or, for nested, the one a bit shorter) of a random address whose root entry
  // (the first lpm_stride(0) key positions) no earlier call gave.
  bit used_root[2][bit [63:0]];

  function automatic bit [63:0] fresh_host(bit v6);
    int unsigned        w;
    int unsigned        e0;
    bit          [63:0] a;
    w  = ita_route_model::max_len(v6);
    e0 = lpm_stride(CFG, v6, 0);
    do a = ita_route_gen::random_unicast(v6); while (used_root[v6].exists(a >> (w - e0)));
    used_root[v6][a>>(w-e0)] = 1'b1;
    return a;
  endfunction

  // One pair sharing every key position but the last: (a, /W) with (a ^ 1, /W) or (a, /W-1).
  // The pair needs one node at every level below the root. Returns both statuses.
  task automatic insert_pair(bit v6, bit [63:0] a, output ita_route_gen::route_t r[2],
                             output ita_tbl_status_e st[2]);
    int unsigned w;
    w = ita_route_model::max_len(v6);
    foreach (r[m]) begin
      r[m].v6      = v6;
      r[m].len     = w;
      r[m].prefix  = a;
      r[m].nexthop = $urandom_range(CFG.next_hops - 1);
    end
    if ($urandom_range(1)) r[1].prefix = a ^ 64'd1;
    else r[1].len = w - 1;
    r[1].prefix = ita_route_model::mask(v6, r[1].prefix, r[1].len);
    foreach (r[m]) insert(r[m], st[m]);
  endtask

  // Chains of pairs up to the deepest levels' node count, one pair more refused, one route of
  // each pair deleted, as many new pairs again.
  task automatic pair_chains(bit v6);
    int unsigned           n;
    ita_route_gen::route_t r   [2];
    ita_tbl_status_e       st  [2];
    ita_route_gen::route_t kept[$];
    n = 1 << lpm_node_log2(CFG, v6, 1);
    for (int unsigned k = 2; k < lpm_levels(CFG, v6); k++) begin
      if ((1 << lpm_node_log2(CFG, v6, k)) < n) n = 1 << lpm_node_log2(CFG, v6, k);
    end
    for (int unsigned p = 0; p < n; p++) begin
      insert_pair(v6, fresh_host(v6), r, st);
      if (st[0] != TBL_OK || st[1] != TBL_OK)
        fail($sformatf("pair %0d of %0d: %s, %s", p, n, st[0].name(), st[1].name()));
      kept.push_back(r[$urandom_range(1)]);
    end
    insert_pair(v6, fresh_host(v6), r, st);
    if (st[0] != TBL_OK || st[1] != TBL_ERR_FULL)
      fail($sformatf(
           "pair beyond the deepest levels' %0d nodes: %s, %s (expected OK, ERR_FULL)",
           n,
           st[0].name(),
           st[1].name()
           ));
    // One route of each pair: the other goes, its chain of nodes is merged up to the root.
    foreach (kept[p]) begin
      foreach (inst_prefix[v6][i]) begin
        if (inst_len[v6][i] == kept[p].len && inst_prefix[v6][i] == kept[p].prefix) begin
          delete_route(v6, i);
          break;
        end
      end
    end
    for (int unsigned p = 0; p < n; p++) begin
      insert_pair(v6, fresh_host(v6), r, st);
      if (st[0] != TBL_OK || st[1] != TBL_OK)
        fail($sformatf("pair %0d of %0d after the deletes: %s, %s", p, n, st[0].name(), st[1].name()
             ));
    end
    $display("%s pair chains: %0d pairs, one more refused, %0d again after the deletes",
             v6 ? "IPv6" : "IPv4", n, n);
    empty_family(v6);
  endtask

  // Capacity for a clustered set: a family filled with a mix up to twice its configured count
  // (stop_full: up to the first TBL_ERR_FULL), with a lookup in every other cycle, then emptied
  // again by deletes. Returns the routes installed at the first TBL_ERR_FULL (the routes
  // installed when none came).
  task automatic capacity(bit v6, ita_route_gen::mix_e mix, int unsigned n, bit stop_full,
                          output int unsigned at_full);
    int first_full;
    bit alt;
    alt     = lkp_alt;
    lkp_alt = 1'b1;
    fill(v6, mix, n, stop_full, first_full);
    at_full = (first_full < 0) ? model.size(v6) : first_full;
    $display("%s %s: %0d routes installed of %0d asked%s", v6 ? "IPv6" : "IPv4", mix.name(),
             model.size(v6), n, (first_full >= 0) ? $sformatf(", first TBL_ERR_FULL at %0d",
                                                              first_full) : "");
    lookup_burst(1000);
    empty_family(v6);
    lkp_alt = alt;
  endtask

  // The update sequencer's longest ranges: a host-route pair gives a node at every level on
  // one path; then a /1 (the short table's longest range, 2^(S - 1) entries) and at each level
  // the shortest prefix internal to that node (one position past the level's first, or past
  // the short table at the root: the most entries to rewrite) are inserted and deleted again,
  // with a lookup in every other cycle.
  task automatic worst_ranges(bit v6);
    ita_route_gen::route_t r   [2];
    ita_tbl_status_e       st  [2];
    bit                    alt;
    int unsigned           b;
    alt     = lkp_alt;
    lkp_alt = 1'b1;
    insert_pair(v6, fresh_host(v6), r, st);
    if (st[0] != TBL_OK || st[1] != TBL_OK)
      fail($sformatf("worst ranges: pair %s, %s", st[0].name(), st[1].name()));
    begin
      ita_route_gen::route_t q;
      ita_tbl_status_e       qs;
      q         = r[0];
      q.len     = 1;
      q.prefix  = ita_route_model::mask(v6, r[0].prefix, q.len);
      q.nexthop = $urandom_range(CFG.next_hops - 1);
      insert(q, qs);
      if (qs != TBL_OK) fail($sformatf("worst ranges: insert /1: %s", qs.name()));
      else delete_route(v6, inst_prefix[v6].size() - 1);
    end
    b = 0;
    for (int unsigned k = 0; k < lpm_levels(CFG, v6); k++) begin
      ita_route_gen::route_t q;
      ita_tbl_status_e       qs;
      q         = r[0];
      q.len     = ((k == 0) ? lpm_short_bits(CFG) : b) + 1;
      q.prefix  = ita_route_model::mask(v6, r[0].prefix, q.len);
      q.nexthop = $urandom_range(CFG.next_hops - 1);
      insert(q, qs);
      if (qs != TBL_OK) fail($sformatf("worst ranges: insert /%0d: %s", q.len, qs.name()));
      else delete_route(v6, inst_prefix[v6].size() - 1);
      b += lpm_stride(CFG, v6, k);
    end
    empty_family(v6);
    // Two such prefixes alone on a new path, Q = (a, b + 1) and P = (a with position b
    // flipped, b + 1): P pushes Q down through every level to the node of level k, fills Q's
    // range there and then rewrites its own; deleting P merges the path back and clears Q's
    // range after the drain.
    b = lpm_stride(CFG, v6, 0);
    for (int unsigned k = 1; k < lpm_levels(CFG, v6); k++) begin
      ita_route_gen::route_t q  [2];
      ita_tbl_status_e       qs;
      int unsigned           w;
      w            = ita_route_model::max_len(v6);
      q[0].v6      = v6;
      q[0].len     = b + 1;
      q[0].prefix  = ita_route_model::mask(v6, fresh_host(v6), q[0].len);
      q[0].nexthop = $urandom_range(CFG.next_hops - 1);
      q[1]         = q[0];
      q[1].prefix  = q[0].prefix ^ (64'd1 << (w - 1 - b));
      foreach (q[m]) begin
        insert(q[m], qs);
        if (qs != TBL_OK) fail($sformatf("worst ranges: pair /%0d: %s", q[m].len, qs.name()));
      end
      empty_family(v6);
      b += lpm_stride(CFG, v6, k);
    end
    $display("%s worst ranges: longest INSERT or DELETE so far %0d cycles (%s)",
             v6 ? "IPv6" : "IPv4", upd_cycles_max, upd_cycles_max_at);
    lkp_alt = alt;
  endtask

  // Lookups only, back to back, for n cycles.
  task automatic lookup_burst(int unsigned n);
    lkp_pct = 100;
    repeat (n) @(negedge clk);
  endtask

  // A reset pulse of hold cycles: every route is gone after it.
  task automatic reset_pulse(int unsigned hold);
    rst_n <= 1'b0;
    repeat (hold) @(negedge clk);
    rst_n <= 1'b1;
    model.clear();
    foreach (inst_prefix[f]) begin
      inst_prefix[f].delete();
      inst_len[f].delete();
    end
    upd.valid = 1'b0;
  endtask

  task automatic do_reset(int unsigned hold);
    reset_pulse(hold);
    // The clear sweep: lookups miss meanwhile (the model is empty); then both tables ready
    // (the chapter: the sweep takes the family's deepest memory, one address per cycle).
    for (int i = 0; i < INIT_WAIT && ready !== 2'b11; i++) @(negedge clk);
    if (ready !== 2'b11) fail($sformatf("tables not ready %0d cycles after reset", INIT_WAIT));
    for (int f = 0; f < 2; f++) check_free(f);
  endtask

  // The run's verdict line and exit code.
  task automatic verdict();
    if (errors == 0) begin
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    end
    if (first_miss != "") $display("FAIL %s: %s (%0d errors)", test_name, first_miss, errors);
    else $display("FAIL %s: %0d errors", test_name, errors);
    ita_tb_exit(1);
  endtask

  // ------------------------------------------------------------------------------------------
  // Main
  // ------------------------------------------------------------------------------------------

  initial begin
    int first_full;
    bit short_run;
    bit rand_init;
    void'($value$plusargs("test_name=%s", test_name));
    short_run = $test$plusargs("short");
    rand_init = $test$plusargs("rand_init");
    model     = new();
    lkp_valid = 1'b0;
    lkp       = '0;
    tbl_req   = '0;
    rst_n     = 1'b0;
    repeat (4) @(negedge clk);
    lkp_on = 1'b1;
    do_reset(2);
    if (rand_init) begin
      lookup_burst(RAND_INIT_LOOKUPS);
      lkp_on = 1'b0;
      settle();
      $display("%0d cycles out of a random initial state, %0d lookups checked", cycle, n_checked);
      if (n_checked == 0) fail("no lookup checked");
      verdict();
    end
    if (!PERF) abort_cases();
    if (!PERF) begin
      ita_route_gen::mix_e mixes[$];
      mixes = '{
          ita_route_gen::MIX_REALISTIC,
          ita_route_gen::MIX_NESTED,
          ita_route_gen::MIX_EXTREMES,
          ita_route_gen::MIX_EVERY_LEN
      };
      if (short_run) mixes = '{ita_route_gen::MIX_REALISTIC};
      // Every mix in both families, at a random size up to the configured count (the
      // realistic mix at the full count once), with lookups meanwhile and back to back.
      foreach (mixes[k]) begin
        for (int f = 0; f < 2; f++) begin
          int unsigned cap;
          int unsigned n;
          cap = f ? CFG.ipv6_prefixes : CFG.ipv4_prefixes;
          n   = (k == 0) ? cap : $urandom_range(cap, 1);
          if (CONFIG_SEL == 0 && k != 0) n = $urandom_range(cap / 4, 1);
          lkp_pct = $urandom_range(60, 10);
          fill(f, mixes[k], n, 1'b0, first_full);
          $display("%s %s: %0d routes installed of %0d asked%s", f ? "IPv6" : "IPv4",
                   mixes[k].name(), model.size(f), n, (first_full >= 0) ? $sformatf
                   (", first TBL_ERR_FULL at %0d", first_full) : "");
          if (k == 0 && first_full >= 0 && first_full < int'(cap))
            fail($sformatf(
                 "realistic mix: TBL_ERR_FULL at %0d routes, capacity %0d", first_full, cap));
          lookup_burst(3000);
          probe_access(f);
          lkp_pct = $urandom_range(60, 10);
          // The next set must fit again after every route is deleted.
          if (!(k == 1 && f == 1)) empty_family(f);
        end
        if (k == 1) begin
          // Reset under lookups with routes installed: every route is gone after it.
          do_reset(3);
          lookup_burst(500);
        end
      end
      // Clustered sets at the configured count, with a lookup in every other cycle: every
      // insert accepted (the capacity holds for any distribution) and every access answered
      // within the table timeout.
      if (!short_run) begin
        int unsigned         at_full;
        ita_route_gen::mix_e kinds   [$];
        bit                  kind_v6 [$];
        kinds = '{ita_route_gen::MIX_SEQ_24, ita_route_gen::MIX_HOSTS, ita_route_gen::MIX_CLUSTER};
        kind_v6 = '{1'b0, 1'b0, 1'b1};
        if (CONFIG_SEL != 0) begin
          kinds = '{
              ita_route_gen::MIX_SEQ_24,
              ita_route_gen::MIX_HOSTS,
              ita_route_gen::MIX_CLUSTER,
              ita_route_gen::MIX_SEQ_24,
              ita_route_gen::MIX_HOSTS,
              ita_route_gen::MIX_CLUSTER
          };
          kind_v6 = '{1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b0};
        end
        foreach (kinds[i]) begin
          int unsigned cap;
          cap = kind_v6[i] ? CFG.ipv6_prefixes : CFG.ipv4_prefixes;
          capacity(kind_v6[i], kinds[i], cap, 1'b1, at_full);
          // A capacity miss is a figure of its own (the known-fail lines of dv/tests.list name
          // it), one error each.
          if (at_full < cap) begin
            string fig;
            fig = $sformatf("lpm_%s_%s_routes_installed", kind_v6[i] ? "v6" : "v4",
                            kinds[i].name().tolower());
            errors++;
            if (first_miss == "") first_miss = $sformatf("%s %0d", fig, at_full);
            $display("FIGURE %s %0d routes target >=%0d FAIL", fig, at_full, cap);
          end
        end
      end
      for (int f = 0; f < 2; f++) worst_ranges(f);
      // Node merge after deletes, with lookups meanwhile. At Edge-switch only the IPv6 family:
      // the IPv4 bound's 2,048 pair chains and its refill take about 30,000 updates (over half
      // an hour of simulation); the same sequencer and plan rules run for IPv4 at Lab-min.
      for (int f = 0; f < 2; f++) begin
        if ((CONFIG_SEL == 0 && f == 0) || short_run) continue;
        lkp_pct = $urandom_range(60, 10);
        refill(f);
        pair_chains(f);
      end
    end else begin
      int unsigned v4_full;
      int unsigned v6_full;
      int unsigned seq24_full;
      int unsigned host_full;
      int unsigned cluster_full;
      real         accept;
      // Each set up to twice the configured count, a lookup in every other cycle, emptied by
      // deletes after its first TBL_ERR_FULL: the realistic mix in both families, consecutive
      // /24s, host routes four per /24, /64s inside one /48.
      worst_ranges(1'b0);
      worst_ranges(1'b1);
      capacity(1'b0, ita_route_gen::MIX_SEQ_24, 2 * CFG.ipv4_prefixes, 1'b1, seq24_full);
      capacity(1'b0, ita_route_gen::MIX_HOSTS, 2 * CFG.ipv4_prefixes, 1'b1, host_full);
      capacity(1'b1, ita_route_gen::MIX_CLUSTER, 2 * CFG.ipv6_prefixes, 1'b1, cluster_full);
      capacity(1'b1, ita_route_gen::MIX_REALISTIC, 2 * CFG.ipv6_prefixes, 1'b1, v6_full);
      // The realistic IPv4 set stays in for the lookup window, with the IPv6 one again.
      lkp_alt = 1'b1;
      fill(1'b0, ita_route_gen::MIX_REALISTIC, 2 * CFG.ipv4_prefixes, 1'b1, first_full);
      v4_full = (first_full < 0) ? model.size(0) : first_full;
      fill(1'b1, ita_route_gen::MIX_REALISTIC, 2 * CFG.ipv6_prefixes, 1'b1, first_full);
      lkp_alt = 1'b0;
      settle();
      // Back-to-back lookups over the full tables: correct responses of the window's lookups
      // per cycle of the window.
      in_window = 1'b1;
      lookup_burst(20000);
      in_window = 1'b0;
      lkp_on    = 1'b0;
      settle();
      accept = real'(n_window_correct) / 20000.0;
      $display("accept window: 20000 cycles, %0d lookups issued, %0d correct responses", n_window,
               n_window_correct);
      $display("FIGURE lpm_lookup_accept_per_cycle %0.3f lookups/cycle target >=1.0 %s", accept,
               (accept >= 1.0) ? "PASS" : "FAIL");
      $display("FIGURE lpm_v4_prefixes_at_first_insert_failure %0d prefixes target >=%0d %s",
               v4_full, CFG.ipv4_prefixes, (v4_full >= CFG.ipv4_prefixes) ? "PASS" : "FAIL");
      $display("FIGURE lpm_v6_prefixes_at_first_insert_failure %0d prefixes target >=%0d %s",
               v6_full, CFG.ipv6_prefixes, (v6_full >= CFG.ipv6_prefixes) ? "PASS" : "FAIL");
      $display("FIGURE lpm_v4_sequential_24_at_first_insert_failure %0d prefixes target >=%0d %s",
               seq24_full, CFG.ipv4_prefixes, (seq24_full >= CFG.ipv4_prefixes) ? "PASS" : "FAIL");
      $display("FIGURE lpm_v4_host_routes_at_first_insert_failure %0d prefixes target >=%0d %s",
               host_full, CFG.ipv4_prefixes, (host_full >= CFG.ipv4_prefixes) ? "PASS" : "FAIL");
      $display("FIGURE lpm_v6_clustered_64_at_first_insert_failure %0d prefixes target >=%0d %s",
               cluster_full, CFG.ipv6_prefixes,
               (cluster_full >= CFG.ipv6_prefixes) ? "PASS" : "FAIL");
      $display("longest update: %0d cycles (%s)", upd_cycles_max, upd_cycles_max_at);
      $display("FIGURE lpm_update_max_cycles %0d cycles target <=%0d %s", upd_cycles_max,
               UPD_TARGET, (upd_cycles_max <= UPD_TARGET) ? "PASS" : "FAIL");
    end
    lkp_on = 1'b0;
    settle();
    $display("longest INSERT or DELETE: %0d cycles (%s); %0d accesses past the table timeout",
             upd_cycles_max, upd_cycles_max_at, n_over_timeout);
    $display(
        "%0d cycles, %0d lookups checked (%0d hits, %0d in an update's window where the sets differ)",
        cycle, n_checked, n_hits, n_either);
    if (n_checked == 0) fail("no lookup checked");
    // The update rule is a figure of its own (a known-fail line can name it), one error; the
    // PERF build measures the figures of make perf only and leaves the check to make test.
    $display("%0d updates seen partly by their lookups (%0d lookups saw the set before too late)",
             n_mixed_updates, n_mixed_lookups);
    if (!PERF) begin
      if (n_mixed_updates != 0) begin
        errors++;
        if (first_miss == "") first_miss = $sformatf("lpm_updates_seen_mixed %0d", n_mixed_updates);
      end
      $display("FIGURE lpm_updates_seen_mixed %0d updates target <=0 %s", n_mixed_updates,
               (n_mixed_updates == 0) ? "PASS" : "FAIL");
    end
    verdict();
  end
endmodule
