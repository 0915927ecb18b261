// Control unit testbench, paths relative to the repository root.
+incdir+dv/control
+incdir+dv/tests/cases
rtl/pkg/ita_pkg.sv
rtl/acl/ita_acl_pkg.sv
rtl/resolver/ita_lb_pkg.sv
-f rtl/common.f
rtl/replicator/ita_rep_pkg.sv
-f rtl/control/control.f
dv/env/ita_tb_exit.c
rtl/queue/ita_queue_adm_regs.sv
rtl/observe/ita_obs_pkg.sv
rtl/observe/ita_obs_regs.sv
dv/common/ita_ub_pkg.sv
dv/agents/ita_reg_addr_pkg.sv
dv/env/ita_axil_if.sv
dv/control/ita_ctrl_if.sv
dv/control/ita_ctrl_tb_pkg.sv
dv/control/ita_ctrl_tb.sv
