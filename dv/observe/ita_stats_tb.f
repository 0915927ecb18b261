// Statistics counter unit testbench, paths relative to the repository root.
rtl/pkg/ita_pkg.sv
-f rtl/common.f
rtl/observe/ita_stats_pkg.sv
rtl/acl/ita_acl_pkg.sv
rtl/observe/ita_obs_pkg.sv
rtl/observe/ita_stats_bank.sv
rtl/observe/ita_stats_counters.sv
rtl/observe/ita_obs_tbl_port.sv
rtl/observe/ita_obs_hist.sv
dv/common/ita_ub_pkg.sv
dv/common/ita_ub_clock.sv
dv/observe/ita_stats_tb_pkg.sv
dv/observe/ita_stats_tb.sv
dv/env/ita_tb_exit.c
