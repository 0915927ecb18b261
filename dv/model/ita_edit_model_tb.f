// Reference-model editor against the scapy corpus, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
rtl/resolver/ita_lb_pkg.sv
+incdir+dv/env
+incdir+dv/agents
+incdir+dv/model
dv/env/ita_axis_knobs_pkg.sv
dv/env/ita_axis_if.sv
dv/env/ita_axil_if.sv
dv/env/ita_tb_ctl_if.sv
dv/agents/ita_reg_addr_pkg.sv
dv/env/ita_env_pkg.sv
dv/model/ita_edit_model_tb.sv
dv/env/ita_tb_exit.c
dv/env/ita_tb_wall.c
