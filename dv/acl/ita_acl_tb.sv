// ita_acl_tb: unit testbench of the ternary ACL stage (ita_acl), written from the ACL chapter
// ("Key", "Structure", "Lookup pipeline", "Rule updates"). Expected results come from the
// reference model's ACL part (ita_acl_model: key of a parse result, lowest valid rule whose
// value equals the key under its mask, the rule's profile).
// Per key mode (IPv4 key, then after a reset the IPv6 key): random range checkers and profiles;
// rules written through TBL_ACL_RULE from the keys of a pool of parse results with byte masks
// (several rules of different priority match one pool entry), random bits outside the mask, one
// in five with a random value, one in eight invalid; every word of every written rule read
// back; lookups of pool entries, pool entries with one byte changed and random parse results
// (bypassed injections included) at a random rate and back to back: each result exactly five
// cycles after its parse result, hit, rule and action equal to the model's. Rules rewritten
// under traffic: a hot rule alternates between a version that matches the hot parse result and
// one that does not, with different profiles, while the hot parse result is looked up in most
// cycles; a lookup during the update must see the old rule with its old profile or the new one
// with its new profile, and once one has seen the new rule every later one must (monotonic).
// Mirror fields: MIRROR_CTRL's enable and port (every port number, past the CPU port too) and
// the ports' enables change at random between lookups; every result must carry the port and
// rule 10's mirror-port condition as they were at its parse result (cycle A). Hit counters:
// the testbench commits each hit as the resolver does (the model's rule, the frame length,
// one cycle after the result; one in sixteen left out as a packet cut by a port reset), and
// after each mode's run every rule's TBL_ACL_COUNTER must equal the count of the commits; the
// last rule of the mode is a whole-key rule of its own parse result, so that it is hit.
// Parameters: CONFIG_SEL (0 Edge-switch: chunk memories, 1 Lab-min: direct compare).
// Plusargs: +test_name=<name>.
`timescale 1ps / 1ps
module ita_acl_tb #(
    parameter int unsigned CONFIG_SEL = 1
);
  import ita_pkg::*;
  import ita_acl_pkg::*;
  import ita_env_pkg::ita_acl_model;

  import "DPI-C" function void ita_tb_exit(int code);

  localparam ita_cfg_t CFG = ita_cfg_get(ita_config_e'(CONFIG_SEL));
  localparam int unsigned R4 = acl_rules4(CFG);
  localparam int unsigned NA = ita_num_all_ports(CFG);
  localparam int unsigned LATENCY = 5;
  localparam int unsigned POOL = 8;
  localparam int unsigned TBL_WAIT = 64;
  localparam int unsigned BUSY_WAIT = 100000;  // an update under traffic at Edge-switch
  localparam int unsigned PR_W = $bits(ita_parse_result_t);
  localparam int unsigned CPU_PORT = ita_cpu_port(CFG);

  string                      test_name = "ita_acl_tb";
  int unsigned                errors = 0;
  longint unsigned            n_checked = 0;
  longint unsigned            n_hits = 0;
  longint unsigned            n_window = 0;
  longint unsigned            n_mirror_ok = 0;
  longint unsigned            n_commits = 0;

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       in_valid = 1'b0;
  ita_parse_result_t          in_parse = '0;
  ita_acl_cfg_t               acl_cfg = '0;
  ita_port_cfg_t     [NA-1:0] port_cfg = '0;
  ita_mcast_cfg_t             mcast_cfg = '0;
  ita_acl_status_t            status;
  logic                       res_valid;
  ita_acl_result_t            res;
  ita_tbl_req_t               tbl_req = '0;
  ita_tbl_rsp_t               tbl_rsp;
  logic                       hit_valid = 1'b0;
  logic              [   8:0] hit_rule = '0;
  ita_len_t                   hit_bytes = '0;

  always #800 clk = !clk;

  ita_acl #(
      .CFG(CFG)
  ) dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_valid    (in_valid),
      .i_parse    (in_parse),
      .i_cfg      (acl_cfg),
      .i_port_cfg (port_cfg),
      .i_mcast_cfg(mcast_cfg),
      .o_status   (status),
      .o_res_valid(res_valid),
      .o_res      (res),
      .i_hit_valid(hit_valid),
      .i_hit_rule (hit_rule[ACL_RULE_W-1:0]),
      .i_hit_bytes(hit_bytes),
      .i_tbl_req  (tbl_req),
      .o_tbl_rsp  (tbl_rsp)
  );

  // ------------------------------------------------------------------------------------------
  // Models: m_old holds the rules before the update under way, m_new after it
  // ------------------------------------------------------------------------------------------

  ita_acl_model      m_old;
  ita_acl_model      m_new;
  ita_parse_result_t pool      [POOL];
  ita_parse_result_t hot_pr;
  ita_parse_result_t last_pr;
  // Expected hit counters: the commits of this mode (frames, bytes) per rule.
  longint unsigned   exp_frames[int unsigned];
  longint unsigned   exp_bytes [int unsigned];

  typedef struct {
    longint unsigned step;
    int unsigned     tag;
    int              rule_a;       // expected rule (-1 miss), old rules
    logic [13:0]     act_a;
    int              rule_b;       // new rules (equal to a outside an update)
    logic [13:0]     act_b;
    bit              window;       // issued while an update ran
    int unsigned     window_id;
    logic            mirror_ok;    // rule 10's mirror-port condition at cycle A
    ita_port_t       mirror_port;
    ita_len_t        frame_len;
  } exp_t;

  exp_t            expq                                                              [$];
  longint unsigned step_n = 0;
  int unsigned     tag_n = 0;
  int unsigned     tbl_tag = 0;
  bit              in_window = 1'b0;
  int unsigned     window_id = 0;
  int unsigned     seen_new_id = 0;  // last window whose new rule was seen (0: none)
  int unsigned     lookup_pct = 50;
  bit              hot_only = 1'b0;

  function void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR %s: step %0d: %s", test_name, step_n, msg);
  endfunction

  // A hang (clear sweep, update or table access that does not end) ends the run at once.
  function void fatal(string msg);
    fail(msg);
    $display("FAIL %s: %0d errors, stopped: %s", test_name, errors, msg);
    ita_tb_exit(1);
    $finish;
  endfunction

  function automatic ita_parse_result_t random_pr();
    logic              [PR_W-1:0] b;
    ita_parse_result_t            pr;
    for (int unsigned i = 0; i < (PR_W + 31) / 32; i++) b = {b, 32'($urandom)};
    pr = ita_parse_result_t'(b);
    // Mostly not a bypassed injection, so that most parse results are looked up.
    if ($urandom_range(0, 7) != 0) pr.inject.bypass = 1'b0;
    return pr;
  endfunction

  function automatic logic [13:0] action_of(ita_acl_model m, int rule);
    if (rule < 0) return '0;
    return m.profile[m.prof_idx[rule]];
  endfunction

  // ------------------------------------------------------------------------------------------
  // One cycle: results checked, a lookup offered or not
  // ------------------------------------------------------------------------------------------

  // One hit commit in the next cycle (at most one a cycle, as from the resolver's register);
  // one in sixteen is left out, as for a packet cut by a port reset, and not counted.
  function automatic void commit(int rule, ita_len_t len);
    if ($urandom_range(0, 15) == 0) return;
    hit_valid = 1'b1;
    hit_rule  = 9'(rule);
    hit_bytes = len;
    n_commits++;
    exp_frames[rule] = (exp_frames.exists(rule) ? exp_frames[rule] : 0) + 1;
    exp_bytes[rule]  = (exp_bytes.exists(rule) ? exp_bytes[rule] : 0) + longint'(len);
  endfunction

  // Rule 10's mirror-port condition (action resolver chapter): MIRROR_CTRL.enable, the port
  // at most the CPU port, and that port enabled.
  function automatic logic mirror_cond();
    if (!mcast_cfg.mirror_enable || int'(mcast_cfg.mirror_port) > int'(CPU_PORT)) return 1'b0;
    return port_cfg[int'(mcast_cfg.mirror_port)].enable;
  endfunction

  // Between lookups, now and then: MIRROR_CTRL's enable or port, or one port's enable.
  function automatic void mirror_churn();
    int unsigned pick;
    pick = $urandom_range(0, 15);
    unique case (pick)
      0:       mcast_cfg.mirror_enable = !mcast_cfg.mirror_enable;
      1:       mcast_cfg.mirror_port = ita_port_t'($urandom_range(0, 2 ** PORT_W - 1));
      2:       mcast_cfg.mirror_port = ita_port_t'($urandom_range(0, CPU_PORT));
      3:       port_cfg[$urandom_range(0, NA-1)].enable = 1'($urandom);
      default: ;
    endcase
  endfunction

  task automatic check_result();
    exp_t e;
    bit   ok_a;
    bit   ok_b;
    if (!res_valid) return;
    if (expq.size() == 0) begin
      fail("result without a parse result");
      return;
    end
    e = expq.pop_front();
    n_checked++;
    if (step_n != e.step + LATENCY) begin
      fail($sformatf(
           "result of tag %0d after %0d cycles, expected %0d", e.tag, step_n - e.step, LATENCY));
    end
    if (int'(res.tag) != int'(e.tag)) fail($sformatf("tag %0d, expected %0d", res.tag, e.tag));
    ok_a = (res.hit == (e.rule_a >= 0)) && (int'(res.rule) == ((e.rule_a < 0) ? 0 : e.rule_a))
        && (14'(res.action) == e.act_a);
    ok_b = (res.hit == (e.rule_b >= 0)) && (int'(res.rule) == ((e.rule_b < 0) ? 0 : e.rule_b))
        && (14'(res.action) == e.act_b);
    if (res.hit) n_hits++;
    if (res.mirror_ok != e.mirror_ok || res.mirror_port != e.mirror_port) begin
      fail($sformatf(
           "tag %0d: mirror_ok %0b mirror_port %0d, expected %0b %0d",
           e.tag,
           res.mirror_ok,
           res.mirror_port,
           e.mirror_ok,
           e.mirror_port
           ));
    end
    if (e.mirror_ok) n_mirror_ok++;
    // The hit the resolver would commit: the model's rule that the result agreed with.
    if (ok_a && e.rule_a >= 0) commit(e.rule_a, e.frame_len);
    else if (!ok_a && ok_b && e.window && e.rule_b >= 0) commit(e.rule_b, e.frame_len);
    if (!e.window) begin
      if (!ok_a) begin
        fail($sformatf(
             "tag %0d: hit %0b rule %0d action %h, model rule %0d action %h",
             e.tag,
             res.hit,
             res.rule,
             res.action,
             e.rule_a,
             e.act_a
             ));
      end
    end else begin
      n_window++;
      if (!ok_a && !ok_b) begin
        fail($sformatf(
             {
               "tag %0d under update: hit %0b rule %0d action %h, model old rule %0d ",
               "action %h, new rule %0d action %h"
             },
             e.tag,
             res.hit,
             res.rule,
             res.action,
             e.rule_a,
             e.act_a,
             e.rule_b,
             e.act_b
             ));
      end else if (ok_b && !ok_a) begin
        seen_new_id = e.window_id;
      end else if (ok_a && !ok_b && (seen_new_id == e.window_id)) begin
        fail($sformatf("tag %0d under update: the old rule after the new one was seen", e.tag));
      end
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    step_n++;
    hit_valid = 1'b0;
    check_result();
    in_valid = 1'b0;
    mirror_churn();
    if (rst_n && ($urandom_range(1, 100) <= lookup_pct)) begin
      exp_t              e;
      ita_parse_result_t pr;
      int unsigned       pick;
      pick = $urandom_range(0, 9);
      if (hot_only || pick < 3) begin
        pr = hot_pr;
      end else if (pick == 9 && $urandom_range(0, 1) == 0) begin
        pr = last_pr;
      end else if (pick < 6) begin
        pr = pool[$urandom_range(0, POOL-1)];
      end else if (pick < 8) begin
        logic [PR_W-1:0] b;
        pr                                  = pool[$urandom_range(0, POOL-1)];
        b                                   = PR_W'(pr);
        b[$urandom_range(0, PR_W/8-1)*8+:8] = 8'($urandom);
        pr                                  = ita_parse_result_t'(b);
      end else begin
        pr = random_pr();
      end
      pr.tag        = ita_pkt_tag_t'(tag_n);
      e.step        = step_n;
      e.tag         = 32'(pr.tag);
      e.rule_a      = m_old.lookup(pr);
      e.act_a       = action_of(m_old, e.rule_a);
      e.rule_b      = m_new.lookup(pr);
      e.act_b       = action_of(m_new, e.rule_b);
      e.window      = in_window;
      e.window_id   = window_id;
      e.mirror_ok   = mirror_cond();
      e.mirror_port = mcast_cfg.mirror_port;
      e.frame_len   = pr.frame_len;
      expq.push_back(e);
      tag_n++;
      in_valid = 1'b1;
      in_parse = pr;
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Table access
  // ------------------------------------------------------------------------------------------

  task automatic tbl(ita_tbl_op_e op, int unsigned index, logic [TBL_DATA_W-1:0] wdata,
                     output ita_tbl_rsp_t rsp, input ita_table_e table_id = TBL_ACL_RULE);
    int unsigned t;
    tbl_tag++;
    step();
    tbl_req          = '0;
    tbl_req.valid    = 1'b1;
    tbl_req.tag      = TBL_TAG_W'(tbl_tag);
    tbl_req.table_id = table_id;
    tbl_req.op       = op;
    tbl_req.index    = TBL_INDEX_W'(index);
    tbl_req.wdata    = wdata;
    step();
    tbl_req.valid = 1'b0;
    for (t = 0; t < TBL_WAIT && !tbl_rsp.valid; t++) step();
    if (!tbl_rsp.valid) begin
      fatal($sformatf("table access op %0d index %0d not answered", op, index));
      rsp = '0;
      return;
    end
    rsp = tbl_rsp;
    if (int'(rsp.tag) != int'(TBL_TAG_W'(tbl_tag))) fail("table response with another tag");
  endtask

  // Direct compare: the update ends two cycles after its answer, three with the IPv6 key
  // (chapter, "Rule updates"), whatever the traffic.
  task automatic wait_idle();
    int unsigned t;
    for (t = 0; t < BUSY_WAIT && status.busy; t++) step();
    if (status.busy) fatal("update did not end");
    if (acl_direct(CFG) && (t > (acl_cfg.ipv6_key ? 3 : 2))) begin
      fail($sformatf("direct compare: update busy for %0d cycles after its answer", t));
    end
  endtask

  // Writes rule r (words 1 to 6 staged, then word 0) and updates m_new; m_old follows once the
  // update has ended, and the lookups issued meanwhile accept either.
  task automatic write_rule(int unsigned r, bit v, logic [ACL_KEY6_W-1:0] val,
                            logic [ACL_KEY6_W-1:0] msk, int unsigned p);
    ita_tbl_rsp_t                    rsp;
    logic         [3*TBL_DATA_W-1:0] vw;
    logic         [3*TBL_DATA_W-1:0] mw;
    vw = (3 * TBL_DATA_W)'(val);
    mw = (3 * TBL_DATA_W)'(msk);
    for (int unsigned w = 1; w <= 6; w++) begin
      tbl(TBL_OP_WRITE, r * 8 + w,
          (w <= 3) ? vw[(w-1)*TBL_DATA_W+:TBL_DATA_W] : mw[(w-4)*TBL_DATA_W+:TBL_DATA_W], rsp);
      if (rsp.status != TBL_OK) fail($sformatf("rule %0d word %0d: status %0d", r, w, rsp.status));
    end
    window_id++;
    in_window = 1'b1;
    m_new.set_rule(r, v, val, msk, p);
    tbl(TBL_OP_WRITE, r * 8, TBL_DATA_W'({p[3:0], 3'd0, v}), rsp);
    if (rsp.status != TBL_OK) fail($sformatf("rule %0d commit: status %0d", r, rsp.status));
    wait_idle();
    m_old.set_rule(r, v, val, msk, p);
    in_window = 1'b0;
  endtask

  task automatic read_back(int unsigned r);
    ita_tbl_rsp_t                    rsp;
    logic         [3*TBL_DATA_W-1:0] vw;
    logic         [3*TBL_DATA_W-1:0] mw;
    logic         [  TBL_DATA_W-1:0] exp_w;
    vw = (3 * TBL_DATA_W)'(m_new.value[r]);
    mw = (3 * TBL_DATA_W)'(m_new.mask[r]);
    for (int unsigned w = 0; w <= 6; w++) begin
      tbl(TBL_OP_READ, r * 8 + w, '0, rsp);
      if (w == 0) exp_w = TBL_DATA_W'({4'(m_new.prof_idx[r]), 3'd0, m_new.valid[r]});
      else exp_w = (w <= 3) ? vw[(w-1)*TBL_DATA_W+:TBL_DATA_W] : mw[(w-4)*TBL_DATA_W+:TBL_DATA_W];
      if (rsp.status != TBL_OK || rsp.rdata != exp_w) begin
        fail($sformatf(
             "rule %0d word %0d read: status %0d data %h, expected %h",
             r,
             w,
             rsp.status,
             rsp.rdata,
             exp_w
             ));
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Rules
  // ------------------------------------------------------------------------------------------

  // A rule from pool entry's key with byte masks, random bits outside the mask.
  function automatic void make_rule(ita_parse_result_t pr, output logic [ACL_KEY6_W-1:0] val,
                                    output logic [ACL_KEY6_W-1:0] msk);
    logic        [ACL_KEY6_W-1:0] k;
    logic        [ACL_KEY6_W-1:0] junk;
    int unsigned                  kw;
    kw = m_new.ipv6 ? ACL_KEY6_W : ACL_KEY4_W;
    k  = m_new.key(pr);
    for (int unsigned i = 0; i < ACL_KEY6_W / 8; i++) begin
      msk[i*8+:8]  = ($urandom_range(0, 3) == 0) ? 8'hFF : 8'h00;
      junk[i*8+:8] = 8'($urandom);
    end
    // Sometimes a partial byte (a prefix of it).
    if ($urandom_range(0, 1) == 0) msk[$urandom_range(0, kw-1)] = 1'b0;
    val = (k & msk) | (junk & ~msk);
    if ($urandom_range(0, 4) == 0) val = junk;
    for (int unsigned b = kw; b < ACL_KEY6_W; b++) begin
      val[b] = 1'b0;
      msk[b] = 1'b0;
    end
  endfunction

  // Every rule's TBL_ACL_COUNTER (index 0 to R4-1 in both modes: the IPv6 key's rules W and up
  // are never hit) against the commits; returns the number of rules with a count.
  task automatic check_counters(output int unsigned n_counted);
    ita_tbl_rsp_t    rsp;
    longint unsigned ef;
    longint unsigned eb;
    n_counted = 0;
    for (int unsigned r = 0; r < R4; r++) begin
      ef = exp_frames.exists(r) ? exp_frames[r] : 0;
      eb = exp_bytes.exists(r) ? exp_bytes[r] : 0;
      if (ef != 0) n_counted++;
      tbl(TBL_OP_READ, r, '0, rsp, TBL_ACL_COUNTER);
      if (rsp.status != TBL_OK || rsp.rdata[63:0] != ef || rsp.rdata[127:64] != eb) begin
        fail($sformatf(
             "rule %0d counter: status %0d frames %0d bytes %0d, expected %0d %0d",
             r,
             rsp.status,
             rsp.rdata[63:0],
             rsp.rdata[127:64],
             ef,
             eb
             ));
      end
    end
  endtask

  task automatic run_mode(bit ipv6, int unsigned n_rewrites);
    int unsigned                  n_counted;
    int unsigned                  n_rules;
    int unsigned                  hot;
    int unsigned                  hot_prof  [2];
    logic        [ACL_KEY6_W-1:0] val;
    logic        [ACL_KEY6_W-1:0] msk;
    logic        [ACL_KEY6_W-1:0] hot_val   [2];
    logic        [ACL_KEY6_W-1:0] hot_msk;
    logic        [ACL_KEY6_W-1:0] hot_key;
    int unsigned                  rules     [$];
    int unsigned                  kw;

    // Reset with the mode's configuration (the key mode changes with every rule invalid).
    rst_n    = 1'b0;
    in_valid = 1'b0;
    expq.delete();
    exp_frames.delete();
    exp_bytes.delete();
    n_commits               = 0;
    n_mirror_ok             = 0;
    mcast_cfg.mirror_enable = 1'b1;
    mcast_cfg.mirror_port   = ita_port_t'($urandom_range(0, CPU_PORT));
    m_old.reset();
    m_new.reset();
    acl_cfg           = '0;
    acl_cfg.enable    = 1'b1;
    acl_cfg.ipv6_key  = ipv6;
    acl_cfg.range_dst = 8'($urandom);
    for (int unsigned n = 0; n < ACL_RANGES; n++) begin
      acl_cfg.range_lo[n] = 16'($urandom);
      acl_cfg.range_hi[n] = ($urandom_range(0, 3) == 0) ? 16'($urandom) :
          acl_cfg.range_lo[n] + 16'($urandom_range(0, 4000));
    end
    for (int unsigned n = 0; n < ACL_PROFILES; n++)
      acl_cfg.profile[n] = ita_acl_action_t'(14'($urandom));
    foreach (m_old.range_lo[n]) begin
      m_old.range_lo[n] = acl_cfg.range_lo[n];
      m_old.range_hi[n] = acl_cfg.range_hi[n];
      m_new.range_lo[n] = acl_cfg.range_lo[n];
      m_new.range_hi[n] = acl_cfg.range_hi[n];
    end
    foreach (m_old.profile[n]) begin
      m_old.profile[n] = 14'(acl_cfg.profile[n]);
      m_new.profile[n] = 14'(acl_cfg.profile[n]);
    end
    m_old.range_dst = acl_cfg.range_dst;
    m_new.range_dst = acl_cfg.range_dst;
    m_old.enable    = 1'b1;
    m_new.enable    = 1'b1;
    m_old.ipv6      = ipv6;
    m_new.ipv6      = ipv6;
    for (int unsigned i = 0; i < POOL; i++) pool[i] = random_pr();
    for (int unsigned i = 0; i < POOL; i++) pool[i].inject.bypass = 1'b0;
    hot_pr                = pool[0];
    last_pr               = random_pr();
    last_pr.inject.bypass = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    begin
      int unsigned t;
      for (t = 0; t < 20000 && !status.ready; t++) step();
      if (!status.ready) fatal("clear sweep did not end");
    end
    n_rules = ipv6 ? R4 / 2 : R4;
    kw      = ipv6 ? ACL_KEY6_W : ACL_KEY4_W;

    // Rules: every one in Lab-min; at Edge-switch 40 spread over the table, the last included.
    for (int unsigned r = 0; r < n_rules; r++) begin
      if (n_rules <= 64 || r == n_rules - 1 || $urandom_range(0, n_rules - 1) < 40)
        rules.push_back(r);
    end
    lookup_pct = 50;
    foreach (rules[i]) begin
      if (rules[i] == n_rules - 1) begin
        // The last rule: the whole key of its own parse result, which no lower rule matches.
        for (int unsigned t = 0; t < 100 && m_new.lookup(last_pr) >= 0; t++) begin
          last_pr               = random_pr();
          last_pr.inject.bypass = 1'b0;
        end
        if (m_new.lookup(last_pr) >= 0) fail("no parse result for the last rule alone");
        val = m_new.key(last_pr);
        msk = '0;
        for (int unsigned b = 0; b < kw; b++) msk[b] = 1'b1;
        write_rule(rules[i], 1'b1, val, msk, $urandom_range(0, 15));
      end else begin
        make_rule(pool[$urandom_range(0, POOL-1)], val, msk);
        write_rule(rules[i], $urandom_range(0, 7) != 0, val, msk, $urandom_range(0, 15));
      end
    end
    foreach (rules[i]) read_back(rules[i]);

    // Lookups at a random rate, then back to back.
    lookup_pct = 60;
    repeat (2000) step();
    lookup_pct = 100;
    repeat (2000) step();

    // The hot rule: version 0 matches the hot parse result, version 1 has one masked bit
    // flipped; different profiles. The hot rule is a rule of the first quarter, so that it
    // takes priority over most others.
    hot     = rules[$urandom_range(0, (rules.size()-1)/4)];
    hot_key = m_new.key(hot_pr);
    make_rule(hot_pr, hot_val[0], hot_msk);
    hot_msk[0]    = 1'b1;  // the port field: always a bit to flip
    hot_val[0]    = (hot_key & hot_msk) | (hot_val[0] & ~hot_msk);
    hot_val[1]    = hot_val[0];
    hot_val[1][0] = !hot_val[0][0];
    hot_prof[0]   = $urandom_range(0, 7);
    hot_prof[1]   = hot_prof[0];
    for (int unsigned n = 8; n < ACL_PROFILES; n++) begin
      if (acl_cfg.profile[n] != acl_cfg.profile[hot_prof[0]]) hot_prof[1] = n;
    end
    if (hot_prof[1] == hot_prof[0]) fail("no two different profiles");
    // Direct compare: a lookup in every cycle, the update takes its cycles all the same.
    lookup_pct = acl_direct(CFG) ? 100 : 50;
    hot_only   = 1'b1;
    for (int unsigned n = 0; n < n_rewrites; n++) begin
      write_rule(hot, 1'b1, hot_val[n%2], hot_msk, hot_prof[n%2]);
      repeat ($urandom_range(0, 20)) step();
    end
    hot_only = 1'b0;
    read_back(hot);
    // Other rules rewritten under traffic of every kind.
    lookup_pct = 70;
    repeat (n_rewrites) begin
      int unsigned r;
      r = rules[$urandom_range(0, rules.size()-1)];
      make_rule(pool[$urandom_range(0, POOL-1)], val, msk);
      write_rule(r, $urandom_range(0, 7) != 0, val, msk, $urandom_range(0, 15));
    end
    repeat (LATENCY + 2) step();
    lookup_pct = 0;
    repeat (LATENCY + 2) step();
    if (expq.size() != 0) fail($sformatf("%0d parse results without a result", expq.size()));
    // The last commits have passed the counter bank (a few cycles).
    repeat (8) step();
    check_counters(n_counted);
    if (!exp_frames.exists(n_rules - 1)) fail("check did not run: the last rule was not hit");
    if (n_mirror_ok == 0 || n_mirror_ok == n_checked)
      fail("check did not run: the mirror-port condition did not change");
    $display("%s",
             $sformatf(
                 {"%s: %s key: %0d rules written, %0d results checked, %0d hits, %0d under ",
                  "update, %0d with the mirror-port condition, %0d commits over %0d rules counted"
                   }, test_name, ipv6 ? "IPv6" : "IPv4", rules.size(), n_checked, n_hits, n_window,
                   n_mirror_ok, n_commits, n_counted));
    n_checked = 0;
    n_hits    = 0;
    n_window  = 0;
  endtask

  initial begin
    if ($value$plusargs("test_name=%s", test_name)) begin
    end
    m_old = new(CFG);
    m_new = new(CFG);
    for (int unsigned p = 0; p < NA; p++) port_cfg[p].enable = 1'b1;
    run_mode(1'b0, (R4 <= 64) ? 10 : 4);
    run_mode(1'b1, (R4 <= 64) ? 10 : 4);
    if (errors == 0) begin
      $display("PASS %s", test_name);
      ita_tb_exit(0);
    end else begin
      $display("FAIL %s: %0d errors", test_name, errors);
      ita_tb_exit(1);
    end
    $finish;
  end

  // Watchdog.
  initial begin
    #(64'd1600 * 64'd3000000);
    $display("FAIL %s: watchdog", test_name);
    ita_tb_exit(1);
    $finish;
  end

endmodule
