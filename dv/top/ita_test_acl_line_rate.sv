// ita_test_acl_line_rate: the ternary ACL at line rate with every rule in use (Edge-switch
// figures of make perf). Every rule but the last is a valid deny rule that no frame matches
// (ingress port 15, which does not exist); the last rule permits every frame, so every lookup
// runs the whole table and the lowest matching rule is the table's last. Rules are committed
// with word 0 only (the staged value and mask persist). All eight ports then send 60-byte
// IPv4/UDP frames (64 bytes with the FCS) at 25G wire timing, per_port frames each; after a
// steady start the core clock stops for stop_port_cycles port cycles so that the ingress FIFOs
// hold a backlog, then restarts. Figures: line_rate_64b_acl_drops (frames not delivered, strict
// counters against the model, the last rule's hit counter equal to the frames),
// acl_lookup_accept_per_cycle (parse results taken by the resolver and looked up, per cycle with
// one offered, over the whole run: the ACL never holds the resolver back).
class ita_test_acl_line_rate extends ita_test_acl;
  int unsigned n_frames;
  int unsigned stop_port_cycles;

  function new(ita_env env, int unsigned per_port);
    super.new(env, per_port);
    name             = "acl_line_rate";
    stop_port_cycles = 160;
  endfunction

  task automatic fill_table();
    int unsigned                      nr;
    bit                       [367:0] v;
    bit                       [367:0] m;
    ita_pkg::ita_tbl_status_e         st;
    nr = env.cfg.acl_rules;
    wait_ready();
    acl_ctrl(1'b0, 1'b0);
    for (int unsigned p = 0; p < 16; p++) begin
      env.regs.wr(A_ACL_PROFILE + 16'(4 * p), 32'(p == 1 ? 14'd1 : 14'd0));
      env.model.acl.profile[p] = (p == 1) ? 14'd1 : 14'd0;
    end
    v      = '0;
    m      = '0;
    v[3:0] = 4'hF;
    m[3:0] = 4'hF;
    for (int unsigned w = 1; w <= 6; w++) begin
      tbl_write(0, w, 128'(((w <= 3) ? v : m) >> (128 * ((w - 1) % 3))), st);
    end
    for (int unsigned r = 0; r + 1 < nr; r++) begin
      tbl_write(r, 0, 128'({4'd1, 3'b000, 1'b1}), st);
      if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("ACL rule %0d commit: %s", r, st.name()));
      env.model.acl.set_rule(r, 1'b1, v, m, 1);
    end
    rule_write(nr - 1, 1'b1, '0, '0, 0);
    wait_ready();
    acl_ctrl(1'b1, 1'b0);
  endtask

  virtual task body();
    logic                     [  1:0] resp;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    ita_pkg::ita_tbl_status_e         st;
    longint unsigned                  drops;
    real                              rate;
    env.install_stations(4, 0);
    // The table fill runs on an idle block: the port clocks stop meanwhile.
    env.port_clocks_stop();
    fill_table();
    env.port_clocks_run();
    env.line_rate_unicast(60);
    env.next_port_destinations();
    foreach (env.ports[p]) env.send_random(p, per_port);
    cycles(3000);
    env.ctl.core_run = 1'b0;
    repeat (stop_port_cycles) @(posedge env.ports[0].drv.vif.clk);
    env.ctl.core_run = 1'b1;
    env.drain(20000, 4000000);
    env.check_counters(1'b1, 1'b0);
    drops = 0;
    foreach (env.verdicts[i]) if (!env.verdicts[i].matched) drops++;
    env.regs.tbl(ita_pkg::TBL_ACL_COUNTER, ita_pkg::TBL_OP_READ, 24'(env.cfg.acl_rules - 1), '0, 0,
                 4, 1'b0, resp, st, ri, rd);
    if (rd[63:0] != 64'(env.verdicts.size()))
      ita_log::error($sformatf(
                     "last rule's hit counter %0d, %0d frames", rd[63:0], env.verdicts.size()));
    figure("line_rate_64b_acl_drops", $sformatf("%0d", drops), "packets", "0", drops == 0);
    rate = (ita_probe::n_acl_offered == 0) ? 0.0
         : real'(ita_probe::n_acl_taken) / real'(ita_probe::n_acl_offered);
    figure("acl_lookup_accept_per_cycle", $sformatf("%0.3f", rate), "packets/cycle", "1.000",
           ita_probe::n_acl_offered > 0 && ita_probe::n_acl_taken == ita_probe::n_acl_offered
           && ita_probe::n_acl_res == ita_probe::n_acl_taken);
  endtask
endclass
