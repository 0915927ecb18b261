// Ternary ACL unit testbench, paths relative to the repository root. The reference model's
// ACL part comes with the environment package, which needs every unit's package.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
rtl/control/ita_ctrl_pkg.sv
rtl/buffer/ita_buffer_pkg.sv
rtl/egress/ita_sched_pkg.sv
rtl/egress/ita_edit_pkg.sv
rtl/ingress/ita_ingress_pkg.sv
rtl/lookup/ita_em_pkg.sv
rtl/lookup/ita_lpm_pkg.sv
rtl/observe/ita_stats_pkg.sv
rtl/observe/ita_obs_pkg.sv
rtl/parser/ita_parse_pkg.sv
rtl/queue/ita_queue_pkg.sv
rtl/replicator/ita_rep_pkg.sv
rtl/resolver/ita_lb_pkg.sv
rtl/resolver/ita_res_pkg.sv
-f rtl/acl/acl.f
rtl/observe/ita_stats_bank.sv
+incdir+dv/env
+incdir+dv/agents
+incdir+dv/model
dv/env/ita_axis_knobs_pkg.sv
dv/env/ita_axis_if.sv
dv/env/ita_axil_if.sv
dv/env/ita_tb_ctl_if.sv
dv/agents/ita_reg_addr_pkg.sv
dv/env/ita_env_pkg.sv
dv/acl/ita_acl_tb.sv
dv/env/ita_tb_exit.c
