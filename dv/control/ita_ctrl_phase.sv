// ita_ctrl_phase: base class of a phase (one test) of the control testbench. A phase runs on
// the environment's driver, register model and table responder; it starts and ends just after
// a falling edge of the control clock with no access outstanding.
class ita_ctrl_phase;
  string              name;
  ita_ctrl_env        env;
  ita_ctrl_axil_drv   drv;
  ita_ctrl_reg_model  m;
  ita_ctrl_tbl_resp   rsp;
  virtual ita_ctrl_if vif;

  function new(ita_ctrl_env env);
    this.env = env;
    drv      = env.drv;
    m        = env.m;
    rsp      = env.rsp;
    vif      = env.vif;
  endfunction

  virtual task automatic run();
  endtask
endclass
