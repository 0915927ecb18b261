// ita_acl_cfg: ternary ACL set-up for the top-level tests, through the AXI4-Lite agent (ACL_CTRL,
// ACL_STATUS, ACL_PROFILE and the indirect table access to TBL_ACL_RULE; ACL chapter), keeping
// the ACL model's enable, key mode, profiles and rules in step with every write the block took.
class ita_acl_cfg;

  ita_env env;

  function new(ita_env env);
    this.env = env;
  endfunction

  // Waits n core-clock periods.
  task automatic cycles(longint unsigned n);
    #(n * 1600ps);
  endtask

  task automatic ctrl(bit enable, bit ipv6);
    env.regs.wr(A_ACL_CTRL, {30'h0, ipv6, enable});
    env.model.acl.enable = enable;
    env.model.acl.ipv6   = ipv6;
  endtask

  // Waits until ACL_STATUS says ready and no rule update runs.
  task automatic wait_ready();
    logic [31:0] v;
    for (int i = 0; i < 400; i++) begin
      env.regs.rd(A_ACL_STATUS, v);
      if (v[0] && !v[1]) return;
      cycles(200);
    end
    ita_log::error($sformatf("ACL_STATUS 0x%08x: not ready and idle", v));
  endtask

  // One word of a rule; retried while the previous rule's update runs (TBL_ERR_BUSY).
  task automatic tbl_write(int unsigned r, int unsigned word, logic [127:0] d,
                           output ita_pkg::ita_tbl_status_e st);
    logic [  1:0] resp;
    logic [ 23:0] ri;
    logic [127:0] rd;
    for (int attempt = 0; attempt < 50; attempt++) begin
      env.regs.tbl(ita_pkg::TBL_ACL_RULE, ita_pkg::TBL_OP_WRITE, 24'(r * 8 + word), d, 4, 0, 1'b0,
                   resp, st, ri, rd);
      if (st != ita_pkg::TBL_ERR_BUSY) return;
      cycles(300);
    end
  endtask

  // Words 1 to 6 stage the value and mask, word 0 commits them with the valid bit and profile.
  task automatic rule_write(int unsigned r, bit v, bit [367:0] value, bit [367:0] mask,
                            int unsigned prof, bit to_model = 1'b1);
    ita_pkg::ita_tbl_status_e st;
    for (int unsigned w = 1; w <= 6; w++) begin
      bit [367:0] src;
      src = (w <= 3) ? value : mask;
      tbl_write(r, w, 128'(src >> (128 * ((w - 1) % 3))), st);
      if (st != ita_pkg::TBL_OK)
        ita_log::error($sformatf("ACL rule %0d word %0d: %s", r, w, st.name()));
    end
    tbl_write(r, 0, 128'({prof[3:0], 3'b000, v}), st);
    if (st != ita_pkg::TBL_OK) ita_log::error($sformatf("ACL rule %0d commit: %s", r, st.name()));
    if (to_model) env.model.acl.set_rule(r, v, value, mask, prof);
  endtask

  task automatic profile(int unsigned p, bit [13:0] action);
    env.regs.wr(A_ACL_PROFILE + 16'(4 * p), 32'(action));
    env.model.acl.profile[p] = action;
  endtask

  // A permit profile whose forwards leave with the given DSCP (rule 7), queue unchanged.
  static function bit [13:0] dscp_permit(logic [5:0] dscp);
    return {dscp, 1'b1, 7'h00};
  endfunction
endclass
