// ita_test_acl_counter_status: the answers of the ACL hit counters' table port to every
// operation (ACL chapter, "Hit counters"; register reference, TBL_CMD and TBL_STATUS). The
// counters are read only: WRITE answers TBL_ERR_OP at any index (in range: 0, 1, 100, 511 in
// Edge-switch, 0, 1, 8, 15 in Lab-min; and the first index past the table), and so do INSERT,
// DELETE and SEARCH; a READ of an index of R4 or more answers TBL_ERR_RANGE; a READ in range
// answers TBL_OK with the count of the model. Before the accesses, a permit rule on the
// ingress port field of the key is written at each in-range index (the k-th on port k) and
// k + 1 frames are sent from port k, so that every in-range counter holds its own non-zero
// count of frames and bytes: a READ of the wrong row or of zeros differs from the model. The
// expected status of every access comes from the ACL model (ita_acl_model::counter_status),
// its AXI response from the register reference (SLVERR for every error but TBL_ERR_MISS and
// TBL_ERR_FULL). The counters are read again at the end: no refused access changed them.
class ita_test_acl_counter_status extends ita_test_base;
  int unsigned n_checked;
  int unsigned n_err;

  function new(ita_env env);
    super.new("acl_counter_status", env);
  endfunction

  task automatic check_access(ita_pkg::ita_tbl_op_e op, int unsigned index);
    ita_pkg::ita_tbl_status_e         st;
    ita_pkg::ita_tbl_status_e         exp_st;
    logic                     [  1:0] resp;
    logic                     [  1:0] exp_resp;
    logic                     [ 23:0] ri;
    logic                     [127:0] rd;
    logic                     [127:0] exp_rd;
    exp_st = env.model.acl.counter_status(op, index);
    exp_resp = (exp_st inside {ita_pkg::TBL_OK, ita_pkg::TBL_ERR_MISS, ita_pkg::TBL_ERR_FULL})
             ? ita_reg_addr_pkg::OKAY : ita_reg_addr_pkg::SLVERR;
    exp_rd = '0;
    if (exp_st == ita_pkg::TBL_OK) begin
      exp_rd[63:0]   = env.model.acl.hits.exists(index) ? env.model.acl.hits[index] : 0;
      exp_rd[127:64] = env.model.acl.bytes.exists(index) ? env.model.acl.bytes[index] : 0;
    end
    // Write data that a counter write would store, were it taken.
    env.regs.tbl(ita_pkg::TBL_ACL_COUNTER, op, 24'(index), {4{32'hC0DE_0000 | 32'(index)}}, 4, 4,
                 1'b0, resp, st, ri, rd);
    n_checked++;
    if (st != exp_st || resp !== exp_resp || (exp_st == ita_pkg::TBL_OK && rd !== exp_rd)) begin
      n_err++;
      ita_log::error($sformatf(
                     {
                       "TBL_ACL_COUNTER %s index %0d: response %0d status %s data %032x, ",
                       "expected %0d %s %032x"
                     },
                     op.name(),
                     index,
                     resp,
                     st.name(),
                     rd,
                     exp_resp,
                     exp_st.name(),
                     exp_rd
                     ));
    end
  endtask

  virtual task body();
    int unsigned r4;
    int unsigned in_range[4];
    ita_acl_cfg  acl;
    acl = new(env);
    acl.wait_ready();
    r4       = env.cfg.acl_rules;
    in_range = '{0, 1, 100, r4 - 1};
    if (r4 <= 100) in_range[2] = r4 / 2;
    n_checked = 0;
    n_err     = 0;
    // Distinct counts in the in-range rows: rule in_range[k] permits the frames of port k.
    env.install_stations(1, 0);
    acl.ctrl(1'b1, 1'b0);
    acl.wait_ready();
    acl.profile(0, '0);
    foreach (in_range[k]) begin
      bit [367:0] value;
      bit [367:0] mask;
      value      = '0;
      mask       = '0;
      value[3:0] = 4'(k);
      mask[3:0]  = 4'hF;
      acl.rule_write(in_range[k], 1'b1, value, mask, 0);
      acl.wait_ready();
    end
    foreach (in_range[k]) begin
      env.seq[k].w_known   = 100;
      env.seq[k].w_unknown = 0;
      env.seq[k].w_cpu     = 0;
      env.seq[k].w_same    = 0;
      env.send_random(k, k + 1);
    end
    env.drain();
    foreach (in_range[k]) begin
      if (!env.model.acl.hits.exists(in_range[k]) || env.model.acl.hits[in_range[k]] != k + 1)
        ita_log::error(
            $sformatf(
            "check did not run: rule %0d not hit %0d times in the model", in_range[k], k + 1));
    end
    foreach (in_range[i]) check_access(ita_pkg::TBL_OP_WRITE, in_range[i]);
    check_access(ita_pkg::TBL_OP_WRITE, r4);
    check_access(ita_pkg::TBL_OP_INSERT, 0);
    check_access(ita_pkg::TBL_OP_DELETE, 1);
    check_access(ita_pkg::TBL_OP_SEARCH, r4 - 1);
    check_access(ita_pkg::TBL_OP_READ, r4);
    check_access(ita_pkg::TBL_OP_READ, r4 + 1);
    check_access(ita_pkg::TBL_OP_READ, 24'hFF_FFFF);
    foreach (in_range[i]) check_access(ita_pkg::TBL_OP_READ, in_range[i]);
    env.check_counters(1'b1, 1'b0);
    ita_log::info($sformatf(
                  "%0d TBL_ACL_COUNTER accesses (R4 = %0d), %0d wrong answers", n_checked, r4, n_err
                  ));
  endtask
endclass
