// ita_test_acl_driver: the ternary ACL set up and read by the software driver (sw/ita_driver.c)
// through DPI-C (ita_sw_port), in each key mode (IPv4 key, then after a reset the IPv6 key).
// ita_acl_profile_set writes the sixteen profiles (permit, deny, trap, queue with DSCP rewrite,
// mirror, kind 3, random), each read back by ita_acl_profile_get and by the register itself
// against the field layout of the register reference; out-of-range arguments are ITA_ERR_ARG.
// ita_acl_config sets ACL_CTRL (read back), ita_acl_wait_idle waits for the clear sweep and
// every update, and ita_acl_rule_write installs the rules: one per frame class of the scapy
// frames (dv/tests/cases/acl_driver.hex: deny, trap, queue and DSCP, mirror; whole fields or a
// prefix of the key), an invalid rule that would take every frame, rules derived from random
// frames with random masks, and at the mode's last rule a catch-all of the mode's IP version;
// each rule is read back by ita_acl_rule_read against what was written. Every frame of the
// file is sent twice on its ingress port and checked against the model (decision, matched
// rule at the resolver, delivered frames); then ita_acl_counter_read reads the hit counters
// (frames and bytes) of every written or hit rule and of one in eight of the others against
// the model's count over the frames the block saw (acl's check_hit_counters), and a read past
// the rules must end TBL_ERR_RANGE. Plusargs: +ACL_CASES=<file>.
class ita_test_acl_driver extends ita_test_acl;
  localparam int unsigned ROUNDS = 2;  // sends of every frame per key mode
  string        cases_path;
  ita_vlan_case cases           [$];
  int unsigned  n_drv_calls;
  int unsigned  n_drv_errors;
  int unsigned  n_rules_checked;
  int unsigned  n_last_hits;
  int unsigned  written         [$];

  function new(ita_env env);
    super.new(env, 0, "acl_driver");
    cases_path = "dv/tests/cases/acl_driver.hex";
    if ($value$plusargs("ACL_CASES=%s", cases_path)) begin
    end
    max_core_cycles = 2000000;
  endfunction

  // One driver call that must return ITA_OK.
  task automatic drv(input int fn, input int a0 = 0, input int a1 = 0, input int a2 = 0,
                     input int a3 = 0, input string what = "");
    int rc;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, 0, rc);
    n_drv_calls++;
    if (rc != ita_sw_port::ITA_OK) begin
      n_drv_errors++;
      ita_log::error($sformatf("driver %s: %s (%0d)", what, ita_sw_rc_name(rc), rc));
    end
  endtask

  // A driver call that must fail with ITA_ERR_ARG (-5).
  task automatic drv_refused(input int fn, input int a0, input int a1, input int a2, input int a3,
                             input string what);
    int rc;
    ita_sw_port::call(env, fn, a0, a1, a2, a3, 0, rc);
    n_drv_calls++;
    if (rc != -5) begin
      n_drv_errors++;
      ita_log::error($sformatf("driver %s: %0d, expected ITA_ERR_ARG", what, rc));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Profiles and control
  // ------------------------------------------------------------------------------------------

  // ACL_PROFILE[n] by the register reference: kind 1:0, mirror 2, queue_set 3, egress_queue
  // 6:4, dscp_set 7, dscp 13:8.
  function automatic bit [13:0] profile_bits(int unsigned kind, bit mirror, bit queue_set,
                                             int unsigned queue, bit dscp_set, int unsigned dscp);
    return {6'(dscp), dscp_set, 3'(queue), queue_set, mirror, 2'(kind)};
  endfunction

  task automatic set_profile(int unsigned n, int unsigned kind, bit mirror, bit queue_set,
                             int unsigned queue, bit dscp_set, int unsigned dscp);
    bit   [13:0] a;
    logic [31:0] v;
    int          flags;
    a     = profile_bits(kind, mirror, queue_set, queue, dscp_set, dscp);
    flags = int'(mirror) | (int'(queue_set) << 1) | (int'(dscp_set) << 2);
    drv(ita_sw_port::SW_ACL_PROFILE_SET, n, kind, flags, int'(queue) | (int'(dscp) << 8), $sformatf(
        "ita_acl_profile_set %0d", n));
    env.model.acl.profile[n] = a;
    env.regs.rd(A_ACL_PROFILE + 16'(4 * n), v);
    if (v != 32'(a)) begin
      ita_log::error($sformatf("ACL_PROFILE[%0d] reads 0x%04h, expected 0x%04h", n, v, a));
    end
    drv(ita_sw_port::SW_ACL_PROFILE_GET, n, .what("ita_acl_profile_get"));
    if (ita_sw_out(
            0
        ) != kind || ita_sw_out(
            1
        ) != flags || ita_sw_out(
            2
        ) != (int'(queue) | (int'(dscp) << 8))) begin
      ita_log::error($sformatf(
                     "ita_acl_profile_get %0d: kind %0d flags %0d queue/DSCP 0x%0h",
                     n,
                     ita_sw_out(
                         0
                     ),
                     ita_sw_out(
                         1
                     ),
                     ita_sw_out(
                         2
                     )
                     ));
    end
  endtask

  task automatic set_ctrl(bit enable, bit ipv6);
    logic [31:0] v;
    drv(ita_sw_port::SW_ACL_CONFIG, enable, ipv6, .what("ita_acl_config"));
    env.model.acl.enable = enable;
    env.model.acl.ipv6   = ipv6;
    env.regs.rd(A_ACL_CTRL, v);
    if (v != {30'h0, ipv6, enable}) ita_log::error($sformatf("ACL_CTRL reads 0x%0h", v));
  endtask

  // ------------------------------------------------------------------------------------------
  // Rules
  // ------------------------------------------------------------------------------------------

  // Bit position of field f of the key and its width (the chapter's "Key" table).
  function automatic void field_at(bit ipv6, int unsigned f, output int unsigned pos,
                                   output int unsigned width);
    int unsigned w[$];
    fields(ipv6, w);
    pos = 0;
    for (int unsigned i = 0; i < f; i++) pos += w[i];
    width = w[f];
  endfunction

  // The top n bits of field f (all of it with n 0).
  function automatic bit [367:0] field_mask(bit ipv6, int unsigned f, int unsigned n = 0);
    bit          [367:0] m;
    int unsigned         pos;
    int unsigned         width;
    field_at(ipv6, f, pos, width);
    if (n == 0) n = width;
    m = '0;
    for (int unsigned b = width - n; b < width; b++) m[pos+b] = 1'b1;
    return m;
  endfunction

  // Flag bit b of the key (flags field, 7).
  function automatic bit [367:0] flag_mask(bit ipv6, int unsigned b);
    int unsigned         pos;
    int unsigned         width;
    bit          [367:0] m;
    field_at(ipv6, 7, pos, width);
    m        = '0;
    m[pos+b] = 1'b1;
    return m;
  endfunction

  // The model's key of case c as the block parses it on its ingress port.
  function automatic bit [367:0] case_key(ita_vlan_case c);
    ita_pkg::ita_parse_result_t pr;
    ita_pkg::ita_inject_meta_t  meta;
    meta = '0;
    pr   = ita_parse_model::parse(c.in, c.in_port, meta);
    return env.model.acl.key(pr);
  endfunction

  function automatic ita_vlan_case first_of(string name);
    foreach (cases[i]) if (cases[i].name == name) return cases[i];
    ita_log::error($sformatf("ACL cases: no case of class %s", name));
    return cases[0];
  endfunction

  // Writes rule r through ita_acl_rule_write (value and mask words first) into the model.
  task automatic drv_rule(int unsigned r, bit v, bit [367:0] value, bit [367:0] mask,
                          int unsigned prof);
    bit [383:0] vw;
    bit [383:0] mw;
    vw = 384'(value);
    mw = 384'(mask);
    for (int k = 0; k < 12; k++) begin
      ita_sw_acl_word(k, int'(vw[32*k+:32]));
      ita_sw_acl_word(12 + k, int'(mw[32*k+:32]));
    end
    drv(ita_sw_port::SW_ACL_RULE_WRITE, r, v, prof, 200, $sformatf("ita_acl_rule_write %0d", r));
    if (ita_sw_out(1) != ita_pkg::TBL_OK) begin
      ita_log::error($sformatf("ita_acl_rule_write %0d: status %0d", r, ita_sw_out(1)));
    end
    env.model.acl.set_rule(r, v, value, mask, prof);
    written.push_back(r);
  endtask

  // Reads rule r back through ita_acl_rule_read (after the update: ita_acl_wait_idle).
  task automatic drv_rule_check(int unsigned r);
    bit [383:0] got_v;
    bit [383:0] got_m;
    drv(ita_sw_port::SW_ACL_WAIT_IDLE, 1000, .what("ita_acl_wait_idle"));
    drv(ita_sw_port::SW_ACL_RULE_READ, r, .what($sformatf("ita_acl_rule_read %0d", r)));
    if (ita_sw_out(
            1
        ) != ita_pkg::TBL_OK || ita_sw_out(
            0
        ) != int'(env.model.acl.valid[r]) || ita_sw_out(
            2
        ) != int'(env.model.acl.prof_idx[r])) begin
      ita_log::error($sformatf(
                     "ita_acl_rule_read %0d: status %0d valid %0d profile %0d",
                     r,
                     ita_sw_out(
                         1
                     ),
                     ita_sw_out(
                         0
                     ),
                     ita_sw_out(
                         2
                     )
                     ));
    end
    for (int k = 0; k < 12; k++) begin
      got_v[32*k+:32] = 32'(ita_sw_acl_read_word(k));
      got_m[32*k+:32] = 32'(ita_sw_acl_read_word(12 + k));
    end
    if (got_v[367:0] != env.model.acl.value[r] || got_m[367:0] != env.model.acl.mask[r]) begin
      ita_log::error($sformatf("ita_acl_rule_read %0d: other value or mask", r));
    end
    n_rules_checked++;
  endtask

  task automatic setup_driver_mode(bit ipv6);
    int unsigned          nr;
    int unsigned          np;
    bit           [367:0] m;
    ita_vlan_case         c;
    np = env.np;
    nr = ipv6 ? env.cfg.acl_rules / 2 : env.cfg.acl_rules;
    written.delete();
    drv(ita_sw_port::SW_INIT, .what("ita_init"));
    drv(ita_sw_port::SW_ACL_WAIT_IDLE, 1000, .what("ita_acl_wait_idle"));
    set_ctrl(1'b0, ipv6);
    // Profiles: 0 permit, 1 deny, 2 trap, 3 queue and DSCP rewrite, 4 mirror, 5 kind 3 with a
    // queue, the rest random.
    set_profile(0, 0, 0, 0, 0, 0, 0);
    set_profile(1, 1, 0, 0, 0, 0, 0);
    set_profile(2, 2, 0, 0, 0, 0, 0);
    set_profile(3, 0, 0, 1, $urandom_range(7), 1, $urandom_range(1, 63));
    set_profile(4, 0, 1, 0, 0, 0, 0);
    set_profile(5, 3, 0, 1, $urandom_range(7), 0, 0);
    for (int unsigned n = 6; n < 16; n++) begin
      set_profile(n, $urandom_range(3), 1'($urandom), 1'($urandom), $urandom_range(7), 1'($urandom),
                  $urandom_range(63));
    end
    drv_refused(ita_sw_port::SW_ACL_PROFILE_SET, 16, 0, 0, 0, "ita_acl_profile_set 16");
    drv_refused(ita_sw_port::SW_ACL_PROFILE_SET, 3, 0, 4, 64 << 8, "ita_acl_profile_set DSCP 64");
    drv_refused(ita_sw_port::SW_ACL_PROFILE_SET, 3, 0, 2, 8, "ita_acl_profile_set queue 8");
    // Mirror destination: a MAC port, or the CPU port with the IPv6 key.
    drv(ita_sw_port::SW_MIRROR_CONFIG, 1, ipv6 ? np : 1, 0, 0, "ita_mirror_config");
    env.model.mc.mirror_enable = 1'b1;
    env.model.mc.mirror_port   = ipv6 ? np : 1;
    env.model.mc.mirror_queue  = 0;
    // Class rules.
    c                          = first_of(ipv6 ? "v6_deny" : "udp_deny");
    m                          = flag_mask(ipv6, 4) | field_mask(ipv6, 9);
    drv_rule(0, 1'b1, case_key(c) & m, m, 1);
    c = first_of("tcp_trap");
    m = field_mask(ipv6, 5) | field_mask(ipv6, 9);
    drv_rule(1, 1'b1, case_key(c) & m, m, 2);
    c = first_of(ipv6 ? "v6_qos" : "qos");
    m = flag_mask(ipv6, ipv6 ? 2 : 1) | field_mask(ipv6, 4, ipv6 ? 64 : 24);
    drv_rule(2, 1'b1, case_key(c) & m, m, 3);
    c = first_of("mirror");
    m = field_mask(ipv6, 0) | field_mask(ipv6, 8);
    drv_rule(3, 1'b1, case_key(c) & m, m, 4);
    // Invalid: its empty mask would take every frame.
    drv_rule(4, 1'b0, '0, '0, 1);
    // Random rules from random frames, each with its frame's L4 source port (one frame class
    // at most), random profiles, one in eight invalid; every index of Lab-min, eight at
    // Edge-switch.
    for (int unsigned r = 5; r < nr - 1; r++) begin
      if (nr <= 32 || r < 8 || $urandom_range(nr - 1) < 5) begin
        c = cases[$urandom_range(cases.size()-1)];
        m = random_mask(ipv6) | field_mask(ipv6, 8);
        drv_rule(r, $urandom_range(7) != 0, case_key(c) & m, m, $urandom_range(15));
      end
    end
    // The last rule: every frame of the mode's IP version, permit.
    m = flag_mask(ipv6, ipv6 ? 2 : 1);
    drv_rule(nr - 1, 1'b1, m, m, 0);
    foreach (written[i]) drv_rule_check(written[i]);
    set_ctrl(1'b1, ipv6);
  endtask

  // ------------------------------------------------------------------------------------------
  // Counters through the driver
  // ------------------------------------------------------------------------------------------

  virtual task read_counter(int unsigned r, output longint unsigned frames,
                            output longint unsigned bytes, output ita_pkg::ita_tbl_status_e st);
    drv(ita_sw_port::SW_ACL_COUNTER_READ, r, .what($sformatf("ita_acl_counter_read %0d", r)));
    frames = {32'(ita_sw_out(1)), 32'(ita_sw_out(0))};
    bytes  = {32'(ita_sw_out(3)), 32'(ita_sw_out(2))};
    st     = ita_pkg::ita_tbl_status_e'(ita_sw_out(4));
  endtask

  // The hit counters through the driver (read_counter), then a read past the rules.
  task automatic drv_counters(bit ipv6);
    longint unsigned exp_f[int unsigned];
    longint unsigned exp_b[int unsigned];
    int unsigned     nr;
    int              rc;
    nr = expected_hits(ipv6, exp_f, exp_b);
    n_last_hits += exp_f.exists(nr - 1) ? exp_f[nr-1] : 0;
    ita_log::info($sformatf(
                  "acl_driver mode %s: %0d rules hit, rule 0 %0d frames, the last rule %0d frames",
                  ipv6 ? "IPv6" : "IPv4",
                  exp_f.size(),
                  exp_f.exists(
                      0
                  ) ? exp_f[0] : 0,
                  exp_f.exists(
                      nr - 1
                  ) ? exp_f[nr-1] : 0
                  ));
    if (!exp_f.exists(0) || !exp_f.exists(nr - 1))
      ita_log::error("check did not run: the first or the last rule was not hit");
    check_hit_counters(ipv6);
    // Past the rules: TBL_ERR_RANGE (the driver's ITA_ERR_TBL_RANGE).
    ita_sw_port::call(env, ita_sw_port::SW_ACL_COUNTER_READ, env.cfg.acl_rules, 0, 0, 0, 0, rc);
    if (ita_sw_out(4) != ita_pkg::TBL_ERR_RANGE || rc != -11) begin
      ita_log::error(
          $sformatf(
          "ita_acl_counter_read %0d: rc %0d status %0d", env.cfg.acl_rules, rc, ita_sw_out(4)));
    end
  endtask

  // ------------------------------------------------------------------------------------------
  // Body
  // ------------------------------------------------------------------------------------------

  task automatic run_driver_mode(bit ipv6);
    env.install_stations(1, 0);
    env.port_clocks_stop();
    setup_driver_mode(ipv6);
    env.port_clocks_run();
    for (int unsigned k = 0; k < ROUNDS; k++) begin
      foreach (cases[i]) begin
        ita_frame f;
        f      = new();
        f.data = cases[i].in;
        f.port = cases[i].in_port;
        f.desc = cases[i].name;
        env.ports[f.port].send(f);
        cycles(20 + $urandom_range(40));
      end
    end
    env.drain();
    env.port_clocks_stop();
    drv_counters(ipv6);
    env.check_counters(1'b0, 1'b0);
    env.port_clocks_run();
    ita_log::info($sformatf(
                  "acl_driver mode %s: %0d rules written, %0d frames, %0d lookups",
                  ipv6 ? "IPv6" : "IPv4",
                  written.size(),
                  ROUNDS * cases.size(),
                  env.model.acl.n_lookups
                  ));
  endtask

  virtual task body();
    string msg;
    int    count;
    count = ita_vlan_case::load(cases_path, cases, msg);
    if (count < 0) begin
      ita_log::error(msg);
      return;
    end
    if (count != cases.size() || count == 0)
      ita_log::error($sformatf("ACL cases: %0d read, the end line says %0d", cases.size(), count));
    run_driver_mode(1'b0);
    env.apply_reset();
    run_driver_mode(1'b1);
    begin
      longint unsigned miss;
      bit              ran;
      miss = env.n_acl_mismatch + n_cnt_mismatch + n_drv_errors;
      ran  = n_cnt_checked > 0 && n_rules_checked > 0 && env.n_acl_checked > 0 && n_last_hits > 0;
      if (env.n_acl_checked == 0) ita_log::error("check did not run: no ACL result compared");
      ita_log::info($sformatf(
                    "acl_driver: %0d driver calls, %0d rules read back, %0d counters read",
                    n_drv_calls,
                    n_rules_checked,
                    n_cnt_checked
                    ));
      figure("acl_driver_mismatches", $sformatf("%0d", miss), "mismatches", "0", miss == 0 && ran);
    end
  endtask
endclass
