// ita_test_acl: the ternary ACL stage against the reference model (ita_acl_model; ACL
// chapter). In each key mode (IPv4 key with every rule index, then, after a reset, the IPv6 key
// with half): random range checkers, sixteen action profiles (permit, deny, trap, mirror to a
// MAC port and to the CPU port, egress queue), and rules derived from sample frames of the
// traffic with random masks per field, so that several rules of different priority match the
// same frames, plus random rules that seldom match. Random traffic on every MAC port is then
// checked frame by frame (parse result, decision, delivery) and by the counters. While it runs,
// one rule is rewritten back and forth between two versions of the same deny action, A (L4
// destination port P, any source) and B (L4 source port S, any destination), under frames of
// two classes: both (destination P and source S: every version denies them) and neither
// (destination and source chunks that only a half-written rule could match: A's source chunks
// with B's destination chunks). The model holds the rule as A throughout, which is exact for
// both classes. At the end every rule's hit counter (frames and bytes, TBL_ACL_COUNTER) is read
// and compared with the model's count over the frames the block saw; every packet's matched
// rule at the resolver (bound probe) is compared with the model's as its decision is checked.
// Profiles with the DSCP rewrite make the packet editor rewrite the DSCP of their forwards: the
// scoreboard compares every delivered frame with the model's edited frame (the model's editor
// is checked against scapy's frames by ita_edit_model_tb).
class ita_test_acl extends ita_test_base;
  localparam int unsigned HOT_REWRITES = 5;  // A-to-B-to-A rounds of the hot rule per key mode
  int unsigned        per_port;
  int unsigned        n_rules_written;
  int unsigned        hot_rule;
  logic        [15:0] hot_p;
  logic        [15:0] hot_s;
  int unsigned        n_rewrites;
  int unsigned        n_hot_both;
  int unsigned        n_hot_neither;
  int unsigned        n_cnt_checked;
  int unsigned        n_cnt_mismatch;
  bit                 stop_hot;
  ita_acl_cfg         acl;

  function new(ita_env env, int unsigned per_port, string name = "acl");
    super.new(name, env);
    this.per_port   = per_port;
    acl             = new(env);
    // Lab-min's run takes about 220,000 core cycles (seed 1): its watchdog at 800,000 ends a
    // run whose control accesses stop being answered within minutes, not hours.
    max_core_cycles = (env.np > 4) ? 12000000 : 800000;
  endfunction

  // ------------------------------------------------------------------------------------------
  // Register and table access, kept in step with the model
  // ------------------------------------------------------------------------------------------

  // Through ita_acl_cfg, which keeps the model in step.
  task automatic acl_ctrl(bit enable, bit ipv6);
    acl.ctrl(enable, ipv6);
  endtask

  task automatic wait_ready();
    acl.wait_ready();
  endtask

  task automatic tbl_write(int unsigned r, int unsigned word, logic [127:0] d,
                           output ita_pkg::ita_tbl_status_e st);
    acl.tbl_write(r, word, d, st);
  endtask

  task automatic rule_write(int unsigned r, bit v, bit [367:0] value, bit [367:0] mask,
                            int unsigned prof, bit to_model = 1'b1);
    acl.rule_write(r, v, value, mask, prof, to_model);
  endtask

  // Reads a rule back and compares it with what was written.
  task automatic rule_check(int unsigned r);
    logic                     [  1:0] resp;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    bit                       [383:0] got_v;
    bit                       [383:0] got_m;
    for (int unsigned w = 0; w <= 6; w++) begin
      // A read waits out the update of the last rule written (TBL_ERR_BUSY).
      for (int attempt = 0; attempt < 50; attempt++) begin
        env.regs.tbl(ita_pkg::TBL_ACL_RULE, ita_pkg::TBL_OP_READ, 24'(r * 8 + w), '0, 0, 4, 1'b0,
                     resp, st, ri, rd);
        if (st != ita_pkg::TBL_ERR_BUSY) break;
        cycles(300);
      end
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("ACL rule %0d read: %s", r, st.name()));
      if (w == 0 && (rd[0] != env.model.acl.valid[r] || rd[7:4] != 4'(env.model.acl.prof_idx[r])))
        ita_log::error($sformatf("ACL rule %0d word 0 reads 0x%0h", r, rd));
      if (w >= 1 && w <= 3) got_v[128*(w-1)+:128] = rd;
      if (w >= 4) got_m[128*(w-4)+:128] = rd;
    end
    if (got_v[367:0] != env.model.acl.value[r] || got_m[367:0] != env.model.acl.mask[r])
      ita_log::error($sformatf("ACL rule %0d reads back other value or mask", r));
  endtask

  // ------------------------------------------------------------------------------------------
  // Rules
  // ------------------------------------------------------------------------------------------

  // Field widths of the key, from bit 0 (the chapter's "Key" table).
  function automatic void fields(bit ipv6, ref int unsigned w[$]);
    int unsigned aw;
    aw = ipv6 ? 128 : 32;
    w  = '{4, 12, 16, aw, aw, 8, 8, 8, 16, 16, 8, 8};
  endfunction

  // A mask that takes each field whole, as a prefix, or not at all.
  function automatic bit [367:0] random_mask(bit ipv6);
    int unsigned         w   [$];
    int unsigned         pos;
    bit          [367:0] m;
    fields(ipv6, w);
    m   = '0;
    pos = 0;
    foreach (w[i]) begin
      int unsigned c;
      c = $urandom_range(9);
      for (int unsigned b = 0; b < w[i]; b++) begin
        if (c < 2) m[pos+b] = 1'b1;
        else if (c < 4 && b >= w[i] / 2) m[pos+b] = 1'b1;
        else if (c == 4 && i == 11) m[pos+b] = $urandom_range(3) == 0;
      end
      pos += w[i];
    end
    return m;
  endfunction

  task automatic setup_mode(bit ipv6);
    int unsigned nr;
    int unsigned np;
    ita_frame    samples[$];
    np = env.np;
    nr = ipv6 ? env.cfg.acl_rules / 2 : env.cfg.acl_rules;
    wait_ready();
    acl_ctrl(1'b0, ipv6);
    // Range checkers: random bounds on a random port field.
    begin
      logic [7:0] sel;
      sel = 8'($urandom());
      env.regs.wr(A_ACL_RANGE_SEL, 32'(sel));
      env.model.acl.range_dst = sel;
      for (int unsigned n = 0; n < 8; n++) begin
        logic [15:0] lo;
        logic [15:0] hi;
        lo = 16'($urandom());
        hi = lo + 16'($urandom_range(20000));
        env.regs.wr(A_ACL_RANGE + 16'(4 * n), {hi, lo});
        env.model.acl.range_lo[n] = lo;
        env.model.acl.range_hi[n] = hi;
      end
    end
    // Profiles: 0 permit, 1 deny, 2 trap, 3 mirror, 4 queue, 5 mirror and queue, 6 trap with
    // modifiers (ignored), 7 kind 3 (permit); 8 permit with the DSCP rewrite (and a random
    // queue), 9 to 11 random with the DSCP rewrite (their forwards' copies leave with the new
    // DSCP, a mirror copy without); the rest random.
    for (int unsigned p = 0; p < 16; p++) begin
      bit [13:0] a;
      a = '0;
      unique case (p)
        0:         a = '0;
        1:         a[1:0] = 2'd1;
        2:         a[1:0] = 2'd2;
        3:         a[2] = 1'b1;
        4:         a[6:3] = {3'($urandom()), 1'b1};
        5:         a[6:2] = {3'($urandom()), 2'b11};
        6:         a = {8'h00, 3'($urandom()), 1'b1, 1'b1, 2'd2};
        7:         a[1:0] = 2'd3;
        8:         a = {6'($urandom()), 1'b1, 3'($urandom()), 1'($urandom()), 3'b000};
        9, 10, 11: a = {6'($urandom()), 1'b1, 7'($urandom())};
        default:   a = {8'h00, 6'($urandom())};
      endcase
      acl.profile(p, a);
    end
    // Mirror destination: a MAC port, or the CPU port in the second mode.
    env.regs.wr(A_MIRROR_CTRL, {23'h0, 1'b1, 1'b0, 3'd0, 4'(ipv6 ? np : 1)});
    env.model.mc.mirror_enable = 1'b1;
    env.model.mc.mirror_port   = ipv6 ? np : 1;
    env.model.mc.mirror_queue  = 0;
    // Rules: derived from sample frames with random masks (overlapping, several per frame),
    // and random ones; indices spread over the whole table, the last one included.
    for (int unsigned i = 0; i < 8; i++) samples.push_back(env.seq[i%np].next());
    n_rules_written = 0;
    // Rules 0 and 1: the DSCP rewrite (profile 8) of every IPv4 frame of port 1 and every IPv6
    // frame of port 2 (the ingress port and one flag of the key), so that rewrites happen
    // whatever the random rules match.
    for (int unsigned r = 0; r < 2; r++) begin
      bit          [367:0] v;
      bit          [367:0] m;
      int unsigned         fpos;
      fpos        = 4 + 12 + 16 + 2 * (ipv6 ? 128 : 32) + 8 + 8;
      v           = '0;
      m           = '0;
      v[3:0]      = 4'((r + 1) % np);
      m[3:0]      = 4'hF;
      v[fpos+1+r] = 1'b1;  // flag 1 IPv4, flag 2 IPv6
      m[fpos+1+r] = 1'b1;
      rule_write(r, 1'b1, v, m, 8);
      n_rules_written++;
    end
    for (int unsigned r = 2; r < nr; r++) begin
      bit write;
      write = (nr <= 32) || (r % (nr / 32) == 0) || (r == nr - 1) || ($urandom_range(15) == 0);
      if (write && r != hot_rule) begin
        ita_pkg::ita_parse_result_t         pr;
        ita_pkg::ita_inject_meta_t          meta;
        ita_frame                           f;
        bit                         [367:0] k;
        bit                         [367:0] m;
        int unsigned                        prof;
        meta           = '0;
        f              = samples[$urandom_range(samples.size()-1)];
        pr             = ita_parse_model::parse(f.data, $urandom_range(np - 1), meta);
        pr.l4_src_port = $urandom_range(3) == 0 ? pr.l4_src_port : 16'($urandom());
        k              = env.model.acl.key(pr);
        m              = random_mask(ipv6);
        if ($urandom_range(4) == 0)
          k = {
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom(),
            $urandom()
          };
        // Every third rule takes a DSCP-rewrite profile, so that matching forwards are edited.
        prof = (n_rules_written % 3 == 0) ? 8 + $urandom_range(3) : $urandom_range(15);
        rule_write(r, $urandom_range(7) != 0, k & m, m, prof);
        n_rules_written++;
      end
    end
    // The hot rule starts as version A.
    hot_write(1'b0);
    for (int unsigned i = 0; i < 4; i++) rule_check($urandom_range(nr - 1));
    rule_check(hot_rule);
    acl_ctrl(1'b1, ipv6);
  endtask

  // ------------------------------------------------------------------------------------------
  // The rule rewritten under traffic
  // ------------------------------------------------------------------------------------------

  function automatic int unsigned l4_pos(bit ipv6, int unsigned field);
    return 4 + 12 + 16 + 2 * (ipv6 ? 128 : 32) + 8 + 8 + 8 + (field == 1 ? 16 : 0);
  endfunction

  // Version A: L4 destination port P (field 1); version B: L4 source port S (field 0). Both
  // also require UDP (flag bit 4) and deny (profile 1).
  task automatic hot_write(bit version_b);
    bit          [367:0] v;
    bit          [367:0] m;
    bit                  ipv6;
    int unsigned         fpos;
    ipv6      = env.model.acl.ipv6;
    v         = '0;
    m         = '0;
    fpos      = 4 + 12 + 16 + 2 * (ipv6 ? 128 : 32) + 8 + 8;
    v[fpos+4] = 1'b1;
    m[fpos+4] = 1'b1;
    if (version_b) begin
      v[l4_pos(ipv6, 0)+:16] = hot_s;
      m[l4_pos(ipv6, 0)+:16] = '1;
    end else begin
      v[l4_pos(ipv6, 1)+:16] = hot_p;
      m[l4_pos(ipv6, 1)+:16] = '1;
    end
    // The model keeps version A: exact for the frames this test sends to the rule.
    rule_write(hot_rule, 1'b1, v, m, 1, !version_b);
  endtask

  // A UDP frame of port p with the given L4 ports (source, destination).
  function automatic ita_frame hot_frame(int unsigned p, logic [15:0] sport, logic [15:0] dport);
    ita_frame                   f;
    ita_pkg::ita_parse_result_t pr;
    ita_pkg::ita_inject_meta_t  meta;
    int unsigned                o;
    bit                         save;
    save                = env.seq[p].ipv4_udp;
    env.seq[p].ipv4_udp = 1'b1;
    f                   = env.seq[p].next();
    env.seq[p].ipv4_udp = save;
    meta                = '0;
    pr                  = ita_parse_model::parse(f.data, p, meta);
    o                   = pr.hdr_offset[ita_pkg::PRES_UDP];
    f.data[o]           = sport[15:8];
    f.data[o+1]         = sport[7:0];
    f.data[o+2]         = dport[15:8];
    f.data[o+3]         = dport[7:0];
    return f;
  endfunction

  task automatic hot_traffic();
    // Small destination chunks and large source chunks: a half-written rule (new chunks below
    // the entry being rewritten, old ones above) would take them for A's or B's.
    logic [15:0] n_d;
    logic [15:0] n_s;
    n_d = 16'h0001;
    n_s = 16'hFFFF;
    while (!stop_hot) begin
      if ($urandom_range(1) == 0) begin
        env.ports[0].send(hot_frame(0, hot_s, hot_p));
        n_hot_both++;
      end else begin
        env.ports[0].send(hot_frame(0, n_s, n_d));
        n_hot_neither++;
      end
      cycles(16 + $urandom_range(16));
    end
  endtask

  // Rewrites the hot rule HOT_REWRITES times (ending on version A, which the model holds), then
  // ends the hot traffic.
  task automatic hot_rewrites();
    bit b;
    b = 1'b0;
    for (int unsigned i = 0; i < 2 * HOT_REWRITES; i++) begin
      b = !b;
      hot_write(b);
      n_rewrites++;
    end
    stop_hot = 1'b1;
  endtask

  // ------------------------------------------------------------------------------------------
  // Counters
  // ------------------------------------------------------------------------------------------

  // The model's hit counts (frames, bytes) per rule over the frames the block saw; returns the
  // number of rules of the key mode.
  function automatic int unsigned expected_hits(bit ipv6, ref longint unsigned exp_f[int unsigned],
                                                ref longint unsigned exp_b[int unsigned]);
    exp_f.delete();
    exp_b.delete();
    foreach (env.verdicts[i]) begin
      ita_expect e;
      e = env.verdicts[i];
      if (e.blk_seen && e.acl_rule >= 0) begin
        exp_f[e.acl_rule] = (exp_f.exists(e.acl_rule) ? exp_f[e.acl_rule] : 0) + 1;
        exp_b[e.acl_rule] = (exp_b.exists(e.acl_rule) ? exp_b[e.acl_rule] : 0) + e.in.len();
      end
    end
    return ipv6 ? env.cfg.acl_rules / 2 : env.cfg.acl_rules;
  endfunction

  // One rule's hit counters through the table access (acl_driver: through the driver).
  virtual task read_counter(int unsigned r, output longint unsigned frames,
                            output longint unsigned bytes, output ita_pkg::ita_tbl_status_e st);
    logic [  1:0] resp;
    logic [ 23:0] ri;
    logic [127:0] rd;
    env.regs.tbl(ita_pkg::TBL_ACL_COUNTER, ita_pkg::TBL_OP_READ, 24'(r), '0, 0, 4, 1'b0, resp, st,
                 ri, rd);
    frames = rd[63:0];
    bytes  = rd[127:64];
  endtask

  // Every written or hit rule's counters and one in eight of the others against the model.
  task automatic check_hit_counters(bit ipv6);
    longint unsigned exp_f[int unsigned];
    longint unsigned exp_b[int unsigned];
    int unsigned     nr;
    nr = expected_hits(ipv6, exp_f, exp_b);
    for (int unsigned r = 0; r < nr; r++) begin
      ita_pkg::ita_tbl_status_e st;
      longint unsigned          ef;
      longint unsigned          eb;
      longint unsigned          f;
      longint unsigned          b;
      if (!exp_f.exists(r) && !env.model.acl.valid.exists(r) && $urandom_range(7) != 0) continue;
      ef = exp_f.exists(r) ? exp_f[r] : 0;
      eb = exp_b.exists(r) ? exp_b[r] : 0;
      read_counter(r, f, b, st);
      n_cnt_checked++;
      if (st != ita_pkg::TBL_OK || f != ef || b != eb) begin
        n_cnt_mismatch++;
        ita_log::error($sformatf(
                       "ACL rule %0d hit counter: status %s, %0d frames %0d bytes, model %0d %0d",
                       r,
                       st.name(),
                       f,
                       b,
                       ef,
                       eb
                       ));
      end
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Body
  // ------------------------------------------------------------------------------------------

  task automatic run_mode(bit ipv6);
    int unsigned nr;
    nr       = ipv6 ? env.cfg.acl_rules / 2 : env.cfg.acl_rules;
    hot_rule = $urandom_range(nr - 1, nr / 2);
    hot_p    = 16'h5A5A;
    hot_s    = 16'hA5C3;
    env.install_stations(4, 2);
    // The rule set-up and the hit counter reads run on an idle block: the port clocks stop
    // meanwhile (the AXI4-Lite master keeps its random delays).
    env.port_clocks_stop();
    setup_mode(ipv6);
    env.port_clocks_run();
    stop_hot = 1'b0;
    for (int unsigned p = 0; p < env.np; p++) env.send_random(p, per_port);
    fork
      hot_traffic();
      hot_rewrites();
    join
    env.drain();
    env.port_clocks_stop();
    check_hit_counters(ipv6);
    // Mirror copies and the hot traffic oversubscribe some egress ports: frames lost to
    // admission or a full buffer are accounted by their drop counters (not a strict run).
    env.check_counters(1'b0, 1'b0);
    env.port_clocks_run();
    if (env.model.edit.n_dscp == 0) ita_log::error("check did not run: no DSCP rewrite");
    ita_log::info($sformatf(
                  "acl mode %s: %0d rules written, %0d rewrites of rule %0d, %0d both / %0d neither frames, %0d lookups, %0d DSCP rewrites",
                  ipv6 ? "IPv6" : "IPv4",
                  n_rules_written,
                  n_rewrites,
                  hot_rule,
                  n_hot_both,
                  n_hot_neither,
                  env.model.acl.n_lookups,
                  env.model.edit.n_dscp
                  ));
  endtask

  virtual task body();
    run_mode(1'b0);
    if (n_rewrites < 2) ita_log::error("check did not run: the hot rule was not rewritten");
    env.apply_reset();
    run_mode(1'b1);
    begin
      longint unsigned miss;
      miss = env.n_acl_mismatch + env.n_bus_mismatch + n_cnt_mismatch;
      if (env.n_acl_checked == 0) ita_log::error("check did not run: no ACL result compared");
      figure("acl_rule_mismatches", $sformatf("%0d", miss), "mismatches", "0",
             miss == 0 && n_cnt_checked > 0 && env.n_acl_checked > 0);
    end
  endtask
endclass
